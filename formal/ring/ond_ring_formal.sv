module ond_ring_formal
  import ond_pkg::*;
#(
    parameter int unsigned RingCount = 2,
    parameter int unsigned IndexWidth = 3,
    parameter int unsigned MaxLogSize = 2,
    parameter int unsigned BaseWidth = 3,
    parameter int unsigned RecordDepth = 2,
    parameter int unsigned DataWidth = 512,  // two beats a descriptor keep the proof short
    localparam int unsigned RingWidth = (RingCount > 1) ? $clog2(RingCount) : 1,
    localparam int unsigned SizeWidth = 4
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic        [ RingCount-1:0][ BaseWidth-1:0] ring_base_i,
    input logic        [ RingCount-1:0][ SizeWidth-1:0] ring_size_i,
    input logic        [ RingCount-1:0][IndexWidth-1:0] ring_prod_i,
    input logic        [ RingCount-1:0]                 ring_enable_i,
    input logic        [ RingCount-1:0]                 ring_halt_on_error_i,
    input logic        [ RingCount-1:0]                 ring_retry_i,
    input logic        [ RingCount-1:0][           7:0] ring_slot_mask_i,
    input logic        [ RingCount-1:0][   NumSets-1:0] ring_set_mask_i,
    input logic        [ RingCount-1:0]                 ring_discard_i,
    input logic        [ RingCount-1:0]                 ring_halt_clear_i,
    input logic                                         stop_i,
    input logic                                         clear_fatal_i,
    input logic        [ SizeWidth-1:0]                 cpl_size_i,
    input logic        [IndexWidth-1:0]                 cpl_cons_i,
    input logic                                         desc_req_ready_i,
    input logic                                         desc_rsp_valid_i,
    input logic        [ DataWidth-1:0]                 desc_rsp_data_i,
    input logic                                         desc_rsp_last_i,
    input logic        [           1:0]                 desc_rsp_resp_i,
    input logic                                         desc_fault_i,
    input logic                                         rec_req_ready_i,
    input logic                                         rec_done_i,
    input logic        [           1:0]                 rec_done_resp_i,
    input logic                                         job_ready_i,
    input logic                                         result_valid_i,
    input job_result_t                                  result_i
);

  localparam int unsigned DescBeats = DescriptorBytes * 8 / DataWidth;
  localparam int unsigned BeatWidth = $clog2(DescBeats);

  typedef logic [IndexWidth-1:0] index_t;

  addr_t   [ RingCount-1:0]                 ring_base;
  logic    [ RingCount-1:0][IndexWidth-1:0] ring_cons;
  logic    [ RingCount-1:0]                 ring_halted;
  logic    [IndexWidth-1:0]                 cpl_prod;
  logic                                     fatal;
  record_t                                  fatal_record;
  logic                                     record_written;
  logic                                     halt_event;
  logic                                     fatal_event;
  logic                                     busy;
  logic                                     fetch_fault;
  logic                                     desc_req_valid;
  addr_t                                    desc_req_addr;
  logic                                     rec_req_valid;
  addr_t                                    rec_req_addr;
  record_t                                  rec_req_data;
  logic                                     job_valid;
  job_t                                     job;

  ond_ring_mgr #(
      .RingCount  (RingCount),
      .IndexWidth (IndexWidth),
      .RecordDepth(RecordDepth),
      .DataWidth  (DataWidth)
  ) u_mgr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ring_base_i         (ring_base),
      .ring_size_i         (ring_size_i),
      .ring_prod_i         (ring_prod_i),
      .ring_enable_i       (ring_enable_i),
      .ring_halt_on_error_i(ring_halt_on_error_i),
      .ring_retry_i        (ring_retry_i),
      .ring_slot_mask_i    (ring_slot_mask_i),
      .ring_set_mask_i     (ring_set_mask_i),
      .ring_discard_i      (ring_discard_i),
      .ring_halt_clear_i   (ring_halt_clear_i),
      .ring_cons_o         (ring_cons),
      .ring_halted_o       (ring_halted),
      .stop_i              (stop_i),
      .clear_fatal_i       (clear_fatal_i),
      .cpl_base_i          ('0),
      .cpl_size_i          (cpl_size_i),
      .cpl_cons_i          (cpl_cons_i),
      .cpl_prod_o          (cpl_prod),
      .fatal_o             (fatal),
      .fatal_record_o      (fatal_record),
      .record_written_o    (record_written),
      .halt_event_o        (halt_event),
      .fatal_event_o       (fatal_event),
      .busy_o              (busy),
      .fetch_fault_o       (fetch_fault),
      .desc_req_valid_o    (desc_req_valid),
      .desc_req_ready_i    (desc_req_ready_i),
      .desc_req_addr_o     (desc_req_addr),
      .desc_rsp_valid_i    (desc_rsp_valid_i),
      .desc_rsp_data_i     (desc_rsp_data_i),
      .desc_rsp_last_i     (desc_rsp_last_i),
      .desc_rsp_resp_i     (desc_rsp_resp_i),
      .desc_fault_i        (desc_fault_i),
      .rec_req_valid_o     (rec_req_valid),
      .rec_req_ready_i     (rec_req_ready_i),
      .rec_req_addr_o      (rec_req_addr),
      .rec_req_data_o      (rec_req_data),
      .rec_done_i          (rec_done_i),
      .rec_done_resp_i     (rec_done_resp_i),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready_i),
      .job_o               (job),
      .result_valid_i      (result_valid_i),
      .result_i            (result_i)
  );

  // A few base bits above the largest ring are enough to move a ring
  always_comb begin
    for (int unsigned ring = 0; ring < RingCount; ring++) begin
      ring_base[ring] = addr_t'(ring_base_i[ring]) << (7 + MaxLogSize);
    end
  end

  // The tag of a descriptor names its address, so a stale copy shows
  function automatic logic [15:0] tag_of(addr_t addr);
    return addr[22:7];
  endfunction

  function automatic index_t wrap(index_t index, logic [SizeWidth-1:0] log_size);
    return index & ~({IndexWidth{1'b1}} << log_size);
  endfunction

  // ENVIRONMENT STATE
  logic                                   init_q = 1'b1;
  logic                                   fetch_open_q;
  addr_t                                  fetch_addr_q;
  logic   [BeatWidth-1:0]                 beat_q;
  logic   [          3:0]                 records_open_q;
  logic                                   seq_busy_q;
  logic   [RingCount-1:0][ BaseWidth-1:0] base_q;
  logic   [RingCount-1:0][ SizeWidth-1:0] size_q;
  logic   [RingCount-1:0][IndexWidth-1:0] prod_q;
  logic   [RingCount-1:0]                 discard_q;
  logic   [SizeWidth-1:0]                 cpl_size_q;
  index_t                                 cpl_cons_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_open_q   <= 1'b0;
      fetch_addr_q   <= '0;
      beat_q         <= '0;
      records_open_q <= '0;
      seq_busy_q     <= 1'b0;
    end else begin
      if (desc_req_valid && desc_req_ready_i) begin
        fetch_open_q <= 1'b1;
        fetch_addr_q <= desc_req_addr;
        beat_q       <= '0;
      end else if (desc_rsp_valid_i) begin
        beat_q <= beat_q + BeatWidth'(1);
        if (desc_rsp_last_i) begin
          fetch_open_q <= 1'b0;
        end
      end
      records_open_q <= records_open_q + 4'(rec_req_valid && rec_req_ready_i) - 4'(rec_done_i);
      if (job_valid && job_ready_i) begin
        seq_busy_q <= 1'b1;
      end else if (result_valid_i) begin
        seq_busy_q <= 1'b0;
      end
    end
  end

  // Inputs of the cycle before, taken in reset too, so the first values
  // after reset are free
  always_ff @(posedge clk_i) begin
    base_q     <= ring_base_i;
    size_q     <= ring_size_i;
    prod_q     <= ring_prod_i;
    discard_q  <= ring_discard_i;
    cpl_size_q <= cpl_size_i;
    cpl_cons_q <= cpl_cons_i;
  end

  // ENVIRONMENT ASSUMPTIONS
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // DMA: descriptor beats only for an open fetch, last on the final beat,
    // beat 0 carrying the tag of the fetched address
    assume (!desc_rsp_valid_i || fetch_open_q);
    assume (!desc_rsp_valid_i || (desc_rsp_last_i == (beat_q == BeatWidth'(DescBeats - 1))));
    assume (!(desc_rsp_valid_i && (beat_q == '0)) || (desc_rsp_data_i[15:0] == tag_of(
        fetch_addr_q
    )));
    assume (!rec_done_i || (records_open_q != '0));

    // DMA: a detection in a descriptor fetch comes with its request or
    // before its last beat
    assume (!desc_fault_i || fetch_open_q || (desc_req_valid && desc_req_ready_i));

    // sequencer: one result per job
    assume (!result_valid_i || seq_busy_q);

    // software: ring sizes fit the index width, base and size change only
    // with the discard pulse of the cycle before, producer indices move up by
    // one at most and keep at most a ring of entries ahead of the consumer
    for (int unsigned ring = 0; ring < RingCount; ring++) begin
      assume (ring_size_i[ring] <= SizeWidth'(MaxLogSize));
      assume (!rst_ni || discard_q[ring]
              || ((ring_base_i[ring] == base_q[ring]) && (ring_size_i[ring] == size_q[ring])));
      assume (!rst_ni || (ring_prod_i[ring] == prod_q[ring])
              || (ring_prod_i[ring] == prod_q[ring] + index_t'(1)));
      assume (index_t'(ring_prod_i[ring] - ring_cons[ring]) <= index_t'(1 << MaxLogSize));
    end

    // software: completion ring size fixed, consumer from 0 behind the producer
    assume (cpl_size_i <= SizeWidth'(MaxLogSize));
    assume (rst_ni || (cpl_cons_i == '0));
    assume (!rst_ni || (cpl_size_i == cpl_size_q));
    assume (!rst_ni || (cpl_cons_i == cpl_cons_q)
            || ((cpl_cons_i == cpl_cons_q + index_t'(1)) && (cpl_cons_q != cpl_prod)));
  end

  // PROPERTIES OF THIS ENVIRONMENT
  // The descriptor offered is the one at its entry under the current base
  always_ff @(posedge clk_i) begin
    if (rst_ni && u_mgr.offer_new) begin
      assert (u_mgr.pf_data_q[0][15:0] == tag_of(
          ring_base[u_mgr.pf_ring_q] + (addr_t'(wrap(
              u_mgr.pf_index_q, ring_size_i[u_mgr.pf_ring_q])) << 7)
      ));
    end
  end

  // Last entry discarded for a detection, to see it run from a clean fetch
  logic faulted_valid_q;
  logic [RingWidth-1:0] faulted_ring_q;
  index_t faulted_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faulted_valid_q <= 1'b0;
      faulted_ring_q  <= '0;
      faulted_index_q <= '0;
    end else if (u_mgr.pf_discard_fault) begin
      faulted_valid_q <= 1'b1;
      faulted_ring_q  <= u_mgr.pf_ring_q;
      faulted_index_q <= u_mgr.pf_index_q;
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (fetch_fault);
      cover (u_mgr.offer_new && faulted_valid_q && (u_mgr.pf_ring_q == faulted_ring_q)
             && (u_mgr.pf_index_q == faulted_index_q));
      cover (job_valid && job_ready_i && job.attempt);
      cover (u_mgr.fetch_error_done);
      cover (u_mgr.fetch_error_done && u_mgr.pf_final_q);
      cover (u_mgr.pf_stale_q && desc_rsp_valid_i && desc_rsp_last_i);
      cover (job_valid && job_ready_i && (job.ring == 2'd1) && (job.index == 16'd1));
      cover (rec_done_i && (ring_cons[1] == index_t'(1)) && (ring_cons[0] == index_t'(1)));
      cover (u_mgr.rec_count == RecordDepth);
    end
  end

endmodule
