// Per-share gearbox from stream beats to the bit groups of one coefficient
module ond_smp_unpack
  import ond_smp_pkg::*;
#(
    parameter int unsigned MinLogDim = MinLogN
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  smp_cfg_t                   cfg_i,
    input  logic                       start_allowed_i,
    input  logic                       abort_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic       [BeatWidth-1:0] in_share0_i,
    input  logic       [BeatWidth-1:0] in_share1_i,
    input  logic                       in_last_i,
    input  logic                       advance_i,
    output smp_ctrl_t                  ctrl_o,
    output smp_group_t                 group0_o,
    output smp_group_t                 group1_o,
    output logic                       poly_start_o,
    output logic                       busy_o
);

  `include "ond_assert.svh"

  localparam int unsigned LogNWidth = 2;
  localparam int unsigned LogNSpan = MaxLogN - ond_smp_pkg::MinLogN;
  localparam int unsigned IndexBits = MinLogDim + LogNSpan;
  localparam int unsigned BufWidth = BeatWidth + 4;  // a beat and the longest remainder
  localparam int unsigned CountWidth = $clog2(BufWidth + 1);
  localparam int unsigned MaxBeats = (6 << (MinLogDim + LogNSpan)) / BeatWidth + 1;
  localparam int unsigned BeatIndexWidth = $clog2(MaxBeats);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BufWidth-1:0] buffer_t;

  // Index of the last beat of a packet, ceil(2 eta n / 64) - 1. At the
  // default sizes every packet ends on a beat boundary; at the small sizes
  // used by the formal proofs the unused bits of the last beat are dropped.
  function automatic beat_index_t last_beat_of(logic eta3, logic [LogNWidth-1:0] log_n);
    int unsigned bits;
    bits = (eta3 ? 6 : 4) << (MinLogDim + 32'(log_n));
    return beat_index_t'(((bits + BeatWidth - 1) >> $clog2(BeatWidth)) - 1);
  endfunction

  function automatic smp_group_t group_of(logic [2*GroupBits-1:0] bits, logic eta3);
    smp_group_t group;
    if (eta3) begin
      group.a = bits[2:0];
      group.b = bits[5:3];
    end else begin
      group.a = {1'b0, bits[1:0]};
      group.b = {1'b0, bits[3:2]};
    end
    return group;
  endfunction

  // STATE
  buffer_t     buf_s0_q;
  buffer_t     buf_s1_q;
  count_t      count_q;
  index_t      coef_q;
  beat_index_t beat_q;
  logic        in_active_q;  // packet started, in_last_i not yet seen
  logic        drop_q;  // beats taken and dropped up to in_last_i
  logic        emitting_q;
  logic        short_q;
  logic        long_q;
  logic        fill_q;  // zero beats to the end of a short packet
  logic        tag_q;
  logic        next_tag_q;
  smp_ctrl_t   ctrl_q;
  smp_group_t  group_s0_q;
  smp_group_t  group_s1_q;

  // EMISSION
  count_t      need;
  index_t      coef_last;
  logic        final_coef;
  logic        can_emit;
  logic        emit;
  logic        ending;
  logic        enter_fill;
  count_t      remain;
  buffer_t     kept_s0;
  buffer_t     kept_s1;

  assign need       = cfg_i.eta3 ? count_t'(6) : count_t'(4);
  assign coef_last  = index_t'((1 << (MinLogDim + 32'(cfg_i.log_n))) - 1);
  assign final_coef = (coef_q == coef_last);
  assign can_emit   = emitting_q && (fill_q || count_q >= need);
  assign emit       = advance_i && can_emit;
  assign ending     = emit && final_coef;
  assign enter_fill = emitting_q && short_q && !fill_q && !in_active_q && (count_q < need);

  always_comb begin
    remain  = count_q;
    kept_s0 = buf_s0_q;
    kept_s1 = buf_s1_q;
    if (ending || enter_fill) begin
      remain  = '0;
      kept_s0 = '0;
      kept_s1 = '0;
    end else if (emit && !fill_q) begin
      remain  = count_q - need;
      kept_s0 = cfg_i.eta3 ? buf_s0_q >> 6 : buf_s0_q >> 4;
      kept_s1 = cfg_i.eta3 ? buf_s1_q >> 6 : buf_s1_q >> 4;
    end
  end

  // INPUT
  logic        first_ok;
  logic        continue_ok;
  logic        take;
  logic        take_first;
  logic        take_continue;
  logic        take_drop;
  logic        load;
  beat_index_t beat_index;
  logic        final_beat;

  assign first_ok = start_allowed_i && !abort_i && !in_active_q && !drop_q &&
                    (!emitting_q || ending);
  assign continue_ok = in_active_q && (remain < need);
  assign in_ready_o = drop_q || continue_ok || first_ok;
  assign take = in_valid_i && in_ready_o;
  assign take_first = take && first_ok;
  assign take_continue = take && continue_ok;
  assign take_drop = take && drop_q;
  assign load = take_first || take_continue;
  assign beat_index = take_first ? '0 : beat_q;
  assign final_beat = (beat_index == last_beat_of(cfg_i.eta3, cfg_i.log_n));

  // GEARBOX
  // The new beat lands just above the bits that remain, which at eta 3 are
  // 0, 2 or 4 bits, so the shift is a three-way select.
  function automatic buffer_t place(buffer_t kept, logic [BeatWidth-1:0] beat, logic [1:0] offset);
    buffer_t placed;
    unique case (offset)
      2'd1:    placed = buffer_t'({beat, 2'b00});
      2'd2:    placed = buffer_t'({beat, 4'b0000});
      default: placed = buffer_t'(beat);
    endcase
    return kept | placed;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_s0_q <= '0;
      buf_s1_q <= '0;
      count_q  <= '0;
    end else if (abort_i) begin
      buf_s0_q <= '0;
      buf_s1_q <= '0;
      count_q  <= '0;
    end else if (load) begin
      buf_s0_q <= place(kept_s0, in_share0_i, remain[2:1]);
      buf_s1_q <= place(kept_s1, in_share1_i, remain[2:1]);
      count_q  <= remain + count_t'(BeatWidth);
    end else begin
      buf_s0_q <= kept_s0;
      buf_s1_q <= kept_s1;
      count_q  <= remain;
    end
  end

  // PACKET STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q <= 1'b0;
      drop_q      <= 1'b0;
      beat_q      <= '0;
    end else if (abort_i) begin
      in_active_q <= 1'b0;
      drop_q      <= (in_active_q && !(take_continue && in_last_i)) ||
                     (drop_q && !(take_drop && in_last_i));
      beat_q <= '0;
    end else begin
      if (take_drop && in_last_i) begin
        drop_q <= 1'b0;
      end
      if (load) begin
        beat_q <= beat_index + 1'b1;
        if (final_beat) begin
          in_active_q <= 1'b0;
          drop_q      <= !in_last_i;
        end else begin
          in_active_q <= !in_last_i;
        end
      end
    end
  end

  // COEFFICIENT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitting_q <= 1'b0;
      coef_q     <= '0;
      short_q    <= 1'b0;
      long_q     <= 1'b0;
      fill_q     <= 1'b0;
      tag_q      <= 1'b0;
      next_tag_q <= 1'b0;
    end else if (abort_i) begin
      emitting_q <= 1'b0;
      coef_q     <= '0;
      short_q    <= 1'b0;
      long_q     <= 1'b0;
      fill_q     <= 1'b0;
    end else begin
      if (ending) begin
        emitting_q <= 1'b0;
        coef_q     <= '0;
        short_q    <= 1'b0;
        long_q     <= 1'b0;
        fill_q     <= 1'b0;
      end else if (emit) begin
        coef_q <= coef_q + 1'b1;
      end
      if (enter_fill) begin
        fill_q <= 1'b1;
      end
      if (take_first) begin
        emitting_q <= 1'b1;
        tag_q      <= next_tag_q;
        next_tag_q <= !next_tag_q;
      end
      if (load && final_beat && !in_last_i) begin
        long_q <= 1'b1;
      end
      if (load && !final_beat && in_last_i) begin
        short_q <= 1'b1;
      end
    end
  end

  // OUTPUT STAGE
  smp_ctrl_t emit_ctrl;

  always_comb begin
    emit_ctrl       = '0;
    emit_ctrl.valid = 1'b1;
    emit_ctrl.tag   = tag_q;
    emit_ctrl.last  = final_coef;
    emit_ctrl.zero  = fill_q;
    if (fill_q) begin
      emit_ctrl.error = SmpErrShort;
    end else if (final_coef && long_q) begin
      emit_ctrl.error = SmpErrLong;
    end else begin
      emit_ctrl.error = SmpErrNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q     <= '0;
      group_s0_q <= '0;
      group_s1_q <= '0;
    end else if (abort_i) begin
      ctrl_q     <= '0;
      group_s0_q <= '0;
      group_s1_q <= '0;
    end else if (advance_i) begin
      ctrl_q     <= emit ? emit_ctrl : '0;
      group_s0_q <= emit && !fill_q ? group_of(buf_s0_q[2*GroupBits-1:0], cfg_i.eta3) : '0;
      group_s1_q <= emit && !fill_q ? group_of(buf_s1_q[2*GroupBits-1:0], cfg_i.eta3) : '0;
    end
  end

  assign ctrl_o       = ctrl_q;
  assign group0_o     = group_s0_q;
  assign group1_o     = group_s1_q;
  assign poly_start_o = take_first;
  assign busy_o       = in_active_q || drop_q || emitting_q || ctrl_q.valid;

  `OND_ASSERT(UnpackFirstBeatAllowed, take_first |-> start_allowed_i)
  `OND_ASSERT(UnpackCountInRange, count_q <= count_t'(BufWidth))
  `OND_ASSERT(UnpackIdleEmpty, take_first && !emitting_q |-> count_q == '0)
  `OND_ASSERT(UnpackEndsAfterInput, ending |-> !in_active_q)
  `OND_ASSERT(UnpackAboveCountZero, (buf_s0_q >> count_q) == '0 && (buf_s1_q >> count_q) == '0)
  `OND_ASSERT(UnpackFillOnlyShort, fill_q |-> short_q)
  `OND_ASSERT(UnpackSizeInRange, emitting_q |-> cfg_i.log_n <= LogNWidth'(LogNSpan))
  `OND_ASSERT(UnpackEmptyIsZero,
              !(ctrl_q.valid && !ctrl_q.zero) |-> group_s0_q == '0 && group_s1_q == '0)
  `OND_ASSERT_KNOWN(UnpackReadyKnown, 1'b1, in_ready_o)
  `OND_ASSERT_KNOWN(UnpackBeatKnown, in_valid_i && in_ready_o, {in_last_i, in_share0_i, in_share1_i
                    })
  `OND_COVER(UnpackShortPacket, load && !final_beat && in_last_i)
  `OND_COVER(UnpackLongPacket, load && final_beat && !in_last_i)
  `OND_COVER(UnpackBackToBack, take_first && ending)
  `OND_COVER(UnpackAbortDrop, abort_i && in_active_q)

endmodule
