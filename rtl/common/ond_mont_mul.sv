// Pipelined Montgomery multiplier for a run-time modulus, R = 2^CoefWidth
module ond_mont_mul
  import ond_pkg::*;
(
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  valid_i,
  input  coef_t a_i,
  input  coef_t b_i,
  input  coef_t p_i,
  input  coef_t p_inv_neg_i,
  output logic  valid_o,          // MulLatency cycles after valid_i
  output coef_t product_o,        // a * b * R^-1 mod p, in [0, p)
  output coef_t quotient_o,       // m = (a * b mod R) * p_inv_neg mod R
  output logic  reduced_o,        // final subtraction of p was applied
  output logic  low_nonzero_o     // low half of a * b + m * p not zero
);
endmodule
