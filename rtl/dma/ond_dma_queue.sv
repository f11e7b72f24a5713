// DMA queue in flops whose pointers and count are held twice and checked
`include "ond_assert.svh"

module ond_dma_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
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

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + ptr_t'(1);
  endfunction

  // POINTERS (second copy inverted)
  // Storage is rounded up to a power of two so that no pointer value reads
  // past its end.
  logic   [(1<<PtrWidth)-1:0][Width-1:0] storage_q;
  ptr_t                                  read_ptr_q;
  ptr_t                                  write_ptr_q;
  count_t                                count_q;
  ptr_t                                  read_ptr_copy_q;
  ptr_t                                  write_ptr_copy_q;
  count_t                                count_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q       <= '0;
      write_ptr_q      <= '0;
      count_q          <= '0;
      read_ptr_copy_q  <= '1;
      write_ptr_copy_q <= '1;
      count_copy_q     <= '1;
    end else if (clear_i) begin
      read_ptr_q       <= '0;
      write_ptr_q      <= '0;
      count_q          <= '0;
      read_ptr_copy_q  <= '1;
      write_ptr_copy_q <= '1;
      count_copy_q     <= '1;
    end else begin
      if (push_i) begin
        write_ptr_q      <= ptr_next(write_ptr_q);
        write_ptr_copy_q <= ~ptr_next(~write_ptr_copy_q);
      end
      if (pop_i) begin
        read_ptr_q      <= ptr_next(read_ptr_q);
        read_ptr_copy_q <= ~ptr_next(~read_ptr_copy_q);
      end
      count_q      <= count_q + count_t'(push_i) - count_t'(pop_i);
      count_copy_q <= ~(~count_copy_q + count_t'(push_i) - count_t'(pop_i));
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  // CHECK
  // With a power-of-two depth the pointer distance must also match the count.
  logic distance_error;

  if ((1 << PtrWidth) == Depth && Depth > 1) begin : gen_distance
    assign distance_error = (ptr_t'(write_ptr_q - read_ptr_q) != ptr_t'(count_q));
  end else begin : gen_no_distance
    assign distance_error = 1'b0;
  end

  logic count_error;

  if ((1 << CountWidth) - 1 > Depth) begin : gen_count_range
    assign count_error = (count_q > count_t'(Depth));
  end else begin : gen_no_count_range
    assign count_error = 1'b0;
  end

  assign error_o = (read_ptr_q != ~read_ptr_copy_q) || (write_ptr_q != ~write_ptr_copy_q)
      || (count_q != ~count_copy_q) || distance_error || count_error;

  assign data_o = storage_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o = (count_q == count_t'(Depth));
  assign count_o = count_q;

  // ASSERTIONS
  // The copies are not asserted equal, because a flip of either is an event
  // the check must report, not a design error.
  `OND_ASSERT(QueueNoOverflow, !(push_i && full_o && !pop_i))
  `OND_ASSERT(QueueNoUnderflow, !(pop_i && empty_o))

endmodule
