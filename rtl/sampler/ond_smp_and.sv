// First-order domain-oriented masked AND of two Boolean-shared bits
module ond_smp_and (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic advance_i,
    input  logic flush_i,
    input  logic load_i,     // stage holds a coefficient with share content
    input  logic x_s0_i,
    input  logic y_s0_i,
    input  logic x_s1_i,
    input  logic y_s1_i,
    input  logic fresh_i,
    output logic q_s0_o,
    output logic q_s1_o
);

  `include "ond_assert.svh"

  logic inner_s0_q;
  logic inner_s1_q;
  logic cross_s0_q;
  logic cross_s1_q;

  // DOMAIN TERMS
  // The cross-domain products are masked with the fresh bit and registered
  // before they meet the inner-domain product, so a glitch on the output XOR
  // never sees both shares of an input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_s0_q <= 1'b0;
      inner_s1_q <= 1'b0;
      cross_s0_q <= 1'b0;
      cross_s1_q <= 1'b0;
    end else if (flush_i) begin
      inner_s0_q <= 1'b0;
      inner_s1_q <= 1'b0;
      cross_s0_q <= 1'b0;
      cross_s1_q <= 1'b0;
    end else if (advance_i) begin
      inner_s0_q <= load_i & x_s0_i & y_s0_i;
      inner_s1_q <= load_i & x_s1_i & y_s1_i;
      cross_s0_q <= load_i & ((x_s0_i & y_s1_i) ^ fresh_i);
      cross_s1_q <= load_i & ((x_s1_i & y_s0_i) ^ fresh_i);
    end
  end

  // COMPRESSION
  assign q_s0_o = inner_s0_q ^ cross_s0_q;
  assign q_s1_o = inner_s1_q ^ cross_s1_q;

  `OND_ASSERT_KNOWN(AndLoadKnown, advance_i, load_i)

endmodule
