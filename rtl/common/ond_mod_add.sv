// Modular add or subtract of two reduced words, both candidates formed in parallel
`include "ond_assert.svh"

module ond_mod_add
  import ond_pkg::*;
#(
    parameter bit          Subtract = 1'b0,
    parameter int unsigned SumWidth = CoefWidth + 1  // at least one guard bit
) (
    input  coef_t a_i,
    input  coef_t b_i,
    input  coef_t p_i,
    output coef_t value_o,
    output logic  wrapped_o  // p subtracted from a + b, or added to a - b
);

  typedef logic [SumWidth-1:0] sum_t;

  // OPERANDS
  // The wrapped candidate is a three-operand sum, kept in carry-save form so
  // that synthesis cannot share the plain sum and chain two adders.
  sum_t second;
  sum_t third;
  sum_t save_bits;
  sum_t save_carries;
  sum_t plain;
  sum_t wrapped;

  assign second = Subtract ? ~sum_t'(b_i) : sum_t'(b_i);
  assign third  = Subtract ? sum_t'(p_i) : ~sum_t'(p_i);

  assign save_bits    = sum_t'(a_i) ^ second ^ third;
  assign save_carries = ((sum_t'(a_i) & second) | (sum_t'(a_i) & third) | (second & third)) << 1;

  // CANDIDATES
  ond_prefix_add #(
      .Width(SumWidth)
  ) u_plain (
      .a_i    (sum_t'(a_i)),
      .b_i    (second),
      .carry_i(Subtract),
      .sum_o  (plain)
  );

  ond_prefix_add #(
      .Width(SumWidth)
  ) u_wrapped (
      .a_i    (save_bits),
      .b_i    (save_carries),
      .carry_i(1'b1),
      .sum_o  (wrapped)
  );

  // SELECT
  assign wrapped_o = Subtract ? plain[CoefWidth] : !wrapped[SumWidth-1];
  assign value_o   = wrapped_o ? coef_t'(wrapped) : coef_t'(plain);

  // PARAMETER CHECK
  if (SumWidth <= CoefWidth) begin : gen_width_check
    $fatal(1, "the sums need a guard bit");
  end

endmodule
