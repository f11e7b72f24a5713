// DMA write side: write address and data channels, responses and the store packer
`include "ond_assert.svh"

module ond_dma_write
  import ond_pkg::*;
#(
    localparam int unsigned BitCountWidth  = PosWidth + 1 + 6,
    localparam int unsigned BeatCountWidth = BitCountWidth - 3 - LogBeatBytes + 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI4 write channels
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
    // completion records
    input  logic                            rec_req_valid_i,
    output logic                            rec_req_ready_o,
    input  addr_t                           rec_req_addr_i,
    input  record_t                         rec_req_data_i,
    output logic                            rec_done_o,
    output logic         [             1:0] rec_done_resp_o,
    // transfer control
    input  logic                            active_i,           // out of reset
    input  logic                            start_i,
    input  logic         [LogBeatBytes-1:0] offset_i,           // byte offset of the buffer
    input  logic         [             5:0] width_i,
    input  logic         [      PosWidth:0] count_i,
    input  logic                            running_i,          // store in its run state, no abort
    // burst generator copies
    input  logic                            burst_valid_i,
    input  addr_t                           burst_addr_i,
    input  logic         [             7:0] burst_len_i,
    input  addr_t                           burst_addr_copy_i,
    input  logic         [             7:0] burst_len_copy_i,
    output logic                            burst_take_o,
    // store queue head
    input  logic                            group_valid_i,
    input  coef_t        [    NumLanes-1:0] group_data_i,
    input  logic         [    NumLanes-1:0] group_poison_i,
    output logic                            group_take_o,
    // transfer results
    output logic                            bursts_pending_o,
    output logic                            address_pending_o,
    output xfer_status_e                    status_o,
    output logic                            partial_o,
    output logic                            partial_abort_o,
    output logic                            idle_o,
    output logic                            dup_error_o
);

  localparam int unsigned GroupCountWidth = PosWidth + 1;
  localparam int unsigned FillWidth = $clog2(AxiDataWidth + NumLanes * RawWidth + 1);
  localparam int unsigned QueueCountWidth = $clog2(AxiMaxOutstanding + 1);
  localparam int unsigned RecordBeats = RecordBytes / AxiStrbWidth;
  localparam int unsigned BeatFifoDepth = 2;


  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [GroupCountWidth-1:0] group_count_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [FillWidth-1:0] fill_t;

  typedef enum logic {
    BurstRecord = 1'b0,
    BurstStore  = 1'b1
  } write_kind_e;

  typedef struct packed {
    write_kind_e kind;
    logic [7:0]  len;
  } write_burst_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    bad;
  } store_beat_t;

  // WRITE ADDRESS
  // One response slot stays free for records, so a record never waits for the
  // responses of store bursts.
  logic               aw_valid_q;
  addr_t              aw_addr_q;
  logic         [7:0] aw_len_q;
  write_kind_e        aw_kind_q;
  addr_t              aw_addr_copy_q;  // inverted
  logic         [7:0] aw_len_copy_q;  // inverted
  logic               aw_fire;
  logic               aw_mismatch;
  logic               rec_take;
  logic               rec_busy_q;
  record_t            rec_data_q;
  logic               response_queue_full;
  logic               response_queue_empty;
  logic               response_queue_head;  // write_kind_e
  queue_count_t       response_queue_count;

  assign rec_req_ready_o = active_i && !aw_valid_q && !response_queue_full && !rec_busy_q;
  assign rec_take = rec_req_valid_i && rec_req_ready_o;
  assign burst_take_o = running_i && burst_valid_i && !aw_valid_q && !rec_req_valid_i
      && (response_queue_count < queue_count_t'(AxiMaxOutstanding - 1));
  assign aw_fire = aw_valid_q && m_axi_awready_i;
  assign aw_mismatch = (aw_addr_q != ~aw_addr_copy_q) || (aw_len_q != ~aw_len_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q     <= 1'b0;
      aw_addr_q      <= '0;
      aw_len_q       <= '0;
      aw_kind_q      <= BurstRecord;
      aw_addr_copy_q <= '1;
      aw_len_copy_q  <= '1;
    end else if (rec_take) begin
      aw_valid_q     <= 1'b1;
      aw_addr_q      <= rec_req_addr_i;
      aw_len_q       <= 8'(RecordBeats - 1);
      aw_kind_q      <= BurstRecord;
      aw_addr_copy_q <= ~rec_req_addr_i;
      aw_len_copy_q  <= ~8'(RecordBeats - 1);
    end else if (burst_take_o) begin
      aw_valid_q     <= 1'b1;
      aw_addr_q      <= burst_addr_i;
      aw_len_q       <= burst_len_i;
      aw_kind_q      <= BurstStore;
      aw_addr_copy_q <= ~burst_addr_copy_i;
      aw_len_copy_q  <= ~burst_len_copy_i;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_data_q <= '0;
    end else if (rec_take) begin
      rec_data_q <= rec_req_data_i;
    end
  end

  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = aw_len_q;
  assign m_axi_awsize_o  = 3'(LogBeatBytes);
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCacheModifiable;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_awvalid_o = aw_valid_q;

  // BURSTS AWAITING DATA AND RESPONSE
  write_burst_t write_queue_in;
  write_burst_t write_queue_head;
  logic         write_queue_empty;
  logic         write_queue_full;
  logic         write_queue_pop;
  queue_count_t write_queue_count;
  logic         b_fire;
  queue_count_t store_bursts_q;

  assign write_queue_in.kind = rec_take ? BurstRecord : BurstStore;
  assign write_queue_in.len  = rec_take ? 8'(RecordBeats - 1) : burst_len_i;

  ond_fifo #(
      .Width($bits(write_burst_t)),
      .Depth(AxiMaxOutstanding)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (rec_take || burst_take_o),
      .data_i (write_queue_in),
      .pop_i  (write_queue_pop),
      .data_o (write_queue_head),
      .empty_o(write_queue_empty),
      .full_o (write_queue_full),
      .count_o(write_queue_count)
  );

  assign m_axi_bready_o = active_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;

  ond_fifo #(
      .Width(1),
      .Depth(AxiMaxOutstanding)
  ) u_response_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (rec_take || burst_take_o),
      .data_i (burst_take_o),
      .pop_i  (b_fire),
      .data_o (response_queue_head),
      .empty_o(response_queue_empty),
      .full_o (response_queue_full),
      .count_o(response_queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_bursts_q <= '0;
    end else begin
      store_bursts_q <= store_bursts_q + queue_count_t'(burst_take_o)
          - queue_count_t'(b_fire && (response_queue_head == BurstStore));
    end
  end

  assign bursts_pending_o  = (store_bursts_q != '0);
  assign address_pending_o = aw_valid_q;

  // PACK (two copies)
  fill_t                           pack_fill;
  fill_t                           pack_fill_copy;
  beat_count_t                     pack_beats;
  beat_count_t                     pack_beats_copy;
  logic         [AxiDataWidth-1:0] pack_data;
  logic         [AxiDataWidth-1:0] pack_data_copy;
  logic         [AxiStrbWidth-1:0] pack_strb;
  logic         [AxiStrbWidth-1:0] pack_strb_copy;
  logic                            pack_poison;
  logic                            pack_poison_copy;
  logic                            pack_last;
  logic                            pack_last_copy;
  logic                            pack_mismatch;
  logic                            group_valid_q;
  group_count_t                    groups_total_q;
  group_count_t                    groups_loaded_q;
  group_count_t                    groups_pushed_q;
  logic                            group_push;
  logic                            beat_emit;
  logic         [             1:0] beat_fifo_count;

  // The last beat of a store leaves with whatever the buffer holds.
  assign beat_emit = running_i && (beat_fifo_count < 2'(BeatFifoDepth))
      && ((pack_fill >= fill_t'(AxiDataWidth))
          || ((groups_pushed_q == groups_total_q) && (pack_fill != '0)));
  assign group_push = running_i && group_valid_q
      && ((pack_fill < fill_t'(AxiDataWidth)) || beat_emit);
  assign group_take_o = running_i && group_valid_i && (!group_valid_q || group_push)
      && (groups_loaded_q != groups_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q   <= 1'b0;
      groups_total_q  <= '0;
      groups_loaded_q <= '0;
      groups_pushed_q <= '0;
    end else if (start_i) begin
      group_valid_q   <= 1'b0;
      groups_total_q  <= group_count_t'(count_i >> LogNumLanes);
      groups_loaded_q <= '0;
      groups_pushed_q <= '0;
    end else begin
      if (!running_i) begin
        group_valid_q <= 1'b0;
      end else if (group_take_o) begin
        group_valid_q <= 1'b1;
      end else if (group_push) begin
        group_valid_q <= 1'b0;
      end
      if (group_take_o) begin
        groups_loaded_q <= groups_loaded_q + group_count_t'(1);
      end
      if (group_push) begin
        groups_pushed_q <= groups_pushed_q + group_count_t'(1);
      end
    end
  end

  ond_dma_pack #(
      .Invert(1'b0)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .offset_i     (offset_i),
      .width_i      (width_i),
      .count_i      (count_i),
      .load_i       (group_take_o),
      .data_i       (group_data_i),
      .poison_i     (group_poison_i),
      .push_i       (group_push),
      .emit_i       (beat_emit),
      .fill_o       (pack_fill),
      .beats_o      (pack_beats),
      .beat_data_o  (pack_data),
      .beat_strb_o  (pack_strb),
      .beat_poison_o(pack_poison),
      .beat_last_o  (pack_last)
  );

  ond_dma_pack #(
      .Invert(1'b1)
  ) u_pack_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .offset_i     (offset_i),
      .width_i      (width_i),
      .count_i      (count_i),
      .load_i       (group_take_o),
      .data_i       (group_data_i),
      .poison_i     (group_poison_i),
      .push_i       (group_push),
      .emit_i       (beat_emit),
      .fill_o       (pack_fill_copy),
      .beats_o      (pack_beats_copy),
      .beat_data_o  (pack_data_copy),
      .beat_strb_o  (pack_strb_copy),
      .beat_poison_o(pack_poison_copy),
      .beat_last_o  (pack_last_copy)
  );

  assign pack_mismatch = (pack_data != pack_data_copy) || (pack_strb != pack_strb_copy)
      || (pack_last != pack_last_copy) || (pack_fill != pack_fill_copy)
      || (pack_beats != pack_beats_copy);

  // STORE BEATS
  // A beat that is poisoned or fails the copy compare marks itself and every
  // later beat of the store, so none of them carries strobes.
  store_beat_t beat_fifo_in;
  store_beat_t beat_fifo_head;
  logic        beat_fifo_empty;
  logic        beat_fifo_full;
  logic        beat_fifo_pop;
  logic        pack_bad_q;

  assign beat_fifo_in.data = pack_data;
  assign beat_fifo_in.strb = pack_strb;
  assign beat_fifo_in.bad  = pack_bad_q || pack_mismatch || pack_poison || pack_poison_copy;

  ond_fifo #(
      .Width($bits(store_beat_t)),
      .Depth(BeatFifoDepth)
  ) u_beat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(!running_i),
      .push_i (beat_emit),
      .data_i (beat_fifo_in),
      .pop_i  (beat_fifo_pop),
      .data_o (beat_fifo_head),
      .empty_o(beat_fifo_empty),
      .full_o (beat_fifo_full),
      .count_o(beat_fifo_count)
  );

  // WRITE DATA
  // Beats owed for a store that is no longer running go out as zeros with no
  // strobes. A bus error or an address copy mismatch suppresses the strobes
  // of every beat that leaves after it.
  logic                    w_valid_q;
  logic [AxiDataWidth-1:0] w_data_q;
  logic [AxiStrbWidth-1:0] w_strb_q;
  logic                    w_last_q;
  logic [             7:0] w_beat_q;
  logic                    w_load;
  logic                    w_head_record;
  logic                    w_last;
  logic                    w_suppress_q;
  logic [AxiDataWidth-1:0] w_data_d;
  logic [AxiStrbWidth-1:0] w_strb_d;
  logic                    store_beat_sent;
  logic                    store_beat_written;

  assign w_head_record = (write_queue_head.kind == BurstRecord);
  assign w_load = (!w_valid_q || m_axi_wready_i) && !write_queue_empty
      && (w_head_record || !running_i || !beat_fifo_empty);
  assign w_last = (w_beat_q == write_queue_head.len);
  assign write_queue_pop = w_load && w_last;
  assign beat_fifo_pop = w_load && !w_head_record && running_i;

  always_comb begin
    w_data_d = '0;
    w_strb_d = '0;
    if (w_head_record) begin
      w_data_d = AxiDataWidth'(rec_data_q >> (32'(w_beat_q) * AxiDataWidth));
      w_strb_d = '1;
    end else if (running_i) begin
      w_data_d = beat_fifo_head.data;
      if (!beat_fifo_head.bad && !w_suppress_q) begin
        w_strb_d = beat_fifo_head.strb;
      end
    end
  end

  assign store_beat_sent    = w_load && !w_head_record;
  assign store_beat_written = store_beat_sent && (w_strb_d != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
      w_beat_q  <= '0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_data_q  <= w_data_d;
      w_strb_q  <= w_strb_d;
      w_last_q  <= w_last;
      w_beat_q  <= w_last ? '0 : w_beat_q + 8'd1;
    end else if (m_axi_wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_busy_q <= 1'b0;
    end else if (rec_take) begin
      rec_busy_q <= 1'b1;
    end else if (write_queue_pop && w_head_record) begin
      rec_busy_q <= 1'b0;
    end
  end

  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;

  // RECORD RESPONSES
  logic       rec_done_q;
  logic [1:0] rec_done_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_done_q      <= 1'b0;
      rec_done_resp_q <= AxiRespOkay;
    end else begin
      rec_done_q <= b_fire && (response_queue_head == BurstRecord);
      if (b_fire && (response_queue_head == BurstRecord)) begin
        rec_done_resp_q <= m_axi_bresp_i;
      end
    end
  end

  assign rec_done_o      = rec_done_q;
  assign rec_done_resp_o = rec_done_resp_q;

  // STORE RESULT
  logic         store_b_error;
  logic         error_q;
  xfer_status_e error_status_q;
  logic         mismatch_q;
  logic         written_any_q;
  logic         suppressed_any_q;
  beat_count_t  beats_sent_q;

  assign store_b_error = b_fire && (response_queue_head == BurstStore)
      && (m_axi_bresp_i != AxiRespOkay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_bad_q       <= 1'b0;
      w_suppress_q     <= 1'b0;
      error_q          <= 1'b0;
      error_status_q   <= XferOk;
      mismatch_q       <= 1'b0;
      written_any_q    <= 1'b0;
      suppressed_any_q <= 1'b0;
      beats_sent_q     <= '0;
    end else if (start_i) begin
      pack_bad_q       <= 1'b0;
      w_suppress_q     <= 1'b0;
      error_q          <= 1'b0;
      error_status_q   <= XferOk;
      mismatch_q       <= 1'b0;
      written_any_q    <= 1'b0;
      suppressed_any_q <= 1'b0;
      beats_sent_q     <= '0;
    end else begin
      if (beat_emit && beat_fifo_in.bad) begin
        pack_bad_q <= 1'b1;
        mismatch_q <= 1'b1;
      end
      if (aw_fire && (aw_kind_q == BurstStore) && aw_mismatch) begin
        w_suppress_q <= 1'b1;
        mismatch_q   <= 1'b1;
      end
      if (store_b_error) begin
        w_suppress_q <= 1'b1;
        if (!error_q) begin
          error_q        <= 1'b1;
          error_status_q <= (m_axi_bresp_i == AxiRespDecErr) ? XferDecErr : XferSlvErr;
        end
      end
      if (store_beat_sent) begin
        beats_sent_q <= beats_sent_q + beat_count_t'(1);
      end
      if (store_beat_written) begin
        written_any_q <= 1'b1;
      end
      if (store_beat_sent && !store_beat_written) begin
        suppressed_any_q <= 1'b1;
      end
    end
  end

  assign status_o = error_q ? error_status_q : (mismatch_q ? XferMismatch : XferOk);
  assign partial_o = written_any_q && suppressed_any_q;
  assign partial_abort_o = written_any_q && (suppressed_any_q || (beats_sent_q != pack_beats));

  assign dup_error_o = (aw_fire && aw_mismatch) || (beat_emit && pack_mismatch);

  assign idle_o = !aw_valid_q && write_queue_empty && response_queue_empty && !w_valid_q
      && !rec_busy_q;

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(AwStable, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `OND_ASSERT_HANDSHAKE(WStable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                  m_axi_wlast_o})
  `OND_ASSERT(BResponseExpected, m_axi_bvalid_i |-> !response_queue_empty)
  `OND_ASSERT(BIdZero, m_axi_bvalid_i |-> (m_axi_bid_i == '0))
  `OND_ASSERT(StoreBurstsTracked, store_bursts_q <= response_queue_count)
  `OND_ASSERT(DataBeforeResponse, write_queue_count <= response_queue_count)
  `OND_ASSERT(WriteQueueBounded, !(write_queue_full && (rec_take || burst_take_o)))
  `OND_ASSERT(BeatFifoBounded, !(beat_fifo_full && beat_emit))
  `OND_ASSERT(RecordRequestStable, (rec_req_valid_i && !rec_req_ready_o) |=> rec_req_valid_i)
  `OND_ASSERT_KNOWN(WriteControlKnown, 1'b1, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                                              rec_done_o})
  `OND_ASSERT_KNOWN(WriteDataKnown, m_axi_wvalid_o, {m_axi_wdata_o, m_axi_wstrb_o})

endmodule
