// Ring scheduling, descriptor prefetch, job hand-over and completion records
module ond_ring_mgr
  import ond_pkg::*;
#(
    parameter  int unsigned RingCount   = NumRings,
    parameter  int unsigned IndexWidth  = 16,
    parameter  int unsigned RecordDepth = 4,
    parameter  int unsigned DataWidth   = AxiDataWidth,
    localparam int unsigned RingWidth   = (RingCount > 1) ? $clog2(RingCount) : 1,
    localparam int unsigned SizeWidth   = 4
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // ring registers
    input  addr_t       [ RingCount-1:0]                 ring_base_i,
    input  logic        [ RingCount-1:0][ SizeWidth-1:0] ring_size_i,
    input  logic        [ RingCount-1:0][IndexWidth-1:0] ring_prod_i,
    input  logic        [ RingCount-1:0]                 ring_enable_i,
    input  logic        [ RingCount-1:0]                 ring_halt_on_error_i,
    input  logic        [ RingCount-1:0]                 ring_retry_i,
    input  logic        [ RingCount-1:0][           7:0] ring_slot_mask_i,
    input  logic        [ RingCount-1:0][   NumSets-1:0] ring_set_mask_i,
    input  logic        [ RingCount-1:0]                 ring_discard_i,
    input  logic        [ RingCount-1:0]                 ring_halt_clear_i,
    output logic        [ RingCount-1:0][IndexWidth-1:0] ring_cons_o,
    output logic        [ RingCount-1:0]                 ring_halted_o,
    // completion ring and global control
    input  logic                                         stop_i,
    input  logic                                         clear_fatal_i,
    input  addr_t                                        cpl_base_i,
    input  logic        [ SizeWidth-1:0]                 cpl_size_i,
    input  logic        [IndexWidth-1:0]                 cpl_cons_i,
    output logic        [IndexWidth-1:0]                 cpl_prod_o,
    output logic                                         fatal_o,
    output record_t                                      fatal_record_o,
    output logic                                         record_written_o,
    output logic                                         halt_event_o,
    output logic                                         fatal_event_o,
    output logic                                         busy_o,
    output logic                                         fetch_fault_o,
    // descriptor fetch
    output logic                                         desc_req_valid_o,
    input  logic                                         desc_req_ready_i,
    output addr_t                                        desc_req_addr_o,
    input  logic                                         desc_rsp_valid_i,
    input  logic        [ DataWidth-1:0]                 desc_rsp_data_i,
    input  logic                                         desc_rsp_last_i,
    input  logic        [           1:0]                 desc_rsp_resp_i,
    input  logic                                         desc_fault_i,
    // completion record writes
    output logic                                         rec_req_valid_o,
    input  logic                                         rec_req_ready_i,
    output addr_t                                        rec_req_addr_o,
    output record_t                                      rec_req_data_o,
    input  logic                                         rec_done_i,
    input  logic        [           1:0]                 rec_done_resp_i,
    // jobs and their results
    output logic                                         job_valid_o,
    input  logic                                         job_ready_i,
    output job_t                                         job_o,
    output job_parity_t                                  job_parity_o,
    output logic                                         job_fault_o,     // record field copies disagree
    input  logic                                         result_valid_i,
    input  job_result_t                                  result_i
);

  `include "ond_assert.svh"

  localparam int unsigned DescBeats = DescriptorBytes * 8 / DataWidth;
  localparam int unsigned BeatWidth = $clog2(DescBeats);
  localparam int unsigned DescWords = DescriptorBytes / 4;
  localparam int unsigned BeatWords = DataWidth / 32;
  localparam int unsigned RecPtrWidth = $clog2(RecordDepth) + 1;
  localparam int unsigned DescShift = $clog2(DescriptorBytes);
  localparam int unsigned RecShift = $clog2(RecordBytes);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [RingWidth-1:0] ring_id_t;
  typedef logic [RecPtrWidth-1:0] rec_ptr_t;

  typedef enum logic [2:0] {
    PfIdle,
    PfAddressLow,
    PfAddressHigh,
    PfRequest,
    PfReceive,
    PfReady
  } pf_state_e;

  typedef struct packed {
    record_t record;
    logic    last;  // final record of its descriptor
  } rec_entry_t;

  // RING STATE
  ring_id_t                                     last_served_q;
  logic       [  RingCount-1:0][IndexWidth-1:0] issue_index_q;
  logic       [  RingCount-1:0][IndexWidth-1:0] cons_q;
  logic       [  RingCount-1:0]                 halted_q;
  logic       [  RingCount-1:0]                 halt_set;
  logic                                         fatal_q;

  // PREFETCH BUFFER
  pf_state_e                                    pf_state_q;
  ring_id_t                                     pf_ring_q;
  index_t                                       pf_index_q;
  addr_t                                        pf_addr_q;
  logic                                         pf_carry_q;  // out of address bit 31
  logic       [  BeatWidth-1:0]                 pf_beat_q;
  logic       [            1:0]                 pf_resp_q;
  logic                                         pf_stale_q;
  ring_id_t                                     pf_ring_offer_copy_q;  // ring of the offer decision
  ring_id_t                                     pf_ring_addr_copy_q;  // ring of the entry address
  logic                                         pf_owner_parity_q;  // over pf_ring_q and pf_index_q
  logic                                         pf_owner_bad;
  logic                                         pf_final_q;  // second failed fetch, record owed
  detector_e                                    pf_detector_q;
  logic       [  RingCount-1:0]                 fail_once_q;  // next entry has failed one fetch
  logic                                         pf_fail;
  logic                                         pf_second;
  logic                                         pf_dropped;
  logic       [  DescBeats-1:0][ DataWidth-1:0] pf_data_q;
  logic       [  DescWords-1:0]                 pf_parity_q;  // even parity per 32-bit word
  logic                                         pf_fault_q;  // DMA detection in this fetch
  logic                                         pf_parity_bad;
  logic                                         pf_discard_fault;
  logic                                         pf_fetching;
  logic                                         pf_drop;

  // CURRENT JOB
  job_t                                         job_q;
  job_parity_t                                  job_parity_q;
  logic                                         job_valid_q;
  logic                                         job_active_q;  // offered and not yet finished
  logic                                         job_retry_q;  // two completion entries held
  logic                                         retry_pending_q;
  ring_id_t                                     job_ring;
  index_t                                       job_index;
  logic       [           15:0]                 job_tag;
  logic                                         job_attempt;
  logic                                         handover_fault;
  logic                                         scrub_ready;
  logic                                         scrub_repair;
  logic       [  DescWords-1:0][          31:0] scrub_words;
  logic       [  DescWords-1:0]                 scrub_parity;
  logic       [            7:0]                 scrub_slot_mask;
  logic       [    NumSets-1:0]                 scrub_set_mask;
  logic                                         scrub_masks_parity;
  logic                                         scrub_fail;

  // COMPLETION RING
  index_t                                       cpl_claim_q;  // entries reserved
  index_t                                       cpl_issue_q;  // entries given an address
  index_t                                       cpl_prod_q;  // entries written
  index_t                                       cpl_used;
  logic       [   IndexWidth:0]                 cpl_capacity;
  logic                                         room_one_q;
  logic                                         room_two_q;

  // RECORD BUFFER
  rec_entry_t [RecordDepth-1:0]                 rec_buf_q;
  rec_ptr_t                                     rec_push_ptr_q;
  rec_ptr_t                                     rec_issue_ptr_q;
  rec_ptr_t                                     rec_done_ptr_q;
  rec_ptr_t                                     rec_count;
  logic                                         rec_out_valid_q;
  addr_t                                        rec_out_addr_q;
  record_t                                      rec_out_q;
  rec_entry_t                                   rec_done_entry;

  // DECISIONS
  logic       [  RingCount-1:0]                 ring_has_work;
  logic                                         select_valid;
  ring_id_t                                     select_ring;
  logic                                         pf_need_two;
  logic                                         offer_new;
  logic                                         offer_retry;
  logic                                         fetch_error_done;
  logic                                         retry_now;
  rec_entry_t                                   result_entry;
  rec_entry_t                                   fetch_error_entry;
  logic                                         rec_push;
  rec_entry_t                                   rec_push_entry;
  logic                                         rec_load;
  logic                                         rec_high_ready;  // upper base bits unchanged
  logic                                         claim_release;
  index_t                                       claim_kept;
  index_t                                       claim_one;
  index_t                                       claim_two;
  logic                                         fatal_set;

  // Index modulo the ring size
  function automatic index_t wrap(index_t index, logic [SizeWidth-1:0] log_size);
    return index & ~({IndexWidth{1'b1}} << log_size);
  endfunction

  // ROUND ROBIN
  always_comb begin
    for (int unsigned ring = 0; ring < RingCount; ring++) begin
      ring_has_work[ring] = ring_enable_i[ring] && !halted_q[ring] && !ring_discard_i[ring]
          && (issue_index_q[ring] != ring_prod_i[ring]);
    end
  end

  always_comb begin
    ring_id_t candidate;
    select_valid = 1'b0;
    select_ring  = last_served_q;
    for (int unsigned offset = RingCount; offset >= 1; offset--) begin
      candidate = last_served_q + ring_id_t'(offset);
      if (ring_has_work[candidate]) begin
        select_valid = 1'b1;
        select_ring  = candidate;
      end
    end
  end

  // COMPLETION ROOM
  assign cpl_used = cpl_claim_q - cpl_cons_i;
  assign cpl_capacity = (IndexWidth + 1)'(1) << cpl_size_i;
  assign rec_count = rec_push_ptr_q - rec_done_ptr_q;
  assign pf_need_two = ring_retry_i[pf_ring_offer_copy_q];

  // HAND-OVER
  // A descriptor is dropped while it waits if its ring loses its enable or
  // halts, or on a base or size write, STOP or FATAL; it is fetched again.
  assign pf_drop = pf_stale_q || !ring_enable_i[pf_ring_offer_copy_q]
      || halted_q[pf_ring_offer_copy_q] || ring_discard_i[pf_ring_offer_copy_q] || stop_i || fatal_q;

  // HELD DESCRIPTOR CHECK
  // The parity compare is combinational on purpose: a flip in the cycle of
  // the hand-over must still stop the copy into the job register.
  always_comb begin
    logic [DescWords-1:0][31:0] words;
    words = pf_data_q;
    pf_parity_bad = 1'b0;
    for (int unsigned word = 0; word < DescWords; word++) begin
      pf_parity_bad |= (^words[word]) != pf_parity_q[word];
    end
  end

  // The ring select is held three times and the index once, under one
  // parity bit, and every copy is compared while the descriptor waits
  assign pf_owner_bad = ((^{pf_ring_q, pf_index_q}) != pf_owner_parity_q)
      || (pf_ring_offer_copy_q != pf_ring_q) || (pf_ring_addr_copy_q != pf_ring_q);

  // FAILED FETCHES
  // A failed fetch is discarded and fetched again, once. The second failure
  // of the same entry keeps the descriptor for a FETCH_FAULT record. A
  // mismatch of the ring or index copies leaves the entry in doubt, so it is
  // discarded without being counted and never turns into a record.
  assign pf_fail = (pf_state_q == PfReady)
      && (pf_owner_bad || (!pf_final_q && (pf_fault_q || pf_parity_bad)));
  assign pf_second = pf_fail && !pf_owner_bad && fail_once_q[pf_ring_q];
  assign pf_discard_fault = pf_fail && !pf_second;
  assign pf_dropped = (pf_state_q == PfReady) && pf_drop;

  assign offer_new = (pf_state_q == PfReady) && !pf_drop && !pf_fail && !pf_final_q
      && !pf_resp_q[1] && !job_active_q && job_ready_i && (rec_count < rec_ptr_t'(RecordDepth))
      && (pf_need_two ? room_two_q : room_one_q);

  assign offer_retry = retry_pending_q && scrub_ready && !job_valid_q && !stop_i && !fatal_q
      && job_ready_i && (rec_count < rec_ptr_t'(RecordDepth));

  // The fetch error record skips the sequencer but waits for the job
  // boundary. Its record then follows the record of the entry before it on
  // the same ring, so the consumer index never passes a job still running.
  assign fetch_error_done = (pf_state_q == PfReady) && !pf_drop && !pf_fail
      && (pf_resp_q[1] || pf_final_q) && !job_active_q && (rec_count < rec_ptr_t'(RecordDepth))
      && room_one_q;

  // RECORDS
  assign retry_now = job_retry_q && !job_attempt && (result_i.error == ErrFault)
      && result_i.retry_allowed;

  always_comb begin
    result_entry = '0;
    result_entry.record.error = result_i.error;
    result_entry.record.detector = result_i.detector;
    result_entry.record.command = result_i.command;
    result_entry.record.partial = result_i.partial;
    result_entry.record.ring = 2'(job_ring);
    result_entry.record.attempt = job_attempt;
    result_entry.record.index = 16'(job_index);
    result_entry.record.tag = job_tag;
    result_entry.record.slots_invalidated = result_i.slots_invalidated;
    result_entry.record.sets_invalidated = result_i.sets_invalidated;
    result_entry.record.ecc_corrected = result_i.ecc_corrected;
    result_entry.record.cycles = result_i.cycles;
    result_entry.last = !retry_now;

    fetch_error_entry = '0;
    if (pf_final_q) begin
      fetch_error_entry.record.error    = ErrFetchFault;
      fetch_error_entry.record.detector = pf_detector_q;
    end else if (pf_resp_q == AxiRespDecErr) begin
      fetch_error_entry.record.error = ErrFetchDecErr;
    end else begin
      fetch_error_entry.record.error = ErrFetchSlvErr;
    end
    fetch_error_entry.record.ring = 2'(pf_ring_q);
    fetch_error_entry.record.index = 16'(pf_index_q);
    fetch_error_entry.record.tag = pf_data_q[0][15:0];
    fetch_error_entry.last = 1'b1;
  end

  assign rec_push = result_valid_i || fetch_error_done;
  assign rec_push_entry = result_valid_i ? result_entry : fetch_error_entry;
  // A record is issued only once the one before it is done. The write side
  // keeps a single open flag for its record, so a second record taken before
  // the first response would lose one done pulse and stall the consumer index.
  assign rec_load = (rec_issue_ptr_q != rec_push_ptr_q) && (rec_issue_ptr_q == rec_done_ptr_q)
      && !rec_out_valid_q && rec_high_ready;
  assign rec_done_entry = rec_buf_q[rec_done_ptr_q[RecPtrWidth-2:0]];

  assign fatal_set = rec_done_i && (rec_done_resp_i inside {AxiRespSlvErr, AxiRespDecErr});

  always_comb begin
    halt_set = '0;
    if (result_valid_i && (result_i.error != ErrNone) && ring_halt_on_error_i[job_ring]) begin
      halt_set[job_ring] = 1'b1;
    end
    // A bus error on the fetch always halts, a fetch fault only on request
    if (fetch_error_done && (!pf_final_q || ring_halt_on_error_i[pf_ring_q])) begin
      halt_set[pf_ring_q] = 1'b1;
    end
  end

  // A result never meets an offer or a fetch error record, which wait for
  // the job to finish. The sums are formed ahead of the late offer decision.
  assign claim_release = result_valid_i && job_retry_q && !job_attempt && !retry_now;
  assign claim_kept = claim_release ? (cpl_claim_q - index_t'(1)) : cpl_claim_q;
  assign claim_one = cpl_claim_q + index_t'(1);
  assign claim_two = cpl_claim_q + index_t'(2);

  // RING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_served_q <= '0;
      issue_index_q <= '0;
      cons_q        <= '0;
      halted_q      <= '0;
      fail_once_q   <= '0;
      fatal_q       <= 1'b0;
    end else begin
      if (offer_new || fetch_error_done) begin
        last_served_q <= pf_ring_q;
      end
      for (int unsigned ring = 0; ring < RingCount; ring++) begin
        if ((offer_new || fetch_error_done) && (pf_ring_q == ring_id_t'(ring))) begin
          issue_index_q[ring] <= issue_index_q[ring] + index_t'(1);
        end
      end

      if (rec_done_i && rec_done_entry.last) begin
        cons_q[rec_done_entry.record.ring[RingWidth-1:0]]
            <= cons_q[rec_done_entry.record.ring[RingWidth-1:0]] + index_t'(1);
      end

      halted_q <= (halted_q & ~ring_halt_clear_i) | halt_set;

      // A base or size write names another descriptor, and a descriptor
      // dropped by a disable, halt, STOP or FATAL is fetched afresh, so the
      // count restarts with either, also when the dropped fetch failed
      for (int unsigned ring = 0; ring < RingCount; ring++) begin
        if (ring_discard_i[ring] || ((offer_new || fetch_error_done || pf_dropped)
            && (pf_ring_q == ring_id_t'(ring)))) begin
          fail_once_q[ring] <= 1'b0;
        end else if (pf_discard_fault && !pf_owner_bad && (pf_ring_q == ring_id_t'(ring))) begin
          fail_once_q[ring] <= 1'b1;
        end
      end

      if (fatal_set) begin
        fatal_q <= 1'b1;
      end else if (clear_fatal_i) begin
        fatal_q <= 1'b0;
      end
    end
  end

  // PREFETCH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_state_q           <= PfIdle;
      pf_ring_q            <= '0;
      pf_ring_offer_copy_q <= '0;
      pf_ring_addr_copy_q  <= '0;
      pf_index_q           <= '0;
      pf_owner_parity_q    <= 1'b0;
      pf_addr_q            <= '0;
      pf_carry_q           <= 1'b0;
      pf_beat_q            <= '0;
      pf_resp_q            <= 2'b00;
      pf_stale_q           <= 1'b0;
      pf_fault_q           <= 1'b0;
      pf_final_q           <= 1'b0;
      pf_detector_q        <= DetNone;
    end else begin
      unique case (pf_state_q)
        PfIdle: begin
          if (select_valid && !stop_i && !fatal_q) begin
            pf_state_q           <= PfAddressLow;
            pf_ring_q            <= select_ring;
            pf_ring_offer_copy_q <= select_ring;
            pf_ring_addr_copy_q  <= select_ring;
            pf_index_q           <= issue_index_q[select_ring];
            pf_owner_parity_q    <= ^{select_ring, issue_index_q[select_ring]};
            pf_beat_q            <= '0;
            pf_resp_q            <= 2'b00;
            pf_stale_q           <= 1'b0;
            pf_fault_q           <= 1'b0;
            pf_final_q           <= 1'b0;
            pf_detector_q        <= DetNone;
          end
        end
        // The entry address is added in two halves over two cycles
        PfAddressLow: begin
          pf_state_q <= PfAddressHigh;
          {pf_carry_q, pf_addr_q[31:0]} <= {1'b0, ring_base_i[pf_ring_addr_copy_q][31:0]} + (33'(wrap(
              pf_index_q, ring_size_i[pf_ring_addr_copy_q]
          )) << DescShift);
          pf_stale_q <= pf_drop;
        end
        PfAddressHigh: begin
          pf_state_q <= PfRequest;
          pf_addr_q[63:32] <= ring_base_i[pf_ring_addr_copy_q][63:32] + 32'(pf_carry_q);
          pf_stale_q <= pf_drop;
        end
        PfRequest: begin
          if (desc_req_ready_i) begin
            pf_state_q <= PfReceive;
            pf_fault_q <= desc_fault_i;
          end
          pf_stale_q <= pf_drop;
        end
        PfReceive: begin
          if (desc_fault_i) begin
            pf_fault_q <= 1'b1;
          end
          if (desc_rsp_valid_i) begin
            pf_beat_q <= pf_beat_q + BeatWidth'(1);
            if (desc_rsp_resp_i[1] && !pf_resp_q[1]) begin
              pf_resp_q <= desc_rsp_resp_i;
            end
            if (desc_rsp_last_i) begin
              pf_state_q <= PfReady;
            end
          end
          pf_stale_q <= pf_drop;
        end
        PfReady: begin
          if (pf_drop || pf_discard_fault || offer_new || fetch_error_done) begin
            pf_state_q <= PfIdle;
          end else if (pf_second) begin
            pf_final_q    <= 1'b1;
            pf_detector_q <= pf_fault_q ? DetDma : DetParity;
          end
        end
        default: pf_state_q <= PfIdle;
      endcase
    end
  end

  // Descriptor data and parity carry no reset: they are read only in PfReady
  always_ff @(posedge clk_i) begin
    if ((pf_state_q == PfReceive) && desc_rsp_valid_i) begin
      pf_data_q[pf_beat_q] <= desc_rsp_data_i;
      for (int unsigned word = 0; word < BeatWords; word++) begin
        pf_parity_q[pf_beat_q*BeatWords+word] <= ^desc_rsp_data_i[32*word+:32];
      end
    end
  end

  assign desc_req_valid_o = (pf_state_q == PfRequest);
  assign desc_req_addr_o  = pf_addr_q;

  // JOB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q     <= 1'b0;
      job_active_q    <= 1'b0;
      job_retry_q     <= 1'b0;
      retry_pending_q <= 1'b0;
    end else begin
      if (offer_new) begin
        job_valid_q  <= 1'b1;
        job_active_q <= 1'b1;
        job_retry_q  <= pf_need_two;
      end else if (offer_retry) begin
        job_valid_q     <= 1'b1;
        retry_pending_q <= 1'b0;
      end else if (job_valid_q && job_ready_i) begin
        job_valid_q <= 1'b0;
      end

      if (result_valid_i) begin
        if (retry_now) begin
          retry_pending_q <= 1'b1;
        end else begin
          job_active_q <= 1'b0;
        end
      end
    end
  end

  // HAND-OVER REGISTER
  // The descriptor keeps the word parity of the fetch, which the sequencer
  // takes over with it. Payload carries no reset; job_valid_q qualifies it.
  logic job_restore;

  always_ff @(posedge clk_i) begin
    if (scrub_repair) begin
      job_q.descriptor   <= descriptor_t'(scrub_words);
      job_q.slot_mask    <= scrub_slot_mask;
      job_q.set_mask     <= scrub_set_mask;
      job_parity_q.words <= scrub_parity;
      job_parity_q.masks <= scrub_masks_parity;
    end
    if (offer_new) begin
      job_q.descriptor  <= descriptor_t'(pf_data_q);
      job_q.ring        <= 2'(pf_ring_q);
      job_q.index       <= 16'(pf_index_q);
      job_q.attempt     <= 1'b0;
      job_q.slot_mask   <= ring_slot_mask_i[pf_ring_q];
      job_q.set_mask    <= ring_set_mask_i[pf_ring_q];
      job_parity_q.words <= pf_parity_q;
      job_parity_q.masks <= ^{ring_slot_mask_i[pf_ring_q], ring_set_mask_i[pf_ring_q]};
    end else if (offer_retry) begin
      job_q.attempt <= 1'b1;
    end else if (job_restore) begin
      job_q.ring                  <= 2'(job_ring);
      job_q.index                 <= 16'(job_index);
      job_q.descriptor.header.tag <= job_tag;
      job_q.attempt               <= job_attempt;
    end
  end

  // RECORD FIELD COPY
  ond_ring_handover #(
      .RingWidth (RingWidth),
      .IndexWidth(IndexWidth)
  ) u_handover (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (offer_new),
      .retry_i          (offer_retry),
      .ring_i           (pf_ring_q),
      .index_i          (pf_index_q),
      .tag_i            (pf_data_q[0][15:0]),
      .primary_ring_i   (ring_id_t'(job_q.ring)),
      .primary_index_i  (index_t'(job_q.index)),
      .primary_tag_i    (job_q.descriptor.header.tag),
      .primary_attempt_i(job_q.attempt),
      .ring_o           (job_ring),
      .index_o          (job_index),
      .tag_o            (job_tag),
      .attempt_o        (job_attempt),
      .restore_o        (job_restore),
      .fault_o          (handover_fault)
  );

  // RETRY WORD CHECK
  ond_ring_scrub #(
      .WordCount(DescWords),
      .MaskWidth(8 + NumSets)
  ) u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (offer_new),
      .load_words_i  (pf_data_q),
      .load_masks_i  ({ring_slot_mask_i[pf_ring_q], ring_set_mask_i[pf_ring_q]}),
      .start_i       (result_valid_i && retry_now),
      .offer_i       (offer_retry),
      .words_i       (job_q.descriptor),
      .parity_i      (job_parity_q.words),
      .masks_i       ({job_q.slot_mask, job_q.set_mask}),
      .masks_parity_i(job_parity_q.masks),
      .ready_o       (scrub_ready),
      .repair_o      (scrub_repair),
      .words_o       (scrub_words),
      .parity_o      (scrub_parity),
      .masks_o       ({scrub_slot_mask, scrub_set_mask}),
      .masks_parity_o(scrub_masks_parity),
      .fail_o        (scrub_fail)
  );

  // A retry whose words could not be repaired is failed from the cycle after
  // its accept, when the sequencer holds it, so the detection is charged to
  // the retry and never counted as idle
  assign job_fault_o = handover_fault
      || (scrub_fail && job_active_q && !job_valid_q && !retry_pending_q);

  assign job_valid_o  = job_valid_q;
  assign job_o        = job_q;
  assign job_parity_o = job_parity_q;

  // COMPLETION ROOM FLAGS
  // The room flags lag the claim pointer by a cycle to keep the subtract off
  // the hand-over path. That is safe because two claims are never made in
  // consecutive cycles: a claim empties the prefetch buffer, and the consumer
  // index only ever adds room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_one_q <= 1'b0;
      room_two_q <= 1'b0;
    end else begin
      room_one_q <= ({1'b0, cpl_used} + (IndexWidth + 1)'(1)) <= cpl_capacity;
      room_two_q <= ({1'b0, cpl_used} + (IndexWidth + 1)'(2)) <= cpl_capacity;
    end
  end

  // COMPLETION POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_claim_q <= '0;
      cpl_issue_q <= '0;
      cpl_prod_q  <= '0;
    end else begin
      if (offer_new && pf_need_two) begin
        cpl_claim_q <= claim_two;
      end else if (offer_new || fetch_error_done) begin
        cpl_claim_q <= claim_one;
      end else begin
        cpl_claim_q <= claim_kept;
      end
      if (rec_load) begin
        cpl_issue_q <= cpl_issue_q + index_t'(1);
      end
      if (rec_done_i) begin
        cpl_prod_q <= cpl_prod_q + index_t'(1);
      end
    end
  end

  // RECORD ADDRESS
  // The wrapped offset is added to the low base bits only, and the upper bits
  // are taken as they are or from a register that holds them plus one, picked
  // by the low carry. An increment in the same cycle was folded back into one
  // long carry chain. A record waits a cycle after the upper base bits change,
  // until that register has caught up.
  localparam int unsigned RecLowWidth = IndexWidth + RecShift;
  localparam int unsigned RecHighWidth = AxiAddrWidth - RecLowWidth;

  typedef logic [RecHighWidth-1:0] rec_high_t;

  logic      [RecLowWidth:0] rec_low_addr;
  rec_high_t                 rec_high_addr;
  rec_high_t                 rec_high_seen_q;  // upper base bits behind rec_high_next_q
  rec_high_t                 rec_high_next_q;
  addr_t                     rec_addr;

  assign rec_low_addr = {1'b0, cpl_base_i[RecLowWidth-1:0]} + ((RecLowWidth + 1)'(wrap(
      cpl_issue_q, cpl_size_i
  )) << RecShift);
  assign rec_high_addr = cpl_base_i[AxiAddrWidth-1:RecLowWidth];
  assign rec_high_ready = rec_high_seen_q == rec_high_addr;
  assign rec_addr = {
    rec_low_addr[RecLowWidth] ? rec_high_next_q : rec_high_addr, rec_low_addr[RecLowWidth-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_high_seen_q <= '0;
      rec_high_next_q <= rec_high_t'(1);
    end else begin
      rec_high_seen_q <= rec_high_addr;
      rec_high_next_q <= rec_high_addr + rec_high_t'(1);
    end
  end

  // RECORD BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_push_ptr_q  <= '0;
      rec_issue_ptr_q <= '0;
      rec_done_ptr_q  <= '0;
      rec_out_valid_q <= 1'b0;
      rec_out_addr_q  <= '0;
    end else begin
      if (rec_push) begin
        rec_push_ptr_q <= rec_push_ptr_q + rec_ptr_t'(1);
      end
      if (rec_load) begin
        rec_issue_ptr_q <= rec_issue_ptr_q + rec_ptr_t'(1);
        rec_out_valid_q <= 1'b1;
        rec_out_addr_q  <= rec_addr;
      end else if (rec_req_ready_i) begin
        rec_out_valid_q <= 1'b0;
      end
      if (rec_done_i) begin
        rec_done_ptr_q <= rec_done_ptr_q + rec_ptr_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_push) begin
      rec_buf_q[rec_push_ptr_q[RecPtrWidth-2:0]] <= rec_push_entry;
    end
    if (rec_load) begin
      rec_out_q <= rec_buf_q[rec_issue_ptr_q[RecPtrWidth-2:0]].record;
    end
  end

  assign rec_req_valid_o = rec_out_valid_q;
  assign rec_req_addr_o  = rec_out_addr_q;
  assign rec_req_data_o  = rec_out_q;

  // FATAL RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_record_o <= '0;
    end else if (fatal_set && !fatal_q) begin
      fatal_record_o <= rec_done_entry.record;
    end
  end

  // EVENTS AND STATUS
  assign record_written_o = rec_done_i && !fatal_set;
  assign halt_event_o = |halt_set;
  assign fatal_event_o = fatal_set;
  // A descriptor waiting in the buffer is neither a job nor a transaction,
  // and neither is a retry that STOP or FATAL holds back, so software that
  // waits for STOPPED before a reset is not kept waiting by it
  logic retry_held;

  assign retry_held = retry_pending_q && !job_valid_q && (stop_i || fatal_q);
  assign busy_o = !(pf_state_q inside {PfIdle, PfReady}) || (job_active_q && !retry_held)
      || (rec_count != '0);
  assign ring_cons_o = cons_q;
  assign ring_halted_o = halted_q;
  assign cpl_prod_o = cpl_prod_q;
  assign fatal_o = fatal_q;

  // A detection outside a fetch belongs to no descriptor and is only counted
  assign pf_fetching = (pf_state_q == PfReceive) || ((pf_state_q == PfRequest) && desc_req_ready_i);
  // Registered, so the copy and parity compares stay off the counter's adder
  logic fetch_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_fault_q <= 1'b0;
    end else begin
      fetch_fault_q <= pf_fail || (desc_fault_i && !pf_fetching);
    end
  end

  assign fetch_fault_o = fetch_fault_q;

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(DescReqStable, desc_req_valid_o, desc_req_ready_i, desc_req_addr_o)
  `OND_ASSERT_HANDSHAKE(RecReqStable, rec_req_valid_o, rec_req_ready_i, {rec_req_addr_o,
                                                                         rec_req_data_o})
  `OND_ASSERT_HANDSHAKE(JobStable, job_valid_o, job_ready_i, job_o)
  `OND_ASSERT(DescBeatExpected, desc_rsp_valid_i |-> (pf_state_q == PfReceive))
  `OND_ASSERT(
      DescLastBeat,
      (desc_rsp_valid_i && (pf_state_q == PfReceive)) |-> (desc_rsp_last_i == (pf_beat_q == BeatWidth'(DescBeats - 1))))
  `OND_ASSERT(ResultExpected, result_valid_i |-> (job_active_q && !job_valid_q && !retry_pending_q))
  `OND_ASSERT(ResultHasRoom, result_valid_i |-> (rec_count < rec_ptr_t'(RecordDepth)))
  `OND_ASSERT(RecordDoneExpected,
              rec_done_i |-> ((rec_issue_ptr_q - rec_done_ptr_q) > rec_ptr_t'(rec_out_valid_q)))
  `OND_ASSERT(RecordBufferBound, rec_count <= rec_ptr_t'(RecordDepth))
  `OND_ASSERT(RecordOneOutstanding, (rec_issue_ptr_q - rec_done_ptr_q) <= rec_ptr_t'(1))
  `OND_ASSERT(
      JobEntriesReserved,
      job_valid_o |-> ((cpl_claim_q - cpl_issue_q) > index_t'(rec_ptr_t'(rec_push_ptr_q - rec_issue_ptr_q))))
  `OND_ASSERT(JobNotStopped, $rose(job_valid_o) |-> ($past(!stop_i) && $past(!fatal_q)))
  `OND_ASSERT(FaultyDescriptorDropped, pf_discard_fault |=> (pf_state_q == PfIdle))
  `OND_ASSERT(SecondFailureKept, pf_second && !pf_drop |=> (pf_final_q && (pf_state_q == PfReady)))
  `OND_ASSERT(FinalNotOffered, pf_final_q |-> !offer_new)
  `OND_ASSERT(RetryAfterWordCheck, offer_retry |-> scrub_ready)
  `OND_ASSERT(HeldRetryNotOffered, retry_held |-> !offer_retry)
  `OND_ASSERT(RepairOnlyBetweenAttempts, scrub_repair |-> (retry_pending_q && !job_valid_q))
  `OND_ASSERT(ClaimNotWithResult, claim_release |-> !(offer_new || fetch_error_done))
  `OND_ASSERT_KNOWN(DescFaultKnown, 1'b1, desc_fault_i)
  `OND_ASSERT_KNOWN(JobKnown, job_valid_o, job_o.ring)
  `OND_ASSERT_KNOWN(RecordKnown, rec_req_valid_o, rec_req_addr_o)
  `OND_ASSERT(RecordHighNext, rec_high_next_q == rec_high_seen_q + rec_high_t'(1))
  `OND_ASSERT(RecordAddress, rec_load |-> rec_addr == cpl_base_i + (addr_t'(wrap(
                             cpl_issue_q, cpl_size_i)) << RecShift))

  for (genvar ring = 0; ring < RingCount; ring++) begin : gen_ring_checks
    `OND_ASSERT(ConsBehindIssue, (issue_index_q[ring] - cons_q[ring]) <= index_t'(RecordDepth + 1))
  end

endmodule
