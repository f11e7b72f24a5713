// Address generator of one pass: layer schedule, lane controls and taps
module ond_seq_agen
  import ond_pkg::*;
  import ond_seq_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         abort_i,
    input  logic         start_i,
    input  pass_t        pass_i,
    output logic         ready_o,
    output logic         busy_o,
    input  logic         hold_i,
    input  logic         ld_valid_i,
    input  logic         st_room_i,
    output issue_t       issue_o,
    output logic   [2:0] steer_o      // tap enables and domain of the pass
);

  `include "ond_assert.svh"

  typedef enum logic [1:0] {
    PhaseIdle   = 2'd0,
    PhaseLayer  = 2'd1,  // butterfly layers of NTT and INTT
    PhaseLinear = 2'd2   // natural order: pointwise, load, store, final pass
  } phase_e;

  localparam pos_t LaneStep = pos_t'(NumLanes);
  localparam pos_t LaneMask = pos_t'(NumLanes - 1);
  localparam table_index_t TableStep = table_index_t'(NumLanes);

  // STATE
  phase_e       phase_q;
  phase_e       phase_d;
  pass_t        pass_q;
  pass_t        pass_d;
  pos_t         count_q;  // first butterfly or position of the group
  pos_t         count_d;
  pos_t         count_end_q;  // count of the last group of the layer or stream
  pos_t         count_end_d;
  pos_t         linear_end_q;
  pos_t         linear_end_d;
  pos_t         dist_q;  // butterfly distance d
  pos_t         dist_d;
  pos_t         mask_q;  // d - 1
  pos_t         mask_d;
  log_n_t       shift_q;  // log2 d
  log_n_t       shift_d;
  log_n_t       layers_left_q;
  log_n_t       layers_left_d;
  logic         first_layer_q;
  logic         first_layer_d;
  table_index_t table_base_q;  // layer twiddle base, or final pass index
  table_index_t table_base_d;

  // PASS DECODE
  logic         is_layer;
  logic         is_linear;
  logic         is_ntt;
  logic         is_final;
  logic         is_pointwise;
  logic         is_load;
  logic         is_store;
  logic         last_stage;
  logic         at_end;
  logic         issue_valid;

  assign is_layer = (phase_q == PhaseLayer);
  assign is_linear = (phase_q == PhaseLinear);
  assign is_ntt = (pass_q.kind == PassNtt);
  assign is_final = is_linear && (pass_q.kind == PassIntt);
  assign is_pointwise = (pass_q.kind == PassPointwise);
  assign is_load = (pass_q.kind == PassLoad);
  assign is_store = (pass_q.kind == PassStore);
  assign at_end = (count_q == count_end_q);
  assign last_stage = is_linear || (is_ntt && (layers_left_q == '0));

  assign issue_valid = (phase_q != PhaseIdle) && !hold_i && (!is_load || ld_valid_i)
      && (!is_store || st_room_i);

  assign busy_o = (phase_q != PhaseIdle);
  assign ready_o = !busy_o || (issue_valid && at_end && last_stage);

  // START VALUES
  table_index_t start_n;
  table_index_t start_half;

  assign start_n    = table_index_t'(1) << pass_i.log_n;
  assign start_half = start_n >> 1;

  // NEXT STATE
  always_comb begin
    phase_d       = phase_q;
    pass_d        = pass_q;
    count_d       = count_q;
    count_end_d   = count_end_q;
    linear_end_d  = linear_end_q;
    dist_d        = dist_q;
    mask_d        = mask_q;
    shift_d       = shift_q;
    layers_left_d = layers_left_q;
    first_layer_d = first_layer_q;
    table_base_d  = table_base_q;

    if (issue_valid) begin
      count_d = count_q + LaneStep;
      if (is_linear) begin
        table_base_d = table_base_q + TableStep;
      end

      if (at_end) begin
        count_d = '0;
        if (last_stage) begin
          phase_d = PhaseIdle;
        end else if (layers_left_q == '0) begin
          // last GS layer, the final pass follows
          phase_d      = PhaseLinear;
          count_end_d  = linear_end_q;
          table_base_d = table_base_q | (table_base_q >> 1);
        end else begin
          layers_left_d = layers_left_q - log_n_t'(1);
          first_layer_d = 1'b0;
          if (is_ntt) begin
            dist_d       = dist_q >> 1;
            mask_d       = mask_q >> 1;
            shift_d      = shift_q - log_n_t'(1);
            table_base_d = table_base_q << 1;
          end else begin
            dist_d  = dist_q << 1;
            mask_d  = (mask_q << 1) | pos_t'(1);
            shift_d = shift_q + log_n_t'(1);
          end
        end
      end
    end

    // ready_o covers the last issue, so a new pass may replace the old one
    if (start_i) begin
      pass_d        = pass_i;
      count_d       = '0;
      linear_end_d  = pos_t'(start_n - TableStep);
      layers_left_d = pass_i.log_n - log_n_t'(1);
      first_layer_d = 1'b1;
      unique case (pass_i.kind)
        PassNtt: begin
          phase_d      = PhaseLayer;
          count_end_d  = pos_t'(start_half - TableStep);
          dist_d       = pos_t'(start_half);
          mask_d       = pos_t'(start_half - table_index_t'(1));
          shift_d      = pass_i.log_n - log_n_t'(1);
          table_base_d = table_index_t'(1);
        end
        PassIntt: begin
          phase_d      = PhaseLayer;
          count_end_d  = pos_t'(start_half - TableStep);
          dist_d       = pos_t'(1);
          mask_d       = '0;
          shift_d      = '0;
          table_base_d = start_n;
        end
        default: begin
          phase_d      = PhaseLinear;
          count_end_d  = pos_t'(start_n - TableStep);
          dist_d       = '0;
          mask_d       = '0;
          shift_d      = '0;
          table_base_d = '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PhaseIdle;
      pass_q        <= '0;
      count_q       <= '0;
      count_end_q   <= '0;
      linear_end_q  <= '0;
      dist_q        <= '0;
      mask_q        <= '0;
      shift_q       <= '0;
      layers_left_q <= '0;
      first_layer_q <= 1'b0;
      table_base_q  <= '0;
    end else if (abort_i) begin
      phase_q       <= PhaseIdle;
      pass_q        <= '0;
      count_q       <= '0;
      count_end_q   <= '0;
      linear_end_q  <= '0;
      dist_q        <= '0;
      mask_q        <= '0;
      shift_q       <= '0;
      layers_left_q <= '0;
      first_layer_q <= 1'b0;
      table_base_q  <= '0;
    end else begin
      phase_q       <= phase_d;
      pass_q        <= pass_d;
      count_q       <= count_d;
      count_end_q   <= count_end_d;
      linear_end_q  <= linear_end_d;
      dist_q        <= dist_d;
      mask_q        <= mask_d;
      shift_q       <= shift_d;
      layers_left_q <= layers_left_d;
      first_layer_q <= first_layer_d;
      table_base_q  <= table_base_d;
    end
  end

  // LANE POSITIONS
  // count_q is a multiple of B, so adding the lane number is an OR
  logic stream_reverse;

  assign stream_reverse = pass_q.reverse && (is_load || is_store);

  pos_t         [NumLanes-1:0] lane_index;
  pos_t         [NumLanes-1:0] top_pos;
  pos_t         [NumLanes-1:0] bottom_pos;
  pos_t         [NumLanes-1:0] slot_pos;
  pos_t         [NumLanes-1:0] block;
  table_index_t [NumLanes-1:0] table_index;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_index[lane] = count_q | pos_t'(lane);
      top_pos[lane] = (lane_index[lane] & mask_q) | ((lane_index[lane] & ~mask_q) << 1);
      bottom_pos[lane] = top_pos[lane] | dist_q;
      slot_pos[lane] = stream_reverse ? bit_reverse(lane_index[lane], pass_q.log_n) :
          lane_index[lane];
      block[lane] = lane_index[lane] >> shift_q;
      if (is_layer) begin
        table_index[lane] = table_base_q | table_index_t'(block[lane]);
      end else begin
        table_index[lane] = table_base_q | table_index_t'(lane);
      end
    end
  end

  // OPERAND ROUTING
  // A slot named twice is read once, and every operand from it takes the
  // group of its first name
  logic         same_ab;
  logic         dst_is_a;
  logic         dst_is_b;
  logic         is_mac;
  operand_src_e b_src;
  operand_src_e dst_src;

  assign same_ab  = (pass_q.src_a == pass_q.src_b);
  assign dst_is_a = (pass_q.dst == pass_q.src_a);
  assign dst_is_b = (pass_q.dst == pass_q.src_b);
  assign is_mac   = (pass_q.mode == LaneMac);
  assign b_src    = same_ab ? SrcGroupX : SrcGroupY;
  assign dst_src  = dst_is_a ? SrcGroupX : (dst_is_b ? b_src : SrcGroupW);

  lane_ctrl_t lane_ctrl;

  always_comb begin
    lane_ctrl       = '0;
    lane_ctrl.valid = issue_valid;
    lane_ctrl.mode  = LaneMul;
    lane_ctrl.x_src = SrcImmediate;
    lane_ctrl.y_src = SrcGroupX;
    lane_ctrl.w_src = SrcImmediate;
    if (is_layer) begin
      lane_ctrl.mode  = is_ntt ? LaneCt : LaneGs;
      lane_ctrl.x_src = SrcGroupX;
      lane_ctrl.y_src = SrcGroupY;
      lane_ctrl.w_src = SrcTwiddle;
    end else if (is_final) begin
      lane_ctrl.w_src = SrcTwiddle;
    end else if (is_load) begin
      lane_ctrl.y_src = SrcImmediate;
    end else if (is_pointwise) begin
      lane_ctrl.mode = pass_q.mode;
      unique case (pass_q.mode)
        LaneMac: begin
          lane_ctrl.x_src = dst_src;
          lane_ctrl.w_src = b_src;
        end
        LaneAdd, LaneSub: begin
          lane_ctrl.x_src = SrcGroupX;
          lane_ctrl.y_src = b_src;
        end
        default: begin
          lane_ctrl.w_src = b_src;
        end
      endcase
    end
  end

  // ISSUE
  function automatic sp_req_t group(logic valid, slot_id_t slot, logic reverse, log_n_t log_n,
                                    pos_t [NumLanes-1:0] pos);
    sp_req_t request;
    request.valid   = valid;
    request.slot    = slot;
    request.reverse = reverse;
    request.log_n   = log_n;
    request.lane_en = '1;
    request.pos     = pos;
    return request;
  endfunction

  function automatic chk_tap_t tap(logic enable, tap_kind_e kind, logic last,
                                   pos_t [NumLanes-1:0] pos0, pos_t [NumLanes-1:0] pos1);
    chk_tap_t result;
    result.kind    = enable ? kind : TapNone;
    result.last    = enable && last;
    result.lane_en = enable ? '1 : '0;
    result.pos0    = pos0;
    result.pos1    = pos1;
    return result;
  endfunction

  slot_id_t  layer_src;
  tap_kind_e data_tap;
  logic      reads_a;
  logic      writes_dst;
  logic      layer_tap_rd;
  logic      layer_tap_wr;
  logic      linear_tap_rd;
  logic      linear_tap_wr;

  assign layer_src     = first_layer_q ? pass_q.src_a : pass_q.dst;
  assign data_tap      = (pass_q.domain == DomainNtt) ? TapCapture : TapNatural;
  assign reads_a       = is_pointwise || is_store || is_final;
  assign writes_dst    = is_pointwise || is_load || is_final;
  assign layer_tap_rd  = is_layer && first_layer_q && pass_q.tap_rd_en;
  assign layer_tap_wr  = is_layer && is_ntt && (layers_left_q == '0) && pass_q.tap_wr_en;
  assign linear_tap_rd = is_linear && (is_pointwise || is_store) && pass_q.tap_rd_en;
  assign linear_tap_wr = is_linear && (writes_dst || is_store) && pass_q.tap_wr_en;

  always_comb begin
    issue_o            = '0;
    issue_o.valid      = issue_valid;
    issue_o.last       = issue_valid && at_end && last_stage;
    issue_o.to_store   = issue_valid && is_store;

    issue_o.tw.valid   = issue_valid && (is_layer || is_final);
    issue_o.tw.set     = pass_q.set;
    issue_o.tw.lane_en = '1;
    issue_o.tw.index   = table_index;

    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      issue_o.lane[lane] = lane_ctrl;
    end

    if (is_layer) begin
      issue_o.rd_x = group(issue_valid, layer_src, 1'b0, pass_q.log_n, top_pos);
      issue_o.rd_y = group(issue_valid, layer_src, 1'b0, pass_q.log_n, bottom_pos);
      issue_o.rd_w = group(1'b0, pass_q.dst, 1'b0, pass_q.log_n, top_pos);
      issue_o.wr0 = group(issue_valid, pass_q.dst, 1'b0, pass_q.log_n, top_pos);
      issue_o.wr1 = group(issue_valid, pass_q.dst, 1'b0, pass_q.log_n, bottom_pos);
      issue_o.tap_rd = tap(issue_valid && layer_tap_rd, is_ntt ? TapLayer : TapCapture, at_end,
                           top_pos, bottom_pos);
      issue_o.tap_wr = tap(issue_valid && layer_tap_wr, TapCapture, at_end, top_pos, bottom_pos);
    end else begin
      issue_o.rd_x = group(
        issue_valid && reads_a,
        is_final ? pass_q.dst : pass_q.src_a,
        stream_reverse,
        pass_q.log_n,
        lane_index
      );
      issue_o.rd_y = group(issue_valid && is_pointwise && !same_ab, pass_q.src_b, 1'b0,
                           pass_q.log_n, lane_index);
      issue_o.rd_w = group(
        issue_valid && is_pointwise && is_mac && !dst_is_a && !dst_is_b,
        pass_q.dst,
        1'b0,
        pass_q.log_n,
        lane_index
      );
      issue_o.wr0 =
          group(issue_valid && writes_dst, pass_q.dst, stream_reverse, pass_q.log_n, lane_index);
      issue_o.wr1 = group(1'b0, pass_q.dst, 1'b0, pass_q.log_n, lane_index);
      issue_o.tap_rd = tap(issue_valid && linear_tap_rd, data_tap, at_end, slot_pos, slot_pos);
      issue_o.tap_wr =
          tap(issue_valid && linear_tap_wr, is_final ? TapNatural : data_tap, at_end, slot_pos, '0);
    end
  end

  assign steer_o = {pass_q.tap_rd_en, pass_q.tap_wr_en, pass_q.domain == DomainNtt};

  // ASSERTIONS
  `OND_ASSERT(AgenStartWhenReady, start_i |-> ready_o)
  `OND_ASSERT(AgenNoStartInAbort, abort_i |-> !start_i)
  `OND_ASSERT(AgenAbortToIdle, abort_i |=> !busy_o)
  `OND_ASSERT(
      AgenStartLogN,
      start_i |-> (pass_i.log_n >= log_n_t'(MinLogN)) && (pass_i.log_n <= log_n_t'(MaxLogN)))
  `OND_ASSERT(AgenPointwiseMode,
              start_i && (pass_i.kind == PassPointwise) |-> !(pass_i.mode inside {LaneCt, LaneGs}))
  `OND_ASSERT(
      AgenKind,
      start_i |-> (pass_i.kind inside {PassLoad, PassStore, PassNtt, PassIntt, PassPointwise}))
  `OND_ASSERT(AgenIssueWhenBusy, issue_o.valid |-> busy_o)
  `OND_ASSERT(AgenCountAligned, busy_o |-> ((count_q & LaneMask) == '0))
  `OND_ASSERT(AgenCountInRange, busy_o |-> (count_q <= count_end_q))
  `OND_ASSERT(AgenPhaseKnown, phase_q inside {PhaseIdle, PhaseLayer, PhaseLinear})
  `OND_ASSERT_KNOWN(AgenValidKnown, 1'b1, issue_o.valid)
  `OND_ASSERT_KNOWN(AgenIssueKnown, issue_o.valid, issue_o)

endmodule
