// One copy of the store packer, coefficient groups in and write beats out
`include "ond_assert.svh"

module ond_dma_pack
  import ond_pkg::*;
#(
    parameter bit Invert = 1'b0,  // hold every register inverted
    localparam int unsigned GroupWidth = NumLanes * RawWidth,
    localparam int unsigned BufferWidth = AxiDataWidth + GroupWidth,
    localparam int unsigned FillWidth = $clog2(BufferWidth + 1),
    localparam int unsigned BitCountWidth = PosWidth + 1 + 6,
    localparam int unsigned ByteCountWidth = BitCountWidth - 3,
    localparam int unsigned BeatCountWidth = ByteCountWidth - LogBeatBytes + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic  [  LogBeatBytes-1:0] offset_i,
    input  logic  [               5:0] width_i,
    input  logic  [        PosWidth:0] count_i,
    input  logic                       load_i,         // store queue head into the group stage
    input  coef_t [      NumLanes-1:0] data_i,
    input  logic  [      NumLanes-1:0] poison_i,
    input  logic                       push_i,         // group stage into the buffer
    input  logic                       emit_i,         // low beat out of the buffer
    output logic  [     FillWidth-1:0] fill_o,
    output logic  [BeatCountWidth-1:0] beats_o,
    output logic  [  AxiDataWidth-1:0] beat_data_o,
    output logic  [  AxiStrbWidth-1:0] beat_strb_o,
    output logic                       beat_poison_o,
    output logic                       beat_last_o
);

  localparam int unsigned ShiftWidth = $clog2(BufferWidth);

  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [BitCountWidth-1:0] bit_count_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  // STORED STATE (inverted in the second copy)
  logic        [             5:0] width_q;
  logic        [LogBeatBytes-1:0] offset_q;
  bit_count_t                     bits_q;
  beat_count_t                    total_q;
  logic        [LogBeatBytes-1:0] end_q;
  beat_count_t                    beat_index_q;
  group_t                         group_q;
  logic                           group_poison_q;
  fill_t                          group_poison_at_q;
  buffer_t                        buffer_q;
  fill_t                          fill_q;
  logic                           pending_q;
  fill_t                          pending_at_q;
  logic                           setup_q;

  logic        [             5:0] width;
  logic        [LogBeatBytes-1:0] offset;
  bit_count_t                     bits;
  beat_count_t                    total;
  logic        [LogBeatBytes-1:0] end_byte;
  beat_count_t                    beat_index;
  group_t                         group;
  logic                           group_poison;
  fill_t                          group_poison_at;
  buffer_t                        buffer;
  fill_t                          fill;
  logic                           pending;
  fill_t                          pending_at;

  assign width           = Invert ? ~width_q : width_q;
  assign offset          = Invert ? ~offset_q : offset_q;
  assign bits            = Invert ? ~bits_q : bits_q;
  assign total           = Invert ? ~total_q : total_q;
  assign end_byte        = Invert ? ~end_q : end_q;
  assign beat_index      = Invert ? ~beat_index_q : beat_index_q;
  assign group           = Invert ? ~group_q : group_q;
  assign group_poison    = Invert ? ~group_poison_q : group_poison_q;
  assign group_poison_at = Invert ? ~group_poison_at_q : group_poison_at_q;
  assign buffer          = Invert ? ~buffer_q : buffer_q;
  assign fill            = Invert ? ~fill_q : fill_q;
  assign pending         = Invert ? ~pending_q : pending_q;
  assign pending_at      = Invert ? ~pending_at_q : pending_at_q;

  // SETUP
  logic [ByteCountWidth:0] end_offset;

  assign end_offset = (ByteCountWidth + 1)'(offset) + (ByteCountWidth + 1)'(bits >> 3)
      - (ByteCountWidth + 1)'(1);

  // GROUP COMPRESSION
  fill_t                 group_bits;
  logic   [RawWidth-1:0] lane_mask;
  group_t                group_d;
  logic                  group_poison_d;
  fill_t                 group_poison_at_d;

  assign group_bits = fill_t'(width) * fill_t'(NumLanes);
  assign lane_mask  = (width >= 6'd32) ? '1 : ~({RawWidth{1'b1}} << width);

  raw_t   [NumLanes-1:0] lane_values;
  group_t                group_packed;
  fill_t                 poison_at;

  always_comb begin
    group_packed = '0;
    poison_at    = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_values[lane] = raw_t'(data_i[lane]) & lane_mask;
      group_packed |= group_t'(lane_values[lane]) << (ShiftWidth'(lane) * ShiftWidth'(width));
    end
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      if (poison_i[lane]) begin
        poison_at = fill_t'(lane) * fill_t'(width);
      end
    end
  end

  assign group_d           = load_i ? group_packed : group;
  assign group_poison_d    = load_i ? (|poison_i) : group_poison;
  assign group_poison_at_d = load_i ? poison_at : group_poison_at;

  // BUFFER
  // A final partial beat leaves the buffer empty, so its base is zero.
  fill_t   base;
  buffer_t buffer_d;
  fill_t   fill_d;
  logic    pending_d;
  fill_t   pending_at_d;
  logic    beat_poisoned;

  assign base = emit_i ? ((fill >= fill_t'(AxiDataWidth)) ? fill - fill_t'(AxiDataWidth) : '0)
                       : fill;
  assign beat_poisoned = pending && (pending_at < fill_t'(AxiDataWidth));

  always_comb begin
    buffer_d = emit_i ? (buffer >> AxiDataWidth) : buffer;
    fill_d   = base;
    if (push_i) begin
      buffer_d = buffer_d | (buffer_t'(group) << base);
      fill_d   = base + group_bits;
    end

    pending_d    = 1'b0;
    pending_at_d = pending_at;
    if (pending && !(emit_i && beat_poisoned)) begin
      pending_d    = 1'b1;
      pending_at_d = emit_i ? pending_at - fill_t'(AxiDataWidth) : pending_at;
    end else if (push_i && group_poison) begin
      pending_d    = 1'b1;
      pending_at_d = base + group_poison_at;
    end
  end

  // REGISTERS
  logic        [             5:0] width_d;
  logic        [LogBeatBytes-1:0] offset_d;
  bit_count_t                     bits_d;
  beat_count_t                    total_d;
  logic        [LogBeatBytes-1:0] end_d;
  beat_count_t                    beat_index_d;
  buffer_t                        buffer_next;
  fill_t                          fill_next;
  logic                           pending_next;

  always_comb begin
    width_d      = width;
    offset_d     = offset;
    bits_d       = bits;
    total_d      = total;
    end_d        = end_byte;
    beat_index_d = beat_index;
    buffer_next  = buffer_d;
    fill_next    = fill_d;
    pending_next = pending_d;
    if (start_i) begin
      width_d      = width_i;
      offset_d     = offset_i;
      bits_d       = bit_count_t'(count_i) * bit_count_t'(width_i);
      beat_index_d = '0;
      buffer_next  = '0;
      fill_next    = fill_t'({offset_i, 3'b000});
      pending_next = 1'b0;
    end else begin
      if (setup_q) begin
        total_d = beat_count_t'(end_offset >> LogBeatBytes) + beat_count_t'(1);
        end_d   = LogBeatBytes'(end_offset + 1'b1);
      end
      if (emit_i) begin
        beat_index_d = beat_index + beat_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q           <= Invert ? '1 : '0;
      offset_q          <= Invert ? '1 : '0;
      bits_q            <= Invert ? '1 : '0;
      total_q           <= Invert ? '1 : '0;
      end_q             <= Invert ? '1 : '0;
      beat_index_q      <= Invert ? '1 : '0;
      group_q           <= Invert ? '1 : '0;
      group_poison_q    <= Invert ? 1'b1 : 1'b0;
      group_poison_at_q <= Invert ? '1 : '0;
      buffer_q          <= Invert ? '1 : '0;
      fill_q            <= Invert ? '1 : '0;
      pending_q         <= Invert ? 1'b1 : 1'b0;
      pending_at_q      <= Invert ? '1 : '0;
      setup_q           <= 1'b0;
    end else begin
      width_q           <= Invert ? ~width_d : width_d;
      offset_q          <= Invert ? ~offset_d : offset_d;
      bits_q            <= Invert ? ~bits_d : bits_d;
      total_q           <= Invert ? ~total_d : total_d;
      end_q             <= Invert ? ~end_d : end_d;
      beat_index_q      <= Invert ? ~beat_index_d : beat_index_d;
      group_q           <= Invert ? ~group_d : group_d;
      group_poison_q    <= Invert ? ~group_poison_d : group_poison_d;
      group_poison_at_q <= Invert ? ~group_poison_at_d : group_poison_at_d;
      buffer_q          <= Invert ? ~buffer_next : buffer_next;
      fill_q            <= Invert ? ~fill_next : fill_next;
      pending_q         <= Invert ? ~pending_next : pending_next;
      pending_at_q      <= Invert ? ~pending_at_d : pending_at_d;
      setup_q           <= start_i;
    end
  end

  // BEAT OUT
  logic [AxiStrbWidth-1:0] first_mask;
  logic [AxiStrbWidth-1:0] last_mask;

  assign first_mask  = {AxiStrbWidth{1'b1}} << offset;
  assign last_mask   = (end_byte == '0) ? '1 : ~({AxiStrbWidth{1'b1}} << end_byte);
  assign beat_last_o = (beat_index == total - beat_count_t'(1));

  always_comb begin
    beat_strb_o = '1;
    if (beat_index == '0) begin
      beat_strb_o &= first_mask;
    end
    if (beat_last_o) begin
      beat_strb_o &= last_mask;
    end
  end

  assign beat_data_o   = buffer[AxiDataWidth-1:0];
  assign beat_poison_o = beat_poisoned;
  assign fill_o        = fill;
  assign beats_o       = total;

  // ASSERTIONS
  // Only the primary copy is checked, because a fault in the inverted copy is
  // an event the compare must report, not a design error.
  if (!Invert) begin : gen_checks
    `OND_ASSERT(PackPushFits, push_i |-> (base <= fill_t'(AxiDataWidth)))
    `OND_ASSERT(PackNoEmitPastEnd, emit_i |-> (beat_index < total))
    `OND_ASSERT(PackPartialOnlyLast, (emit_i && fill < fill_t'(AxiDataWidth)) |-> beat_last_o)
  end

endmodule
