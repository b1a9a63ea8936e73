// AES S-box (FIPS 197, section 5.1.1) built on the tower-field inverter.
// The byte is mapped into GF((2^4)^2), inverted there and mapped back, with
// the affine transform folded into the output matrix.
module sj_aes_sbox (
    input  logic [7:0] in_byte,
    output logic [7:0] out_byte
);

  // Row i holds the input bits that are XORed into output bit i
  localparam logic [7:0] ToField[8] = '{
      8'b0010_0001,
      8'b0010_1100,
      8'b1100_0010,
      8'b1100_1010,
      8'b1101_1100,
      8'b1010_1100,
      8'b0111_0010,
      8'b1010_0000
  };
  localparam logic [7:0] FromFieldAffine[8] = '{
      8'b1011_0001,
      8'b0000_0101,
      8'b0000_1011,
      8'b0101_0001,
      8'b1011_0111,
      8'b1011_0110,
      8'b1001_0000,
      8'b0001_1110
  };
  localparam logic [7:0] AffineConst = 8'h63;

  logic [7:0] field_in;
  logic [7:0] field_out;

  // Into the tower field
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      field_in[i] = ^(ToField[i] & in_byte);
    end
  end

  sj_aes_field_inv u_field_inv (
      .in_field (field_in),
      .out_field(field_out)
  );

  // Back to the polynomial basis with the affine map
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      out_byte[i] = ^(FromFieldAffine[i] & field_out) ^ AffineConst[i];
    end
  end

endmodule
