// DMA read side: read address channel, descriptor beats and the load unpacker
`include "ond_assert.svh"

module ond_dma_read
  import ond_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // AXI4 read channels
    output logic      [  AxiIdWidth-1:0] m_axi_arid_o,
    output addr_t                        m_axi_araddr_o,
    output logic      [             7:0] m_axi_arlen_o,
    output logic      [             2:0] m_axi_arsize_o,
    output logic      [             1:0] m_axi_arburst_o,
    output logic      [             3:0] m_axi_arcache_o,
    output logic      [             2:0] m_axi_arprot_o,
    output logic                         m_axi_arvalid_o,
    input  logic                         m_axi_arready_i,
    input  logic      [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic      [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic      [             1:0] m_axi_rresp_i,
    input  logic                         m_axi_rlast_i,
    input  logic                         m_axi_rvalid_i,
    output logic                         m_axi_rready_o,
    // descriptor fetch
    input  logic                         desc_req_valid_i,
    output logic                         desc_req_ready_o,
    input  addr_t                        desc_req_addr_i,
    output logic                         desc_rsp_valid_o,
    output logic      [AxiDataWidth-1:0] desc_rsp_data_o,
    output logic                         desc_rsp_last_o,
    output logic      [             1:0] desc_rsp_resp_o,
    output logic                         desc_fault_o,
    // transfer control
    input  logic                         active_i,           // out of reset
    input  logic                         flush_i,            // bus counts disagree
    input  logic                         flush_clear_i,      // bus quiet, counts restart
    input  logic                         start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xfer_req_t                    req_i,              // command index unused on loads
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         enable_i,           // read transfer in its run state
    input  logic                         running_i,          // enable_i and no abort
    // burst generator copies
    input  logic                         burst_valid_i,
    input  addr_t                        burst_addr_i,
    input  logic      [             7:0] burst_len_i,
    input  addr_t                        burst_addr_copy_i,
    input  logic      [             7:0] burst_len_copy_i,
    output logic                         burst_take_o,
    // load stream
    output logic                         ld_valid_o,
    input  logic                         ld_ready_i,
    output raw_t      [    NumLanes-1:0] ld_data_o,
    // transfer events
    output logic                         error_beat_o,
    output logic      [             1:0] error_resp_o,
    output logic                         range_stop_o,
    output logic                         mismatch_stop_o,
    output logic                         last_taken_o,
    output logic                         bursts_pending_o,
    output logic                         count_mismatch_o,
    output logic                         progress_o,
    output logic                         bus_wait_o,
    output logic                         idle_o,
    output logic                         dup_error_o
);
  localparam int unsigned GroupCountWidth = PosWidth + 1;
  localparam int unsigned FillWidth = $clog2(2 * AxiDataWidth + 1);
  localparam int unsigned QueueCountWidth = $clog2(AxiMaxOutstanding + 1);
  localparam int unsigned DescBeats = DescriptorBytes / AxiStrbWidth;
  localparam int unsigned LoadFifoDepth = 2;
  localparam int unsigned DescBeatWidth = $clog2(DescBeats);

  typedef logic [GroupCountWidth-1:0] group_count_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [FillWidth-1:0] fill_t;

  typedef enum logic {
    BurstDesc = 1'b0,
    BurstLoad = 1'b1
  } read_kind_e;

  typedef struct packed {
    raw_t [NumLanes-1:0] lanes;
    logic                out_of_range;
    logic                mismatch;
  } load_group_t;

  // TRANSFER FIELDS
  logic         check_range_q;
  coef_t        modulus_q;
  group_count_t groups_total_q;
  group_count_t groups_popped_q;
  group_count_t groups_taken_q;
  logic         unpack_pop;
  logic         ld_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_range_q   <= 1'b0;
      modulus_q       <= '0;
      groups_total_q  <= '0;
      groups_popped_q <= '0;
      groups_taken_q  <= '0;
    end else if (start_i) begin
      check_range_q   <= (req_i.kind == XferLoad);
      modulus_q       <= req_i.p;
      groups_total_q  <= group_count_t'(req_i.count >> LogNumLanes);
      groups_popped_q <= '0;
      groups_taken_q  <= '0;
    end else begin
      if (unpack_pop) begin
        groups_popped_q <= groups_popped_q + group_count_t'(1);
      end
      if (ld_fire) begin
        groups_taken_q <= groups_taken_q + group_count_t'(1);
      end
    end
  end

  // READ ADDRESS
  // A descriptor fetch goes ahead of the next load burst.
  logic               ar_valid_q;
  addr_t              ar_addr_q;
  logic         [7:0] ar_len_q;
  read_kind_e         ar_kind_q;
  addr_t              ar_addr_copy_q;  // inverted
  logic         [7:0] ar_len_copy_q;  // inverted
  logic               ar_fire;
  logic               ar_mismatch;
  logic               desc_take;
  logic               queue_full;
  logic               queue_empty;
  logic               queue_head;  // read_kind_e
  queue_count_t       queue_count;

  logic               desc_open_q;

  assign desc_req_ready_o = active_i && !flush_i && !ar_valid_q && !queue_full && !desc_open_q;
  assign desc_take = desc_req_valid_i && desc_req_ready_o;
  assign burst_take_o = running_i && !flush_i && burst_valid_i && !ar_valid_q && !queue_full
      && !desc_req_valid_i;
  assign ar_fire = ar_valid_q && m_axi_arready_i;
  assign ar_mismatch = (ar_addr_q != ~ar_addr_copy_q) || (ar_len_q != ~ar_len_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q     <= 1'b0;
      ar_addr_q      <= '0;
      ar_len_q       <= '0;
      ar_kind_q      <= BurstDesc;
      ar_addr_copy_q <= '1;
      ar_len_copy_q  <= '1;
    end else if (flush_clear_i) begin
      ar_valid_q <= 1'b0;
    end else if (desc_take) begin
      ar_valid_q     <= 1'b1;
      ar_addr_q      <= desc_req_addr_i;
      ar_len_q       <= 8'(DescBeats - 1);
      ar_kind_q      <= BurstDesc;
      ar_addr_copy_q <= ~desc_req_addr_i;
      ar_len_copy_q  <= ~8'(DescBeats - 1);
    end else if (burst_take_o) begin
      ar_valid_q     <= 1'b1;
      ar_addr_q      <= burst_addr_i;
      ar_len_q       <= burst_len_i;
      ar_kind_q      <= BurstLoad;
      ar_addr_copy_q <= ~burst_addr_copy_i;
      ar_len_copy_q  <= ~burst_len_copy_i;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = ar_len_q;
  assign m_axi_arsize_o  = 3'(LogBeatBytes);
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCacheModifiable;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arvalid_o = ar_valid_q;

  // BURSTS IN FLIGHT
  logic         r_fire;
  logic         r_head_load;
  logic         queue_pop;
  queue_count_t load_bursts_q;

  logic         queue_error;
  logic         load_fifo_error;

  ond_dma_queue #(
      .Width(1),
      .Depth(AxiMaxOutstanding)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_clear_i),
      .push_i (desc_take || burst_take_o),
      .data_i (burst_take_o),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .count_o(queue_count),
      .error_o(queue_error)
  );

  // LOAD BURSTS IN FLIGHT (second copy inverted)
  queue_count_t load_bursts_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_bursts_q      <= '0;
      load_bursts_copy_q <= '1;
    end else if (flush_clear_i) begin
      load_bursts_q      <= '0;
      load_bursts_copy_q <= '1;
    end else begin
      load_bursts_q <= load_bursts_q + queue_count_t'(burst_take_o)
          - queue_count_t'(queue_pop && r_head_load);
      load_bursts_copy_q <= ~(~load_bursts_copy_q + queue_count_t'(burst_take_o)
                              - queue_count_t'(queue_pop && r_head_load));
    end
  end

  assign bursts_pending_o = (load_bursts_q != '0);

  // UNPACK (two copies)
  fill_t                      unpack_fill;
  fill_t                      unpack_group_bits;
  fill_t                      unpack_fill_copy;
  fill_t                      unpack_group_bits_copy;
  raw_t        [NumLanes-1:0] unpack_lanes;
  raw_t        [NumLanes-1:0] unpack_lanes_copy;
  logic                       unpack_push;
  logic                       unpack_room;
  logic                       load_fifo_empty;
  logic                       load_fifo_full;
  logic        [         1:0] load_fifo_count;
  load_group_t                load_fifo_in;
  load_group_t                load_fifo_head;
  logic                       load_flush;

  // A group leaves the buffer only while the load queue has room for it.
  assign unpack_pop = running_i && (unpack_fill >= unpack_group_bits)
      && (load_fifo_count < 2'(LoadFifoDepth)) && (groups_popped_q != groups_total_q);

  // Room for a beat is decided for both outcomes of the pop from registers,
  // so the pop only selects and the subtract stays off RREADY.
  logic unpack_room_popped;
  logic unpack_room_kept;

  assign unpack_room_popped = ((FillWidth + 1)'(unpack_fill)
      <= (FillWidth + 1)'(AxiDataWidth) + (FillWidth + 1)'(unpack_group_bits));
  assign unpack_room_kept = (unpack_fill <= fill_t'(AxiDataWidth));
  assign unpack_room = unpack_pop ? unpack_room_popped : unpack_room_kept;

  // Beats of a stopped or aborted load are taken and dropped, and so is
  // every beat while the bus counts disagree.
  assign r_head_load = (queue_head == BurstLoad);
  assign m_axi_rready_o = active_i
      && (flush_i || (!queue_empty && (!r_head_load || !running_i || unpack_room)));
  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign queue_pop = r_fire && m_axi_rlast_i && !queue_empty;
  assign unpack_push = r_fire && r_head_load && running_i && !flush_i && !queue_empty
      && (m_axi_rresp_i == AxiRespOkay);

  ond_dma_unpack #(
      .Invert(1'b0)
  ) u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .offset_i    (req_i.addr[LogBeatBytes-1:0]),
      .width_i     (req_i.width),
      .push_i      (unpack_push),
      .beat_i      (m_axi_rdata_i),
      .pop_i       (unpack_pop),
      .fill_o      (unpack_fill),
      .group_bits_o(unpack_group_bits),
      .lanes_o     (unpack_lanes)
  );

  ond_dma_unpack #(
      .Invert(1'b1)
  ) u_unpack_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .offset_i    (req_i.addr[LogBeatBytes-1:0]),
      .width_i     (req_i.width),
      .push_i      (unpack_push),
      .beat_i      (m_axi_rdata_i),
      .pop_i       (unpack_pop),
      .fill_o      (unpack_fill_copy),
      .group_bits_o(unpack_group_bits_copy),
      .lanes_o     (unpack_lanes_copy)
  );

  // Range and copy checks of the group entering the load queue
  always_comb begin
    load_fifo_in.lanes = unpack_lanes;
    load_fifo_in.out_of_range = 1'b0;
    load_fifo_in.mismatch = (unpack_lanes != unpack_lanes_copy)
        || (unpack_fill != unpack_fill_copy) || (unpack_group_bits != unpack_group_bits_copy);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (check_range_q && (unpack_lanes[lane] >= raw_t'(modulus_q))) begin
        load_fifo_in.out_of_range = 1'b1;
      end
    end
  end

  ond_dma_queue #(
      .Width($bits(load_group_t)),
      .Depth(LoadFifoDepth)
  ) u_load_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(load_flush),
      .push_i (unpack_pop),
      .data_i (load_fifo_in),
      .pop_i  (ld_fire),
      .data_o (load_fifo_head),
      .empty_o(load_fifo_empty),
      .full_o (load_fifo_full),
      .count_o(load_fifo_count),
      .error_o(load_fifo_error)
  );

  // LOAD STREAM
  // A group that failed its range or copy check is never shown.
  assign ld_valid_o = enable_i && !load_fifo_empty && !load_fifo_head.out_of_range
      && !load_fifo_head.mismatch;
  assign ld_data_o = load_fifo_head.lanes;
  assign ld_fire = ld_valid_o && ld_ready_i;

  // TRANSFER EVENTS
  assign error_beat_o = r_fire && r_head_load && running_i && !queue_empty
      && (m_axi_rresp_i != AxiRespOkay);
  assign error_resp_o = m_axi_rresp_i;
  assign range_stop_o = running_i && !load_fifo_empty && load_fifo_head.out_of_range;
  assign mismatch_stop_o = running_i
      && ((!load_fifo_empty && load_fifo_head.mismatch)
          || (ar_fire && (ar_kind_q == BurstLoad) && ar_mismatch));
  assign last_taken_o = ld_fire && (groups_taken_q == groups_total_q - group_count_t'(1));
  assign load_flush = !running_i || error_beat_o || range_stop_o || mismatch_stop_o;

  assign dup_error_o = (ar_fire && ar_mismatch && (ar_kind_q == BurstLoad))
      || (unpack_pop && load_fifo_in.mismatch);

  // DESCRIPTOR BEATS
  // A descriptor whose fetch met a detection is still delivered in full, with
  // desc_fault_o on its last beat, so that the ring manager fetches it again.
  // Beats lost when the bus counts restart are made up as zeros.
  logic                     desc_beat;
  logic                     desc_fill_q;
  logic [DescBeatWidth-1:0] desc_beat_q;
  logic                     desc_fault_q;
  logic                     desc_rsp_valid_q;
  logic [ AxiDataWidth-1:0] desc_rsp_data_q;
  logic                     desc_rsp_last_q;
  logic [              1:0] desc_rsp_resp_q;
  logic                     desc_rsp_fault_q;
  logic                     desc_last;

  logic                     desc_fill_start;
  logic                     desc_filling;
  logic                     desc_fill_copy_q;
  logic                     desc_open_copy_q;
  logic                     desc_owed;
  logic                     desc_open_mismatch;
  logic                     desc_resync;
  logic                     desc_flag_fault_q;

  // A disagreement of the open flag copies is reported on desc_fault_o and
  // never starts a count restart, which would fail the running job. The ring
  // manager charges it to the descriptor in flight or counts it as idle.
  // Both copies are then set again from whether a descriptor burst is owed.
  assign desc_owed = (ar_valid_q && (ar_kind_q == BurstDesc)) || (queue_count != load_bursts_q);
  assign desc_open_mismatch = (desc_open_q == desc_open_copy_q);
  assign desc_resync = desc_open_mismatch && !desc_take && !(desc_beat && desc_last)
      && !flush_clear_i;

  // At a count restart a fetch is only made up when both copies of its flag
  // agree that it is open. A flag set by a flip alone is simply cleared.
  assign desc_fill_start = flush_clear_i && desc_open_q && !desc_open_copy_q
      && !(desc_beat && desc_last);
  assign desc_filling = desc_fill_q && !desc_fill_copy_q;
  assign desc_beat = (r_fire && !queue_empty && !r_head_load && !desc_fill_q) || desc_filling;
  assign desc_last = (desc_beat_q == DescBeatWidth'(DescBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_open_q  <= 1'b0;
      desc_fill_q  <= 1'b0;
      desc_beat_q  <= '0;
      desc_fault_q <= 1'b0;
    end else begin
      if (desc_take) begin
        desc_open_q <= 1'b1;
      end else if ((desc_beat && desc_last) || (flush_clear_i && !desc_fill_start)) begin
        desc_open_q <= 1'b0;
      end else if (desc_resync) begin
        desc_open_q <= desc_owed;
      end
      if (desc_fill_start) begin
        desc_fill_q <= 1'b1;
      end else if ((desc_beat && desc_last) || flush_clear_i) begin
        desc_fill_q <= 1'b0;
      end
      if (desc_take) begin
        desc_beat_q <= '0;
      end else if (desc_beat) begin
        desc_beat_q <= desc_beat_q + DescBeatWidth'(1);
      end
      if (desc_take) begin
        desc_fault_q <= 1'b0;
      end else if ((ar_fire && ar_mismatch && (ar_kind_q == BurstDesc))
                   || (flush_i && desc_open_q) || desc_open_mismatch) begin
        desc_fault_q <= 1'b1;
      end
    end
  end

  // Flag copies (inverted), each following its own state
  logic ar_valid_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_copy_q  <= 1'b1;
      desc_open_copy_q <= 1'b1;
      desc_fill_copy_q <= 1'b1;
    end else begin
      ar_valid_copy_q <= flush_clear_i
          || !(desc_take || burst_take_o || (!ar_valid_copy_q && !ar_fire));
      if (desc_resync) begin
        desc_open_copy_q <= !desc_owed;
      end else begin
        desc_open_copy_q <= !(desc_take || (!desc_open_copy_q && !(desc_beat && desc_last)
                                            && !(flush_clear_i && !desc_fill_start)));
      end
      desc_fill_copy_q <= !(desc_fill_start
                            || (!desc_fill_copy_q && !(desc_beat && desc_last) && !flush_clear_i));
    end
  end

  assign count_mismatch_o = queue_error || load_fifo_error
      || (load_bursts_q != ~load_bursts_copy_q) || (ar_valid_q == ar_valid_copy_q)
      || (desc_fill_q == desc_fill_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_rsp_valid_q  <= 1'b0;
      desc_rsp_data_q   <= '0;
      desc_rsp_last_q   <= 1'b0;
      desc_rsp_resp_q   <= AxiRespOkay;
      desc_rsp_fault_q  <= 1'b0;
      desc_flag_fault_q <= 1'b0;
    end else begin
      desc_flag_fault_q <= desc_open_mismatch;
      desc_rsp_valid_q <= desc_beat;
      desc_rsp_fault_q <= desc_beat && desc_last
          && (desc_fault_q || desc_filling || flush_i || desc_open_mismatch);
      if (desc_beat) begin
        desc_rsp_data_q <= desc_filling ? '0 : m_axi_rdata_i;
        desc_rsp_last_q <= desc_last;
        desc_rsp_resp_q <= desc_filling ? AxiRespOkay : m_axi_rresp_i;
      end
    end
  end

  assign desc_rsp_valid_o = desc_rsp_valid_q;
  assign desc_rsp_data_o  = desc_rsp_data_q;
  assign desc_rsp_last_o  = desc_rsp_last_q;
  assign desc_rsp_resp_o  = desc_rsp_resp_q;
  assign desc_fault_o     = desc_rsp_fault_q || desc_flag_fault_q;

  assign progress_o       = ar_fire || r_fire;
  assign bus_wait_o       = (ar_valid_q && !m_axi_arready_i) || !queue_empty;
  assign idle_o           = !ar_valid_q && queue_empty && !desc_rsp_valid_q && !desc_open_q;

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(ArStable, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o, m_axi_arlen_o})
  `OND_ASSERT(LoadStreamStable, (ld_valid_o && !ld_ready_i) |=> !enable_i || (ld_valid_o && $stable
                                (ld_data_o)))
  `OND_ASSERT(RBeatExpected, (m_axi_rvalid_i && !flush_i) |-> !queue_empty)
  `OND_ASSERT(DescLastOnEighth, desc_rsp_valid_o |-> (desc_rsp_last_o == (desc_beat_q == '0)))
  `OND_ASSERT(RIdZero, m_axi_rvalid_i |-> (m_axi_rid_i == '0))
  `OND_ASSERT(LoadBurstsTracked, load_bursts_q <= queue_count)
  `OND_ASSERT(LoadFifoBounded, !(load_fifo_full && unpack_pop))
  `OND_ASSERT(DescRequestStable, (desc_req_valid_i && !desc_req_ready_o) |=> desc_req_valid_i)
  `OND_ASSERT_KNOWN(ReadControlKnown, 1'b1, {m_axi_arvalid_o, m_axi_rready_o, ld_valid_o,
                                             desc_rsp_valid_o})
  `OND_ASSERT_KNOWN(LoadDataKnown, ld_valid_o, ld_data_o)

endmodule
