// AXI4 manager: descriptor fetch, operand loads and stores, record writes
`include "ond_assert.svh"

module ond_dma
  import ond_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI4 manager
    output logic         [  AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                           m_axi_awaddr_o,
    output logic         [             7:0] m_axi_awlen_o,
    output logic         [             2:0] m_axi_awsize_o,
    output logic         [             1:0] m_axi_awburst_o,
    output logic         [             3:0] m_axi_awcache_o,
    output logic         [             2:0] m_axi_awprot_o,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output logic         [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic         [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    input  logic         [  AxiIdWidth-1:0] m_axi_bid_i,
    input  logic         [             1:0] m_axi_bresp_i,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    output logic         [  AxiIdWidth-1:0] m_axi_arid_o,
    output addr_t                           m_axi_araddr_o,
    output logic         [             7:0] m_axi_arlen_o,
    output logic         [             2:0] m_axi_arsize_o,
    output logic         [             1:0] m_axi_arburst_o,
    output logic         [             3:0] m_axi_arcache_o,
    output logic         [             2:0] m_axi_arprot_o,
    output logic                            m_axi_arvalid_o,
    input  logic                            m_axi_arready_i,
    input  logic         [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic         [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic         [             1:0] m_axi_rresp_i,
    input  logic                            m_axi_rlast_i,
    input  logic                            m_axi_rvalid_i,
    output logic                            m_axi_rready_o,
    // descriptor fetch for the ring manager, 128 bytes
    input  logic                            desc_req_valid_i,
    output logic                            desc_req_ready_o,
    input  addr_t                           desc_req_addr_i,
    output logic                            desc_rsp_valid_o,
    output logic         [AxiDataWidth-1:0] desc_rsp_data_o,
    output logic                            desc_rsp_last_o,
    output logic         [             1:0] desc_rsp_resp_o,
    // completion record writes, 16 bytes
    input  logic                            rec_req_valid_i,
    output logic                            rec_req_ready_o,
    input  addr_t                           rec_req_addr_i,
    input  record_t                         rec_req_data_i,
    output logic                            rec_done_o,
    output logic         [             1:0] rec_done_resp_o,
    // operand transfers for the sequencer
    input  logic                            xfer_req_valid_i,
    output logic                            xfer_req_ready_o,
    input  xfer_req_t                       xfer_req_i,
    output logic                            xfer_done_o,
    output xfer_status_e                    xfer_status_o,
    // load stream, B coefficients a cycle in natural stream order
    output logic                            ld_valid_o,
    input  logic                            ld_ready_i,
    output raw_t         [    NumLanes-1:0] ld_data_o,
    // store stream, no backpressure: one credit returned per group drained
    input  logic                            st_valid_i,
    input  coef_t        [    NumLanes-1:0] st_data_i,
    input  logic         [    NumLanes-1:0] st_poison_i,
    input  residue_t     [    NumLanes-1:0] st_residue_i,
    output logic                            st_credit_o,
    // staged stores and the commit
    input  logic                            stage_clear_i,
    input  logic                            commit_i,
    output logic                            commit_busy_o,
    output logic                            commit_started_o,
    output logic                            commit_done_o,
    output xfer_status_e                    commit_status_o,
    output logic                            commit_partial_o,
    output logic         [             2:0] commit_command_o,
    // recovery and progress
    input  logic                            abort_i,
    output logic                            idle_o,
    output logic                            err_dup_o,
    output logic                            record_fault_o,    // record path, charged to no job
    output logic                            desc_fault_o,
    output logic                            progress_o,
    output logic                            bus_wait_o
);
  localparam int unsigned BitCountWidth = PosWidth + 1 + 6;
  localparam int unsigned BeatCountWidth = BitCountWidth - 3 - LogBeatBytes + 1;
  localparam int unsigned StoreCountWidth = $clog2(StoreFifoDepth + 1);
  localparam int unsigned EntryIndexWidth = $clog2(MaxCommands + 1);
  localparam int unsigned WordWidth = AxiDataWidth + AxiStrbWidth;
  localparam int unsigned QuietCycles = 32;  // bus silence before counts restart
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);

  typedef logic [BeatCountWidth-1:0] beat_count_t;

  typedef struct packed {
    logic [NumLanes-1:0]     poison;
    residue_t [NumLanes-1:0] residue;
    coef_t [NumLanes-1:0]    data;
  } store_group_t;

  typedef enum logic [1:0] {
    XferIdle,
    XferSetup,
    XferRun,
    XferDrain
  } xfer_state_e;

  // OUT OF RESET
  // Every ready output waits for this flag, so none is high during reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // TRANSFER STATE
  xfer_state_e  state_q;
  xfer_state_e  state_d;
  xfer_kind_e   kind_q;
  xfer_status_e status_q;
  xfer_status_e status_d;
  logic         xfer_start;
  logic         is_store;
  logic         read_enable;
  logic         read_running;
  logic         store_running;
  logic         store_flush_q;
  logic         commit_busy;
  logic         flush_q;

  assign xfer_req_ready_o = active_q && (state_q == XferIdle) && !abort_i && !store_flush_q
      && !commit_busy && !flush_q;
  assign xfer_start = xfer_req_valid_i && xfer_req_ready_o;
  assign is_store = (kind_q == XferStore);
  assign read_enable = (state_q == XferRun) && !is_store;
  assign read_running = read_enable && !abort_i;
  assign store_running = (state_q == XferRun) && is_store && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= XferLoad;
    end else if (xfer_start) begin
      kind_q <= xfer_req_i.kind;
    end
  end

  // BURST GENERATORS (two copies)
  // Loads start them from the request, the commit from its own copy of the
  // staged list.
  xfer_req_t                commit_entry;
  xfer_req_t                commit_entry_copy;
  xfer_req_t                commit_start_entry;
  xfer_req_t                commit_start_entry_copy;
  logic                     commit_burst_start;
  logic                     burst_start;
  addr_t                    burst_req_addr;
  logic        [       5:0] burst_req_width;
  logic        [PosWidth:0] burst_req_count;
  addr_t                    burst_req_addr_copy;
  logic        [       5:0] burst_req_width_copy;
  logic        [PosWidth:0] burst_req_count_copy;
  addr_t                    burst_addr;
  logic        [       7:0] burst_len;
  logic                     burst_valid;
  logic                     burst_pending;
  beat_count_t              burst_beats;
  addr_t                    burst_addr_copy;
  logic        [       7:0] burst_len_copy;
  logic                     burst_valid_copy;
  logic                     burst_pending_copy;
  beat_count_t              burst_beats_copy;
  logic                     load_burst_take;
  logic                     store_burst_take;

  assign burst_start          = xfer_start || commit_burst_start;
  assign burst_req_addr       = commit_busy ? commit_start_entry.addr : xfer_req_i.addr;
  assign burst_req_width      = commit_busy ? commit_start_entry.width : xfer_req_i.width;
  assign burst_req_count      = commit_busy ? commit_start_entry.count : xfer_req_i.count;
  assign burst_req_addr_copy  = commit_busy ? commit_start_entry_copy.addr : xfer_req_i.addr;
  assign burst_req_width_copy = commit_busy ? commit_start_entry_copy.width : xfer_req_i.width;
  assign burst_req_count_copy = commit_busy ? commit_start_entry_copy.count : xfer_req_i.count;

  ond_dma_burst #(
      .Invert(1'b0)
  ) u_burst (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (burst_start),
      .addr_i   (burst_req_addr),
      .width_i  (burst_req_width),
      .count_i  (burst_req_count),
      .next_i   (load_burst_take || store_burst_take),
      .valid_o  (burst_valid),
      .pending_o(burst_pending),
      .addr_o   (burst_addr),
      .len_o    (burst_len),
      .beats_o  (burst_beats)
  );

  ond_dma_burst #(
      .Invert(1'b1)
  ) u_burst_copy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (burst_start),
      .addr_i   (burst_req_addr_copy),
      .width_i  (burst_req_width_copy),
      .count_i  (burst_req_count_copy),
      .next_i   (load_burst_take || store_burst_take),
      .valid_o  (burst_valid_copy),
      .pending_o(burst_pending_copy),
      .addr_o   (burst_addr_copy),
      .len_o    (burst_len_copy),
      .beats_o  (burst_beats_copy)
  );

  // READ SIDE
  logic       load_error_beat;
  logic [1:0] load_error_resp;
  logic       load_range_stop;
  logic       load_mismatch_stop;
  logic       load_last_taken;
  logic       load_bursts_pending;
  logic       read_idle;
  logic       read_dup_error;
  logic       read_count_mismatch;
  logic       read_progress;
  logic       read_bus_wait;
  logic       flush_clear;

  ond_dma_read u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .desc_req_valid_i (desc_req_valid_i),
      .desc_req_ready_o (desc_req_ready_o),
      .desc_req_addr_i  (desc_req_addr_i),
      .desc_rsp_valid_o (desc_rsp_valid_o),
      .desc_rsp_data_o  (desc_rsp_data_o),
      .desc_rsp_last_o  (desc_rsp_last_o),
      .desc_rsp_resp_o  (desc_rsp_resp_o),
      .desc_fault_o     (desc_fault_o),
      .active_i         (active_q),
      .flush_i          (flush_q),
      .flush_clear_i    (flush_clear),
      .start_i          (xfer_start),
      .req_i            (xfer_req_i),
      .enable_i         (read_enable),
      .running_i        (read_running),
      .burst_valid_i    (burst_valid),
      .burst_addr_i     (burst_addr),
      .burst_len_i      (burst_len),
      .burst_addr_copy_i(burst_addr_copy),
      .burst_len_copy_i (burst_len_copy),
      .burst_take_o     (load_burst_take),
      .ld_valid_o       (ld_valid_o),
      .ld_ready_i       (ld_ready_i),
      .ld_data_o        (ld_data_o),
      .error_beat_o     (load_error_beat),
      .error_resp_o     (load_error_resp),
      .range_stop_o     (load_range_stop),
      .mismatch_stop_o  (load_mismatch_stop),
      .last_taken_o     (load_last_taken),
      .bursts_pending_o (load_bursts_pending),
      .count_mismatch_o (read_count_mismatch),
      .progress_o       (read_progress),
      .bus_wait_o       (read_bus_wait),
      .idle_o           (read_idle),
      .dup_error_o      (read_dup_error)
  );

  // STORE QUEUE
  // Groups left over from an aborted store are popped one a cycle, so every
  // credit still comes back to the sequencer.
  store_group_t                       store_fifo_in;
  store_group_t                       store_fifo_head;
  logic                               store_fifo_empty;
  logic                               store_fifo_full;
  logic         [StoreCountWidth-1:0] store_fifo_count;
  logic                               store_fifo_error;
  logic                               store_fifo_pop;
  logic                               group_take;
  logic                               credit_q;

  assign store_fifo_in.data    = st_data_i;
  assign store_fifo_in.residue = st_residue_i;
  assign store_fifo_in.poison  = st_poison_i;
  assign store_fifo_pop        = group_take || (store_flush_q && !store_fifo_empty);

  ond_dma_queue #(
      .Width($bits(store_group_t)),
      .Depth(StoreFifoDepth)
  ) u_store_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (st_valid_i),
      .data_i (store_fifo_in),
      .pop_i  (store_fifo_pop),
      .data_o (store_fifo_head),
      .empty_o(store_fifo_empty),
      .full_o (store_fifo_full),
      .count_o(store_fifo_count),
      .error_o(store_fifo_error)
  );

  // Residue of every queued coefficient, checked as it leaves the queue, so a
  // flip in the queue or on the way from the lanes poisons its beat
  logic [NumLanes-1:0] head_residue_bad;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_store_residue
    residue_t head_residue;

    ond_residue #(
        .Width(CoefWidth)
    ) u_head_residue (
        .value_i  (store_fifo_head.data[lane]),
        .residue_o(head_residue)
    );

    assign head_residue_bad[lane] = !store_fifo_empty
        && (head_residue != store_fifo_head.residue[lane]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_flush_q <= 1'b0;
      credit_q      <= 1'b0;
    end else begin
      store_flush_q <= abort_i || (store_flush_q && !store_fifo_empty);
      credit_q <= store_fifo_pop;
    end
  end

  assign st_credit_o = credit_q;

  // STAGING
  logic                       stage_clear;
  logic                       stage_complete;
  logic                       store_bad;
  logic                       staged_bad;
  logic                       stage_write;
  logic                       stage_dup_error;
  logic [EntryIndexWidth-1:0] staged_entries;
  logic [EntryIndexWidth-1:0] staged_entries_copy;
  logic [                2:0] commit_entry_index;
  logic [                2:0] commit_start_index;
  logic                       commit_read_start;
  logic                       commit_read_enable;
  logic                       beat_valid;
  logic [      WordWidth-1:0] beat_word;
  logic                       beat_double;
  logic                       beat_pop;
  logic                       write_beat_pop;
  logic                       check_beat_pop;
  logic                       stage_read_done;
  logic                       stage_pointer_error;

  // Staging is discarded by an abort only before its commit has started.
  assign stage_clear = stage_clear_i || (abort_i && !commit_busy);

  ond_dma_stage u_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (stage_clear),
      .start_i           (xfer_start && (xfer_req_i.kind == XferStore)),
      .req_i             (xfer_req_i),
      .running_i         (store_running),
      .group_valid_i     (!store_fifo_empty),
      .group_data_i      (store_fifo_head.data),
      .group_poison_i    (store_fifo_head.poison | head_residue_bad),
      .group_take_o      (group_take),
      .complete_o        (stage_complete),
      .store_bad_o       (store_bad),
      .staged_bad_o      (staged_bad),
      .write_o           (stage_write),
      .dup_error_o       (stage_dup_error),
      .entries_o         (staged_entries),
      .entries_copy_o    (staged_entries_copy),
      .entry_index_i     (commit_entry_index),
      .entry_o           (commit_entry),
      .entry_copy_o      (commit_entry_copy),
      .start_index_i     (commit_start_index),
      .start_entry_o     (commit_start_entry),
      .start_entry_copy_o(commit_start_entry_copy),
      .read_start_i      (commit_read_start),
      .read_enable_i     (commit_read_enable),
      .beat_valid_o      (beat_valid),
      .beat_word_o       (beat_word),
      .beat_double_o     (beat_double),
      .beat_pop_i        (beat_pop),
      .read_done_o       (stage_read_done),
      .pointer_error_o   (stage_pointer_error)
  );

  // COMMIT
  logic       store_aw_valid;
  logic       commit_stop;
  logic       commit_issue;
  logic       commit_detect;
  logic       store_detect;
  logic       record_detect;
  logic       b_error;
  logic [1:0] b_error_resp;
  logic [2:0] b_error_command;
  logic       strobe_sent;
  logic       store_busy;
  logic       store_active;
  logic [2:0] store_command;
  logic       write_count_mismatch;
  logic       count_mismatch;

  ond_dma_commit u_commit (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .commit_i            (commit_i),
      .abort_i             (abort_i),
      .entries_i           (staged_entries),
      .entries_copy_i      (staged_entries_copy),
      .entry_index_o       (commit_entry_index),
      .start_index_o       (commit_start_index),
      .entry_i             (commit_entry),
      .entry_copy_i        (commit_entry_copy),
      .staged_bad_i        (staged_bad),
      .read_done_i         (stage_read_done),
      .pointer_error_i     (stage_pointer_error),
      .read_start_o        (commit_read_start),
      .read_enable_o       (commit_read_enable),
      .beat_valid_i        (beat_valid),
      .beat_double_i       (beat_double),
      .beat_pop_o          (check_beat_pop),
      .burst_start_o       (commit_burst_start),
      .burst_valid_i       (burst_valid),
      .burst_valid_copy_i  (burst_valid_copy),
      .burst_pending_i     (burst_pending),
      .burst_pending_copy_i(burst_pending_copy),
      .burst_beats_i       (burst_beats),
      .burst_beats_copy_i  (burst_beats_copy),
      .store_detect_i      (store_detect),
      .count_mismatch_i    (count_mismatch || flush_q),
      .b_error_i           (b_error),
      .b_error_resp_i      (b_error_resp),
      .b_error_command_i   (b_error_command),
      .strobe_sent_i       (strobe_sent),
      .store_busy_i        (store_busy),
      .store_active_i      (store_active),
      .store_command_i     (store_command),
      .store_aw_valid_i    (store_aw_valid),
      .busy_o              (commit_busy),
      .started_o           (commit_started_o),
      .issue_o             (commit_issue),
      .stop_o              (commit_stop),
      .detect_o            (commit_detect),
      .done_o              (commit_done_o),
      .status_o            (commit_status_o),
      .partial_o           (commit_partial_o),
      .command_o           (commit_command_o)
  );

  assign commit_busy_o = commit_busy;
  assign store_active  = store_busy;
  assign beat_pop      = write_beat_pop || check_beat_pop;

  // WRITE SIDE
  logic write_idle;
  logic write_progress;
  logic write_bus_wait;

  ond_dma_write u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .rec_req_valid_i  (rec_req_valid_i),
      .rec_req_ready_o  (rec_req_ready_o),
      .rec_req_addr_i   (rec_req_addr_i),
      .rec_req_data_i   (rec_req_data_i),
      .rec_done_o       (rec_done_o),
      .rec_done_resp_o  (rec_done_resp_o),
      .active_i         (active_q),
      .flush_i          (flush_q),
      .flush_clear_i    (flush_clear),
      .stop_i           (commit_stop || !commit_busy || abort_i),
      .burst_valid_i    (commit_issue && burst_valid),
      .burst_addr_i     (burst_addr),
      .burst_len_i      (burst_len),
      .burst_addr_copy_i(burst_addr_copy),
      .burst_len_copy_i (burst_len_copy),
      .burst_command_i  (commit_entry.command),
      .burst_take_o     (store_burst_take),
      .beat_valid_i     (beat_valid),
      .beat_word_i      (beat_word),
      .beat_double_i    (beat_double),
      .beat_pop_o       (write_beat_pop),
      .store_detect_o   (store_detect),
      .record_detect_o  (record_detect),
      .b_error_o        (b_error),
      .b_error_resp_o   (b_error_resp),
      .b_error_command_o(b_error_command),
      .strobe_sent_o    (strobe_sent),
      .store_busy_o     (store_busy),
      .store_command_o  (store_command),
      .store_aw_valid_o (store_aw_valid),
      .count_mismatch_o (write_count_mismatch),
      .progress_o       (write_progress),
      .bus_wait_o       (write_bus_wait),
      .idle_o           (write_idle)
  );

  // BUS COUNT MISMATCH
  // After the two copies of a bus count or flag disagree, every R beat and B
  // response is taken and dropped, owed W beats go out without strobes and
  // nothing new is issued. A VALID already raised is held with its payload
  // until its handshake, however long READY stays low. Once no VALID is held
  // and no beat, response or handshake has been seen for QuietCycles, the
  // counts and flags restart from zero, so a flip can never leave the DMA
  // waiting for a beat or a response that will not come.
  logic [QuietWidth-1:0] quiet_q;
  logic                  bus_active;
  logic                  valid_held;

  assign count_mismatch = read_count_mismatch || write_count_mismatch || store_fifo_error;
  assign bus_active = m_axi_rvalid_i || m_axi_bvalid_i || (m_axi_arvalid_o && m_axi_arready_i)
      || (m_axi_awvalid_o && m_axi_awready_i) || (m_axi_wvalid_o && m_axi_wready_i);
  assign valid_held = m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o;
  assign flush_clear = flush_q && !bus_active && !valid_held
      && (quiet_q == QuietWidth'(QuietCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      if (flush_clear) begin
        flush_q <= 1'b0;
      end else if (count_mismatch) begin
        flush_q <= 1'b1;
      end
      if (!flush_q || bus_active || valid_held || flush_clear) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietWidth'(QuietCycles)) begin
        quiet_q <= quiet_q + QuietWidth'(1);
      end
    end
  end

  // TRANSFER CONTROL
  // A load ends through the drain state so that its done waits for every
  // burst it issued. A store is done once its last beat is in staging.
  logic drain_complete;
  logic done_d;

  assign drain_complete = !load_bursts_pending && !m_axi_arvalid_o;

  always_comb begin
    state_d  = state_q;
    status_d = status_q;
    done_d   = 1'b0;
    unique case (state_q)
      XferIdle: begin
        if (xfer_start) begin
          state_d  = XferSetup;
          status_d = XferOk;
        end
      end
      XferSetup: begin
        if (abort_i) begin
          state_d  = XferDrain;
          status_d = XferAborted;
        end else begin
          state_d = XferRun;
        end
      end
      XferRun: begin
        if (abort_i) begin
          state_d  = XferDrain;
          status_d = XferAborted;
        end else if (!is_store) begin
          if (load_error_beat) begin
            state_d  = XferDrain;
            status_d = (load_error_resp == AxiRespDecErr) ? XferDecErr : XferSlvErr;
          end else if (load_mismatch_stop) begin
            state_d  = XferDrain;
            status_d = XferMismatch;
          end else if (load_range_stop) begin
            state_d  = XferDrain;
            status_d = XferRange;
          end else if (load_last_taken) begin
            state_d  = XferDrain;
            status_d = XferOk;
          end
        end else if (stage_complete) begin
          state_d  = XferIdle;
          status_d = store_bad ? XferMismatch : XferOk;
          done_d   = 1'b1;
        end
      end
      XferDrain: begin
        if (drain_complete) begin
          state_d = XferIdle;
          done_d  = 1'b1;
        end
      end
      default: begin
        state_d = XferIdle;
      end
    endcase
  end

  logic         done_q;
  xfer_status_e done_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= XferIdle;
      status_q      <= XferOk;
      done_q        <= 1'b0;
      done_status_q <= XferOk;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      done_q   <= done_d;
      if (done_d) begin
        done_status_q <= status_d;
      end
    end
  end

  assign xfer_done_o   = done_q;
  assign xfer_status_o = done_status_q;

  // DUPLICATE DETECTOR
  // The generator copies must also agree on when bursts run out. That
  // disagreement is reported once per transfer, and a bus count mismatch
  // once until the counts restart.
  logic err_dup_q;
  logic burst_disagree;
  logic burst_disagree_q;
  logic count_mismatch_q;

  assign burst_disagree = (state_q == XferRun) && !is_store
      && ((burst_valid != burst_valid_copy) || (burst_beats != burst_beats_copy));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_dup_q        <= 1'b0;
      burst_disagree_q <= 1'b0;
      count_mismatch_q <= 1'b0;
    end else begin
      err_dup_q <= read_dup_error || stage_dup_error || (burst_disagree && !burst_disagree_q)
          || (group_take && |head_residue_bad) || commit_detect
          || (count_mismatch && !count_mismatch_q && !commit_busy);
      burst_disagree_q <= !xfer_start && (burst_disagree_q || burst_disagree);
      count_mismatch_q <= !flush_clear && (count_mismatch_q || count_mismatch);
    end
  end

  assign err_dup_o = err_dup_q;

  // RECORD PATH DETECTIONS
  // A record holds no data of the running job, so its detections go to the
  // idle count and never reach the checker
  logic record_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_fault_q <= 1'b0;
    end else begin
      record_fault_q <= record_detect;
    end
  end

  assign record_fault_o = record_fault_q;

  // PROGRESS
  // The read-back pass of the commit moves no bus traffic, so its beats count
  // as progress to keep a full staging area clear of the watchdog.
  assign progress_o = read_progress || write_progress || stage_write || check_beat_pop;
  assign bus_wait_o = read_bus_wait || write_bus_wait;

  assign idle_o = (state_q == XferIdle) && read_idle && write_idle && store_fifo_empty
      && !store_flush_q && !commit_busy && !flush_q;

  // ASSERTIONS
  `OND_ASSERT(StoreQueueNoOverflow, st_valid_i |-> !store_fifo_full || store_fifo_pop)
  `OND_ASSERT(StoreQueueBounded, store_fifo_count <= StoreCountWidth'(StoreFifoDepth))
  `OND_ASSERT(XferRequestStable,
              (xfer_req_valid_i && !xfer_req_ready_o && !abort_i) |=> xfer_req_valid_i)
  `OND_ASSERT(NoStartOutsideIdle, xfer_start |-> (state_q == XferIdle))
  `OND_ASSERT(NoTransferDuringCommit, commit_busy |-> (state_q == XferIdle))
  `OND_ASSERT(CommitAfterStaging, commit_i |-> (state_q == XferIdle))
  `OND_ASSERT(StageClearOutsideCommit, stage_clear_i |-> !commit_busy)
  `OND_ASSERT(OneBurstOwner, !(load_burst_take && store_burst_take))
  `OND_ASSERT(OneBeatReader, !(write_beat_pop && check_beat_pop))
  `OND_ASSERT(NoRestartWithValidHeld, flush_clear |-> !valid_held)
  `OND_ASSERT(
      CommitStartEntryCurrent,
      commit_burst_start |-> ((commit_start_entry == commit_entry) && (commit_start_entry_copy == commit_entry_copy)))
  `OND_ASSERT(
      NoIssueDuringFlush,
      flush_q |-> !(load_burst_take || store_burst_take || desc_req_ready_o || rec_req_ready_o))
  `OND_ASSERT_KNOWN(SequencerControlKnown, 1'b1, {
                    xfer_req_ready_o, xfer_done_o, st_credit_o, idle_o, err_dup_o, record_fault_o,
                    commit_busy_o, commit_done_o, progress_o, bus_wait_o, desc_fault_o})

endmodule
