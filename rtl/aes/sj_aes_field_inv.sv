// Byte inverter in the tower field GF((2^4)^2) shared by both S-boxes.
// GF(2^4) uses z^4 + z + 1 and the extension uses y^2 + y + 0xA. The byte is
// inverted through its norm, so only a GF(2^4) inverse is needed, and zero
// maps to zero.
module sj_aes_field_inv (
    input  logic [7:0] in_field,
    output logic [7:0] out_field
);

  // Partial products reduced modulo z^4 + z + 1, written as flat XOR
  // reductions so that synthesis without restructuring builds balanced trees
  function automatic logic [3:0] gf16_mul(logic [3:0] a, logic [3:0] b);
    logic [3:0][3:0] pp;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        pp[i][j] = a[i] & b[j];
      end
    end
    return {
      ^{pp[0][3], pp[1][2], pp[2][1], pp[3][0], pp[3][3]},
      ^{pp[0][2], pp[1][1], pp[2][0], pp[2][3], pp[3][2], pp[3][3]},
      ^{pp[0][1], pp[1][0], pp[1][3], pp[2][2], pp[3][1], pp[2][3], pp[3][2]},
      ^{pp[0][0], pp[1][3], pp[2][2], pp[3][1]}
    };
  endfunction

  function automatic logic [3:0] gf16_square(logic [3:0] a);
    return {a[3], a[1] ^ a[3], a[2], a[0] ^ a[2]};
  endfunction

  // Square then scale by the extension constant 0xA
  function automatic logic [3:0] gf16_square_scale(logic [3:0] a);
    return {a[0] ^ a[1] ^ a[2], a[1] ^ a[2], a[0] ^ a[1], a[2] ^ a[3]};
  endfunction

  // Inverse as algebraic normal form, zero maps to zero
  function automatic logic [3:0] gf16_inv(logic [3:0] a);
    return {
      ^{a[1], a[2], a[3], a[0] & a[3], a[1] & a[3], a[2] & a[3], a[1] & a[2] & a[3]},
      ^{a[0] & a[1], a[2], a[0] & a[2], a[3], a[0] & a[3], a[0] & a[2] & a[3]},
      ^{a[0] & a[1], a[0] & a[2], a[1] & a[2], a[3], a[1] & a[3], a[0] & a[1] & a[3]},
      ^{a[0], a[1], a[2], a[0] & a[2], a[1] & a[2], a[0] & a[1] & a[2], a[3], a[1] & a[2] & a[3]}
    };
  endfunction

  logic [3:0] field_high;
  logic [3:0] field_low;
  logic [3:0] norm_linear;
  logic [3:0] norm;
  logic [3:0] field_sum;
  logic [3:0] norm_inv;

  assign field_high = in_field[7:4];
  assign field_low = in_field[3:0];

  // Invert through the norm
  assign norm_linear = gf16_square_scale(field_high) ^ gf16_square(field_low);
  assign norm = gf16_mul(field_high, field_low) ^ norm_linear;
  assign norm_inv = gf16_inv(norm);
  assign field_sum = field_high ^ field_low;
  assign out_field = {gf16_mul(field_high, norm_inv), gf16_mul(field_sum, norm_inv)};

endmodule
