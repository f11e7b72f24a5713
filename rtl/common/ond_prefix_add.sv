// Kogge-Stone adder of two words and a carry in
`include "ond_assert.svh"

module ond_prefix_add #(
    parameter int unsigned Width = 8
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  typedef logic [Width-1:0] word_t;

  // CARRY NETWORK
  // Written out as a prefix tree because synthesis builds ripple chains for
  // plain adds of this width, which miss the clock.
  word_t group_generate;
  word_t group_propagate;

  always_comb begin
    word_t next_generate;
    word_t next_propagate;
    group_generate     = a_i & b_i;
    group_propagate    = a_i ^ b_i;
    group_generate[0]  = group_generate[0] | (group_propagate[0] & carry_i);
    for (int unsigned span = 1; span < Width; span = span * 2) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int unsigned index = span; index < Width; index++) begin
        next_generate[index] = group_generate[index]
            | (group_propagate[index] & group_generate[index-span]);
        next_propagate[index] = group_propagate[index] & group_propagate[index-span];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
  end

  // SUM
  if (Width > 1) begin : gen_wide
    assign sum_o = (a_i ^ b_i) ^ {group_generate[Width-2:0], carry_i};
  end else begin : gen_bit
    assign sum_o = a_i ^ b_i ^ carry_i;
  end

  // PARAMETER CHECK
  if (Width == 0) begin : gen_width_check
    $fatal(1, "the adder needs at least one bit");
  end

endmodule
