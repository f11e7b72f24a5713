// One evaluation lane: interleaved Horner chains circulating through a Montgomery multiplier
`include "ond_assert.svh"

module ond_chk_horner
  import ond_pkg::*;
#(
    parameter int unsigned RingDepth = 16
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  flush_i,
    input  coef_t p_i,
    input  coef_t p_inv_neg_i,
    // ring head
    input  logic  pop_i,        // a coefficient joins the chain at the head
    input  logic  final_i,      // last coefficient of that chain
    input  logic  last_i,       // last coefficient of the stream
    input  coef_t coef_i,
    input  coef_t factor_i,     // step factor, chain factor or Montgomery one
    // lane sum of a finished stream
    output logic  sum_valid_o,
    output coef_t sum_o
);

  localparam int unsigned TailDepth = RingDepth - 1 - MulLatency;

  typedef struct packed {
    logic live;
    logic final_step;
    logic last;
  } ring_tag_t;

  // LANE MODULUS
  // Each lane keeps its own copies of the group's modulus, one for each
  // adder and one for the multiplier, because the group copy alone cannot
  // drive every lane of the large build in a cycle. They follow the group
  // copy one cycle later, long before the first coefficient of a job.
  coef_t add_p_q;
  coef_t acc_add_p_q;
  coef_t mul_p_q;
  coef_t mul_p_inv_neg_q;

  always_ff @(posedge clk_i) begin
    add_p_q         <= p_i;
    acc_add_p_q     <= p_i;
    mul_p_q         <= p_i;
    mul_p_inv_neg_q <= p_inv_neg_i;
  end

  // HEAD AND ADD STAGE
  coef_t        [TailDepth-1:0] tail_value_q;
  logic         [TailDepth-1:0] tail_live_q;
  coef_t                        head_value;
  logic                         head_live;
  mul_operand_t                 sum_q;  // one copy per partial product
  mul_operand_t                 factor_q;
  logic                         mul_valid_q;
  ring_tag_t                    tag_q;

  assign head_value = tail_value_q[TailDepth-1];
  assign head_live  = tail_live_q[TailDepth-1];

  // The sum is written straight into its four copies, which costs the add
  // stage only the load of three more flops. The copies have no reset or
  // enable, which leaves synthesis free to size them. A chain that is not
  // live reaches the head as zero, and the pop picks the sum or the head value
  // after the adder, so that neither select sits in front of the carry chain.
  coef_t head_sum;
  logic  unused_head_wrapped;

  ond_mod_add #(
      .Subtract(1'b0)
  ) u_head_add (
      .a_i      (head_value),
      .b_i      (coef_i),
      .p_i      (add_p_q),
      .value_o  (head_sum),
      .wrapped_o(unused_head_wrapped)
  );

  always_ff @(posedge clk_i) begin
    sum_q    <= mul_operand(pop_i ? head_sum : head_value);
    factor_q <= mul_operand(factor_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      tag_q       <= '0;
    end else if (flush_i) begin
      mul_valid_q <= 1'b0;
      tag_q       <= '0;
    end else begin
      mul_valid_q      <= pop_i || head_live;
      tag_q.live       <= pop_i ? !final_i : head_live;
      tag_q.final_step <= pop_i && final_i;
      tag_q.last       <= pop_i && last_i;
    end
  end

  // MULTIPLIER
  logic                       product_valid;
  coef_t                      product;
  coef_t                      unused_quotient;
  logic                       unused_reduced;
  logic                       unused_low_nonzero;
  ring_tag_t [MulLatency-1:0] tag_line_q;
  ring_tag_t                  product_tag;

  ond_mont_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (mul_valid_q),
      .a_i          (sum_q),
      .b_i          (factor_q),
      .p_i          (mul_p_q),
      .p_inv_neg_i  (mul_p_inv_neg_q),
      .valid_o      (product_valid),
      .product_o    (product),
      .quotient_o   (unused_quotient),
      .reduced_o    (unused_reduced),
      .low_nonzero_o(unused_low_nonzero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_line_q <= '0;
    end else if (flush_i) begin
      tag_line_q <= '0;
    end else begin
      tag_line_q <= {tag_line_q[MulLatency-2:0], tag_q};
    end
  end

  assign product_tag = tag_line_q[MulLatency-1];

  // TAIL BACK TO THE HEAD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_value_q <= '0;
      tail_live_q  <= '0;
    end else if (flush_i) begin
      tail_value_q <= '0;
      tail_live_q  <= '0;
    end else begin
      tail_value_q <= {tail_value_q[TailDepth-2:0], product_tag.live ? product : '0};
      tail_live_q  <= {tail_live_q[TailDepth-2:0], product_tag.live};
    end
  end

  // LANE ACCUMULATOR
  // The accumulator is held below 2p and is reduced only on its way out, so
  // the loop holds one carry-save level and one carry network and no select
  // behind the adder. Whether it has reached p is formed beside the sum from
  // the same operands and registered in copies, each driving a quarter of the
  // bits of one adder, because one flag register cannot drive both adders in
  // a cycle.
  localparam int unsigned AccWidth = CoefWidth + 1;
  localparam int unsigned SignWidth = CoefWidth + 2;
  localparam int unsigned QuarterCopies = 4;
  localparam int unsigned OverCopies = 2 * QuarterCopies;

  typedef logic [AccWidth-1:0] acc_t;
  typedef logic [SignWidth-1:0] sign_t;

  acc_t                   acc_p;
  sign_t                  sign_p;
  sign_t                  sign_two_p;
  acc_t                   lane_acc_q;  // below 2p
  logic  [OverCopies-1:0] acc_over_copy_q;  // lane_acc_q >= p
  acc_t                   acc_minus_p;
  acc_t                   acc_save_bits;
  acc_t                   acc_save_carries;
  acc_t                   acc_next;
  sign_t                  sign_minus_p;
  sign_t                  sign_save_bits;
  sign_t                  sign_save_carries;
  sign_t                  sign_next;
  logic                   over_next;
  logic  [ SignWidth-2:0] unused_sign_low;

  assign acc_p      = acc_t'(acc_add_p_q);
  assign sign_p     = sign_t'(acc_add_p_q);
  assign sign_two_p = sign_t'({acc_add_p_q, 1'b0});

  // acc - p when over, plus the product
  for (genvar index = 0; index < AccWidth; index++) begin : gen_acc_minus
    localparam int unsigned Copy = index * QuarterCopies / AccWidth;
    assign acc_minus_p[index] = acc_over_copy_q[Copy] && !acc_p[index];
  end

  assign acc_save_bits = lane_acc_q ^ acc_t'(product) ^ acc_minus_p;
  assign acc_save_carries = ((lane_acc_q & acc_t'(product)) | (lane_acc_q & acc_minus_p)
      | (acc_t'(product) & acc_minus_p)) << 1;

  ond_prefix_add #(
      .Width(AccWidth)
  ) u_acc_add (
      .a_i    (acc_save_bits),
      .b_i    (acc_save_carries),
      .carry_i(acc_over_copy_q[0]),
      .sum_o  (acc_next)
  );

  // The same sum less p, whose sign says whether the next value reaches p
  for (genvar index = 0; index < SignWidth; index++) begin : gen_sign_minus
    localparam int unsigned Copy = QuarterCopies + index * QuarterCopies / SignWidth;
    assign sign_minus_p[index] = acc_over_copy_q[Copy] ? !sign_two_p[index] : !sign_p[index];
  end

  assign sign_save_bits = sign_t'(lane_acc_q) ^ sign_t'(product) ^ sign_minus_p;
  assign sign_save_carries = ((sign_t'(lane_acc_q) & sign_t'(product))
      | (sign_t'(lane_acc_q) & sign_minus_p) | (sign_t'(product) & sign_minus_p)) << 1;

  ond_prefix_add #(
      .Width(SignWidth)
  ) u_sign_add (
      .a_i    (sign_save_bits),
      .b_i    (sign_save_carries),
      .carry_i(1'b1),
      .sum_o  (sign_next)
  );

  assign over_next       = !sign_next[SignWidth-1];
  assign unused_sign_low = sign_next[SignWidth-2:0];

  // LANE SUM
  // The finished sum is registered unreduced with its flag, and its last
  // subtraction of p sits in front of the group's snapshot register. Only
  // its low CoefWidth bits are kept, as the subtraction needs no more.
  localparam int unsigned SumCopies = 2;

  coef_t                 sum_value_q;
  logic  [SumCopies-1:0] sum_over_copy_q;
  coef_t                 sum_minus_p;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_acc_q      <= '0;
      acc_over_copy_q <= '0;
      sum_valid_o     <= 1'b0;
      sum_value_q     <= '0;
      sum_over_copy_q <= '0;
    end else if (flush_i) begin
      lane_acc_q      <= '0;
      acc_over_copy_q <= '0;
      sum_valid_o     <= 1'b0;
    end else begin
      sum_valid_o <= product_tag.last;
      if (product_tag.last) begin
        lane_acc_q      <= '0;
        acc_over_copy_q <= '0;
        sum_value_q     <= coef_t'(acc_next);
        sum_over_copy_q <= {SumCopies{over_next}};
      end else if (product_tag.final_step) begin
        lane_acc_q      <= acc_next;
        acc_over_copy_q <= {OverCopies{over_next}};
      end
    end
  end

  for (genvar index = 0; index < CoefWidth; index++) begin : gen_sum_minus
    localparam int unsigned Copy = index * SumCopies / CoefWidth;
    assign sum_minus_p[index] = sum_over_copy_q[Copy] && !acc_add_p_q[index];
  end

  ond_prefix_add #(
      .Width(CoefWidth)
  ) u_sum_sub (
      .a_i    (sum_value_q),
      .b_i    (sum_minus_p),
      .carry_i(sum_over_copy_q[0]),
      .sum_o  (sum_o)
  );

  // ASSERTIONS
  `OND_ASSERT(HornerProductAligned, (product_tag.live || product_tag.final_step) |-> product_valid)
  `OND_ASSERT(HornerDeadHeadZero, !head_live |-> head_value == '0)
  `OND_ASSERT(HornerLastIsFinal, product_tag.last |-> product_tag.final_step)
  `OND_ASSERT_KNOWN(HornerSumKnown, sum_valid_o, sum_o)
  `OND_ASSERT(HornerOverCopies, acc_over_copy_q == '0 || acc_over_copy_q == '1)
  `OND_ASSERT(HornerSumOverCopies, sum_over_copy_q == '0 || sum_over_copy_q == '1)
  `OND_ASSERT(HornerAccBelowTwoP, product_tag.final_step |-> lane_acc_q < acc_t'(sign_two_p))
  `OND_ASSERT(HornerAccOver, product_tag.final_step |-> acc_over_copy_q[0] == (lane_acc_q >= acc_p))
  `OND_ASSERT(HornerProductReduced, product_tag.final_step |-> product < acc_add_p_q)
  `OND_ASSERT(HornerSumReduced, sum_valid_o |-> sum_o < acc_add_p_q)

endmodule
