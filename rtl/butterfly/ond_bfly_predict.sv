// Residue prediction and checks of one lane, steered by the lane's own control copy
module ond_bfly_predict
  import ond_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Operand cycle
    input  lane_ctrl_t   ctrl_check_i,
    input  residue_t     group_x_residue_i,
    input  residue_t     group_y_residue_i,
    input  residue_t     group_w_residue_i,
    input  residue_t     twiddle_residue_i,
    input  residue_t     imm_x_residue_i,
    input  residue_t     imm_y_residue_i,
    input  residue_t     imm_w_residue_i,
    input  residue_t     p_residue_i,
    // Multiplier operand registers, one cycle after the operands
    input  mul_operand_t mul_a_i,
    input  mul_operand_t mul_b_i,
    input  logic         pre_carry_i,
    input  logic         pre_borrow_i,
    // Multiplier outputs
    input  logic         product_valid_i,
    input  coef_t        quotient_i,         // a cycle before product_valid_i
    input  logic         reduced_i,
    input  logic         low_nonzero_i,
    // Output registers
    input  logic         out_valid_i,
    input  coef_t        out0_i,
    input  coef_t        out1_i,
    input  logic         out0_carry_i,
    input  logic         out1_carry_i,
    output residue_t     out0_residue_o,
    output residue_t     out1_residue_o,
    output logic         poison_o,
    output logic         err_residue_o,
    output logic         err_counter_o
);

  `include "ond_assert.svh"

  localparam int unsigned CheckStage = 1;
  localparam int unsigned ProductStage = 2;
  localparam int unsigned TermStage = 3;
  localparam int unsigned FlagStage = 8;
  localparam int unsigned PostStage = 1 + MulLatency;
  localparam int unsigned OutStage = PostStage + 1;
  localparam int unsigned NumOutputs = 2;
  localparam residue_t ResidueMax = residue_t'(ResidueModulus - 1);

  typedef logic [2*ResidueWidth-1:0] residue_product_t;

  // MOD 127 ARITHMETIC
  // Every residue is kept in [0, 126], so 127 never appears.
  function automatic residue_t add_residue(residue_t lhs, residue_t rhs);
    logic [ResidueWidth:0] sum;
    sum = {1'b0, lhs} + {1'b0, rhs};
    return (sum > {1'b0, ResidueMax}) ? residue_t'(sum - (ResidueWidth + 1)'(ResidueModulus))
        : residue_t'(sum);
  endfunction

  function automatic residue_t negate_residue(residue_t value);
    return (value == '0) ? '0 : ~value;
  endfunction

  function automatic residue_t sub_residue(residue_t lhs, residue_t rhs);
    return add_residue(lhs, negate_residue(rhs));
  endfunction

  function automatic residue_t fold_residue(residue_product_t value);
    logic [ResidueWidth:0] halves;
    residue_t folded;
    halves = {1'b0, value[2*ResidueWidth-1:ResidueWidth]} + {1'b0, value[ResidueWidth-1:0]};
    folded = halves[ResidueWidth-1:0] + residue_t'(halves[ResidueWidth]);
    return (folded == '1) ? '0 : folded;
  endfunction

  function automatic residue_t mul_residue(residue_t lhs, residue_t rhs);
    return fold_residue(residue_product_t'(lhs) * residue_product_t'(rhs));
  endfunction

  // 16 x mod 127 is a rotation, and 16 is the residue of R^-1 for W mod 7 = 3
  function automatic residue_t times_r_inverse(residue_t value);
    return {value[ResidueWidth-5:0], value[ResidueWidth-1:ResidueWidth-4]};
  endfunction

  function automatic residue_t select_residue(operand_src_e source, residue_t group_x,
                                              residue_t group_y, residue_t group_w,
                                              residue_t twiddle, residue_t immediate);
    residue_t selected;
    unique case (source)
      SrcGroupX:    selected = group_x;
      SrcGroupY:    selected = group_y;
      SrcGroupW:    selected = group_w;
      SrcTwiddle:   selected = twiddle;
      SrcImmediate: selected = immediate;
      default:      selected = '0;
    endcase
    return selected;
  endfunction

  // The value as the low-high and high-high products see it. The other two
  // copies are read by mul_value.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic coef_t cross_value(mul_operand_t copies);
    return {copies.high_high, copies.low_high};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic mode_multiplies(lane_mode_e mode);
    return mode inside {LaneCt, LaneGs, LaneMul, LaneMac};
  endfunction

  // An output residue is base + sign * Q + corrections, with Q = 16 * rm * rp.
  // The final subtraction of the multiplier and the carry of the post-adder
  // both move the product side by p, so each correction is -sign * rp.
  typedef struct packed {
    residue_t base;
    logic     active;    // output holds the product
    logic     negate;    // output holds minus the product
    logic     has_flag;  // post-adder carry applies
  } term_t;

  typedef struct packed {
    residue_t plain;    // post-adder carry clear
    residue_t flagged;  // post-adder carry set
    logic     active;
    logic     negate;
    residue_t scale;    // +-16 * rp, or 0
  } late_term_t;

  typedef struct packed {
    residue_t plain;
    residue_t flagged;
    residue_t quotient;  // the Q term, mod 127
  } final_term_t;

  residue_t p_residue;
  residue_t p_residue_negated;
  residue_t p_scale;

  assign p_residue = p_residue_i;
  assign p_residue_negated = negate_residue(p_residue_i);
  assign p_scale = times_r_inverse(p_residue_i);

  // STAGE 0: OPERAND RESIDUES
  residue_t x_select;
  residue_t y_select;
  residue_t w_select;

  assign x_select = select_residue(
      ctrl_check_i.x_src,
      group_x_residue_i,
      group_y_residue_i,
      group_w_residue_i,
      twiddle_residue_i,
      imm_x_residue_i
  );
  assign y_select = select_residue(
      ctrl_check_i.y_src,
      group_x_residue_i,
      group_y_residue_i,
      group_w_residue_i,
      twiddle_residue_i,
      imm_y_residue_i
  );
  assign w_select = select_residue(
      ctrl_check_i.w_src,
      group_x_residue_i,
      group_y_residue_i,
      group_w_residue_i,
      twiddle_residue_i,
      imm_w_residue_i
  );

  // PIPELINE REGISTERS
  logic        valid_q            [    CheckStage:OutStage];
  logic        fail_q             [  ProductStage:OutStage];
  lane_mode_e  mode_q             [   CheckStage:TermStage];
  residue_t    x_q                [   CheckStage:TermStage];
  residue_t    y_q;
  residue_t    w_q                [CheckStage:ProductStage];
  residue_t    b_q;
  residue_t    early_q            [ ProductStage:TermStage];
  residue_t    ab_q;
  term_t       term_q             [  TermStage+1:FlagStage] [NumOutputs];
  late_term_t  late_q             [             NumOutputs];
  final_term_t final_q            [             NumOutputs];
  logic        err_residue_q;
  logic        err_counter_q;

  // STAGE 1: OPERAND REGISTER CHECK
  residue_t    sum_residue;
  residue_t    difference_residue;
  residue_t    b_predict;
  residue_t    early_predict;
  residue_t    a_actual;
  residue_t    b_actual;
  logic        check_multiplies;
  logic        operand_fail;

  assign sum_residue = add_residue(
      add_residue(x_q[CheckStage], y_q), pre_carry_i ? p_residue_negated : '0
  );
  assign difference_residue = add_residue(
      sub_residue(x_q[CheckStage], y_q), pre_borrow_i ? p_residue : '0
  );
  assign b_predict = (mode_q[CheckStage] == LaneGs) ? difference_residue : y_q;
  assign early_predict = (mode_q[CheckStage] == LaneSub) ? difference_residue : sum_residue;

  // Each operand is held as four copies, one per partial product. The low-low
  // and high-low copies form one view of the value and the low-high and
  // high-high copies the other, and both views are checked so that a flip in
  // any copy is seen.
  residue_t a_actual_cross;
  residue_t b_actual_cross;

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_a (
      .value_i  (mul_value(mul_a_i)),
      .residue_o(a_actual)
  );

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_a_cross (
      .value_i  (cross_value(mul_a_i)),
      .residue_o(a_actual_cross)
  );

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_b (
      .value_i  (mul_value(mul_b_i)),
      .residue_o(b_actual)
  );

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_b_cross (
      .value_i  (cross_value(mul_b_i)),
      .residue_o(b_actual_cross)
  );

  assign check_multiplies = mode_multiplies(mode_q[CheckStage]);
  assign operand_fail = valid_q[CheckStage] && check_multiplies
      && ((a_actual != w_q[CheckStage]) || (a_actual_cross != w_q[CheckStage])
      || (b_actual != b_predict) || (b_actual_cross != b_predict));

  // STAGE 3: OUTPUT TERMS
  residue_t    ab_scaled;
  term_t [1:0] term_d;

  assign ab_scaled = times_r_inverse(ab_q);

  always_comb begin
    term_d = '0;
    unique case (mode_q[TermStage])
      LaneCt: begin
        term_d[0] = '{add_residue(x_q[TermStage], ab_scaled), 1'b1, 1'b0, 1'b1};
        term_d[1] = '{sub_residue(x_q[TermStage], ab_scaled), 1'b1, 1'b1, 1'b1};
      end
      LaneGs: begin
        term_d[0] = '{early_q[TermStage], 1'b0, 1'b0, 1'b0};
        term_d[1] = '{ab_scaled, 1'b1, 1'b0, 1'b0};
      end
      LaneMul: begin
        term_d[0] = '{ab_scaled, 1'b1, 1'b0, 1'b0};
      end
      LaneMac: begin
        term_d[0] = '{add_residue(x_q[TermStage], ab_scaled), 1'b1, 1'b0, 1'b1};
      end
      LaneAdd, LaneSub: begin
        term_d[0] = '{early_q[TermStage], 1'b0, 1'b0, 1'b0};
      end
      default: begin
        term_d = '0;
      end
    endcase
  end

  // STAGE 8: CARRY VARIANTS
  late_term_t [1:0] late_d;
  term_t            flag_term;
  residue_t         flag_correction;

  always_comb begin
    for (int unsigned index = 0; index < NumOutputs; index++) begin
      flag_term = term_q[FlagStage][index];
      flag_correction = flag_term.negate ? p_residue : p_residue_negated;
      late_d[index].plain = flag_term.base;
      late_d[index].flagged = flag_term.has_flag ? add_residue(flag_term.base, flag_correction) :
          flag_term.base;
      late_d[index].active = flag_term.active;
      late_d[index].negate = flag_term.negate;
      late_d[index].scale = !flag_term.active ? '0 :
          flag_term.negate ? negate_residue(p_scale) : p_scale;
    end
  end

  // STAGE 9: QUOTIENT RESIDUE
  // The Q term is multiplied mod 127 without forming the residue of m or a
  // full product. The chunks of m are reduced to two words by 3:2 levels, bit
  // i of the scale selects both words rotated left by i, and one residue tree
  // adds the fourteen rows. Two residue trees and a 7x7 product in a row
  // missed the clock here.
  localparam int unsigned QuotientChunks = (CoefWidth + ResidueWidth - 1) / ResidueWidth;
  localparam int unsigned NumWords = 2;
  localparam int unsigned RowsWidth = NumWords * ResidueWidth * ResidueWidth;

  typedef struct packed {
    residue_t sum_bits;
    residue_t carry_bits;
  } residue_pair_t;

  // 3:2 compressor mod 127: the carry out of the top bit wraps to bit 0
  function automatic residue_pair_t compress_residue(residue_t first, residue_t second,
                                                     residue_t third);
    residue_pair_t result;
    residue_t      carry;
    carry = (first & second) | (first & third) | (second & third);
    result.sum_bits = first ^ second ^ third;
    result.carry_bits = {carry[ResidueWidth-2:0], carry[ResidueWidth-1]};
    return result;
  endfunction

  function automatic residue_t rotate_residue(residue_t value, int unsigned amount);
    return (value << amount) | (value >> (ResidueWidth - amount));
  endfunction

  logic          [QuotientChunks*ResidueWidth-1:0] quotient_padded;
  residue_t      [             QuotientChunks-1:0] quotient_chunk;
  residue_pair_t                                   quotient_first;
  residue_pair_t                                   quotient_words;
  residue_pair_t                                   quotient_words_q;
  residue_t      [                            1:0] quotient_term;
  final_term_t   [                            1:0] final_d;
  residue_t                                        reduce_correction;
  logic                                            low_fail;

  assign quotient_padded = (QuotientChunks * ResidueWidth)'(quotient_i);

  for (genvar chunk = 0; chunk < QuotientChunks; chunk++) begin : gen_quotient_chunk
    assign quotient_chunk[chunk] = quotient_padded[chunk*ResidueWidth+:ResidueWidth];
  end

  if (QuotientChunks == 5) begin : gen_five_chunks
    residue_pair_t quotient_second;

    assign quotient_first = compress_residue(
        quotient_chunk[0], quotient_chunk[1], quotient_chunk[2]
    );
    assign quotient_second = compress_residue(
        quotient_first.sum_bits, quotient_first.carry_bits, quotient_chunk[3]
    );
    assign quotient_words = compress_residue(
        quotient_second.sum_bits, quotient_second.carry_bits, quotient_chunk[4]
    );
  end else if (QuotientChunks == 4) begin : gen_four_chunks
    assign quotient_first = compress_residue(
        quotient_chunk[0], quotient_chunk[1], quotient_chunk[2]
    );
    assign quotient_words = compress_residue(
        quotient_first.sum_bits, quotient_first.carry_bits, quotient_chunk[3]
    );
  end else begin : gen_chunk_check
    $fatal(1, "the quotient compressor is built for four or five chunks");
  end

  for (genvar index = 0; index < NumOutputs; index++) begin : gen_quotient_term
    logic [RowsWidth-1:0] rows;

    for (genvar row = 0; row < ResidueWidth; row++) begin : gen_row
      assign rows[2*row*ResidueWidth+:ResidueWidth] = late_q[index].scale[row] ? rotate_residue(
          quotient_words_q.sum_bits, row
      ) : '0;
      assign rows[(2*row+1)*ResidueWidth+:ResidueWidth] = late_q[index].scale[row] ? rotate_residue(
          quotient_words_q.carry_bits, row
      ) : '0;
    end

    ond_residue #(
        .Width(RowsWidth)
    ) u_residue_term (
        .value_i  (rows),
        .residue_o(quotient_term[index])
    );
  end

  always_comb begin
    for (int unsigned index = 0; index < NumOutputs; index++) begin
      reduce_correction = !(late_q[index].active && reduced_i) ? '0
          : late_q[index].negate ? p_residue : p_residue_negated;
      final_d[index].plain = add_residue(late_q[index].plain, reduce_correction);
      final_d[index].flagged = add_residue(late_q[index].flagged, reduce_correction);
      final_d[index].quotient = quotient_term[index];
    end
  end

  assign low_fail = product_valid_i && low_nonzero_i;

  // STAGE 10: OUTPUT CHECK
  residue_t out0_actual;
  residue_t out1_actual;
  residue_t out0_predict;
  residue_t out1_predict;
  logic     out_fail;
  logic     valid_mismatch;

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_out0 (
      .value_i  (out0_i),
      .residue_o(out0_actual)
  );

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_out1 (
      .value_i  (out1_i),
      .residue_o(out1_actual)
  );

  assign out0_predict = add_residue(
      out0_carry_i ? final_q[0].flagged : final_q[0].plain, final_q[0].quotient
  );
  assign out1_predict = add_residue(
      out1_carry_i ? final_q[1].flagged : final_q[1].plain, final_q[1].quotient
  );

  assign out_fail = valid_q[OutStage] && out_valid_i
      && ((out0_actual != out0_predict) || (out1_actual != out1_predict));
  assign valid_mismatch = valid_q[OutStage] != out_valid_i;

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = CheckStage; stage <= OutStage; stage++) begin
        valid_q[stage] <= 1'b0;
      end
      for (int unsigned stage = ProductStage; stage <= OutStage; stage++) begin
        fail_q[stage] <= 1'b0;
      end
      err_residue_q <= 1'b0;
      err_counter_q <= 1'b0;
    end else begin
      valid_q[CheckStage] <= ctrl_check_i.valid;
      for (int unsigned stage = CheckStage + 1; stage <= OutStage; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
      fail_q[ProductStage] <= operand_fail;
      for (int unsigned stage = ProductStage + 1; stage <= PostStage; stage++) begin
        fail_q[stage] <= fail_q[stage-1];
      end
      fail_q[OutStage] <= fail_q[PostStage] || low_fail;
      err_residue_q <= operand_fail || low_fail || out_fail;
      err_counter_q <= valid_mismatch;
    end
  end

  // DATA REGISTERS
  // The quotient arrives a cycle early and leaves its compression in a
  // register, which keeps the residue tree of the final stage within the cycle.
  always_ff @(posedge clk_i) begin
    quotient_words_q <= quotient_words;
    mode_q[CheckStage] <= ctrl_check_i.mode;
    x_q[CheckStage] <= x_select;
    y_q <= y_select;
    w_q[CheckStage] <= w_select;

    mode_q[ProductStage] <= mode_q[CheckStage];
    x_q[ProductStage] <= x_q[CheckStage];
    w_q[ProductStage] <= w_q[CheckStage];
    b_q <= b_predict;
    early_q[ProductStage] <= early_predict;

    mode_q[TermStage] <= mode_q[ProductStage];
    x_q[TermStage] <= x_q[ProductStage];
    early_q[TermStage] <= early_q[ProductStage];
    ab_q <= mul_residue(w_q[ProductStage], b_q);

    for (int unsigned index = 0; index < NumOutputs; index++) begin
      term_q[TermStage+1][index] <= term_d[index];
      for (int unsigned stage = TermStage + 2; stage <= FlagStage; stage++) begin
        term_q[stage][index] <= term_q[stage-1][index];
      end
      late_q[index]  <= late_d[index];
      final_q[index] <= final_d[index];
    end
  end

  assign out0_residue_o = out0_predict;
  assign out1_residue_o = out1_predict;
  assign poison_o = fail_q[OutStage] || out_fail || valid_mismatch;
  assign err_residue_o = err_residue_q;
  assign err_counter_o = err_counter_q;

  // ASSERTIONS
  if ((CoefWidth % ResidueWidth) != 3) begin : gen_radix_check
    $fatal(1, "the R^-1 rotation needs CoefWidth mod 7 to be 3");
  end

  `OND_ASSERT_KNOWN(ErrorsKnown, 1'b1, {err_residue_o, err_counter_o})
  `OND_ASSERT_KNOWN(PoisonKnown, out_valid_i, {poison_o, out0_residue_o, out1_residue_o})

endmodule
