// On-chip generation and checking of a parameter set through lane 0
module ond_param_gen
  import ond_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         abort_i,            // back to idle, set left invalid
    input  logic         start_i,
    input  logic         set_i,
    input  param_block_t block_i,
    output logic         busy_o,
    output logic         done_o,             // pulse, with ok_o
    output logic         ok_o,
    // lane 0 while busy
    output lane_ctrl_t   lane_ctrl_o,
    output lane_ctrl_t   lane_ctrl_check_o,
    output operand_t     imm_x_o,
    output operand_t     imm_y_o,
    output operand_t     imm_w_o,
    output coef_t        lane_p_o,
    output coef_t        lane_p_inv_neg_o,
    input  logic         lane_valid_i,
    input  operand_t     lane_out0_i,
    input  operand_t     lane_out1_i,
    // twiddle store writes
    output tw_wr_t       tw_wr_o,
    output logic         const_wr_valid_o,
    output param_const_t const_wr_o,
    output logic         set_validate_o
);

  `include "ond_assert.svh"

  // Interleaved chains. The lane round trip is about LaneLatency plus the
  // sequencer's forwarding delay, so 16 chains keep one product in flight
  // every cycle.
  localparam int unsigned NumChains = 16;
  localparam int unsigned ChainWidth = 4;
  localparam int unsigned IndexWidth = PosWidth + 1;
  localparam int unsigned TagDepth = 32;
  localparam int unsigned StepWidth = $clog2(2 * CoefWidth + 1);
  localparam int unsigned DiffWidth = CoefWidth + 1;  // a difference with its borrow
  localparam int unsigned LowWidth = DiffWidth / 2;

  typedef logic [ChainWidth-1:0] chain_t;
  typedef logic [DiffWidth-1:0] diff_t;

  // Subtract through a parallel-prefix carry network written out in gates,
  // so that its depth grows with log2 of the width. Synthesis turns a plain
  // subtract here into a ripple that misses the clock.
  function automatic diff_t subtract(diff_t minuend, diff_t subtrahend);
    diff_t carry_generate;
    diff_t carry_propagate;
    diff_t half_sum;
    diff_t difference;
    carry_generate = minuend & ~subtrahend;
    carry_propagate = minuend | ~subtrahend;
    half_sum = minuend ^ ~subtrahend;
    carry_generate[0] = carry_generate[0] | carry_propagate[0];  // carry in of the negation
    for (int distance = 1; distance < DiffWidth; distance = distance * 2) begin
      for (int position = DiffWidth - 1; position >= distance; position--) begin
        carry_generate[position] = carry_generate[position]
            | (carry_propagate[position] & carry_generate[position-distance]);
        carry_propagate[position] = carry_propagate[position] & carry_propagate[position-distance];
      end
    end
    difference = half_sum ^ {carry_generate[DiffWidth-2:0], 1'b1};
    return difference;
  endfunction

  function automatic coef_t p_minus(coef_t p, coef_t value);
    return coef_t'(subtract(diff_t'(p), diff_t'(value)));
  endfunction
  typedef logic [IndexWidth-1:0] index_t;

  typedef enum logic [2:0] {
    TagOne,      // R mod p
    TagPsi,      // psi in Montgomery form
    TagInverse,  // psi^-2
    TagBoot,     // base^j, j = 2 .. NumChains
    TagInit,     // start * base^c
    TagStep      // one chain step
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    chain_t    chain;
    index_t    index;
  } tag_t;

  typedef enum logic [1:0] {
    SegF,
    SegW,
    SegP
  } segment_e;

  typedef enum logic [2:0] {
    OpNone,
    OpConst,
    OpInverse,
    OpBoot,
    OpInit,
    OpStep
  } operand_select_e;

  typedef enum logic [3:0] {
    StIdle,
    StDouble,
    StConst,
    StHalve,
    StSegStart,
    StBoot,
    StInit,
    StStep,
    StDrain,
    StInverse,
    StFinish,
    StFail
  } state_e;

  state_e                                state_q;
  state_e                                state_d;
  segment_e                              segment_q;
  segment_e                              segment_d;
  param_block_t                          block_q;
  logic                                  set_q;
  log_n_t                                log_n_q;
  coef_t                                 p_q;
  coef_t                                 p_inv_neg_q;

  // Serial arithmetic
  coef_t                                 r2_q;
  coef_t                                 product_check_q;
  coef_t                                 check_multiplicand_q;  // p << step
  coef_t                                 check_multiplier_q;  // p_inv_neg >> step
  logic         [         StepWidth-1:0] step_q;
  coef_t                                 one_q;
  coef_t                                 psi_q;
  coef_t                                 n_inv_q;
  coef_t                                 psi_last_q;  // psi^(n-1)
  coef_t                                 psi_last_neg_q;  // p - psi^(n-1)
  coef_t                                 psi_inv2_q;
  logic         [                   2:0] const_count_q;

  // Chains
  coef_t        [         NumChains-1:0] chain_value_q;
  coef_t        [         NumChains-1:0] chain_end_q;  // -(first value of the chain)
  coef_t                                 one_end_q;  // p - one
  coef_t                                 psi_end_q;  // p - psi
  coef_t                                 inverse_end_q;  // p - psi^-2
  logic                                  end_write_q;
  chain_t                                end_chain_q;
  coef_t                                 end_value_q;
  logic                                  end_finish_q;
  chain_t                                end_finish_chain_q;
  logic         [            LowWidth:0] end_low_q;  // lower half with its borrow
  logic         [CoefWidth-LowWidth-1:0] end_high_value_q;
  logic         [         NumChains-1:0] chain_ready_q;
  coef_t                                 base_q;
  coef_t                                 stride_q;
  index_t                                boot_index_q;
  logic                                  boot_wait_q;
  chain_t                                issue_chain_q;
  index_t                                issue_round_q;  // index of the next step result of chain 0
  index_t                                seg_length_q;
  logic                                  fail_q;

  // Lane issue
  logic                                  issue;
  tag_t                                  issue_tag;
  coef_t                                 operand_y;
  coef_t                                 operand_w;
  residue_t                              residue_y;
  residue_t                              residue_w;

  // Tags in flight
  tag_t                                  tag_head;
  logic                                  tag_empty;
  logic                                  tag_full;
  logic         [$clog2(TagDepth+1)-1:0] tag_count;

  // BLOCK CHECKS
  log_n_t                                block_log_n;
  logic                                  block_ok;

  assign block_log_n = log_n_t'(block_q.log_n);

  always_comb begin
    logic [RawWidth-1:0] low_mask;
    block_ok = 1'b1;
    if (block_q.log_n < RawWidth'(MinLogN) || block_q.log_n > RawWidth'(MaxLogN)) begin
      block_ok = 1'b0;
    end
    low_mask = (RawWidth'(1) << (block_log_n + 1'b1)) - 1'b1;
    if ((block_q.p & low_mask) != RawWidth'(1) || block_q.p <= RawWidth'(1)) begin
      block_ok = 1'b0;
    end
    if ((block_q.p >> CoefWidth) != '0 || (block_q.p_inv_neg >> CoefWidth) != '0) begin
      block_ok = 1'b0;
    end
    if (block_q.psi >= block_q.p || block_q.psi == '0) begin
      block_ok = 1'b0;
    end
  end

  // SEGMENT GEOMETRY
  function automatic table_index_t table_index(segment_e segment, index_t index, log_n_t log_n);
    table_index_t n_size;
    n_size = table_index_t'(1) << log_n;
    unique case (segment)
      SegF: return table_index_t'(bit_reverse(pos_t'(index), log_n));
      SegW: return n_size + table_index_t'(bit_reverse_short(pos_t'(index), log_n));
      default: return n_size + (n_size >> 1) + table_index_t'(index);
    endcase
  endfunction

  // OPERAND SELECTION
  // The operand select comes from a decode of the next state registered
  // beside state_q, so the state compare is off the path through the
  // residue tree to imm_y_q. The decode is checked against state_q.
  function automatic operand_select_e operand_select(state_e state);
    unique case (state)
      StConst:   return OpConst;
      StInverse: return OpInverse;
      StBoot:    return OpBoot;
      StInit:    return OpInit;
      StStep:    return OpStep;
      default:   return OpNone;
    endcase
  endfunction

  operand_select_e operand_select_q;
  logic            operand_select_bad;

  assign operand_select_bad = (operand_select_q != operand_select(state_q));

  always_comb begin
    issue     = 1'b0;
    issue_tag = '{kind: TagStep, chain: issue_chain_q, index: '0};
    unique case (state_q)
      StConst: begin
        if (const_count_q < 3'd2 && !tag_full) begin
          issue          = 1'b1;
          issue_tag.kind = (const_count_q == 3'd0) ? TagOne : TagPsi;
        end
      end
      StInverse: begin
        if (const_count_q == 3'd0 && !tag_full) begin
          issue          = 1'b1;
          issue_tag.kind = TagInverse;
        end
      end
      StBoot: begin
        if (!boot_wait_q && !tag_full) begin
          issue           = 1'b1;
          issue_tag.kind  = TagBoot;
          issue_tag.index = boot_index_q;
        end
      end
      StInit: begin
        if (!tag_full && issue_round_q < index_t'(NumChains)) begin
          issue           = 1'b1;
          issue_tag.kind  = TagInit;
          issue_tag.chain = chain_t'(issue_round_q);
          issue_tag.index = issue_round_q;
        end
      end
      StStep: begin
        if (!tag_full && chain_ready_q[issue_chain_q] && issue_round_q <= seg_length_q) begin
          issue           = 1'b1;
          issue_tag.kind  = TagStep;
          issue_tag.index = issue_round_q + index_t'(issue_chain_q);
        end
      end
      default: begin
      end
    endcase
  end

  // Operands are formed in every cycle of their state, as the lane takes
  // them only with a valid control word.
  always_comb begin
    operand_y = '0;
    operand_w = '0;
    unique case (operand_select_q)
      OpConst: begin
        operand_y = r2_q;
        operand_w = (const_count_q == 3'd0) ? coef_t'(1) : coef_t'(block_q.psi);
      end
      OpInverse: begin
        operand_y = psi_last_neg_q;
        operand_w = psi_last_neg_q;
      end
      OpBoot: begin
        operand_y = (boot_index_q == index_t'(2)) ? base_q
                                                   : chain_value_q[chain_t'(boot_index_q - 1'b1)];
        operand_w = base_q;
      end
      OpInit: begin
        operand_y = n_inv_q;
        operand_w = (issue_round_q == '0) ? one_q : chain_value_q[chain_t'(issue_round_q)];
      end
      OpStep: begin
        operand_y = chain_value_q[issue_chain_q];
        operand_w = stride_q;
      end
      default: begin
      end
    endcase
  end

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_y (
      .value_i  (operand_y),
      .residue_o(residue_y)
  );

  ond_residue #(
      .Width(CoefWidth)
  ) u_residue_w (
      .value_i  (operand_w),
      .residue_o(residue_w)
  );

  // LANE OUTPUTS
  lane_ctrl_t lane_ctrl_d;
  lane_ctrl_t lane_ctrl_q;
  lane_ctrl_t lane_ctrl_check_n_q;  // held inverted
  operand_t   imm_y_q;
  operand_t   imm_w_q;

  always_comb begin
    lane_ctrl_d       = '0;
    lane_ctrl_d.valid = issue;
    lane_ctrl_d.mode  = LaneMul;
    lane_ctrl_d.x_src = SrcImmediate;
    lane_ctrl_d.y_src = SrcImmediate;
    lane_ctrl_d.w_src = SrcImmediate;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ctrl_q         <= '0;
      lane_ctrl_check_n_q <= '1;
    end else begin
      lane_ctrl_q         <= lane_ctrl_d;
      lane_ctrl_check_n_q <= ~lane_ctrl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    imm_y_q <= '{value: operand_y, residue: residue_y, poison: 1'b0};
    imm_w_q <= '{value: operand_w, residue: residue_w, poison: 1'b0};
  end

  assign lane_ctrl_o       = lane_ctrl_q;
  assign lane_ctrl_check_o = ~lane_ctrl_check_n_q;
  assign imm_x_o           = '0;
  assign imm_y_o           = imm_y_q;
  assign imm_w_o           = imm_w_q;
  assign lane_p_o          = p_q;
  assign lane_p_inv_neg_o  = p_inv_neg_q;

  // TAGS IN FLIGHT
  logic result;
  tag_t result_tag;

  assign result     = lane_valid_i && !tag_empty;
  assign result_tag = tag_head;

  ond_fifo #(
      .Width($bits(tag_t)),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(state_q == StIdle),
      .push_i (issue),
      .data_i (issue_tag),
      .pop_i  (result),
      .data_o (tag_head),
      .empty_o(tag_empty),
      .full_o (tag_full),
      .count_o(tag_count)
  );

  // RESULTS AND TABLE WRITES
  coef_t        result_value;
  logic         chain_end;
  logic         write_table;
  table_index_t write_index;
  coef_t        write_value;
  logic         boot_first;  // base^1 needs no product and is written here

  assign boot_first = (state_q == StBoot) && (boot_index_q == index_t'(2)) && !boot_wait_q;

  assign result_value = lane_out0_i.value;
  assign chain_end    = (result_tag.kind == TagStep) && (result_tag.index >= seg_length_q);

  always_comb begin
    write_table = 1'b0;
    if (result) begin
      unique case (result_tag.kind)
        TagBoot: write_table = (segment_q != SegP) && (result_tag.index < index_t'(NumChains));
        TagInit: write_table = 1'b1;
        TagStep: write_table = !chain_end;
        default: write_table = 1'b0;
      endcase
    end
    if ((state_q == StSegStart || boot_first) && segment_q != SegP) begin
      write_table = 1'b1;
    end
  end

  always_comb begin
    write_index = table_index(segment_q, result_tag.index, log_n_q);
    write_value = result_value;
    if (state_q == StSegStart) begin
      write_index = table_index(segment_q, '0, log_n_q);
      write_value = one_q;
    end else if (boot_first) begin
      write_index = table_index(segment_q, index_t'(1), log_n_q);
      write_value = base_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_wr_o <= '0;
    end else begin
      tw_wr_o.valid <= write_table && !abort_i;
      tw_wr_o.set   <= set_q;
      tw_wr_o.index <= write_index;
      tw_wr_o.value <= write_value;
    end
  end

  // CONTROL
  logic double_done;
  logic halve_done;
  logic boot_result_last;

  assign double_done = (step_q == StepWidth'(2 * CoefWidth));
  assign halve_done = (step_q == StepWidth'(log_n_q));
  assign boot_result_last = result && result_tag.kind == TagBoot
                            && result_tag.index == index_t'(NumChains);

  always_comb begin
    state_d   = state_q;
    segment_d = segment_q;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StDouble;
        end
      end
      StDouble: begin
        if (!block_ok) begin
          state_d = StFail;
        end else if (double_done) begin
          state_d = StConst;
        end
      end
      StConst: begin
        if (const_count_q == 3'd2 && tag_empty) begin
          state_d = StHalve;
        end
      end
      StHalve: begin
        if (halve_done) begin
          state_d   = StSegStart;
          segment_d = SegF;
        end
      end
      StSegStart: begin
        state_d = StBoot;
      end
      StBoot: begin
        if (boot_result_last) begin
          state_d = (segment_q == SegP) ? StInit : StStep;
        end
      end
      StInit: begin
        if (issue_round_q == index_t'(NumChains) && tag_empty) begin
          state_d = StStep;
        end
      end
      StStep: begin
        if (issue_round_q > seg_length_q) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (tag_empty) begin
          unique case (segment_q)
            SegF: state_d = StInverse;
            SegW: begin
              state_d   = StSegStart;
              segment_d = SegP;
            end
            default: state_d = StFinish;
          endcase
        end
      end
      StInverse: begin
        if (const_count_q == 3'd1 && tag_empty) begin
          state_d   = StSegStart;
          segment_d = SegW;
        end
      end
      StFinish: begin
        state_d = StIdle;
      end
      StFail: begin
        state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    if (fail_q && state_q != StIdle && state_q != StFail && state_q != StFinish && tag_empty) begin
      state_d = StFail;
    end
    if (abort_i) begin
      state_d   = StIdle;
      segment_d = SegF;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      segment_q        <= SegF;
      operand_select_q <= OpNone;
    end else begin
      state_q          <= state_d;
      segment_q        <= segment_d;
      operand_select_q <= operand_select(state_d);
    end
  end

  // DATAPATH
  logic  [CoefWidth:0] doubled;
  logic  [CoefWidth:0] doubled_less_p;
  logic  [CoefWidth:0] halved_sum;
  coef_t               product_check_next;

  assign doubled = {r2_q, 1'b0};
  assign doubled_less_p = subtract(doubled, {1'b0, p_q});
  assign halved_sum = n_inv_q[0] ? ({1'b0, n_inv_q} + {1'b0, p_q}) : {1'b0, n_inv_q};

  // p * p_inv_neg mod R, one bit of p_inv_neg a cycle
  assign product_check_next = product_check_q + (check_multiplier_q[0] ? check_multiplicand_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q              <= '0;
      set_q                <= 1'b0;
      log_n_q              <= '0;
      p_q                  <= '0;
      p_inv_neg_q          <= '0;
      r2_q                 <= '0;
      product_check_q      <= '0;
      check_multiplicand_q <= '0;
      check_multiplier_q   <= '0;
      step_q               <= '0;
      one_q                <= '0;
      psi_q                <= '0;
      n_inv_q              <= '0;
      psi_last_q           <= '0;
      psi_last_neg_q       <= '0;
      psi_inv2_q           <= '0;
      const_count_q        <= '0;
      base_q               <= '0;
      stride_q             <= '0;
      boot_index_q         <= '0;
      boot_wait_q          <= 1'b0;
      issue_chain_q        <= '0;
      issue_round_q        <= '0;
      seg_length_q         <= '0;
      chain_ready_q        <= '0;
      chain_value_q        <= '0;
      chain_end_q          <= '0;
      one_end_q            <= '0;
      psi_end_q            <= '0;
      inverse_end_q        <= '0;
      end_write_q          <= 1'b0;
      end_chain_q          <= '0;
      end_value_q          <= '0;
      end_finish_q         <= 1'b0;
      end_finish_chain_q   <= '0;
      end_low_q            <= '0;
      end_high_value_q     <= '0;
      fail_q               <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            block_q              <= block_i;
            set_q                <= set_i;
            log_n_q              <= log_n_t'(block_i.log_n);
            p_q                  <= coef_t'(block_i.p);
            p_inv_neg_q          <= coef_t'(block_i.p_inv_neg);
            r2_q                 <= coef_t'(1);
            product_check_q      <= '0;
            check_multiplicand_q <= coef_t'(block_i.p);
            check_multiplier_q   <= coef_t'(block_i.p_inv_neg);
            step_q               <= '0;
            const_count_q        <= '0;
            fail_q               <= 1'b0;
          end
        end

        // R^2 mod p by doubling, and the Montgomery constant in the first W steps
        StDouble: begin
          step_q <= step_q + 1'b1;
          if (!double_done) begin
            r2_q <= doubled_less_p[CoefWidth] ? doubled[CoefWidth-1:0]
                                              : doubled_less_p[CoefWidth-1:0];
          end
          if (step_q < StepWidth'(CoefWidth)) begin
            product_check_q <= product_check_next;
            check_multiplicand_q <= check_multiplicand_q << 1;
            check_multiplier_q <= check_multiplier_q >> 1;
          end
          if (double_done && product_check_q != '1) begin
            fail_q <= 1'b1;
          end
        end

        StConst: begin
          if (issue) begin
            const_count_q <= const_count_q + 1'b1;
          end
          step_q <= '0;
        end

        // n^-1 * R by halving R mod p
        StHalve: begin
          step_q <= step_q + 1'b1;
          if (!halve_done) begin
            n_inv_q <= coef_t'(halved_sum >> 1);
          end
        end

        StSegStart: begin
          boot_index_q  <= index_t'(2);
          boot_wait_q   <= 1'b0;
          issue_chain_q <= '0;
          issue_round_q <= '0;
          chain_ready_q <= '0;
          unique case (segment_q)
            SegF: begin
              base_q       <= psi_q;
              seg_length_q <= index_t'(1) << log_n_q;
            end
            SegW: begin
              base_q       <= psi_inv2_q;
              seg_length_q <= index_t'(1) << (log_n_q - 1'b1);
            end
            default: begin
              base_q       <= psi_last_neg_q;
              seg_length_q <= index_t'(1) << log_n_q;
            end
          endcase
        end

        StBoot: begin
          if (issue) begin
            boot_wait_q <= 1'b1;
          end
          if (result && result_tag.kind == TagBoot) begin
            boot_wait_q  <= 1'b0;
            boot_index_q <= boot_index_q + 1'b1;
          end
        end

        StInit: begin
          if (issue) begin
            issue_round_q <= issue_round_q + 1'b1;
          end
        end

        StStep: begin
          if (issue) begin
            issue_chain_q <= issue_chain_q + 1'b1;
            if (issue_chain_q == chain_t'(NumChains - 1)) begin
              issue_round_q <= issue_round_q + index_t'(NumChains);
            end
          end
        end

        StInverse: begin
          if (issue) begin
            const_count_q <= const_count_q + 1'b1;
          end
        end

        default: begin
        end
      endcase

      // Leaving the initial products, chains step from index NumChains on
      if (state_q == StBoot && boot_result_last && segment_q != SegP) begin
        issue_round_q <= index_t'(NumChains);
      end
      if (state_q == StInit && state_d == StStep) begin
        issue_round_q <= index_t'(NumChains);
      end
      if (state_q == StDrain) begin
        const_count_q <= '0;
      end

      // The chain states of SegF and SegW start as base^c with base^0 = R mod p
      if (state_q == StSegStart && segment_q != SegP) begin
        chain_value_q[0] <= one_q;
        chain_end_q[0]   <= one_end_q;
        chain_ready_q[0] <= 1'b1;
      end
      if (state_q == StSegStart && segment_q == SegP) begin
        chain_value_q[0] <= one_q;
      end
      if (state_q == StSegStart) begin
        chain_value_q[1] <= (segment_q == SegF) ? psi_q
                          : (segment_q == SegW) ? psi_inv2_q : psi_last_neg_q;
        chain_end_q[1]   <= (segment_q == SegF) ? psi_end_q
                          : (segment_q == SegW) ? inverse_end_q : psi_last_q;
        chain_ready_q[1] <= (segment_q != SegP);
      end

      if (issue && state_q == StStep) begin
        chain_ready_q[issue_chain_q] <= 1'b0;
      end

      if (operand_select_bad) begin
        fail_q <= 1'b1;
      end


      // Registered a cycle ahead of StInverse, which waits for the tags to drain
      psi_last_neg_q     <= p_minus(p_q, psi_last_q);

      // Chain ends are formed a cycle after their first value, from
      // registers, to keep each subtract off the lane result and the
      // segment select. A chain end is read a whole segment later.
      // The first value of chain 1 in SegP is p - psi^(n-1), whose end is
      // psi^(n-1) itself.
      one_end_q          <= p_minus(p_q, one_q);
      psi_end_q          <= p_minus(p_q, psi_q);
      inverse_end_q      <= p_minus(p_q, psi_inv2_q);

      // A chain end is p minus the first value, subtracted over two cycles
      // (lower half with its borrow, then the upper half) and written in the
      // second, because a full-width subtract misses the clock.
      end_write_q        <= 1'b0;
      end_finish_q       <= end_write_q;
      end_finish_chain_q <= end_chain_q;
      end_low_q          <= {1'b0, p_q[LowWidth-1:0]} - {1'b0, end_value_q[LowWidth-1:0]};
      end_high_value_q   <= end_value_q[CoefWidth-1:LowWidth];
      if (end_finish_q) begin
        chain_end_q[end_finish_chain_q] <= {
          p_q[CoefWidth-1:LowWidth] - end_high_value_q
              - (CoefWidth - LowWidth)'(end_low_q[LowWidth]),
          end_low_q[LowWidth-1:0]
        };
      end

      // Results
      if (result) begin
        if (lane_out0_i.poison) begin
          fail_q <= 1'b1;
        end
        unique case (result_tag.kind)
          TagOne: begin
            one_q   <= result_value;
            n_inv_q <= result_value;
          end
          TagPsi: psi_q <= result_value;
          TagInverse: psi_inv2_q <= result_value;
          TagBoot: begin
            if (result_tag.index == index_t'(NumChains)) begin
              stride_q <= result_value;
            end else begin
              chain_value_q[chain_t'(result_tag.index)] <= result_value;
              end_write_q                               <= 1'b1;
              end_chain_q                               <= chain_t'(result_tag.index);
              end_value_q                               <= result_value;
              chain_ready_q[chain_t'(result_tag.index)] <= (segment_q != SegP);
            end
          end
          TagInit: begin
            chain_value_q[result_tag.chain] <= result_value;
            end_write_q                     <= 1'b1;
            end_chain_q                     <= result_tag.chain;
            end_value_q                     <= result_value;
            chain_ready_q[result_tag.chain] <= 1'b1;
          end
          TagStep: begin
            if (chain_end) begin
              if (result_value != chain_end_q[result_tag.chain]) begin
                fail_q <= 1'b1;
              end
            end else begin
              chain_value_q[result_tag.chain] <= result_value;
              chain_ready_q[result_tag.chain] <= 1'b1;
            end
            if (segment_q == SegF && result_tag.index == seg_length_q - 1'b1) begin
              psi_last_q <= result_value;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // The stride of every segment is base^NumChains; boot computes base^2 ..
  // base^NumChains one after another from base.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o           <= 1'b0;
      ok_o             <= 1'b0;
      const_wr_valid_o <= 1'b0;
      const_wr_o       <= '0;
      set_validate_o   <= 1'b0;
    end else begin
      done_o <= ((state_q == StFinish) || (state_q == StFail)) && !abort_i;
      ok_o <= (state_q == StFinish) && !fail_q && !abort_i;
      const_wr_valid_o <= (state_q == StFinish) && !fail_q && !abort_i;
      set_validate_o <= (state_q == StFinish) && !fail_q && !abort_i;
      const_wr_o <= '{
          p: p_q,
          p_inv_neg: p_inv_neg_q,
          r2: r2_q,
          n_inv: n_inv_q,
          log_n: log_n_q
      };
    end
  end

  assign busy_o = (state_q != StIdle);

  // ASSERTIONS
  logic segment_ends_settled;

  assign segment_ends_settled = (one_end_q == coef_t'(p_q - one_q))
      && (psi_end_q == coef_t'(p_q - psi_q)) && (inverse_end_q == coef_t'(p_q - psi_inv2_q));

  `OND_ASSERT(ParamResultExpected, !(lane_valid_i && busy_o && tag_empty))
  `OND_ASSERT(ParamStartIdle, !(start_i && busy_o))
  `OND_ASSERT(ParamOperandSelectFollowsState, !operand_select_bad)
  `OND_ASSERT(ParamChainEndWrittenBeforeUse,
              (end_write_q && result && chain_end) |-> (result_tag.chain != end_chain_q))
  `OND_ASSERT(ParamChainEndFinishedBeforeUse,
              (end_finish_q && result && chain_end) |-> (result_tag.chain != end_finish_chain_q))
  `OND_ASSERT(ParamChainEndNotAtSegmentStart,
              (end_write_q || end_finish_q) |-> (state_q != StSegStart))
  `OND_ASSERT(ParamSegmentEndsSettled, (state_q == StSegStart) |-> segment_ends_settled)
  `OND_ASSERT(ParamAbortToIdle, abort_i |=> !busy_o && !set_validate_o && !done_o)
  `OND_ASSERT(ParamOneWritePerCycle, !(result && state_q == StSegStart && segment_q != SegP))

  logic unused_inputs;
  assign unused_inputs = ^{lane_out1_i, lane_out0_i.residue, tag_count, block_q.p_inv_neg};

endmodule
