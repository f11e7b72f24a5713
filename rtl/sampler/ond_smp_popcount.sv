// Masked adder giving y = HW(a) + 3 - HW(b) as three Boolean-shared bits
module ond_smp_popcount
  import ond_smp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       advance_i,
    input  logic                       flush_i,
    input  smp_ctrl_t                  ctrl_i,
    output smp_ctrl_t                  ctrl_o,
    input  smp_group_t                 group0_i,
    input  smp_group_t                 group1_i,
    input  logic       [FreshBits-1:0] fresh_i,
    output logic       [  SumBits-1:0] y0_o,
    output logic       [  SumBits-1:0] y1_o
);

  `include "ond_assert.svh"

  localparam int unsigned NumStages = 3;

  // Fresh bit of each gadget
  localparam int unsigned FreshCarryA = 0;
  localparam int unsigned FreshMixA = 1;
  localparam int unsigned FreshCarryB = 2;
  localparam int unsigned FreshMixB = 3;
  localparam int unsigned FreshSum = 4;
  localparam int unsigned FreshCarry2 = 5;
  localparam int unsigned FreshRefresh = 6;
  localparam int unsigned FreshMix2 = 7;

  smp_ctrl_t [NumStages-1:0] ctrl_q;
  logic      [NumStages-1:0] load;

  // STAGE CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else if (flush_i) begin
      ctrl_q <= '0;
    end else if (advance_i) begin
      ctrl_q <= {ctrl_q[NumStages-2:0], ctrl_i};
    end
  end

  assign load[0] = ctrl_i.valid && !ctrl_i.zero;
  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_load
    assign load[stage] = ctrl_q[stage-1].valid && !ctrl_q[stage-1].zero;
  end

  assign ctrl_o = ctrl_q[NumStages-1];

  // INPUT BITS
  // b is complemented in share 0 only, which complements the shared value.
  logic [GroupBits-1:0] a_s0;
  logic [GroupBits-1:0] a_s1;
  logic [GroupBits-1:0] nb_s0;
  logic [GroupBits-1:0] nb_s1;

  assign a_s0  = group0_i.a;
  assign a_s1  = group1_i.a;
  assign nb_s0 = ~group0_i.b;
  assign nb_s1 = group1_i.b;

  // FIRST LEVEL
  // Two full adders, carry = x0 x1 ^ x2 (x0 ^ x1), and the half-adder
  // product of their sums.
  logic carry_a_s0;
  logic carry_a_s1;
  logic mix_a_s0;
  logic mix_a_s1;
  logic carry_b_s0;
  logic carry_b_s1;
  logic mix_b_s0;
  logic mix_b_s1;
  logic sum_and_s0;
  logic sum_and_s1;
  logic sum_a_s0;
  logic sum_a_s1;
  logic sum_b_s0;
  logic sum_b_s1;

  assign sum_a_s0 = ^a_s0;
  assign sum_a_s1 = ^a_s1;
  assign sum_b_s0 = ^nb_s0;
  assign sum_b_s1 = ^nb_s1;

  ond_smp_and u_carry_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[0]),
      .x_s0_i   (a_s0[0]),
      .y_s0_i   (a_s0[1]),
      .x_s1_i   (a_s1[0]),
      .y_s1_i   (a_s1[1]),
      .fresh_i  (fresh_i[FreshCarryA]),
      .q_s0_o   (carry_a_s0),
      .q_s1_o   (carry_a_s1)
  );

  ond_smp_and u_mix_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[0]),
      .x_s0_i   (a_s0[2]),
      .y_s0_i   (a_s0[0] ^ a_s0[1]),
      .x_s1_i   (a_s1[2]),
      .y_s1_i   (a_s1[0] ^ a_s1[1]),
      .fresh_i  (fresh_i[FreshMixA]),
      .q_s0_o   (mix_a_s0),
      .q_s1_o   (mix_a_s1)
  );

  ond_smp_and u_carry_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[0]),
      .x_s0_i   (nb_s0[0]),
      .y_s0_i   (nb_s0[1]),
      .x_s1_i   (nb_s1[0]),
      .y_s1_i   (nb_s1[1]),
      .fresh_i  (fresh_i[FreshCarryB]),
      .q_s0_o   (carry_b_s0),
      .q_s1_o   (carry_b_s1)
  );

  ond_smp_and u_mix_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[0]),
      .x_s0_i   (nb_s0[2]),
      .y_s0_i   (nb_s0[0] ^ nb_s0[1]),
      .x_s1_i   (nb_s1[2]),
      .y_s1_i   (nb_s1[0] ^ nb_s1[1]),
      .fresh_i  (fresh_i[FreshMixB]),
      .q_s0_o   (mix_b_s0),
      .q_s1_o   (mix_b_s1)
  );

  ond_smp_and u_sum_and (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[0]),
      .x_s0_i   (sum_a_s0),
      .y_s0_i   (sum_b_s0),
      .x_s1_i   (sum_a_s1),
      .y_s1_i   (sum_b_s1),
      .fresh_i  (fresh_i[FreshSum]),
      .q_s0_o   (sum_and_s0),
      .q_s1_o   (sum_and_s1)
  );

  // Bit 0 of y and the fresh bits of the later gadgets
  logic                           bit0_p1_s0_q;
  logic                           bit0_p1_s1_q;
  logic [FreshBits-1:FreshCarry2] fresh_p1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit0_p1_s0_q <= 1'b0;
      bit0_p1_s1_q <= 1'b0;
      fresh_p1_q   <= '0;
    end else if (flush_i) begin
      bit0_p1_s0_q <= 1'b0;
      bit0_p1_s1_q <= 1'b0;
      fresh_p1_q   <= '0;
    end else if (advance_i) begin
      bit0_p1_s0_q <= load[0] & (sum_a_s0 ^ sum_b_s0);
      bit0_p1_s1_q <= load[0] & (sum_a_s1 ^ sum_b_s1);
      fresh_p1_q   <= load[0] ? fresh_i[FreshBits-1:FreshCarry2] : '0;
    end
  end

  // SECOND LEVEL
  // The weight-2 bits are c_a, c_b and g = s_a s_b. Their carry is
  // c_a c_b ^ g (c_a ^ c_b). The sharings of g and c_a ^ c_b both derive from
  // the same input bits, so g is refreshed and registered before that gadget.
  logic carry_a_p1_s0;
  logic carry_a_p1_s1;
  logic carry_b_p1_s0;
  logic carry_b_p1_s1;
  logic carry2_s0;
  logic carry2_s1;

  assign carry_a_p1_s0 = carry_a_s0 ^ mix_a_s0;
  assign carry_a_p1_s1 = carry_a_s1 ^ mix_a_s1;
  assign carry_b_p1_s0 = carry_b_s0 ^ mix_b_s0;
  assign carry_b_p1_s1 = carry_b_s1 ^ mix_b_s1;

  ond_smp_and u_carry2 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[1]),
      .x_s0_i   (carry_a_p1_s0),
      .y_s0_i   (carry_b_p1_s0),
      .x_s1_i   (carry_a_p1_s1),
      .y_s1_i   (carry_b_p1_s1),
      .fresh_i  (fresh_p1_q[FreshCarry2]),
      .q_s0_o   (carry2_s0),
      .q_s1_o   (carry2_s1)
  );

  logic refresh_s0_q;
  logic refresh_s1_q;
  logic carry_xor_s0_q;
  logic carry_xor_s1_q;
  logic bit0_p2_s0_q;
  logic bit0_p2_s1_q;
  logic fresh_p2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_s0_q   <= 1'b0;
      refresh_s1_q   <= 1'b0;
      carry_xor_s0_q <= 1'b0;
      carry_xor_s1_q <= 1'b0;
      bit0_p2_s0_q   <= 1'b0;
      bit0_p2_s1_q   <= 1'b0;
      fresh_p2_q     <= 1'b0;
    end else if (flush_i) begin
      refresh_s0_q   <= 1'b0;
      refresh_s1_q   <= 1'b0;
      carry_xor_s0_q <= 1'b0;
      carry_xor_s1_q <= 1'b0;
      bit0_p2_s0_q   <= 1'b0;
      bit0_p2_s1_q   <= 1'b0;
      fresh_p2_q     <= 1'b0;
    end else if (advance_i) begin
      refresh_s0_q   <= load[1] & (sum_and_s0 ^ fresh_p1_q[FreshRefresh]);
      refresh_s1_q   <= load[1] & (sum_and_s1 ^ fresh_p1_q[FreshRefresh]);
      carry_xor_s0_q <= load[1] & (carry_a_p1_s0 ^ carry_b_p1_s0);
      carry_xor_s1_q <= load[1] & (carry_a_p1_s1 ^ carry_b_p1_s1);
      bit0_p2_s0_q   <= load[1] & bit0_p1_s0_q;
      bit0_p2_s1_q   <= load[1] & bit0_p1_s1_q;
      fresh_p2_q     <= load[1] & fresh_p1_q[FreshMix2];
    end
  end

  // THIRD LEVEL
  logic mix2_s0;
  logic mix2_s1;

  ond_smp_and u_mix2 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .flush_i  (flush_i),
      .load_i   (load[2]),
      .x_s0_i   (refresh_s0_q),
      .y_s0_i   (carry_xor_s0_q),
      .x_s1_i   (refresh_s1_q),
      .y_s1_i   (carry_xor_s1_q),
      .fresh_i  (fresh_p2_q),
      .q_s0_o   (mix2_s0),
      .q_s1_o   (mix2_s1)
  );

  logic carry2_s0_q;
  logic carry2_s1_q;
  logic bit1_s0_q;
  logic bit1_s1_q;
  logic bit0_p3_s0_q;
  logic bit0_p3_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry2_s0_q  <= 1'b0;
      carry2_s1_q  <= 1'b0;
      bit1_s0_q    <= 1'b0;
      bit1_s1_q    <= 1'b0;
      bit0_p3_s0_q <= 1'b0;
      bit0_p3_s1_q <= 1'b0;
    end else if (flush_i) begin
      carry2_s0_q  <= 1'b0;
      carry2_s1_q  <= 1'b0;
      bit1_s0_q    <= 1'b0;
      bit1_s1_q    <= 1'b0;
      bit0_p3_s0_q <= 1'b0;
      bit0_p3_s1_q <= 1'b0;
    end else if (advance_i) begin
      carry2_s0_q  <= load[2] & carry2_s0;
      carry2_s1_q  <= load[2] & carry2_s1;
      bit1_s0_q    <= load[2] & (refresh_s0_q ^ carry_xor_s0_q);
      bit1_s1_q    <= load[2] & (refresh_s1_q ^ carry_xor_s1_q);
      bit0_p3_s0_q <= load[2] & bit0_p2_s0_q;
      bit0_p3_s1_q <= load[2] & bit0_p2_s1_q;
    end
  end

  // OUTPUT
  assign y0_o = {carry2_s0_q ^ mix2_s0, bit1_s0_q, bit0_p3_s0_q};
  assign y1_o = {carry2_s1_q ^ mix2_s1, bit1_s1_q, bit0_p3_s1_q};

  `OND_ASSERT_KNOWN(PopcountCtrlKnown, 1'b1, ctrl_q)
  `OND_ASSERT_KNOWN(PopcountFreshKnown, advance_i && load[0], fresh_i)
  `OND_ASSERT(PopcountEmptyIsZero, !(ctrl_o.valid && !ctrl_o.zero) |-> y0_o == '0 && y1_o == '0)
  `OND_COVER(PopcountZeroBeat, advance_i && ctrl_i.valid && ctrl_i.zero)

endmodule
