// Recovery timers and controls: scrub, drain wait, write block, DMA abort
module ond_seq_recover
  import ond_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       enter_i,
    input  logic       recovering_i,
    input  logic       result_i,
    input  logic       accept_i,
    input  logic [7:0] dst_mask_i,
    output logic       scrub_valid_o,
    output logic [7:0] scrub_slots_o,
    output logic       flush_o,         // clears both address generators
    output logic       block_writes_o,  // until the next job
    output logic       dma_abort_o,
    output logic       drained_o        // lanes empty and scrub under way
);

  `include "ond_assert.svh"

  localparam int unsigned RecoverWait = WriteDelay + 1;
  localparam int unsigned RecoverWidth = $clog2(RecoverWait + 1);
  localparam int unsigned ScrubSettle = 2;

  logic [RecoverWidth-1:0] count_q;
  logic [             1:0] settle_q;
  logic                    scrub_valid_q;
  logic [             7:0] scrub_slots_q;
  logic                    flush_q;
  logic                    block_writes_q;
  logic                    dma_abort_q;

  // The DMA takes the abort as a pulse and reports idle once it has drained.
  // The scrub busy flag is trusted only ScrubSettle cycles after the request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      settle_q       <= '0;
      scrub_valid_q  <= 1'b0;
      scrub_slots_q  <= '0;
      flush_q        <= 1'b0;
      block_writes_q <= 1'b0;
      dma_abort_q    <= 1'b0;
    end else begin
      scrub_valid_q <= 1'b0;
      dma_abort_q   <= 1'b0;
      if (enter_i) begin
        count_q        <= '0;
        settle_q       <= 2'(ScrubSettle);
        scrub_valid_q  <= (dst_mask_i != '0);
        scrub_slots_q  <= dst_mask_i;
        flush_q        <= 1'b1;
        block_writes_q <= 1'b1;
        dma_abort_q    <= 1'b1;
      end else if (recovering_i) begin
        if (count_q != RecoverWidth'(RecoverWait)) begin
          count_q <= count_q + RecoverWidth'(1);
        end
        if (settle_q != '0) begin
          settle_q <= settle_q - 2'd1;
        end
      end
      if (result_i) begin
        flush_q <= 1'b0;
      end
      if (accept_i) begin
        block_writes_q <= 1'b0;
      end
    end
  end

  assign scrub_valid_o  = scrub_valid_q;
  assign scrub_slots_o  = scrub_slots_q;
  assign flush_o        = flush_q;
  assign block_writes_o = block_writes_q;
  assign dma_abort_o    = dma_abort_q;
  assign drained_o      = (settle_q == '0) && (count_q == RecoverWidth'(RecoverWait));

  // ASSERTIONS
  `OND_ASSERT(RecoverEnterOnce, enter_i |-> !recovering_i)
  `OND_ASSERT(RecoverFlushWhileRecovering, recovering_i |-> flush_q && block_writes_q)
  `OND_ASSERT_KNOWN(RecoverKnown, 1'b1, {flush_q, block_writes_q, dma_abort_q})

endmodule
