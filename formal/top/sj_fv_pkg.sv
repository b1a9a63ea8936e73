// Constants shared by the top-level proof and its cut models
package sj_fv_pkg;

  // The cut cipher is x xor CipherMask, and x xor RecombMask for a recombined
  // block. Every byte of a mask is the same nonzero value, so a cut ciphertext
  // byte can be checked without knowing where its block starts. Two masks
  // keep a byte that passes the lane twice from looking like plaintext.
  localparam logic [7:0] MaskByte = 8'h5a;
  localparam logic [7:0] RecombMaskByte = 8'h3c;
  localparam logic [127:0] CipherMask = {16{MaskByte}};
  localparam logic [127:0] RecombMask = {16{RecombMaskByte}};

endpackage
