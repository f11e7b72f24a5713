// DMA write side: write address, data and response channels for commits and records
`include "ond_assert.svh"

module ond_dma_write
  import ond_pkg::*;
#(
    localparam int unsigned WordWidth = AxiDataWidth + AxiStrbWidth,
    localparam int unsigned QueueCountWidth = $clog2(AxiMaxOutstanding + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // AXI4 write channels
    output logic    [  AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                      m_axi_awaddr_o,
    output logic    [             7:0] m_axi_awlen_o,
    output logic    [             2:0] m_axi_awsize_o,
    output logic    [             1:0] m_axi_awburst_o,
    output logic    [             3:0] m_axi_awcache_o,
    output logic    [             2:0] m_axi_awprot_o,
    output logic                       m_axi_awvalid_o,
    input  logic                       m_axi_awready_i,
    output logic    [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic    [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                       m_axi_wlast_o,
    output logic                       m_axi_wvalid_o,
    input  logic                       m_axi_wready_i,
    input  logic    [  AxiIdWidth-1:0] m_axi_bid_i,
    input  logic    [             1:0] m_axi_bresp_i,
    input  logic                       m_axi_bvalid_i,
    output logic                       m_axi_bready_o,
    // completion records
    input  logic                       rec_req_valid_i,
    output logic                       rec_req_ready_o,
    input  addr_t                      rec_req_addr_i,
    input  record_t                    rec_req_data_i,
    output logic                       rec_done_o,
    output logic    [             1:0] rec_done_resp_o,
    // control
    input  logic                       active_i,           // out of reset
    input  logic                       flush_i,            // bus counts disagree
    input  logic                       flush_clear_i,      // bus quiet, counts restart
    input  logic                       stop_i,             // commit stopped, strobes off
    // commit bursts
    input  logic                       burst_valid_i,
    input  addr_t                      burst_addr_i,
    input  logic    [             7:0] burst_len_i,
    input  addr_t                      burst_addr_copy_i,
    input  logic    [             7:0] burst_len_copy_i,
    input  logic    [             2:0] burst_command_i,
    output logic                       burst_take_o,
    // staged beats
    input  logic                       beat_valid_i,
    input  logic    [   WordWidth-1:0] beat_word_i,
    input  logic                       beat_double_i,
    output logic                       beat_pop_o,
    // events
    output logic                       store_detect_o,     // AW, W register or staging check
    output logic                       record_detect_o,
    output logic                       b_error_o,
    output logic    [             1:0] b_error_resp_o,
    output logic    [             2:0] b_error_command_o,
    output logic                       strobe_sent_o,
    output logic                       store_busy_o,
    output logic    [             2:0] store_command_o,    // STORE of the burst in progress
    output logic                       store_aw_valid_o,
    output logic                       count_mismatch_o,
    output logic                       progress_o,
    output logic                       bus_wait_o,
    output logic                       idle_o
);

  localparam int unsigned RecordBeats = RecordBytes / AxiStrbWidth;
  localparam int unsigned WireWidth = 1 + WordWidth;  // {last, strobes, data}
  localparam int unsigned WireCodeWidth = WireWidth + ecc_width(WireWidth);

  typedef logic [QueueCountWidth-1:0] queue_count_t;

  typedef enum logic {
    BurstRecord = 1'b0,
    BurstStore  = 1'b1
  } write_kind_e;

  typedef struct packed {
    logic        parity;   // even over the entry
    write_kind_e kind;
    logic [2:0]  command;
    logic        bad;      // address failed its check while held
    logic [7:0]  len;
  } write_burst_t;

  typedef struct packed {
    logic        parity;   // even over the entry
    write_kind_e kind;
    logic [2:0]  command;
    logic        bad;
  } response_t;

  // WRITE ADDRESS
  // One response slot stays free for records, so a record never waits for the
  // responses of store bursts. An AW is held for one cycle after it is loaded
  // so that both copies are compared before AWVALID rises.
  logic               aw_loaded_q;
  logic               aw_valid_q;
  addr_t              aw_addr_q;
  logic         [7:0] aw_len_q;
  write_kind_e        aw_kind_q;
  logic               aw_kind_copy_q;  // inverted
  logic         [2:0] aw_command_q;
  addr_t              aw_addr_copy_q;  // inverted
  logic         [7:0] aw_len_copy_q;  // inverted
  logic               aw_bad_q;
  logic               aw_free;
  logic               aw_mismatch;
  logic               aw_fail;
  logic               aw_drop;
  logic               aw_fire;
  logic               rec_take;
  logic               rec_busy_q;
  logic               rec_reload;
  logic               rec_again_q;  // record AW to be formed again
  logic               rec_again_copy_q;  // inverted
  logic               rec_retry_q;  // second attempt under way
  logic               rec_held_bad_q;  // record burst sent with strobes low
  addr_t              rec_addr_q;
  addr_t              rec_addr_copy_q;  // inverted
  logic               aw_loaded_copy_q;  // inverted
  logic               aw_valid_copy_q;  // inverted
  logic               w_valid_copy_q;  // inverted
  logic               rec_busy_copy_q;  // inverted
  logic               rec_open_copy_q;  // inverted
  record_t            rec_data_q;
  logic               response_queue_full;
  logic               response_queue_empty;
  response_t          response_queue_head;
  queue_count_t       response_queue_count;

  assign aw_free = !aw_loaded_q && !aw_valid_q;
  assign rec_req_ready_o = active_i && !flush_i && aw_free && !response_queue_full && !rec_busy_q
      && !rec_again_q && !rec_held_bad_q;
  assign rec_take = rec_req_valid_i && rec_req_ready_o;
  assign rec_reload = rec_again_q && active_i && !flush_i && aw_free && !response_queue_full;
  assign burst_take_o = active_i && !flush_i && !stop_i && burst_valid_i && aw_free
      && !rec_req_valid_i && !rec_again_q
      && (response_queue_count < queue_count_t'(AxiMaxOutstanding - 1));
  assign aw_fire = aw_valid_q && m_axi_awready_i;
  assign aw_mismatch = (aw_addr_q != ~aw_addr_copy_q) || (aw_len_q != ~aw_len_copy_q);
  assign aw_fail = (aw_loaded_q || aw_valid_q) && aw_mismatch && !aw_bad_q;
  assign aw_drop = aw_loaded_q && (aw_mismatch || flush_i || (stop_i && aw_kind_q == BurstStore));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_loaded_q    <= 1'b0;
      aw_valid_q     <= 1'b0;
      aw_addr_q      <= '0;
      aw_len_q       <= '0;
      aw_kind_q      <= BurstRecord;
      aw_kind_copy_q <= 1'b1;
      aw_command_q   <= '0;
      aw_addr_copy_q <= '1;
      aw_len_copy_q  <= '1;
      aw_bad_q       <= 1'b0;
    end else if (flush_clear_i) begin
      aw_loaded_q <= 1'b0;
      aw_valid_q  <= 1'b0;
    end else begin
      if (rec_take) begin
        aw_loaded_q    <= 1'b1;
        aw_addr_q      <= rec_req_addr_i;
        aw_len_q       <= 8'(RecordBeats - 1);
        aw_kind_q      <= BurstRecord;
        aw_kind_copy_q <= 1'b1;
        aw_command_q   <= '0;
        aw_addr_copy_q <= ~rec_req_addr_i;
        aw_len_copy_q  <= ~8'(RecordBeats - 1);
      end else if (rec_reload) begin
        aw_loaded_q    <= 1'b1;
        aw_addr_q      <= rec_addr_q;
        aw_len_q       <= 8'(RecordBeats - 1);
        aw_kind_q      <= BurstRecord;
        aw_kind_copy_q <= 1'b1;
        aw_command_q   <= '0;
        aw_addr_copy_q <= rec_addr_copy_q;
        aw_len_copy_q  <= ~8'(RecordBeats - 1);
      end else if (burst_take_o) begin
        aw_loaded_q    <= 1'b1;
        aw_addr_q      <= burst_addr_i;
        aw_len_q       <= burst_len_i;
        aw_kind_q      <= BurstStore;
        aw_kind_copy_q <= 1'b0;
        aw_command_q   <= burst_command_i;
        aw_addr_copy_q <= ~burst_addr_copy_i;
        aw_len_copy_q  <= ~burst_len_copy_i;
      end else if (aw_loaded_q) begin
        aw_loaded_q <= 1'b0;
        aw_valid_q  <= !aw_drop;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end

      if (rec_take || rec_reload || burst_take_o || aw_fire) begin
        aw_bad_q <= 1'b0;
      end else if (aw_fail) begin
        aw_bad_q <= 1'b1;
      end
    end
  end

  // The request address is kept in two copies for a second attempt, since
  // the ring manager may change its outputs once the request is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_data_q      <= '0;
      rec_addr_q      <= '0;
      rec_addr_copy_q <= '1;
    end else if (rec_take) begin
      rec_data_q      <= rec_req_data_i;
      rec_addr_q      <= rec_req_addr_i;
      rec_addr_copy_q <= ~rec_req_addr_i;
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
  // Both queues take a burst when its AW is accepted, with the length the bus
  // saw, so the beats sent always match the burst even after a flip.
  write_burst_t write_queue_in;
  write_burst_t write_queue_head;
  logic         write_queue_empty;
  logic         write_queue_full;
  logic         write_queue_pop;
  queue_count_t write_queue_count;
  response_t    response_queue_in;
  logic         b_fire;
  logic         b_pop;

  assign write_queue_in.kind    = aw_kind_q;
  assign write_queue_in.command = aw_command_q;
  assign write_queue_in.bad     = aw_bad_q || aw_mismatch;
  assign write_queue_in.len     = aw_len_q;
  assign write_queue_in.parity  = ^{aw_kind_q, aw_command_q, aw_bad_q || aw_mismatch, aw_len_q};

  logic write_queue_error;
  logic response_queue_error;

  ond_dma_queue #(
      .Width($bits(write_burst_t)),
      .Depth(AxiMaxOutstanding)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_clear_i),
      .push_i (aw_fire),
      .data_i (write_queue_in),
      .pop_i  (write_queue_pop),
      .data_o (write_queue_head),
      .empty_o(write_queue_empty),
      .full_o (write_queue_full),
      .count_o(write_queue_count),
      .error_o(write_queue_error)
  );

  assign response_queue_in.kind    = aw_kind_q;
  assign response_queue_in.command = aw_command_q;
  assign response_queue_in.bad     = aw_bad_q || aw_mismatch;
  assign response_queue_in.parity  = ^{aw_kind_q, aw_command_q, aw_bad_q || aw_mismatch};

  // Responses with nothing owed are taken and dropped.
  assign m_axi_bready_o            = active_i;
  assign b_fire                    = m_axi_bvalid_i && m_axi_bready_o;
  assign b_pop                     = b_fire && !response_queue_empty;

  ond_dma_queue #(
      .Width($bits(response_t)),
      .Depth(AxiMaxOutstanding)
  ) u_response_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_clear_i),
      .push_i (aw_fire),
      .data_i (response_queue_in),
      .pop_i  (b_pop),
      .data_o (response_queue_head),
      .empty_o(response_queue_empty),
      .full_o (response_queue_full),
      .count_o(response_queue_count),
      .error_o(response_queue_error)
  );

  // STORE BURSTS OWED A RESPONSE (second copy inverted)
  queue_count_t store_bursts_q;
  queue_count_t store_bursts_copy_q;
  logic         store_b_fire;

  assign store_b_fire = b_pop && (response_queue_head.kind == BurstStore);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_bursts_q      <= '0;
      store_bursts_copy_q <= '1;
    end else if (flush_clear_i) begin
      store_bursts_q      <= '0;
      store_bursts_copy_q <= '1;
    end else begin
      store_bursts_q <= store_bursts_q + queue_count_t'(aw_fire && (aw_kind_q == BurstStore))
          - queue_count_t'(store_b_fire);
      store_bursts_copy_q <= ~(~store_bursts_copy_q
                               + queue_count_t'(aw_fire && (aw_kind_q == BurstStore))
                               - queue_count_t'(store_b_fire));
    end
  end

  // WRITE DATA
  // The W register holds each beat with check bits over data, strobes and
  // last. Strobes are taken from the beat only while the commit runs and its
  // staging word decoded clean, so every owed beat after a stop goes out
  // with no strobes.
  logic                                      w_valid_q;
  logic        [           AxiDataWidth-1:0] w_data_q;
  logic        [           AxiStrbWidth-1:0] w_strb_q;
  logic                                      w_last_q;
  logic        [WireCodeWidth-WireWidth-1:0] w_check_q;
  write_kind_e                               w_kind_q;
  logic        [                        7:0] w_beat_q;
  logic        [                        7:0] w_beat_copy_q;  // inverted
  logic        [                        7:0] w_beat_third_q;
  logic        [                        7:0] w_beat;
  logic                                      w_beat_mismatch;
  logic                                      w_load;
  logic                                      w_head_record;
  logic                                      w_suppress;
  logic                                      w_last;
  logic        [           AxiDataWidth-1:0] w_data_d;
  logic        [           AxiStrbWidth-1:0] w_strb_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // The encoder passes its data through; only the check bits are kept.
  logic        [          WireCodeWidth-1:0] w_code_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      w_double;
  logic                                      w_fire;
  logic                                      w_fail;
  logic                                      store_detect;

  assign w_head_record = (write_queue_head.kind == BurstRecord);
  assign w_suppress = flush_i || write_queue_head.bad
      || (!w_head_record && (stop_i || store_detect));
  assign w_load = (!w_valid_q || m_axi_wready_i) && !write_queue_empty
      && (w_head_record || w_suppress || beat_valid_i);
  // WLAST comes from a bitwise vote of three beat counts against the length
  // queued with the accepted AW, so a flip of any one count still ends
  // every burst on its AWLEN + 1st beat.
  assign w_beat = (w_beat_q & ~w_beat_copy_q) | (w_beat_q & w_beat_third_q)
      | (~w_beat_copy_q & w_beat_third_q);
  assign w_beat_mismatch = (w_beat_q != ~w_beat_copy_q) || (w_beat_q != w_beat_third_q);
  assign w_last = (w_beat == write_queue_head.len);
  assign write_queue_pop = w_load && w_last;
  assign beat_pop_o = w_load && !w_head_record && !w_suppress;
  assign w_double = beat_pop_o && beat_double_i;

  always_comb begin
    w_data_d = '0;
    w_strb_d = '0;
    if (w_head_record) begin
      w_data_d = AxiDataWidth'(rec_data_q >> (32'(w_beat) * AxiDataWidth));
      if (!w_suppress) begin
        w_strb_d = '1;
      end
    end else if (!w_suppress) begin
      w_data_d = beat_word_i[AxiDataWidth-1:0];
      if (!beat_double_i) begin
        w_strb_d = beat_word_i[AxiDataWidth+:AxiStrbWidth];
      end
    end
  end

  ond_secded_enc #(
      .DataWidth(WireWidth)
  ) u_wire_enc (
      .data_i({w_last, w_strb_d, w_data_d}),
      .code_o(w_code_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q      <= 1'b0;
      w_data_q       <= '0;
      w_strb_q       <= '0;
      w_last_q       <= 1'b0;
      w_check_q      <= '0;
      w_kind_q       <= BurstRecord;
      w_beat_q       <= '0;
      w_beat_copy_q  <= '1;
      w_beat_third_q <= '0;
    end else begin
      if (w_load) begin
        w_valid_q      <= 1'b1;
        w_data_q       <= w_data_d;
        w_strb_q       <= w_strb_d;
        w_last_q       <= w_last;
        w_check_q      <= w_code_d[WireCodeWidth-1:WireWidth];
        w_kind_q       <= write_queue_head.kind;
        w_beat_q       <= w_last ? '0 : w_beat + 8'd1;
        w_beat_copy_q  <= ~(w_last ? '0 : w_beat + 8'd1);
        w_beat_third_q <= w_last ? '0 : w_beat + 8'd1;
      end else if (m_axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
      if (flush_clear_i) begin
        w_valid_q      <= 1'b0;
        w_beat_q       <= '0;
        w_beat_copy_q  <= '1;
        w_beat_third_q <= '0;
      end
    end
  end

  // W REGISTER CHECK
  // A W register that fails its check has its strobes cut at the port in
  // the same cycle, so the flipped beat writes nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WireCodeWidth-1:0] w_code_now;  // check bits only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     w_bad;
  logic                     w_bad_seen_q;

  ond_secded_enc #(
      .DataWidth(WireWidth)
  ) u_wire_check (
      .data_i({w_last_q, w_strb_q, w_data_q}),
      .code_o(w_code_now)
  );

  assign w_bad  = w_valid_q && (w_code_now[WireCodeWidth-1:WireWidth] != w_check_q);
  assign w_fire = w_valid_q && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_bad_seen_q <= 1'b0;
    end else if (w_load) begin
      w_bad_seen_q <= 1'b0;
    end else if (w_bad) begin
      w_bad_seen_q <= 1'b1;
    end
  end

  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_bad ? '0 : w_strb_q;
  assign m_axi_wlast_o  = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;

  // RECORDS
  // A record whose address fails its check is sent once more from the kept
  // request address. Before AWVALID the AW is dropped at once, while AWVALID
  // is held the burst goes out with strobes low and the second attempt
  // follows its response. A second failure, or a flipped W beat, ends the
  // record as a slave error.
  logic       rec_done_q;
  logic [1:0] rec_done_resp_q;
  logic       rec_b_fire;
  logic       rec_lost;
  logic       rec_drop;
  logic       rec_again_early;
  logic       rec_again_late;
  logic       rec_again;
  logic       rec_w_bad_q;
  logic       rec_open_q;

  // A record response counts only while either copy of the open flag is set,
  // so a burst repeated by a flip never reports a second record. At a count
  // restart a record is reported lost only when both copies hold it open.
  assign rec_b_fire = b_pop && (response_queue_head.kind == BurstRecord)
      && (rec_open_q || !rec_open_copy_q);
  assign rec_lost = flush_clear_i && rec_open_q && !rec_open_copy_q;
  assign rec_again_early = aw_loaded_q && (aw_kind_q == BurstRecord) && aw_mismatch && !flush_i
      && !rec_retry_q;
  assign rec_again_late = rec_b_fire && response_queue_head.bad && !rec_retry_q;
  assign rec_again = rec_again_early || rec_again_late;
  assign rec_drop = aw_loaded_q && (aw_kind_q == BurstRecord) && aw_drop && !rec_again_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_busy_q      <= 1'b0;
      rec_open_q      <= 1'b0;
      rec_again_q     <= 1'b0;
      rec_retry_q     <= 1'b0;
      rec_held_bad_q  <= 1'b0;
      rec_w_bad_q     <= 1'b0;
      rec_done_q      <= 1'b0;
      rec_done_resp_q <= AxiRespOkay;
    end else begin
      if (rec_take || rec_reload) begin
        rec_busy_q <= 1'b1;
      end else if ((write_queue_pop && w_head_record) || rec_drop || flush_clear_i) begin
        rec_busy_q <= 1'b0;
      end
      if (rec_take) begin
        rec_open_q <= 1'b1;
      end else if ((rec_b_fire && !rec_again_late) || rec_drop || flush_clear_i) begin
        rec_open_q <= 1'b0;
      end
      if (rec_again) begin
        rec_again_q <= 1'b1;
      end else if (rec_reload || flush_clear_i) begin
        rec_again_q <= 1'b0;
      end
      if (rec_take) begin
        rec_retry_q <= 1'b0;
      end else if (rec_again) begin
        rec_retry_q <= 1'b1;
      end
      if (aw_fire && (aw_kind_q == BurstRecord) && (aw_bad_q || aw_mismatch)) begin
        rec_held_bad_q <= 1'b1;
      end else if (rec_b_fire || flush_clear_i) begin
        rec_held_bad_q <= 1'b0;
      end
      if (rec_take) begin
        rec_w_bad_q <= 1'b0;
      end else if (w_bad && (w_kind_q == BurstRecord)) begin
        rec_w_bad_q <= 1'b1;
      end
      rec_done_q <= (rec_b_fire && !rec_again_late) || rec_drop || rec_lost;
      if (rec_b_fire) begin
        rec_done_resp_q <= (response_queue_head.bad || rec_w_bad_q) ? AxiRespSlvErr : m_axi_bresp_i;
      end else if (rec_drop || rec_lost) begin
        rec_done_resp_q <= AxiRespSlvErr;
      end
    end
  end

  assign rec_done_o = rec_done_q;
  assign rec_done_resp_o = rec_done_resp_q;

  // CONTROL FLAG COPIES (inverted)
  // Each copy follows the same set and clear events from its own state, so a
  // flip of a flag or of its copy shows as a bus count mismatch.
  logic flag_mismatch;
  logic queue_parity_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_loaded_copy_q <= 1'b1;
      aw_valid_copy_q  <= 1'b1;
      w_valid_copy_q   <= 1'b1;
      rec_busy_copy_q  <= 1'b1;
      rec_open_copy_q  <= 1'b1;
      rec_again_copy_q <= 1'b1;
    end else if (flush_clear_i) begin
      aw_loaded_copy_q <= 1'b1;
      aw_valid_copy_q  <= 1'b1;
      w_valid_copy_q   <= 1'b1;
      rec_busy_copy_q  <= 1'b1;
      rec_open_copy_q  <= 1'b1;
      rec_again_copy_q <= 1'b1;
    end else begin
      aw_loaded_copy_q <= !(rec_take || rec_reload || burst_take_o);
      aw_valid_copy_q <= !((!aw_loaded_copy_q && !aw_drop) || (!aw_valid_copy_q && !aw_fire));
      w_valid_copy_q <= !(w_load || (!w_valid_copy_q && !m_axi_wready_i));
      rec_busy_copy_q <= !(rec_take || rec_reload || (!rec_busy_copy_q
          && !((write_queue_pop && w_head_record) || rec_drop)));
      rec_open_copy_q <= !(rec_take || (!rec_open_copy_q
                                        && !((rec_b_fire && !rec_again_late) || rec_drop)));
      rec_again_copy_q <= !(rec_again || (!rec_again_copy_q && !rec_reload));
    end
  end

  assign flag_mismatch = (aw_kind_q == aw_kind_copy_q) || (aw_loaded_q == aw_loaded_copy_q) || (aw_valid_q == aw_valid_copy_q)
      || (w_valid_q == w_valid_copy_q) || (rec_busy_q == rec_busy_copy_q)
      || (rec_open_q == rec_open_copy_q) || (rec_again_q == rec_again_copy_q);
  assign queue_parity_error = (!write_queue_empty && ^write_queue_head)
      || (!response_queue_empty && ^response_queue_head);

  // EVENTS
  assign w_fail = w_bad && !w_bad_seen_q;

  // Double errors are left out here, as they depend on the beat being loaded.
  // A beat of a store burst marked bad is reported again, so that a flip
  // of the mark alone does not drop data unseen.
  assign store_detect = (aw_fail && (aw_kind_q == BurstStore))
      || (w_fail && (w_kind_q == BurstStore));
  assign store_detect_o = store_detect || w_double
      || (w_load && !w_head_record && write_queue_head.bad);
  assign record_detect_o = (aw_fail && (aw_kind_q == BurstRecord))
      || (w_fail && (w_kind_q == BurstRecord));
  assign b_error_o = store_b_fire && (m_axi_bresp_i != AxiRespOkay);
  assign b_error_resp_o = m_axi_bresp_i;
  assign b_error_command_o = response_queue_head.command;
  assign strobe_sent_o = w_fire && (w_kind_q == BurstStore) && (m_axi_wstrb_o != '0);
  assign store_busy_o = ((aw_loaded_q || aw_valid_q) && (aw_kind_q == BurstStore))
      || (store_bursts_q != '0);
  assign store_aw_valid_o = aw_valid_q && (aw_kind_q == BurstStore);
  assign store_command_o = (!write_queue_empty && !w_head_record) ? write_queue_head.command
                                                                 : aw_command_q;

  assign count_mismatch_o = flag_mismatch || queue_parity_error || write_queue_error
      || response_queue_error || (store_bursts_q != ~store_bursts_copy_q)
      || w_beat_mismatch;

  assign progress_o = aw_fire || w_fire || b_fire;
  assign bus_wait_o = (aw_valid_q && !m_axi_awready_i) || (w_valid_q && !m_axi_wready_i)
      || !response_queue_empty;
  assign idle_o = aw_free && write_queue_empty && response_queue_empty && !w_valid_q && !rec_busy_q
      && !rec_again_q;

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(AwStable, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `OND_ASSERT(WStable,
              (m_axi_wvalid_o && !m_axi_wready_i && !w_bad) |=> (m_axi_wvalid_o && (w_bad || $stable
              ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))))
  `OND_ASSERT(AwValidAfterCheck, $rose(aw_valid_q) |-> $past(aw_loaded_q && !aw_mismatch))
  `OND_ASSERT(WBeatHasBurst, w_load |-> !write_queue_empty)
  `OND_ASSERT(WLastEndsBurst, w_load |-> (w_last == (w_beat == write_queue_head.len)))
  `OND_ASSERT(WBeatWithinBurst, !write_queue_empty |-> (w_beat <= write_queue_head.len))
  `OND_ASSERT(BIdZero, m_axi_bvalid_i |-> (m_axi_bid_i == '0))
  `OND_ASSERT(BResponseExpected, (m_axi_bvalid_i && !flush_i) |-> !response_queue_empty)
  `OND_ASSERT(StoreBurstsTracked, store_bursts_q <= response_queue_count)
  `OND_ASSERT(DataBeforeResponse, write_queue_count <= response_queue_count)
  `OND_ASSERT(WriteQueueBounded, !(write_queue_full && aw_fire))
  `OND_ASSERT(ResponseQueueBounded, !(response_queue_full && aw_fire))
  `OND_ASSERT(OneAwAtATime, !(aw_loaded_q && aw_valid_q))
  `OND_ASSERT(RecordRequestStable, (rec_req_valid_i && !rec_req_ready_o) |=> rec_req_valid_i)
  `OND_ASSERT(RecordOneRetry, rec_again |-> !rec_retry_q)
  `OND_ASSERT(RecordRetryOwnsAw, rec_reload |-> !(rec_take || burst_take_o))
  `OND_COVER(RecordRetryEarly, rec_again_early)
  `OND_COVER(RecordRetryLate, rec_again_late)
  `OND_ASSERT_KNOWN(WriteControlKnown, 1'b1, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                                              rec_done_o})
  `OND_ASSERT_KNOWN(WriteDataKnown, m_axi_wvalid_o, {m_axi_wdata_o, m_axi_wstrb_o})

endmodule
