// Synchronous FIFO in flops with registered full and empty
module ond_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter bit ClearStorage = 1'b0,  // clear and reset also zero every entry
    localparam int unsigned PtrWidth = $clog2(Depth),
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
    output logic [CountWidth-1:0] count_o
);

  `include "ond_assert.svh"

  logic [     Depth-1:0][Width-1:0] storage_q;
  logic [  PtrWidth-1:0]            read_ptr_q;
  logic [  PtrWidth-1:0]            write_ptr_q;
  logic [CountWidth-1:0]            count_q;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == PtrWidth'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == PtrWidth'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // STORAGE
  // Entries that hold masks or secrets are zeroed by a clear as well, so no
  // unused value stays behind the reset pointers.
  if (ClearStorage) begin : gen_clear_storage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        storage_q <= '0;
      end else if (clear_i) begin
        storage_q <= '0;
      end else if (push_i) begin
        storage_q[write_ptr_q] <= data_i;
      end
    end

    `OND_ASSERT(FifoClearZeroes, clear_i |=> (storage_q == '0))
  end else begin : gen_keep_storage
    always_ff @(posedge clk_i) begin
      if (push_i) begin
        storage_q[write_ptr_q] <= data_i;
      end
    end
  end

  assign data_o  = storage_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  `OND_ASSERT(FifoNoOverflow, !(push_i && full_o && !pop_i))
  `OND_ASSERT(FifoNoUnderflow, !(pop_i && empty_o))

endmodule
