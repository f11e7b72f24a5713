module ond_host_props
  import ond_pkg::*;
#(
    parameter  int unsigned RingCount  = NumRings,
    parameter  int unsigned IndexWidth = 16,
    localparam int unsigned RingWidth  = (RingCount > 1) ? $clog2(RingCount) : 1,
    localparam int unsigned SizeWidth  = 4
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         job_valid_i,
    input logic                                         job_ready_i,
    input job_t                                         job_i,
    input logic                                         job_retry_i,
    input logic                                         result_valid_i,
    input job_result_t                                  result_i,
    input logic        [ RingCount-1:0][IndexWidth-1:0] ring_prod_i,
    input logic        [ RingCount-1:0][IndexWidth-1:0] ring_cons_i,
    input logic                                         fetch_error_i,
    input logic        [ RingWidth-1:0]                 fetch_ring_i,
    input logic        [IndexWidth-1:0]                 fetch_index_i,
    input logic                                         rec_done_i,
    input logic                                         rec_last_i,
    input logic        [           1:0]                 rec_ring_i,
    input logic        [          15:0]                 rec_index_i,
    input logic                                         stop_i,
    input logic                                         fatal_i,
    input logic        [ RingCount-1:0]                 ring_enable_i,
    input logic        [ RingCount-1:0]                 ring_halted_i,
    input logic        [ RingCount-1:0]                 ring_discard_i,
    input addr_t       [ RingCount-1:0]                 ring_base_i,
    input logic        [ RingCount-1:0][ SizeWidth-1:0] ring_size_i,
    input logic                                         desc_req_valid_i,
    input logic                                         desc_req_ready_i,
    input addr_t                                        desc_req_addr_i,
    input logic                                         desc_fault_i,
    input logic                                         offer_i,
    input logic                                         fetch_failed_i,
    input logic                                         fetch_dropped_i,
    input logic                                         fetch_final_i
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [RingWidth-1:0] ring_id_t;

  // ENTRY COUNTERS
  // taken_q[r] counts the entries of ring r handed to the sequencer with
  // attempt 0 or closed by a fetch error record.
  logic     [RingCount-1:0][IndexWidth-1:0] taken_q;
  logic                                     handed;
  logic                                     handed_first;
  ring_id_t                                 job_ring;
  index_t                                   job_index;
  ring_id_t                                 rec_ring;
  index_t                                   rec_index;
  logic                                     retry_armed_q;
  ring_id_t                                 last_ring_q;
  index_t                                   last_index_q;
  logic                                     last_attempt_q;
  logic                                     job_valid_q;
  logic                                     stop_q;
  logic                                     fatal_q;
  logic     [RingCount-1:0]                 ring_open_q;
  logic                                     fetch_accept;
  addr_t                                    fetch_addr_q;
  logic                                     fetch_faulted_q;
  addr_t                                    entry_addr;
  logic     [RingCount-1:0][           1:0] failed_q;  // failed fetches of the next entry

  assign handed = job_valid_i && job_ready_i;
  assign handed_first = handed && !job_i.attempt;
  assign job_ring = ring_id_t'(job_i.ring);
  assign job_index = index_t'(job_i.index);
  assign rec_ring = ring_id_t'(rec_ring_i);
  assign rec_index = index_t'(rec_index_i);
  assign fetch_accept = desc_req_valid_i && desc_req_ready_i;

  // Address of the entry being offered, under the base and size of now
  assign entry_addr = ring_base_i[fetch_ring_i]
      + (addr_t'(fetch_index_i & ~({IndexWidth{1'b1}} << ring_size_i[fetch_ring_i])) << 7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q         <= '0;
      retry_armed_q   <= 1'b0;
      last_ring_q     <= '0;
      last_index_q    <= '0;
      last_attempt_q  <= 1'b0;
      job_valid_q     <= 1'b0;
      stop_q          <= 1'b0;
      fatal_q         <= 1'b0;
      ring_open_q     <= '0;
      fetch_addr_q    <= '0;
      fetch_faulted_q <= 1'b0;
      failed_q        <= '0;
    end else begin
      job_valid_q <= job_valid_i;
      stop_q      <= stop_i;
      fatal_q     <= fatal_i;
      ring_open_q <= ring_enable_i & ~ring_halted_i & ~ring_discard_i;

      if (fetch_accept) begin
        fetch_addr_q    <= desc_req_addr_i;
        fetch_faulted_q <= desc_fault_i;
      end else if (desc_fault_i) begin
        fetch_faulted_q <= 1'b1;
      end

      for (int unsigned ring = 0; ring < RingCount; ring++) begin
        taken_q[ring] <= taken_q[ring]
            + index_t'(handed_first && (job_ring == ring_id_t'(ring)))
            + index_t'(fetch_error_i && (fetch_ring_i == ring_id_t'(ring)));
      end

      // The count restarts when the entry is offered or closed, on a base or
      // size write, and when its waiting descriptor is dropped
      for (int unsigned ring = 0; ring < RingCount; ring++) begin
        if (ring_discard_i[ring] || ((offer_i || fetch_error_i || fetch_dropped_i)
            && (fetch_ring_i == ring_id_t'(ring)))) begin
          failed_q[ring] <= '0;
        end else if (fetch_failed_i && (fetch_ring_i == ring_id_t'(ring))
                     && (failed_q[ring] != 2'd3)) begin
          failed_q[ring] <= failed_q[ring] + 2'd1;
        end
      end

      if (handed) begin
        last_ring_q    <= job_ring;
        last_index_q   <= job_index;
        last_attempt_q <= job_i.attempt;
        retry_armed_q  <= 1'b0;
      end else if (result_valid_i && job_retry_i && !last_attempt_q
                   && (result_i.error == ErrFault) && result_i.retry_allowed) begin
        retry_armed_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  // Entries are taken in index order, so none is skipped or taken twice
  EntryInOrder :
  assert property (@(posedge clk_i) !rst_ni || !handed_first || (job_index == taken_q[job_ring]))
  else $error("ring property EntryInOrder failed");

  FetchErrorInOrder :
  assert property (@(posedge clk_i)
      !rst_ni || !fetch_error_i || (fetch_index_i == taken_q[fetch_ring_i]))
  else $error("ring property FetchErrorInOrder failed");

  // A taken entry lies between the consumer and the producer index
  EntryBelowProducer :
  assert property (@(posedge clk_i)
      !rst_ni || !handed_first
      || ((job_index - ring_cons_i[job_ring]) < (ring_prod_i[job_ring] - ring_cons_i[job_ring])))
  else $error("ring property EntryBelowProducer failed");

  // Attempt 1 repeats the entry just run, only after a fault it may retry
  RetryOfSameEntry :
  assert property (@(posedge clk_i)
      !rst_ni || !(handed && job_i.attempt)
      || (retry_armed_q && (job_ring == last_ring_q) && (job_index == last_index_q)))
  else $error("ring property RetryOfSameEntry failed");

  RetryGoesFirst :
  assert property (@(posedge clk_i) !rst_ni || !(handed && retry_armed_q) || job_i.attempt)
  else $error("ring property RetryGoesFirst failed");

  // A job is offered only if STOP and FATAL were clear the cycle before, and
  // a new entry only if its ring was open then
  OfferAllowed :
  assert property (@(posedge clk_i)
      !rst_ni || !(job_valid_i && !job_valid_q)
      || (!stop_q && !fatal_q && (job_i.attempt || ring_open_q[job_ring])))
  else $error("ring property OfferAllowed failed");

  // The consumer index passes an entry only by its final record, in order
  FinalRecordInOrder :
  assert property (@(posedge clk_i)
      !rst_ni || !(rec_done_i && rec_last_i) || (rec_index == ring_cons_i[rec_ring]))
  else $error("ring property FinalRecordInOrder failed");

  FinalRecordOfTakenEntry :
  assert property (@(posedge clk_i)
      !rst_ni || !(rec_done_i && rec_last_i) || (taken_q[rec_ring] != ring_cons_i[rec_ring]))
  else $error("ring property FinalRecordOfTakenEntry failed");

  // The descriptor offered was fetched from its own entry, and its fetch
  // saw no DMA detection
  OfferedFromEntry :
  assert property (@(posedge clk_i) !rst_ni || !offer_i || (fetch_addr_q == entry_addr))
  else $error("ring property OfferedFromEntry failed");

  FaultyFetchNotOffered :
  assert property (@(posedge clk_i) !rst_ni || !offer_i || !fetch_faulted_q)
  else $error("ring property FaultyFetchNotOffered failed");

  // An entry fails at most two fetches in a row, and the second failure
  // closes it with a FETCH_FAULT record
  FetchFailsAtMostTwice :
  assert property (@(posedge clk_i)
      !rst_ni || !fetch_failed_i || (failed_q[fetch_ring_i] < 2'd2))
  else $error("ring property FetchFailsAtMostTwice failed");

  FetchFaultAfterTwo :
  assert property (@(posedge clk_i)
      !rst_ni || !(fetch_error_i && fetch_final_i) || (failed_q[fetch_ring_i] == 2'd2))
  else $error("ring property FetchFaultAfterTwo failed");

endmodule
