// One butterfly lane: operand select and modular adders around the Montgomery multiplier
module ond_bfly_lane
  import ond_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  lane_ctrl_t ctrl_i,
  input  lane_ctrl_t ctrl_check_i,
  input  operand_t   group_x_i,
  input  operand_t   group_y_i,
  input  operand_t   group_w_i,
  input  operand_t   twiddle_i,
  input  operand_t   imm_x_i,
  input  operand_t   imm_y_i,
  input  operand_t   imm_w_i,
  input  coef_t      p_i,
  input  coef_t      p_inv_neg_i,
  input  residue_t   p_residue_i,
  output logic       out_valid_o,
  output operand_t   out0_o,
  output operand_t   out1_o,
  output logic       err_residue_o,
  output logic       err_counter_o
);

  `include "ond_assert.svh"

  // Operand stage is cycle 0, the multiplier starts in cycle 1 and its
  // outputs are registered in cycle 1 + MulLatency.
  localparam int unsigned MulStart = 1;
  localparam int unsigned PostStage = MulStart + MulLatency;
  localparam int unsigned OutStage = PostStage + 1;

  // The lane's modular adders keep two guard bits
  localparam int unsigned SumWidth = CoefWidth + 2;

  typedef struct packed {
    logic  carry;
    coef_t value;
  } mod_result_t;

  // Residues are selected separately, by the control copy
  typedef struct packed {
    coef_t value;
    logic  poison;
  } picked_t;

  function automatic picked_t select_operand(operand_src_e source, picked_t group_x,
                                             picked_t group_y, picked_t group_w, picked_t twiddle,
                                             picked_t immediate);
    picked_t selected;
    unique case (source)
      SrcGroupX:    selected = group_x;
      SrcGroupY:    selected = group_y;
      SrcGroupW:    selected = group_w;
      SrcTwiddle:   selected = twiddle;
      SrcImmediate: selected = immediate;
      default:      selected = '{'0, 1'b1};
    endcase
    return selected;
  endfunction

  function automatic logic mode_known(lane_mode_e mode);
    return mode inside {LaneCt, LaneGs, LaneMul, LaneMac, LaneAdd, LaneSub};
  endfunction

  function automatic logic mode_uses_x(lane_mode_e mode);
    return mode inside {LaneCt, LaneGs, LaneMac, LaneAdd, LaneSub};
  endfunction

  function automatic logic mode_uses_mul(lane_mode_e mode);
    return mode inside {LaneCt, LaneGs, LaneMul, LaneMac};
  endfunction

  // MODULUS COPIES
  // Each lane holds its own copies of the modulus constants to keep the
  // sequencer register off every adder. They lag by one cycle, which is safe
  // because the sequencer changes p at least four cycles before the first
  // operation of a job reaches the lanes.
  coef_t    p_pre_q;  // pre-adder
  coef_t    p_post_q;  // post-adder and output check
  coef_t    p_mul_q;  // multiplier
  coef_t    p_inv_neg_q;
  residue_t p_residue_q;

  always_ff @(posedge clk_i) begin
    p_pre_q     <= p_i;
    p_post_q    <= p_i;
    p_mul_q     <= p_i;
    p_inv_neg_q <= p_inv_neg_i;
    p_residue_q <= p_residue_i;
  end

  // OPERAND SELECT
  picked_t     group_x_pick;
  picked_t     group_y_pick;
  picked_t     group_w_pick;
  picked_t     twiddle_pick;
  picked_t     imm_x_pick;
  picked_t     imm_y_pick;
  picked_t     imm_w_pick;
  picked_t     x_sel;
  picked_t     y_sel;
  picked_t     w_sel;
  mod_result_t pre_sum;
  mod_result_t pre_difference;
  logic        takes_x;
  logic        takes_w;
  logic        mode_bad;
  logic        operand_poison;
  logic        ctrl_mismatch;

  assign group_x_pick = '{group_x_i.value, group_x_i.poison};
  assign group_y_pick = '{group_y_i.value, group_y_i.poison};
  assign group_w_pick = '{group_w_i.value, group_w_i.poison};
  assign twiddle_pick = '{twiddle_i.value, twiddle_i.poison};
  assign imm_x_pick = '{imm_x_i.value, imm_x_i.poison};
  assign imm_y_pick = '{imm_y_i.value, imm_y_i.poison};
  assign imm_w_pick = '{imm_w_i.value, imm_w_i.poison};

  assign x_sel = select_operand(
      ctrl_i.x_src, group_x_pick, group_y_pick, group_w_pick, twiddle_pick, imm_x_pick
  );
  assign y_sel = select_operand(
      ctrl_i.y_src, group_x_pick, group_y_pick, group_w_pick, twiddle_pick, imm_y_pick
  );
  assign w_sel = select_operand(
      ctrl_i.w_src, group_x_pick, group_y_pick, group_w_pick, twiddle_pick, imm_w_pick
  );

  assign takes_x = mode_uses_x(ctrl_i.mode);
  assign takes_w = mode_uses_mul(ctrl_i.mode);
  assign mode_bad = !mode_known(ctrl_i.mode);
  assign operand_poison = (takes_x && x_sel.poison) || y_sel.poison || (takes_w && w_sel.poison)
      || mode_bad;

  // PRE-ADDER
  ond_mod_add #(
      .Subtract(1'b0),
      .SumWidth(SumWidth)
  ) u_pre_sum (
      .a_i      (x_sel.value),
      .b_i      (y_sel.value),
      .p_i      (p_pre_q),
      .value_o  (pre_sum.value),
      .wrapped_o(pre_sum.carry)
  );

  ond_mod_add #(
      .Subtract(1'b1),
      .SumWidth(SumWidth)
  ) u_pre_difference (
      .a_i      (x_sel.value),
      .b_i      (y_sel.value),
      .p_i      (p_pre_q),
      .value_o  (pre_difference.value),
      .wrapped_o(pre_difference.carry)
  );

  // CONTROL COPY COMPARE
  assign ctrl_mismatch = (ctrl_i.valid || ctrl_check_i.valid) && (ctrl_i != ctrl_check_i);

  // PIPELINE REGISTERS
  logic valid_q[MulStart:OutStage];
  lane_mode_e mode_q[MulStart:PostStage];
  logic poison_q[MulStart:OutStage];
  coef_t x_q[MulStart:PostStage];
  coef_t early_q[MulStart:PostStage];  // GS output 0, ADD, SUB
  mul_operand_t mul_a_q;  // one copy per partial product
  mul_operand_t mul_b_q;
  logic pre_carry_q;  // p subtracted from x + y
  logic pre_borrow_q;  // p added to x - y
  logic counter_error_q;
  coef_t out0_q;
  coef_t out1_q;
  logic out0_carry_q;
  logic out1_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = MulStart; stage <= OutStage; stage++) begin
        valid_q[stage] <= 1'b0;
      end
      counter_error_q <= 1'b0;
    end else begin
      valid_q[MulStart] <= ctrl_i.valid;
      for (int unsigned stage = MulStart + 1; stage <= OutStage; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
      counter_error_q <= ctrl_mismatch;
    end
  end

  always_ff @(posedge clk_i) begin
    mode_q[MulStart] <= ctrl_i.mode;
    poison_q[MulStart] <= operand_poison || ctrl_mismatch;
    x_q[MulStart] <= x_sel.value;
    early_q[MulStart] <= (ctrl_i.mode == LaneSub) ? pre_difference.value : pre_sum.value;
    mul_a_q <= mul_operand(w_sel.value);
    mul_b_q <= mul_operand((ctrl_i.mode == LaneGs) ? pre_difference.value : y_sel.value);
    pre_carry_q <= pre_sum.carry;
    pre_borrow_q <= pre_difference.carry;
    for (int unsigned stage = MulStart + 1; stage <= PostStage; stage++) begin
      mode_q[stage] <= mode_q[stage-1];
      x_q[stage] <= x_q[stage-1];
      early_q[stage] <= early_q[stage-1];
    end
    for (int unsigned stage = MulStart + 1; stage <= OutStage; stage++) begin
      poison_q[stage] <= poison_q[stage-1];
    end
  end

  // MONTGOMERY MULTIPLIER
  logic  mul_valid;
  logic  product_valid;
  coef_t product;
  coef_t quotient;
  logic  reduced;
  logic  low_nonzero;

  assign mul_valid = valid_q[MulStart] && mode_uses_mul(mode_q[MulStart]);

  ond_mont_mul u_mont_mul (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (mul_valid),
    .a_i          (mul_a_q),
    .b_i          (mul_b_q),
    .p_i          (p_mul_q),
    .p_inv_neg_i  (p_inv_neg_q),
    .valid_o      (product_valid),
    .product_o    (product),
    .quotient_o   (quotient),
    .reduced_o    (reduced),
    .low_nonzero_o(low_nonzero)
  );

  // POST-ADDER
  mod_result_t post_sum;
  mod_result_t post_difference;
  coef_t       out0_d;
  coef_t       out1_d;
  logic        out0_carry_d;
  logic        out1_carry_d;

  ond_mod_add #(
      .Subtract(1'b0),
      .SumWidth(SumWidth)
  ) u_post_sum (
      .a_i      (x_q[PostStage]),
      .b_i      (product),
      .p_i      (p_post_q),
      .value_o  (post_sum.value),
      .wrapped_o(post_sum.carry)
  );

  ond_mod_add #(
      .Subtract(1'b1),
      .SumWidth(SumWidth)
  ) u_post_difference (
      .a_i      (x_q[PostStage]),
      .b_i      (product),
      .p_i      (p_post_q),
      .value_o  (post_difference.value),
      .wrapped_o(post_difference.carry)
  );

  always_comb begin
    out0_d = '0;
    out1_d = '0;
    out0_carry_d = 1'b0;
    out1_carry_d = 1'b0;
    unique case (mode_q[PostStage])
      LaneCt: begin
        out0_d = post_sum.value;
        out0_carry_d = post_sum.carry;
        out1_d = post_difference.value;
        out1_carry_d = post_difference.carry;
      end
      LaneGs: begin
        out0_d = early_q[PostStage];
        out1_d = product;
      end
      LaneMul: begin
        out0_d = product;
      end
      LaneMac: begin
        out0_d = post_sum.value;
        out0_carry_d = post_sum.carry;
      end
      LaneAdd, LaneSub: begin
        out0_d = early_q[PostStage];
      end
      default: begin
        out0_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    out0_q <= out0_d;
    out1_q <= out1_d;
    out0_carry_q <= out0_carry_d;
    out1_carry_q <= out1_carry_d;
  end

  // RESIDUE PREDICTION AND CHECKS
  residue_t out0_residue;
  residue_t out1_residue;
  logic     check_poison;
  logic     predict_err_residue;
  logic     predict_err_counter;

  ond_bfly_predict u_predict (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctrl_check_i     (ctrl_check_i),
    .group_x_residue_i(group_x_i.residue),
    .group_y_residue_i(group_y_i.residue),
    .group_w_residue_i(group_w_i.residue),
    .twiddle_residue_i(twiddle_i.residue),
    .imm_x_residue_i  (imm_x_i.residue),
    .imm_y_residue_i  (imm_y_i.residue),
    .imm_w_residue_i  (imm_w_i.residue),
    .p_residue_i      (p_residue_q),
    .mul_a_i          (mul_a_q),
    .mul_b_i          (mul_b_q),
    .pre_carry_i      (pre_carry_q),
    .pre_borrow_i     (pre_borrow_q),
    .product_valid_i  (product_valid),
    .quotient_i       (quotient),
    .reduced_i        (reduced),
    .low_nonzero_i    (low_nonzero),
    .out_valid_i      (valid_q[OutStage]),
    .out0_i           (out0_q),
    .out1_i           (out1_q),
    .out0_carry_i     (out0_carry_q),
    .out1_carry_i     (out1_carry_q),
    .out0_residue_o   (out0_residue),
    .out1_residue_o   (out1_residue),
    .poison_o         (check_poison),
    .err_residue_o    (predict_err_residue),
    .err_counter_o    (predict_err_counter)
  );

  // OUTPUTS
  // The output check reads the output register itself, so its result joins
  // the poison bit after the register and not before it.
  assign out_valid_o = valid_q[OutStage];
  assign out0_o.value = out0_q;
  assign out0_o.residue = out0_residue;
  assign out0_o.poison = poison_q[OutStage] || check_poison;
  assign out1_o.value = out1_q;
  assign out1_o.residue = out1_residue;
  assign out1_o.poison = poison_q[OutStage] || check_poison;
  assign err_residue_o = predict_err_residue;
  assign err_counter_o = counter_error_q || predict_err_counter;

  // ASSERTIONS
  `OND_ASSERT(OutputsReduced,
              out_valid_o && !out0_o.poison |-> (out0_q < p_post_q) && (out1_q < p_post_q))
  `OND_ASSERT_KNOWN(ValidKnown, 1'b1, {out_valid_o, err_residue_o, err_counter_o})
  `OND_ASSERT_KNOWN(OutputKnown, out_valid_o, {out0_o, out1_o})

endmodule
