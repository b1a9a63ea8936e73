// AES inverse S-box (FIPS 197, section 5.3.2) on the same tower-field inverter
// as sj_aes_sbox. The inverse affine map is folded into the input matrix, and
// its constant becomes 0x33 once it is carried into the tower basis.
module sj_aes_inv_sbox (
    input  logic [7:0] in_byte,
    output logic [7:0] out_byte
);

  // Row i holds the input bits that are XORed into output bit i
  localparam logic [7:0] ToFieldAffine[8] = '{
      8'b0011_0000,
      8'b0010_0011,
      8'b0011_0010,
      8'b0001_0111,
      8'b1000_0110,
      8'b0111_0001,
      8'b1011_1110,
      8'b1100_0110
  };
  localparam logic [7:0] FromField[8] = '{
      8'b1010_0011,
      8'b0111_0000,
      8'b1010_1100,
      8'b0000_1100,
      8'b1100_0100,
      8'b1010_0010,
      8'b0101_0110,
      8'b0010_0010
  };
  localparam logic [7:0] AffineConst = 8'h33;

  logic [7:0] field_in;
  logic [7:0] field_out;

  // Undo the affine map into the tower field
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      field_in[i] = ^(ToFieldAffine[i] & in_byte) ^ AffineConst[i];
    end
  end

  sj_aes_field_inv u_field_inv (
      .in_field (field_in),
      .out_field(field_out)
  );

  // Back to the polynomial basis
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      out_byte[i] = ^(FromField[i] & field_out);
    end
  end

endmodule
