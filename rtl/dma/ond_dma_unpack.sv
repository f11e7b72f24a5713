// One copy of the load unpacker, beats in and coefficient groups out
`include "ond_assert.svh"

module ond_dma_unpack
  import ond_pkg::*;
#(
    parameter bit Invert = 1'b0,  // hold every register inverted
    localparam int unsigned BufferWidth = 2 * AxiDataWidth,
    localparam int unsigned FillWidth = $clog2(BufferWidth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic [LogBeatBytes-1:0] offset_i,      // byte offset of the first coefficient
    input  logic [             5:0] width_i,
    input  logic                    push_i,
    input  logic [AxiDataWidth-1:0] beat_i,
    input  logic                    pop_i,
    output logic [   FillWidth-1:0] fill_o,
    output logic [   FillWidth-1:0] group_bits_o,
    output raw_t [    NumLanes-1:0] lanes_o
);

  localparam int unsigned ShiftWidth = $clog2(BufferWidth);
  localparam int unsigned SkipWidth = LogBeatBytes + 3;

  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [FillWidth-1:0] fill_t;

  // STORED STATE (inverted in the second copy)
  buffer_t                 buffer_q;
  fill_t                   fill_q;
  logic    [          5:0] width_q;
  logic    [SkipWidth-1:0] skip_q;
  logic                    first_q;
  fill_t                   group_bits_q;  // width * NumLanes, set at the start

  buffer_t                 buffer;
  fill_t                   fill;
  logic    [          5:0] width;
  logic    [SkipWidth-1:0] skip;
  logic                    first;

  assign buffer = Invert ? ~buffer_q : buffer_q;
  assign fill   = Invert ? ~fill_q : fill_q;
  assign width  = Invert ? ~width_q : width_q;
  assign skip   = Invert ? ~skip_q : skip_q;
  assign first  = Invert ? ~first_q : first_q;

  // GROUP GEOMETRY
  fill_t                group_bits;
  logic  [RawWidth-1:0] lane_mask;

  assign group_bits = Invert ? ~group_bits_q : group_bits_q;
  assign lane_mask  = (width >= 6'd32) ? '1 : ~({RawWidth{1'b1}} << width);

  // LANE EXTRACTION
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lanes_o[lane] = RawWidth'(buffer >> (ShiftWidth'(lane) * ShiftWidth'(width))) & lane_mask;
    end
  end

  // BUFFER UPDATE
  fill_t                   fill_after_pop;
  buffer_t                 buffer_after_pop;
  buffer_t                 inserted;
  buffer_t                 buffer_d;
  fill_t                   fill_d;
  logic    [          5:0] width_d;
  logic    [SkipWidth-1:0] skip_d;
  logic                    first_d;
  fill_t                   group_bits_d;

  // Both outcomes of the pop are summed before the pop selects, because the
  // pop decision arrives late and drives the whole buffer.
  fill_t                   fill_popped;
  fill_t                   push_bits;
  fill_t                   fill_pushed;
  fill_t                   fill_popped_pushed;

  assign fill_popped = fill - group_bits;
  assign fill_after_pop = pop_i ? fill_popped : fill;
  assign push_bits = first ? fill_t'(AxiDataWidth) - fill_t'(skip) : fill_t'(AxiDataWidth);
  assign fill_pushed = fill + push_bits;
  assign fill_popped_pushed = fill_popped + push_bits;
  assign buffer_after_pop = pop_i ? (buffer >> group_bits) : buffer;
  // The beat is shifted into place for both outcomes of the pop as well.
  buffer_t inserted_popped;
  buffer_t inserted_kept;

  assign inserted_popped = BufferWidth'(beat_i) << fill_popped;
  assign inserted_kept = BufferWidth'(beat_i) << fill;
  assign inserted = first
      ? (BufferWidth'(beat_i) >> skip)
      : (pop_i ? inserted_popped : inserted_kept);

  always_comb begin
    buffer_d = buffer_after_pop;
    fill_d = fill_after_pop;
    width_d = width;
    skip_d = skip;
    first_d = first;
    group_bits_d = group_bits;
    if (start_i) begin
      buffer_d = '0;
      fill_d = '0;
      width_d = width_i;
      group_bits_d = fill_t'(width_i) * fill_t'(NumLanes);
      skip_d = {offset_i, 3'b000};
      first_d = 1'b1;
    end else if (push_i) begin
      buffer_d = buffer_after_pop | inserted;
      fill_d   = pop_i ? fill_popped_pushed : fill_pushed;
      first_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= Invert ? '1 : '0;
      fill_q <= Invert ? '1 : '0;
      width_q <= Invert ? '1 : '0;
      skip_q <= Invert ? '1 : '0;
      first_q <= Invert ? 1'b1 : 1'b0;
      group_bits_q <= Invert ? '1 : '0;
    end else begin
      buffer_q <= Invert ? ~buffer_d : buffer_d;
      fill_q <= Invert ? ~fill_d : fill_d;
      width_q <= Invert ? ~width_d : width_d;
      skip_q <= Invert ? ~skip_d : skip_d;
      first_q <= Invert ? ~first_d : first_d;
      group_bits_q <= Invert ? ~group_bits_d : group_bits_d;
    end
  end

  assign fill_o       = fill;
  assign group_bits_o = group_bits;

  // ASSERTIONS
  // Only the primary copy is checked, because a fault in the inverted copy is
  // an event the compare must report, not a design error.
  if (!Invert) begin : gen_checks
    `OND_ASSERT(UnpackPopHasGroup, pop_i |-> (fill >= group_bits))
    `OND_ASSERT(UnpackPushFits, push_i |-> (fill_after_pop <= fill_t'(AxiDataWidth)))
    `OND_ASSERT(UnpackFirstEmpty, (first && !start_i) |-> (fill == '0) && !pop_i)
    `OND_ASSERT(UnpackGroupBitsFollowWidth, group_bits == fill_t'(width) * fill_t'(NumLanes))
  end

endmodule
