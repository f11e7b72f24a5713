// DMA queue on the common FIFO, with its pointers and count held again and checked
`include "ond_assert.svh"

module ond_dma_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  error_o   // pointer or count copies disagree
);

  localparam int unsigned SlotWidth = $clog2(Depth);
  localparam int unsigned TagWidth = SlotWidth + 1;  // {lap, slot}

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [CountWidth-1:0] count_t;

  if (Depth < 2) begin : gen_depth_error
    $error("ond_dma_queue needs a depth of at least two");
  end

  function automatic tag_t tag_next(tag_t tag);
    if (tag[SlotWidth-1:0] == SlotWidth'(Depth - 1)) begin
      return {~tag[SlotWidth], SlotWidth'(0)};
    end
    return tag + tag_t'(1);
  endfunction

  // POINTER AND COUNT COPIES (inverted)
  // Each entry is stored with the tag that the write copy gives it, so a
  // read pointer or write pointer of the FIFO that strays from its copy
  // shows as a head tag that differs from the read copy. The lap bit makes
  // a stale entry from an earlier pass differ too.
  tag_t   read_ptr_copy_q;
  tag_t   write_ptr_copy_q;
  count_t count_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_copy_q  <= '1;
      write_ptr_copy_q <= '1;
      count_copy_q     <= '1;
    end else if (clear_i) begin
      read_ptr_copy_q  <= '1;
      write_ptr_copy_q <= '1;
      count_copy_q     <= '1;
    end else begin
      if (push_i) begin
        write_ptr_copy_q <= ~tag_next(~write_ptr_copy_q);
      end
      if (pop_i) begin
        read_ptr_copy_q <= ~tag_next(~read_ptr_copy_q);
      end
      count_copy_q <= ~(~count_copy_q + count_t'(push_i) - count_t'(pop_i));
    end
  end

  // STORAGE
  // From a depth of three the head is held in a register in front of a FIFO
  // one entry shorter, so that the check and whatever reads the head start
  // from a flop rather than from the FIFO read select. Occupancy and latency
  // are those of a plain FIFO of the full depth.
  logic [TagWidth+Width-1:0] entry_in;
  tag_t                      head_tag;

  assign entry_in = {~write_ptr_copy_q, data_i};

  if (Depth >= 3) begin : gen_head_register
    // The FIFO behind the head is rounded up to a power of two, so that no
    // pointer value reads past its storage. It never holds more than
    // Depth - 1 entries.
    localparam int unsigned InnerDepth = 1 << $clog2(Depth - 1);

    logic [      TagWidth+Width-1:0] head_q;
    logic                            head_valid_q;
    logic [      TagWidth+Width-1:0] inner_head;
    logic                            inner_empty;
    logic                            inner_full;
    logic [$clog2(InnerDepth+1)-1:0] inner_count;
    logic                            head_free;
    logic                            inner_push;
    logic                            inner_pop;
    logic                            head_load_direct;

    assign head_free        = !head_valid_q || pop_i;
    assign inner_pop        = head_free && !inner_empty;
    assign head_load_direct = head_free && inner_empty && push_i;
    assign inner_push       = push_i && !head_load_direct;

    ond_fifo #(
        .Width(TagWidth + Width),
        .Depth(InnerDepth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .push_i (inner_push),
        .data_i (entry_in),
        .pop_i  (inner_pop),
        .data_o (inner_head),
        .empty_o(inner_empty),
        .full_o (inner_full),
        .count_o(inner_count)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
      end else if (clear_i) begin
        head_valid_q <= 1'b0;
      end else if (head_free) begin
        head_valid_q <= !inner_empty || push_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (inner_pop) begin
        head_q <= inner_head;
      end else if (head_load_direct) begin
        head_q <= entry_in;
      end
    end

    assign {head_tag, data_o} = head_q;
    assign empty_o = !head_valid_q;
    assign count_o = count_t'(inner_count) + count_t'(head_valid_q);
    assign full_o = (count_o == count_t'(Depth));

    `OND_ASSERT(QueueHeadFilledFirst, inner_empty || head_valid_q)
    `OND_ASSERT(QueueInnerNoOverflow, !(inner_push && inner_full && !inner_pop))
    `OND_ASSERT(QueueInnerBounded, inner_count <= ($clog2(InnerDepth + 1))'(Depth - 1))
  end else begin : gen_plain
    ond_fifo #(
        .Width(TagWidth + Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .push_i (push_i),
        .data_i (entry_in),
        .pop_i  (pop_i),
        .data_o ({head_tag, data_o}),
        .empty_o(empty_o),
        .full_o (full_o),
        .count_o(count_o)
    );
  end

  // CHECK
  logic count_error;

  if ((1 << CountWidth) - 1 > Depth) begin : gen_count_range
    assign count_error = (count_o > count_t'(Depth));
  end else begin : gen_no_count_range
    assign count_error = 1'b0;
  end

  assign error_o = (!empty_o && (head_tag != ~read_ptr_copy_q)) || (count_o != ~count_copy_q)
      || count_error;

  // ASSERTIONS
  // The copies are not asserted equal, because a flip of either is an event
  // the check must report, not a design error.
  `OND_ASSERT(QueueNoOverflow, !(push_i && full_o && !pop_i))
  `OND_ASSERT(QueueNoUnderflow, !(pop_i && empty_o))

endmodule
