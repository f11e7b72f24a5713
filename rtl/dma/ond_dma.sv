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
    output logic                            xfer_partial_o,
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
    // recovery
    input  logic                            abort_i,
    output logic                            idle_o,
    output logic                            err_dup_o
);
  localparam int unsigned BitCountWidth = PosWidth + 1 + 6;
  localparam int unsigned BeatCountWidth = BitCountWidth - 3 - LogBeatBytes + 1;
  localparam int unsigned StoreCountWidth = $clog2(StoreFifoDepth + 1);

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

  assign xfer_req_ready_o = active_q && (state_q == XferIdle) && !abort_i && !store_flush_q;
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
  addr_t             burst_addr;
  logic        [7:0] burst_len;
  logic              burst_valid;
  beat_count_t       burst_beats;
  addr_t             burst_addr_copy;
  logic        [7:0] burst_len_copy;
  logic              burst_valid_copy;
  beat_count_t       burst_beats_copy;
  logic              load_burst_take;
  logic              store_burst_take;

  ond_dma_burst #(
      .Invert(1'b0)
  ) u_burst (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(xfer_start),
      .addr_i (xfer_req_i.addr),
      .width_i(xfer_req_i.width),
      .count_i(xfer_req_i.count),
      .next_i (load_burst_take || store_burst_take),
      .valid_o(burst_valid),
      .addr_o (burst_addr),
      .len_o  (burst_len),
      .beats_o(burst_beats)
  );

  ond_dma_burst #(
      .Invert(1'b1)
  ) u_burst_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(xfer_start),
      .addr_i (xfer_req_i.addr),
      .width_i(xfer_req_i.width),
      .count_i(xfer_req_i.count),
      .next_i (load_burst_take || store_burst_take),
      .valid_o(burst_valid_copy),
      .addr_o (burst_addr_copy),
      .len_o  (burst_len_copy),
      .beats_o(burst_beats_copy)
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
      .active_i         (active_q),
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
  logic                               store_fifo_pop;
  logic                               group_take;
  logic                               credit_q;

  assign store_fifo_in.data    = st_data_i;
  assign store_fifo_in.residue = st_residue_i;
  assign store_fifo_in.poison  = st_poison_i;
  assign store_fifo_pop        = group_take || (store_flush_q && !store_fifo_empty);

  ond_fifo #(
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
      .count_o(store_fifo_count)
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
      credit_q      <= store_fifo_pop;
    end
  end

  assign st_credit_o = credit_q;

  // WRITE SIDE
  logic         store_bursts_pending;
  logic         write_address_pending;
  xfer_status_e store_status;
  logic         store_partial;
  logic         store_partial_abort;
  logic         write_idle;
  logic         write_dup_error;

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
      .start_i          (xfer_start),
      .offset_i         (xfer_req_i.addr[LogBeatBytes-1:0]),
      .width_i          (xfer_req_i.width),
      .count_i          (xfer_req_i.count),
      .running_i        (store_running),
      .burst_valid_i    (burst_valid),
      .burst_addr_i     (burst_addr),
      .burst_len_i      (burst_len),
      .burst_addr_copy_i(burst_addr_copy),
      .burst_len_copy_i (burst_len_copy),
      .burst_take_o     (store_burst_take),
      .group_valid_i    (!store_fifo_empty),
      .group_data_i     (store_fifo_head.data),
      .group_poison_i   (store_fifo_head.poison | head_residue_bad),
      .group_take_o     (group_take),
      .bursts_pending_o (store_bursts_pending),
      .address_pending_o(write_address_pending),
      .status_o         (store_status),
      .partial_o        (store_partial),
      .partial_abort_o  (store_partial_abort),
      .idle_o           (write_idle),
      .dup_error_o      (write_dup_error)
  );

  // TRANSFER CONTROL
  // A load ends through the drain state so that its done waits for every
  // burst it issued. A store is complete once its last response is in.
  logic store_complete;
  logic drain_complete;
  logic done_d;
  logic partial_d;

  assign store_complete = !burst_valid && !store_bursts_pending && !write_address_pending;
  assign drain_complete = !load_bursts_pending && !store_bursts_pending && !m_axi_arvalid_o
      && !write_address_pending;

  always_comb begin
    state_d   = state_q;
    status_d  = status_q;
    done_d    = 1'b0;
    partial_d = 1'b0;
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
            status_d = (load_error_resp == 2'b11) ? XferDecErr : XferSlvErr;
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
        end else if (store_complete) begin
          state_d   = XferIdle;
          status_d  = store_status;
          done_d    = 1'b1;
          partial_d = store_partial;
        end
      end
      XferDrain: begin
        if (drain_complete) begin
          state_d   = XferIdle;
          done_d    = 1'b1;
          partial_d = is_store && store_partial_abort;
        end
      end
      default: begin
        state_d = XferIdle;
      end
    endcase
  end

  logic         done_q;
  xfer_status_e done_status_q;
  logic         partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= XferIdle;
      status_q      <= XferOk;
      done_q        <= 1'b0;
      done_status_q <= XferOk;
      partial_q     <= 1'b0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      done_q   <= done_d;
      if (done_d) begin
        done_status_q <= status_d;
        partial_q     <= partial_d;
      end
    end
  end

  assign xfer_done_o    = done_q;
  assign xfer_status_o  = done_status_q;
  assign xfer_partial_o = partial_q;

  // DUPLICATE DETECTOR
  // The generator copies must also agree on when bursts run out. That
  // disagreement is reported once per transfer.
  logic err_dup_q;
  logic burst_disagree;
  logic burst_disagree_q;

  assign burst_disagree = (state_q == XferRun)
      && ((burst_valid != burst_valid_copy) || (burst_beats != burst_beats_copy));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_dup_q        <= 1'b0;
      burst_disagree_q <= 1'b0;
    end else begin
      err_dup_q <= read_dup_error || write_dup_error || (burst_disagree && !burst_disagree_q)
          || (group_take && |head_residue_bad);
      burst_disagree_q <= !xfer_start && (burst_disagree_q || burst_disagree);
    end
  end

  assign err_dup_o = err_dup_q;

  assign idle_o = (state_q == XferIdle) && read_idle && write_idle && store_fifo_empty
      && !store_flush_q;

  // ASSERTIONS
  `OND_ASSERT(StoreQueueNoOverflow, st_valid_i |-> !store_fifo_full || store_fifo_pop)
  `OND_ASSERT(StoreQueueBounded, store_fifo_count <= StoreCountWidth'(StoreFifoDepth))
  `OND_ASSERT(XferRequestStable,
              (xfer_req_valid_i && !xfer_req_ready_o && !abort_i) |=> xfer_req_valid_i)
  `OND_ASSERT(NoStartOutsideIdle, xfer_start |-> (state_q == XferIdle))
  `OND_ASSERT_KNOWN(SequencerControlKnown, 1'b1, {xfer_req_ready_o, xfer_done_o, st_credit_o,
                                                  idle_o, err_dup_o})

endmodule
