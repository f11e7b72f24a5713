// One copy of the DMA burst address and length generator
`include "ond_assert.svh"

module ond_dma_burst
  import ond_pkg::*;
#(
    parameter bit Invert = 1'b0,  // hold every register inverted
    localparam int unsigned BitCountWidth = PosWidth + 1 + 6,
    localparam int unsigned ByteCountWidth = BitCountWidth - 3,
    localparam int unsigned BeatCountWidth = ByteCountWidth - LogBeatBytes + 1,
    localparam int unsigned BeatAddrWidth = AxiAddrWidth - LogBeatBytes
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  addr_t                      addr_i,
    input  logic  [               5:0] width_i,
    input  logic  [        PosWidth:0] count_i,
    input  logic                       next_i,
    output logic                       valid_o,
    output logic                       pending_o,  // bursts left or being set up
    output addr_t                      addr_o,
    output logic  [               7:0] len_o,
    output logic  [BeatCountWidth-1:0] beats_o
);

  localparam int unsigned BurstBits = 4;  // 16-beat bursts, aligned
  localparam int unsigned PageBits = 12 - LogBeatBytes;  // beat address within 4 KB
  localparam int unsigned PageNumberWidth = BeatAddrWidth - PageBits;
  localparam int unsigned PageLowWidth = PageNumberWidth / 2;
  localparam int unsigned PageHighWidth = PageNumberWidth - PageLowWidth;

  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [PageLowWidth-1:0] page_low_t;
  typedef logic [PageHighWidth-1:0] page_high_t;
  typedef logic [BitCountWidth-1:0] bit_count_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  // STORED STATE (inverted in the second copy)
  logic        [LogBeatBytes-1:0] offset_q;
  logic        [      PosWidth:0] count_q;
  logic        [             5:0] width_q;
  beat_addr_t                     beat_addr_q;
  beat_count_t                    left_q;
  beat_count_t                    total_q;
  logic                           carry_q;
  logic                           carry_high_q;
  logic                           setup_q;

  logic        [LogBeatBytes-1:0] offset;
  logic        [      PosWidth:0] count;
  logic        [             5:0] width;
  bit_count_t                     bits;
  beat_addr_t                     beat_addr;
  beat_count_t                    left;
  beat_count_t                    total;
  logic                           carry;
  logic                           carry_high;

  assign offset     = Invert ? ~offset_q : offset_q;
  assign count      = Invert ? ~count_q : count_q;
  assign width      = Invert ? ~width_q : width_q;
  assign beat_addr  = Invert ? ~beat_addr_q : beat_addr_q;
  assign left       = Invert ? ~left_q : left_q;
  assign total      = Invert ? ~total_q : total_q;
  assign carry      = Invert ? ~carry_q : carry_q;
  assign carry_high = Invert ? ~carry_high_q : carry_high_q;

  // SETUP
  logic        [ByteCountWidth:0] end_offset;
  beat_count_t                    beats_needed;

  // The transfer size is multiplied out in the setup cycle from registers,
  // which keeps the multiply off the paths that select the request.
  assign bits = bit_count_t'(count) * bit_count_t'(width);
  assign end_offset = (ByteCountWidth + 1)'(offset)
      + (ByteCountWidth + 1)'(bits >> 3) - (ByteCountWidth + 1)'(1);
  assign beats_needed = BeatCountWidth'(end_offset >> LogBeatBytes) + BeatCountWidth'(1);

  // BURST SPLIT
  // Bursts after the first start on a 16-beat boundary, so none crosses 4 KB.
  // The step into the next page is taken a cycle later from a registered
  // carry, to keep the page number increment off the burst address path. The
  // upper half of the page number steps one more cycle later, again from a
  // registered carry, because a full-width increment misses the clock.
  logic        [BurstBits-1:0] room;
  beat_count_t                 len;
  logic        [ PageBits-1:0] in_page_next;
  logic                        page_wrap;
  page_low_t                   page_low_next;
  logic                        page_low_wrap;
  page_high_t                  page_high_next;

  assign room = ~beat_addr[BurstBits-1:0];
  assign len = ((left - BeatCountWidth'(1)) < BeatCountWidth'(room))
      ? left - BeatCountWidth'(1)
      : BeatCountWidth'(room);
  assign {page_wrap, in_page_next} = {1'b0, beat_addr[PageBits-1:BurstBits], {BurstBits{1'b0}}}
      + (PageBits + 1)'(1 << BurstBits);
  assign {page_low_wrap, page_low_next} = {1'b0, beat_addr[PageBits+:PageLowWidth]}
      + (PageLowWidth + 1)'(1);
  assign page_high_next = beat_addr[BeatAddrWidth-1-:PageHighWidth] + page_high_t'(1);

  // REGISTERS
  logic [LogBeatBytes-1:0] offset_d;
  logic [PosWidth:0] count_d;
  logic [5:0] width_d;
  beat_addr_t beat_addr_d;
  beat_count_t left_d;
  beat_count_t total_d;
  logic carry_d;
  logic carry_high_d;

  always_comb begin
    offset_d     = offset;
    count_d      = count;
    width_d      = width;
    beat_addr_d  = beat_addr;
    left_d       = left;
    total_d      = total;
    carry_d      = 1'b0;
    carry_high_d = 1'b0;
    if (start_i) begin
      offset_d    = addr_i[LogBeatBytes-1:0];
      count_d     = count_i;
      width_d     = width_i;
      beat_addr_d = addr_i[AxiAddrWidth-1:LogBeatBytes];
      left_d      = '0;
    end else if (setup_q) begin
      left_d  = beats_needed;
      total_d = beats_needed;
    end else if (carry_high) begin
      beat_addr_d[BeatAddrWidth-1-:PageHighWidth] = page_high_next;
    end else if (carry) begin
      beat_addr_d[PageBits+:PageLowWidth] = page_low_next;
      carry_high_d = page_low_wrap;
    end else if (next_i) begin
      beat_addr_d[PageBits-1:0] = in_page_next;
      carry_d                   = page_wrap;
      left_d                    = left - len - BeatCountWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q     <= Invert ? '1 : '0;
      count_q      <= Invert ? '1 : '0;
      width_q      <= Invert ? '1 : '0;
      beat_addr_q  <= Invert ? '1 : '0;
      left_q       <= Invert ? '1 : '0;
      total_q      <= Invert ? '1 : '0;
      carry_q      <= Invert ? 1'b1 : 1'b0;
      carry_high_q <= Invert ? 1'b1 : 1'b0;
      setup_q      <= 1'b0;
    end else begin
      offset_q     <= Invert ? ~offset_d : offset_d;
      count_q      <= Invert ? ~count_d : count_d;
      width_q      <= Invert ? ~width_d : width_d;
      beat_addr_q  <= Invert ? ~beat_addr_d : beat_addr_d;
      left_q       <= Invert ? ~left_d : left_d;
      total_q      <= Invert ? ~total_d : total_d;
      carry_q      <= Invert ? ~carry_d : carry_d;
      carry_high_q <= Invert ? ~carry_high_d : carry_high_d;
      setup_q      <= start_i;
    end
  end

  // OUTPUTS
  assign valid_o = !setup_q && !carry && !carry_high && (left != '0);
  assign pending_o = setup_q || carry || carry_high || (left != '0);
  assign addr_o = {beat_addr, {LogBeatBytes{1'b0}}};
  assign len_o = 8'(len);
  assign beats_o = total;

  // ASSERTIONS
  // Only the primary copy is checked, because a fault in the inverted copy is
  // an event the compare must report, not a design error.
  if (!Invert) begin : gen_checks
    `OND_ASSERT(BurstNextOnlyWhenValid, next_i |-> valid_o)
    `OND_ASSERT(BurstLenInRange, valid_o |-> (len < BeatCountWidth'(16)))
    `OND_ASSERT(BurstNoStartWhileSetup, start_i |-> !setup_q)
  end

endmodule
