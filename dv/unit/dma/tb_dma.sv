// Unit testbench of the DMA against an AXI4 memory model

module tb_dma;
  import ond_pkg::*;

  localparam int unsigned BeatBytes = AxiStrbWidth;
  localparam int unsigned LogBeatBytes = $clog2(AxiStrbWidth);
  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned BeatCountWidthTb = AxiAddrWidth - LogBeatBytes;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", MaxCycles);
    end
  end

  // DUT SIGNALS
  logic         [  AxiIdWidth-1:0] awid;
  addr_t                           awaddr;
  logic         [             7:0] awlen;
  logic         [             2:0] awsize;
  logic         [             1:0] awburst;
  logic         [             3:0] awcache;
  logic         [             2:0] awprot;
  logic                            awvalid;
  logic                            awready;
  logic         [AxiDataWidth-1:0] wdata;
  logic         [AxiStrbWidth-1:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  logic                            wready;
  logic         [  AxiIdWidth-1:0] bid;
  logic         [             1:0] bresp;
  logic                            bvalid;
  logic                            bready;
  logic         [  AxiIdWidth-1:0] arid;
  addr_t                           araddr;
  logic         [             7:0] arlen;
  logic         [             2:0] arsize;
  logic         [             1:0] arburst;
  logic         [             3:0] arcache;
  logic         [             2:0] arprot;
  logic                            arvalid;
  logic                            arready;
  logic         [  AxiIdWidth-1:0] rid;
  logic         [AxiDataWidth-1:0] rdata;
  logic         [             1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  logic                            rready;

  logic                            desc_req_valid;
  logic                            desc_req_ready;
  addr_t                           desc_req_addr;
  logic                            desc_rsp_valid;
  logic         [AxiDataWidth-1:0] desc_rsp_data;
  logic                            desc_rsp_last;
  logic         [             1:0] desc_rsp_resp;
  logic                            rec_req_valid;
  logic                            rec_req_ready;
  addr_t                           rec_req_addr;
  record_t                         rec_req_data;
  logic                            rec_done;
  logic         [             1:0] rec_done_resp;
  logic                            xfer_req_valid;
  logic                            xfer_req_ready;
  xfer_req_t                       xfer_req;
  logic                            xfer_done;
  xfer_status_e                    xfer_status;
  logic                            ld_valid;
  logic                            ld_ready;
  raw_t         [    NumLanes-1:0] ld_data;
  logic                            st_valid;
  coef_t        [    NumLanes-1:0] st_data;
  logic         [    NumLanes-1:0] st_poison;
  residue_t     [    NumLanes-1:0] st_residue;
  logic                            st_credit;
  logic                            stage_clear;
  logic                            commit;
  logic                            commit_busy;
  logic                            commit_started;
  logic                            commit_done;
  xfer_status_e                    commit_status;
  logic                            commit_partial;
  logic         [             2:0] commit_command;
  logic                            abort;
  logic                            idle;
  logic                            err_dup;
  logic                            record_fault;
  logic                            desc_fault;
  logic                            progress;
  logic                            bus_wait;

  ond_dma u_dma (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .desc_req_valid_i(desc_req_valid),
      .desc_req_ready_o(desc_req_ready),
      .desc_req_addr_i (desc_req_addr),
      .desc_rsp_valid_o(desc_rsp_valid),
      .desc_rsp_data_o (desc_rsp_data),
      .desc_rsp_last_o (desc_rsp_last),
      .desc_rsp_resp_o (desc_rsp_resp),
      .rec_req_valid_i (rec_req_valid),
      .rec_req_ready_o (rec_req_ready),
      .rec_req_addr_i  (rec_req_addr),
      .rec_req_data_i  (rec_req_data),
      .rec_done_o      (rec_done),
      .rec_done_resp_o (rec_done_resp),
      .xfer_req_valid_i(xfer_req_valid),
      .xfer_req_ready_o(xfer_req_ready),
      .xfer_req_i      (xfer_req),
      .xfer_done_o     (xfer_done),
      .xfer_status_o   (xfer_status),
      .ld_valid_o      (ld_valid),
      .ld_ready_i      (ld_ready),
      .ld_data_o       (ld_data),
      .st_valid_i      (st_valid),
      .st_data_i       (st_data),
      .st_poison_i     (st_poison),
      .st_residue_i    (st_residue),
      .st_credit_o     (st_credit),
      .stage_clear_i   (stage_clear),
      .commit_i        (commit),
      .commit_busy_o   (commit_busy),
      .commit_started_o(commit_started),
      .commit_done_o   (commit_done),
      .commit_status_o (commit_status),
      .commit_partial_o(commit_partial),
      .commit_command_o(commit_command),
      .abort_i         (abort),
      .idle_o          (idle),
      .err_dup_o       (err_dup),
      .record_fault_o  (record_fault),
      .desc_fault_o    (desc_fault),
      .progress_o      (progress),
      .bus_wait_o      (bus_wait)
  );

  // SCOREBOARD
  int unsigned passed;
  int unsigned failed;

  bit protocol_checks;  // bus rule checks of the memory model
  bit monitor_progress;  // progress and bus wait checks

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // MEMORY CONTENTS
  // Bytes never written read as a fixed pattern of their address.
  byte unsigned mem[longint unsigned];

  function automatic byte unsigned pattern(longint unsigned address);
    longint unsigned mixed;
    mixed = address * 64'h9E37_79B9_7F4A_7C15;
    return byte'(mixed >> 56);
  endfunction

  function automatic byte unsigned mem_get(longint unsigned address);
    return mem.exists(address) ? mem[address] : pattern(address);
  endfunction

  // ERROR INJECTION
  typedef struct {
    longint unsigned low;
    longint unsigned high;      // inclusive
    logic [1:0]      resp;
    bit              on_write;
  } error_range_t;

  error_range_t error_ranges[$];

  function automatic logic [1:0] resp_for(longint unsigned beat_addr, bit on_write);
    foreach (error_ranges[index]) begin
      if ((error_ranges[index].on_write == on_write)
          && (beat_addr + BeatBytes - 1 >= error_ranges[index].low)
          && (beat_addr <= error_ranges[index].high)) begin
        return error_ranges[index].resp;
      end
    end
    return RespOkay;
  endfunction

  // MODEL SETTINGS
  int unsigned ready_percent_ar;
  int unsigned ready_percent_aw;
  int unsigned ready_percent_w;
  bit          w_hold;  // WREADY low while set
  bit          aw_hold;  // AWREADY low while set
  bit          ar_hold;  // ARREADY low while set
  bit          w_flipped;  // the W register was flipped on purpose
  int unsigned valid_percent_r;
  int unsigned valid_percent_b;
  int unsigned read_latency;
  int unsigned write_latency;

  task automatic set_traffic(int unsigned ready_percent, int unsigned latency);
    ready_percent_ar = ready_percent;
    ready_percent_aw = ready_percent;
    ready_percent_w  = ready_percent;
    valid_percent_r  = ready_percent;
    valid_percent_b  = ready_percent;
    read_latency     = latency;
    write_latency    = latency;
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // AXI RULES SEEN FROM THE MEMORY
  function automatic void check_address(addr_t address, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst, logic [3:0] cache, logic [2:0] prot,
                                        logic [AxiIdWidth-1:0] id, string channel);
    longint unsigned last_byte;
    last_byte = address + (longint'(len) + 1) * BeatBytes - 1;
    if (!protocol_checks) begin
      return;
    end
    check(id == '0, {channel, " ID is 0"});
    check(size == 3'(LogBeatBytes), {channel, " full-width beats"});
    check(burst == 2'b01, {channel, " INCR burst"});
    check(cache == 4'b0011 && prot == 3'b000, {channel, " cache and prot"});
    check(len <= 8'd15, {channel, " at most 16 beats"});
    check((address % BeatBytes) == 0, {channel, " beat-aligned address"});
    check((address >> 12) == (last_byte >> 12), {channel, " no 4 KB crossing"});
  endfunction

  // Stability of every manager channel while valid waits for ready
  logic                               arvalid_prev;
  logic                               arready_prev;
  logic [           AxiAddrWidth+7:0] ar_payload_prev;
  logic                               awvalid_prev;
  logic                               awready_prev;
  logic [           AxiAddrWidth+7:0] aw_payload_prev;
  logic                               wvalid_prev;
  logic                               wready_prev;
  logic [AxiDataWidth+AxiStrbWidth:0] w_payload_prev;

  always @(posedge clk) begin
    if (rst_n && protocol_checks) begin
      if (arvalid_prev && !arready_prev) begin
        check(arvalid && ({araddr, arlen} == ar_payload_prev), "AR held until ready");
      end
      if (awvalid_prev && !awready_prev) begin
        check(awvalid && ({awaddr, awlen} == aw_payload_prev), "AW held until ready");
      end
      if (wvalid_prev && !wready_prev && !w_flipped) begin
        check(wvalid && ({wdata, wstrb, wlast} == w_payload_prev), "W held until ready");
      end
    end
    arvalid_prev    <= arvalid;
    arready_prev    <= arready;
    ar_payload_prev <= {araddr, arlen};
    awvalid_prev    <= awvalid;
    awready_prev    <= awready;
    aw_payload_prev <= {awaddr, awlen};
    wvalid_prev     <= wvalid;
    wready_prev     <= wready;
    w_payload_prev  <= {wdata, wstrb, wlast};
  end

  // READ SIDE OF THE MODEL
  typedef struct {
    longint unsigned address;
    int unsigned     len;
    longint unsigned due;
  } burst_t;

  burst_t          read_bursts        [$];
  int unsigned     read_beat;
  int unsigned     reads_outstanding;
  int unsigned     ar_count;
  int unsigned     r_beats_presented;
  int unsigned     r_beats_taken;
  longint unsigned new_ar_after_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bursts.delete();
      read_beat         = 0;
      reads_outstanding = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rdata   <= '0;
      rresp   <= RespOkay;
      rlast   <= 1'b0;
      rid     <= '0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        check_address(araddr, arlen, arsize, arburst, arcache, arprot, arid, "AR");
        check(reads_outstanding < 4 || !protocol_checks, "at most four reads outstanding");
        burst.address = araddr;
        burst.len     = arlen;
        burst.due     = cycle + read_latency;
        read_bursts.push_back(burst);
        reads_outstanding++;
        ar_count++;
      end
      arready <= !ar_hold && chance(ready_percent_ar);

      if (rvalid && rready) begin
        r_beats_taken++;
        if (rlast) begin
          reads_outstanding--;
        end
      end
      if (!rvalid || rready) begin
        if ((read_bursts.size() != 0) && (read_bursts[0].due <= cycle) && chance(
                valid_percent_r
            )) begin
          longint unsigned beat_addr;
          logic [AxiDataWidth-1:0] beat;
          beat_addr = read_bursts[0].address + longint'(read_beat) * BeatBytes;
          for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
            beat[lane*8+:8] = mem_get(beat_addr + lane);
          end
          rvalid <= 1'b1;
          rdata  <= beat;
          rresp  <= resp_for(beat_addr, 1'b0);
          rlast  <= (read_beat == read_bursts[0].len);
          r_beats_presented++;
          if (read_beat == read_bursts[0].len) begin
            read_beat = 0;
            void'(read_bursts.pop_front());
          end else begin
            read_beat++;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // WRITE SIDE OF THE MODEL
  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } write_beat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } response_t;

  burst_t          write_bursts                                                 [$];
  write_beat_t     write_beats                                                  [$];
  response_t       responses                                                    [$];
  int unsigned     writes_outstanding;
  int unsigned     aw_count;
  int unsigned     aw_beats;
  int unsigned     w_beats;
  int unsigned     w_strobed_beats;
  int unsigned     late_strobed_beats;
  longint unsigned abort_rise;
  bit              abort_watch;
  bit              error_watch;  // a write error starts the watch like an abort
  longint unsigned aw_window_low;
  longint unsigned aw_window_high;
  int unsigned     aw_outside;
  bit              w_new;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_bursts.delete();
      write_beats.delete();
      responses.delete();
      writes_outstanding = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= RespOkay;
      bid     <= '0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        check_address(awaddr, awlen, awsize, awburst, awcache, awprot, awid, "AW");
        check(writes_outstanding < 4 || !protocol_checks, "at most four writes outstanding");
        if ((awaddr < aw_window_low) || (awaddr > aw_window_high)) begin
          aw_outside++;
        end
        burst.address = awaddr;
        burst.len     = awlen;
        burst.due     = 0;
        write_bursts.push_back(burst);
        writes_outstanding++;
        aw_count++;
        aw_beats += awlen + 1;
      end
      awready <= !aw_hold && chance(ready_percent_aw);

      // A beat first seen two cycles after abort rose was loaded under abort
      w_new = wvalid && (!wvalid_prev || wready_prev);
      if (wvalid && wready) begin
        write_beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        write_beats.push_back(beat);
        w_beats++;
        if (wstrb != '0) begin
          w_strobed_beats++;
        end
      end
      if (w_new && abort_watch && (cycle >= abort_rise + 2) && (wstrb != '0)) begin
        late_strobed_beats++;
      end
      if (awvalid && (!awvalid_prev || awready_prev) && abort_watch && (cycle >= abort_rise + 2))
      begin
        new_ar_after_abort++;
      end
      if (arvalid && (!arvalid_prev || arready_prev) && abort_watch && (cycle >= abort_rise + 2))
      begin
        new_ar_after_abort++;
      end
      wready <= !w_hold && chance(ready_percent_w);

      // Match bursts with their beats
      while ((write_bursts.size() != 0) && (write_beats.size() > write_bursts[0].len)) begin
        logic [1:0] burst_resp;
        response_t response;
        burst_resp = RespOkay;
        for (int unsigned beat = 0; beat <= write_bursts[0].len; beat++) begin
          longint unsigned beat_addr;
          logic [1:0] beat_resp;
          beat_addr = write_bursts[0].address + longint'(beat) * BeatBytes;
          beat_resp = resp_for(beat_addr, 1'b1);
          check(write_beats[0].last == (beat == write_bursts[0].len) || !protocol_checks,
                "WLAST on the last beat");
          if (beat_resp != RespOkay) begin
            burst_resp = beat_resp;
          end else begin
            for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
              if (write_beats[0].strb[lane]) begin
                mem[beat_addr+lane] = write_beats[0].data[lane*8+:8];
              end
            end
          end
          void'(write_beats.pop_front());
        end
        response.resp = burst_resp;
        response.due  = cycle + write_latency;
        responses.push_back(response);
        void'(write_bursts.pop_front());
      end

      if (bvalid && bready) begin
        writes_outstanding--;
        if ((bresp != RespOkay) && error_watch && !abort_watch) begin
          abort_rise  = cycle;
          abort_watch = 1'b1;
        end
      end
      if (!bvalid || bready) begin
        if ((responses.size() != 0) && (responses[0].due <= cycle) && chance(valid_percent_b)) begin
          bvalid <= 1'b1;
          bresp  <= responses[0].resp;
          void'(responses.pop_front());
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // PACKING MODEL
  typedef int unsigned coef_list_t[$];

  function automatic longint unsigned buffer_bytes(int unsigned width, int unsigned count);
    return longint'(width) * count / 8;
  endfunction

  // Write coefficients into the memory image, LSB first from the byte address
  function automatic void pack_into(ref byte unsigned image[longint unsigned],
                                    input longint unsigned address, input int unsigned width,
                                    input coef_list_t coefs);
    for (int unsigned index = 0; index < coefs.size(); index++) begin
      for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
        longint unsigned position;
        longint unsigned byte_addr;
        byte unsigned    value;
        position          = longint'(index) * width + bit_index;
        byte_addr         = address + position / 8;
        value             = image.exists(byte_addr) ? image[byte_addr] : pattern(byte_addr);
        value[position%8] = coefs[index][bit_index];
        image[byte_addr]  = value;
      end
    end
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit <= 1) ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic int unsigned coef_limit(int unsigned width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
  endfunction

  // Largest value a store can carry at a width
  function automatic int unsigned store_limit(int unsigned width);
    return coef_limit((width < CoefWidth) ? width : CoefWidth);
  endfunction

  // Random odd modulus of the width's top bit, within the build's limit
  function automatic int unsigned random_modulus(int unsigned width);
    int unsigned bits;
    int unsigned top;
    bits = (width < CoefWidth) ? width : CoefWidth;
    top  = (32'd1 << (bits - 1));
    return top + (random_below(top - 2) | 1);
  endfunction

  function automatic longint unsigned random_address(bit cross_4k);
    longint unsigned base;
    base = longint'($urandom_range(255, 1)) << 16;
    if (cross_4k) begin
      return base + 4096 * $urandom_range(7, 1) - $urandom_range(300, 1);
    end
    return base + $urandom_range(8191, 0);
  endfunction

  // SEQUENCER SIDE DRIVERS
  int unsigned                        credits;
  logic        [    AxiDataWidth-1:0] flip_data;
  logic        [BeatCountWidthTb-1:0] flip_addr;
  logic        [BeatCountWidthTb-1:0] flip_total;
  logic        [  2*AxiDataWidth-1:0] flip_buffer;
  int unsigned                        load_ready_percent;
  raw_t                               load_seen          [$];
  int unsigned                        err_dup_count;
  int unsigned                        record_fault_count;
  int unsigned                        beats_emitted;
  int unsigned                        desc_fault_count;
  bit                                 started_seen;
  logic                               started_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_ready <= 1'b0;
    end else begin
      if (ld_valid && ld_ready) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          load_seen.push_back(ld_data[lane]);
        end
      end
      ld_ready <= chance(load_ready_percent);
      if (st_credit) begin
        credits++;
      end
      if (err_dup) begin
        err_dup_count++;
      end
      if (record_fault) begin
        record_fault_count++;
      end
      if (desc_fault) begin
        desc_fault_count++;
      end
      if (commit_started) begin
        started_seen = 1'b1;
      end
      if (commit_started && !started_prev) begin
        check(awvalid, "commit counts as started with its first AW");
      end
      started_prev <= commit_started;
      if (u_dma.u_stage.beat_emit) begin
        beats_emitted++;
      end
    end
  end

  task automatic start_transfer(xfer_kind_e kind, longint unsigned address, int unsigned width,
                                int unsigned count, int unsigned modulus, int unsigned command = 0);
    xfer_req.kind    <= kind;
    xfer_req.command <= 3'(command);
    xfer_req.addr    <= address;
    xfer_req.width   <= 6'(width);
    xfer_req.count   <= ($bits(xfer_req.count))'(count);
    xfer_req.p       <= coef_t'(modulus);
    xfer_req_valid   <= 1'b1;
    @(posedge clk);
    while (!xfer_req_ready) begin
      @(posedge clk);
    end
    xfer_req_valid <= 1'b0;
  endtask

  task automatic wait_done(output xfer_status_e status);
    while (!xfer_done) begin
      @(posedge clk);
    end
    status = xfer_status;
    @(posedge clk);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (!idle || (read_bursts.size() != 0) || rvalid || (responses.size() != 0) || bvalid
           || (writes_outstanding != 0) || (reads_outstanding != 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 40000) begin
        $fatal(1, "DMA never became idle");
      end
    end
    @(posedge clk);
  endtask

  // Streams count coefficients into the store queue within the credits
  task automatic stream_store(coef_list_t coefs, int unsigned poison_index, int unsigned gap);
    int unsigned group;
    group = 0;
    while ((group < coefs.size() / NumLanes) && !abort && rst_n) begin
      if ((credits > 0) && !chance(gap)) begin
        st_valid <= 1'b1;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          st_data[lane] <= coef_t'(coefs[group*NumLanes+lane]);
          st_residue[lane] <= residue_t'(64'(coef_t'(coefs[group*NumLanes+lane])) % 127);
          st_poison[lane] <= (group * NumLanes + lane == poison_index);
        end
        credits--;
        group++;
      end else begin
        st_valid <= 1'b0;
      end
      @(posedge clk);
    end
    st_valid  <= 1'b0;
    st_poison <= '0;
  endtask

  // LOAD TESTS
  function automatic coef_list_t random_coefs(int unsigned count, int unsigned limit);
    coef_list_t coefs;
    for (int unsigned index = 0; index < count; index++) begin
      coefs.push_back((limit == 0) ? $urandom() : random_below(limit));
    end
    return coefs;
  endfunction

  task automatic load_case(xfer_kind_e kind, longint unsigned address, int unsigned width,
                           int unsigned count, int unsigned modulus, coef_list_t coefs,
                           xfer_status_e expect_status, int unsigned expect_values, string name);
    xfer_status_e status;
    pack_into(mem, address, width, coefs);
    load_seen.delete();
    start_transfer(kind, address, width, count, modulus);
    wait_done(status);
    check(status == expect_status, $sformatf(
          "%s: status %s, expected %s", name, status.name(), expect_status.name()));
    if (expect_status == XferOk || expect_status == XferRange) begin
      check(load_seen.size() == expect_values, $sformatf(
            "%s: %0d values, expected %0d", name, load_seen.size(), expect_values));
    end else begin
      check(load_seen.size() <= expect_values, $sformatf(
            "%s: %0d values, at most %0d", name, load_seen.size(), expect_values));
    end
    for (int unsigned index = 0; index < load_seen.size() && index < coefs.size(); index++) begin
      if (load_seen[index] != raw_t'(coefs[index])) begin
        check(1'b0, $sformatf(
              "%s: value %0d is %0h, expected %0h", name, index, load_seen[index], coefs[index]));
        break;
      end
    end
    wait_idle();
  endtask

  task automatic load_sweep();
    for (int unsigned width = 12; width <= 32; width++) begin
      for (int unsigned round = 0; round < 3; round++) begin
        int unsigned     count;
        int unsigned     modulus;
        longint unsigned address;
        coef_list_t      coefs;
        count   = 256 << random_below(MaxLogN - 7);
        modulus = random_modulus(width);
        address = random_address(round == 1);
        coefs   = random_coefs(count, modulus);
        set_traffic((round == 0) ? 100 : 40 + random_below(60), 2 + random_below(12));
        load_ready_percent = (round == 0) ? 100 : 30 + random_below(70);
        load_case(XferLoad, address, width, count, modulus, coefs, XferOk, count, $sformatf(
                  "load width %0d at %0h", width, address));
      end
    end
  endtask

  // A load across the boundary where the lower half of the page number wraps,
  // which the burst generators step in two registered carries
  task automatic page_half_wrap_case();
    longint unsigned address;
    coef_list_t      coefs;
    address = (64'd1 << (12 + (AxiAddrWidth - 12) / 2)) - 64'd96;
    coefs   = random_coefs(MaxN, coef_limit(20));
    set_traffic(80, 4);
    load_ready_percent = 100;
    load_case(XferLoad, address, 20, MaxN, coef_limit(CoefWidth), coefs, XferOk, MaxN,
              "load across the page number half wrap");
  endtask

  task automatic param_case();
    coef_list_t coefs;
    longint unsigned address;
    coefs   = random_coefs(4, 0);
    address = random_address(1'b0) & ~longint'(15);
    load_case(XferParam, address, 32, 4, 0, coefs, XferOk, 4, "param block");
  endtask

  task automatic load_range_case();
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned     width;
      int unsigned     count;
      int unsigned     modulus;
      int unsigned     bad;
      longint unsigned address;
      coef_list_t      coefs;
      width   = 12 + random_below(21);
      count   = 256;
      modulus = random_modulus(width);
      if (modulus >= coef_limit(width)) begin
        modulus = modulus - 2;
      end
      address = random_address(1'b0);
      coefs = random_coefs(count, modulus);
      bad = random_below(count);
      coefs[bad] = (round % 2 == 0) ? modulus :
          modulus + random_below(coef_limit(width) - modulus + 1);
      set_traffic(70, 4);
      load_ready_percent = 60;
      load_case(XferLoad, address, width, count, modulus, coefs, XferRange,
                (bad / NumLanes) * NumLanes, $sformatf("range error at %0d", bad));
    end
  endtask

  // A bus error in the middle of a load: nothing past the failing beat
  task automatic load_error_case(logic [1:0] resp);
    int unsigned     width;
    int unsigned     count;
    longint unsigned address;
    longint unsigned error_addr;
    int unsigned     values_before;
    int unsigned     modulus;
    coef_list_t      coefs;
    error_range_t    range;
    width          = 12 + random_below(21);
    count          = 512;
    address        = random_address(1'b0);
    modulus        = random_modulus(width);
    coefs          = random_coefs(count, modulus);
    error_addr     = (address + buffer_bytes(width, count) / 2) & ~longint'(BeatBytes - 1);
    range.low      = error_addr;
    range.high     = error_addr + BeatBytes - 1;
    range.resp     = resp;
    range.on_write = 1'b0;
    error_ranges.push_back(range);
    values_before = ((error_addr - address) * 8) / width;  // values wholly before the failing beat
    set_traffic(80, 6);
    load_ready_percent = 80;
    load_case(XferLoad, address, width, count, modulus, coefs,
              (resp == RespDecErr) ? XferDecErr : XferSlvErr, values_before, $sformatf(
              "load bus error %0b", resp));
    error_ranges.delete();
  endtask

  // STAGED STORES
  // Each STORE of a job is staged and kept here with its coefficients, so
  // the expected memory after the commit comes from the packing model.
  typedef struct {
    longint unsigned address;
    int unsigned     width;
    int unsigned     count;
    int unsigned     command;
    coef_list_t      coefs;
  } staged_store_t;

  staged_store_t job_stores  [$];
  byte unsigned  job_before  [longint unsigned];
  byte unsigned  job_expected[longint unsigned];

  function automatic int unsigned beats_of(longint unsigned address, int unsigned width,
                                           int unsigned count);
    return int'((address % BeatBytes + buffer_bytes(width, count) + BeatBytes - 1) / BeatBytes);
  endfunction

  function automatic int unsigned job_beats();
    int unsigned total;
    total = 0;
    foreach (job_stores[index]) begin
      total +=
          beats_of(job_stores[index].address, job_stores[index].width, job_stores[index].count);
    end
    return total;
  endfunction

  task automatic new_job();
    stage_clear <= 1'b1;
    @(posedge clk);
    stage_clear <= 1'b0;
    job_stores.delete();
    job_before.delete();
    job_expected.delete();
    aw_window_low  = '1;
    aw_window_high = '0;
  endtask

  // Snapshot of every destination with a margin on both sides
  task automatic job_snapshot();
    job_before.delete();
    foreach (job_stores[index]) begin
      longint unsigned first;
      longint unsigned last;
      first = job_stores[index].address - 64;
      last = job_stores[index].address +
          buffer_bytes(job_stores[index].width, job_stores[index].count) + 64;
      for (longint unsigned byte_addr = first; byte_addr < last; byte_addr++) begin
        job_before[byte_addr] = mem_get(byte_addr);
      end
      if ((job_stores[index].address & ~longint'(BeatBytes - 1)) < aw_window_low) begin
        aw_window_low = job_stores[index].address & ~longint'(BeatBytes - 1);
      end
      if (last > aw_window_high) begin
        aw_window_high = last;
      end
    end
    job_expected = job_before;
    foreach (job_stores[index]) begin
      pack_into(job_expected, job_stores[index].address, job_stores[index].width,
                job_stores[index].coefs);
    end
  endtask

  task automatic stage_store(longint unsigned address, int unsigned width, int unsigned count,
                             int unsigned command, int unsigned poison_index,
                             output xfer_status_e status);
    staged_store_t store;
    store.address = address;
    store.width   = width;
    store.count   = count;
    store.command = command;
    store.coefs   = random_coefs(count, store_limit(width));
    start_transfer(XferStore, address, width, count, 0, command);
    stream_store(store.coefs, poison_index, 20);
    wait_done(status);
    job_stores.push_back(store);
  endtask

  task automatic run_commit(output xfer_status_e status, output logic partial,
                            output logic [2:0] command);
    started_seen = 1'b0;
    commit <= 1'b1;
    @(posedge clk);
    commit <= 1'b0;
    while (!commit_done) begin
      @(posedge clk);
      check(commit_busy || commit_done || !rst_n, "commit busy until done");
    end
    status  = commit_status;
    partial = commit_partial;
    command = commit_command;
    @(posedge clk);
  endtask

  typedef enum int {
    MemoryAll,      // every destination byte written
    MemoryNone,     // nothing written
    MemoryOldOrNew  // each byte either as before or as packed
  } memory_expect_e;

  function automatic void check_memory(memory_expect_e mode, string name);
    int unsigned wrong;
    wrong = 0;
    foreach (job_before[byte_addr]) begin
      byte unsigned now;
      bit           good;
      now = mem_get(byte_addr);
      unique case (mode)
        MemoryAll:  good = (now == job_expected[byte_addr]);
        MemoryNone: good = (now == job_before[byte_addr]);
        default:    good = (now == job_before[byte_addr]) || (now == job_expected[byte_addr]);
      endcase
      if (!good) begin
        if (wrong < 4) begin
          $display("  byte %0h is %02h, before %02h, packed %02h", byte_addr, now,
                   job_before[byte_addr], job_expected[byte_addr]);
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: %0d bytes wrong", name, wrong));
  endfunction

  // Counters of the write channels over one commit
  task automatic watch_reset();
    w_beats            = 0;
    aw_beats           = 0;
    w_strobed_beats    = 0;
    late_strobed_beats = 0;
    new_ar_after_abort = 0;
    aw_outside         = 0;
    abort_watch        = 1'b0;
  endtask

  function automatic void check_commit_bus(string name);
    check(w_beats == aw_beats, $sformatf("%s: %0d W beats for %0d owed", name, w_beats, aw_beats));
    check(write_beats.size() == 0, {name, ": no W beat without a burst"});
    check(aw_outside == 0, {name, ": every AW inside the destinations"});
  endfunction

  // One job: STOREs staged one after the other, then the commit
  task automatic store_job(int unsigned stores, bit cross_4k, string name);
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    int unsigned        aw_before;
    new_job();
    watch_reset();
    aw_before = aw_count;
    for (int unsigned index = 0; index < stores; index++) begin
      int unsigned     width;
      int unsigned     count;
      longint unsigned address;
      width   = 12 + random_below(21);
      count   = 256 << random_below(MaxLogN - 7);
      address = random_address(cross_4k) + (longint'(index) << 24);
      if (job_beats() + beats_of(address, width, count) > StagingBeats) begin
        count = 256;
      end
      if (job_beats() + beats_of(address, width, count) > StagingBeats) begin
        width = 12;
      end
      if (job_beats() + beats_of(address, width, count) > StagingBeats) begin
        break;
      end
      stage_store(address, width, count, index + 1, '1, status);
      check(status == XferOk, $sformatf("%s: STORE %0d staged, %s", name, index, status.name()));
    end
    job_snapshot();
    repeat (5) @(posedge clk);
    check(aw_count == aw_before, {name, ": nothing written before the commit"});
    run_commit(status, partial, command);
    wait_idle();
    check(status == XferOk, $sformatf("%s: commit %s", name, status.name()));
    check(!partial, {name, ": not partial"});
    check(started_seen, {name, ": commit started"});
    check_commit_bus(name);
    check_memory(MemoryAll, name);
  endtask

  task automatic store_sweep();
    for (int unsigned width = 12; width <= 32; width++) begin
      for (int unsigned round = 0; round < 2; round++) begin
        set_traffic((round == 0) ? 100 : 40 + random_below(60), 2 + random_below(12));
        store_job(1, round == 1, $sformatf("store width %0d round %0d", width, round));
      end
    end
  endtask

  task automatic multi_store_case();
    for (int unsigned round = 0; round < 6; round++) begin
      set_traffic((round < 2) ? 100 : 30 + random_below(70), 2 + random_below(12));
      store_job(2 + random_below(MaxCommands - 1), round % 2 == 1, $sformatf(
                "job of several STOREs %0d", round));
    end
  endtask

  // The largest STORE, unaligned, fills staging but for the end beats
  task automatic full_staging_case();
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    new_job();
    watch_reset();
    set_traffic(100, 10);
    stage_store(random_address(1'b0) | longint'(1), 32, MaxN, 3, '1, status);
    check(status == XferOk, "largest STORE staged");
    check(job_beats() == MaxN * 4 / BeatBytes + 1, "largest STORE beats");
    job_snapshot();
    run_commit(status, partial, command);
    wait_idle();
    check(status == XferOk && !partial, "largest STORE committed");
    check_commit_bus("largest STORE");
    check_memory(MemoryAll, "largest STORE");
  endtask

  // AWREADY and WREADY held low for long stretches in the middle of a commit
  task automatic stall_case();
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    for (int unsigned round = 0; round < 2; round++) begin
      new_job();
      watch_reset();
      set_traffic(100, 4);
      stage_store(random_address(1'b1), 24, MaxN, 1, '1, status);
      stage_store(random_address(1'b0) + (longint'(1) << 24), 13, 256, 2, '1, status);
      job_snapshot();
      if (round == 0) begin
        ready_percent_aw = 10;
        ready_percent_w  = 15;
      end
      fork
        run_commit(status, partial, command);
        begin
          while (w_beats < 20) begin
            @(posedge clk);
          end
          w_hold = 1'b1;
          repeat (3000) @(posedge clk);
          check(commit_busy, "stall: commit waits on WREADY");
          w_hold = 1'b0;
        end
      join
      wait_idle();
      check(status == XferOk && !partial, $sformatf("stall %0d: commit %s", round, status.name()));
      check_commit_bus("stall");
      check_memory(MemoryAll, "stall");
    end
  endtask

  // Nothing staged: the commit ends at once
  task automatic empty_commit_case();
    xfer_status_e          status;
    logic                  partial;
    logic            [2:0] command;
    longint unsigned       started;
    int unsigned           aw_before;
    new_job();
    aw_before = aw_count;
    started   = cycle;
    run_commit(status, partial, command);
    check(status == XferOk && !partial, "empty commit: OK");
    check(cycle - started <= 6, $sformatf("empty commit took %0d cycles", cycle - started));
    check(aw_count == aw_before, "empty commit: no AW");
  endtask

  // A write error in the middle of the second STORE
  task automatic commit_error_case(logic [1:0] resp);
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    error_range_t       range;
    new_job();
    watch_reset();
    set_traffic(70, 8);
    stage_store(random_address(1'b0), 20, 256, 2, '1, status);
    stage_store(random_address(1'b0) + (longint'(1) << 24), 17, MaxN, 5, '1, status);
    job_snapshot();
    range.low = (job_stores[1].address + buffer_bytes(17, MaxN) / 3) & ~longint'(BeatBytes - 1);
    range.high = range.low + BeatBytes - 1;
    range.resp = resp;
    range.on_write = 1'b1;
    error_ranges.push_back(range);
    error_watch = 1'b1;
    run_commit(status, partial, command);
    wait_idle();
    error_watch = 1'b0;
    check(status == ((resp == RespDecErr) ? XferDecErr : XferSlvErr), $sformatf(
          "commit bus error: status %s", status.name()));
    check(partial, "commit bus error: partial");
    check(command == 3'd5, $sformatf("commit bus error: command %0d", command));
    check(late_strobed_beats == 0, "commit bus error: no strobes after the error");
    check(new_ar_after_abort == 0, "commit bus error: no AW after the error");
    check_commit_bus("commit bus error");
    check_memory(MemoryOldOrNew, "commit bus error");
    for (longint unsigned byte_addr = range.low; byte_addr <= range.high; byte_addr++) begin
      check(mem_get(byte_addr) == job_before[byte_addr],
            "commit bus error: failing beat unwritten");
    end
    error_ranges.delete();
  endtask

  // A detection before the commit: the sequencer aborts and memory stays as it was
  task automatic abort_before_commit_case(bit during_staging);
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    int unsigned        aw_before;
    new_job();
    watch_reset();
    set_traffic(100, 6);
    aw_before = aw_count;
    stage_store(random_address(1'b0), 28, 256, 1, '1, status);
    if (during_staging) begin
      staged_store_t store;
      store.address = random_address(1'b0) + (longint'(1) << 24);
      store.width   = 32;
      store.count   = MaxN;
      store.command = 2;
      store.coefs   = random_coefs(MaxN, store_limit(32));
      job_stores.push_back(store);
      start_transfer(XferStore, store.address, 32, MaxN, 0, 2);
      fork
        stream_store(store.coefs, '1, 0);
        begin
          repeat (40) @(posedge clk);
          abort <= 1'b1;
          @(posedge clk);
          abort <= 1'b0;
        end
      join
    end else begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    job_snapshot();
    wait_idle();
    check(credits == StoreFifoDepth, $sformatf("abort before commit: %0d credits back", credits));
    check(aw_count == aw_before, "abort before commit: no AW");
    run_commit(status, partial, command);
    check(status == XferOk && !partial, "abort before commit: staging discarded");
    wait_idle();
    check(aw_count == aw_before, "abort before commit: still no AW");
    check_memory(MemoryNone, "abort before commit");
  endtask

  // Abort in the middle of a commit: owed beats go out without strobes
  task automatic abort_commit_case();
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    new_job();
    watch_reset();
    set_traffic(100, 20);
    stage_store(random_address(1'b0), 32, MaxN, 4, '1, status);
    job_snapshot();
    ready_percent_w = 30;
    fork
      run_commit(status, partial, command);
      begin
        while (aw_count == 0 || writes_outstanding < 2) begin
          @(posedge clk);
        end
        abort <= 1'b1;
        abort_rise  = cycle;
        abort_watch = 1'b1;
        @(posedge clk);
        abort <= 1'b0;
      end
    join
    wait_idle();
    abort_watch = 1'b0;
    check(status == XferAborted, $sformatf("abort in commit: status %s", status.name()));
    check(partial == (w_strobed_beats != 0), "abort in commit: partial when written");
    check(command == 3'd4, "abort in commit: command");
    check(late_strobed_beats == 0, "abort in commit: owed beats carry no strobes");
    check(new_ar_after_abort == 0, "abort in commit: no new AW");
    check_commit_bus("abort in commit");
    check_memory(MemoryOldOrNew, "abort in commit");
  endtask

  // POISON AND PACK COPY
  // The STORE is reported and the abort from the sequencer discards it.
  task automatic bad_store_case(bit pack_copy);
    xfer_status_e       status;
    int unsigned        dup_before;
    int unsigned        beats_before;
    int unsigned        aw_before;
    logic               partial;
    logic         [2:0] command;
    new_job();
    set_traffic(80, 6);
    dup_before = err_dup_count;
    aw_before  = aw_count;
    if (pack_copy) begin
      staged_store_t store;
      store.address = random_address(1'b0);
      store.width   = 12 + random_below(21);
      store.count   = 512;
      store.coefs   = random_coefs(512, store_limit(store.width));
      job_stores.push_back(store);
      start_transfer(XferStore, store.address, store.width, 512, 0, 1);
      beats_before = beats_emitted;
      fork
        stream_store(store.coefs, '1, 20);
        begin
          int unsigned target;
          target = 1 + random_below(20);
          @(negedge clk);
          while (beats_emitted - beats_before < target || !u_dma.u_stage.beat_emit) begin
            @(negedge clk);
          end
          flip_data = ~u_dma.u_stage.pack_data;
          force u_dma.u_stage.pack_data_copy = flip_data;
          @(negedge clk);
          release u_dma.u_stage.pack_data_copy;
        end
      join
      wait_done(status);
    end else begin
      stage_store(random_address(1'b0), 12 + random_below(21), 256, 1, random_below(256), status);
    end
    check(status == XferMismatch, $sformatf("bad STORE %0d: status %s", pack_copy, status.name()));
    check((err_dup_count > dup_before) == pack_copy, $sformatf(
          "bad STORE %0d: duplicate detector", pack_copy));
    job_snapshot();
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    wait_idle();
    run_commit(status, partial, command);
    check(aw_count == aw_before, "bad STORE: nothing written");
    check_memory(MemoryNone, "bad STORE");
  endtask

  // A bad staged STORE that the sequencer commits anyway is refused
  task automatic commit_refused_case();
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    int unsigned        aw_before;
    new_job();
    set_traffic(100, 4);
    aw_before = aw_count;
    stage_store(random_address(1'b0), 16, 256, 1, 7, status);
    check(status == XferMismatch, "refused commit: poisoned STORE reported");
    job_snapshot();
    run_commit(status, partial, command);
    wait_idle();
    check(status == XferMismatch && !partial, "refused commit: mismatch, nothing written");
    check(aw_count == aw_before, "refused commit: no AW");
    check_memory(MemoryNone, "refused commit");
  endtask

  // FLIPS OF STAGING STATE
  // A flip of the registered beat ahead of the staging encoder fails the STORE
  task automatic stage_register_flip_case();
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    int unsigned        dup_before;
    int unsigned        aw_before;
    int unsigned        beats_before;
    staged_store_t      store;
    new_job();
    set_traffic(100, 4);
    dup_before    = err_dup_count;
    aw_before     = aw_count;
    store.address = random_address(1'b0);
    store.width   = 12 + random_below(21);
    store.count   = 256;
    store.command = 1;
    store.coefs   = random_coefs(256, store_limit(store.width));
    job_stores.push_back(store);
    start_transfer(XferStore, store.address, store.width, 256, 0, 1);
    beats_before = beats_emitted;
    fork
      stream_store(store.coefs, '1, 20);
      begin
        int unsigned target;
        target = 2 + random_below(20);
        @(negedge clk);
        while (beats_emitted - beats_before < target || !u_dma.u_stage.write_valid_q) begin
          @(negedge clk);
        end
        flip_data = u_dma.u_stage.write_data_q;
        flip_data[random_below(AxiDataWidth)] ^= 1'b1;
        force u_dma.u_stage.write_data_q = flip_data;
        #1;
        release u_dma.u_stage.write_data_q;
      end
    join
    wait_done(status);
    check(status == XferMismatch, $sformatf("staging register flip: status %s", status.name()));
    check(err_dup_count > dup_before, "staging register flip: duplicate detector");
    job_snapshot();
    run_commit(status, partial, command);
    wait_idle();
    check(status == XferMismatch && !partial, "staging register flip: commit refused");
    check(aw_count == aw_before, "staging register flip: nothing written");
    check_memory(MemoryNone, "staging register flip");
  endtask

  // A flip of either staged-list count is seen at once, before any commit
  task automatic entries_flip_case(bit copy);
    xfer_status_e                         status;
    logic                                 partial;
    logic         [                  2:0] command;
    int unsigned                          dup_before;
    int unsigned                          aw_before;
    logic         [$clog2(MaxCommands+1)-1:0] flip_entries;
    new_job();
    set_traffic(100, 4);
    aw_before = aw_count;
    stage_store(random_address(1'b0), 16, 256, 2, '1, status);
    check(status == XferOk, "staged-list flip: STORE staged");
    job_snapshot();
    repeat (3) @(posedge clk);
    dup_before = err_dup_count;
    @(negedge clk);
    if (copy) begin
      flip_entries = u_dma.u_stage.entries_copy_q;
      flip_entries[random_below($bits(flip_entries))] ^= 1'b1;
      force u_dma.u_stage.entries_copy_q = flip_entries;
      #1;
      release u_dma.u_stage.entries_copy_q;
    end else begin
      flip_entries = u_dma.u_stage.entries_q;
      flip_entries[random_below($bits(flip_entries))] ^= 1'b1;
      force u_dma.u_stage.entries_q = flip_entries;
      #1;
      release u_dma.u_stage.entries_q;
    end
    repeat (3) @(posedge clk);
    check(err_dup_count == dup_before + 1, $sformatf(
          "staged-list flip %0d: one detection before the commit, %0d seen", copy,
          err_dup_count - dup_before));
    run_commit(status, partial, command);
    wait_idle();
    check(status == XferMismatch && !partial, $sformatf(
          "staged-list flip %0d: commit refused, %s", copy, status.name()));
    check(aw_count == aw_before, "staged-list flip: nothing written");
    check_memory(MemoryNone, "staged-list flip");
  endtask

  // A flip of a W beat count mid-burst: every burst still gets AWLEN + 1
  // beats with WLAST on the last, and the DMA becomes idle
  task automatic beat_count_flip_case(int unsigned which);
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    int unsigned        dup_before;
    logic         [7:0] flip_beat;
    new_job();
    watch_reset();
    set_traffic(80, 6);
    stage_store(random_address(1'b0), 20, MaxN, 6, '1, status);
    job_snapshot();
    dup_before = err_dup_count;
    fork
      run_commit(status, partial, command);
      begin
        // The flip lands when the next beat to load is the last of a burst,
        // where a count taken alone would miss WLAST
        while (w_strobed_beats < 3) begin
          @(posedge clk);
        end
        @(negedge clk);
        while (!(!u_dma.u_write.write_queue_empty && u_dma.u_write.write_queue_head.len > 1
                 && u_dma.u_write.w_beat_q == u_dma.u_write.write_queue_head.len)) begin
          @(negedge clk);
        end
        unique case (which)
          0: begin
            flip_beat = u_dma.u_write.w_beat_q;
            flip_beat[random_below(8)] ^= 1'b1;
            force u_dma.u_write.w_beat_q = flip_beat;
            #1;
            release u_dma.u_write.w_beat_q;
          end
          1: begin
            flip_beat = u_dma.u_write.w_beat_copy_q;
            flip_beat[random_below(8)] ^= 1'b1;
            force u_dma.u_write.w_beat_copy_q = flip_beat;
            #1;
            release u_dma.u_write.w_beat_copy_q;
          end
          default: begin
            flip_beat = u_dma.u_write.w_beat_third_q;
            flip_beat[random_below(8)] ^= 1'b1;
            force u_dma.u_write.w_beat_third_q = flip_beat;
            #1;
            release u_dma.u_write.w_beat_third_q;
          end
        endcase
      end
    join
    wait_idle();
    check(status == XferMismatch, $sformatf("beat count flip %0d: status %s", which,
                                            status.name()));
    check(err_dup_count > dup_before, $sformatf("beat count flip %0d: duplicate detector", which));
    check(partial == (w_strobed_beats != 0), $sformatf("beat count flip %0d: partial", which));
    check_commit_bus($sformatf("beat count flip %0d", which));
    check_memory(MemoryOldOrNew, $sformatf("beat count flip %0d", which));
  endtask

  // A flip of the descriptor-open flag copies goes to the ring manager, and
  // no count restart follows
  task automatic desc_open_flip_case(bit during_fetch);
    longint unsigned address;
    int unsigned     dup_before;
    int unsigned     faults_before;
    int unsigned     beats;
    bit              flushed;
    bit              flipped;
    logic            flip_flag;
    address       = random_address(1'b0) & ~longint'(DescriptorBytes - 1);
    flipped       = 1'b0;
    dup_before    = err_dup_count;
    faults_before = desc_fault_count;
    flushed       = 1'b0;
    set_traffic(100, 6);
    if (!during_fetch) begin
      @(negedge clk);
      force u_dma.u_read.desc_open_q = 1'b1;
      #1;
      release u_dma.u_read.desc_open_q;
      repeat (4) @(posedge clk);
      check(desc_fault_count == faults_before + 1, "idle descriptor flag flip: counted once");
      desc_case(RespOkay, "descriptor after an idle flag flip");
    end else begin
      desc_req_addr  <= address;
      desc_req_valid <= 1'b1;
      @(posedge clk);
      while (!desc_req_ready) begin
        @(posedge clk);
      end
      desc_req_valid <= 1'b0;
      beats = 0;
      while (beats < DescriptorBytes / BeatBytes) begin
        @(negedge clk);
        if (beats == 1 && !flipped) begin
          flip_flag = ~u_dma.u_read.desc_open_copy_q;
          force u_dma.u_read.desc_open_copy_q = flip_flag;
          #1;
          release u_dma.u_read.desc_open_copy_q;
          flipped = 1'b1;
        end
        @(posedge clk);
        if (u_dma.flush_q) begin
          flushed = 1'b1;
        end
        if (desc_rsp_valid) begin
          beats++;
        end
      end
      wait_idle();
      check(desc_fault_count > faults_before, "descriptor flag flip: descriptor fault");
      desc_case(RespOkay, "descriptor after a flag flip");
    end
    check(!flushed && !u_dma.flush_q, "descriptor flag flip: no count restart");
    check(err_dup_count == dup_before, "descriptor flag flip: duplicate detector quiet");
  endtask

  // A flip of the commit state between commits is detected, and the start of
  // the previous commit is not reported again
  task automatic idle_commit_flip_case(bit copy);
    int unsigned dup_before;
    bit          started_again;
    store_job(1, 1'b0, "commit ahead of an idle state flip");
    dup_before    = err_dup_count;
    started_again = 1'b0;
    @(negedge clk);
    if (copy) begin
      u_dma.u_commit.state_copy_q[0] = ~u_dma.u_commit.state_copy_q[0];
    end else begin
      u_dma.u_commit.state_q[0] = ~u_dma.u_commit.state_q[0];
    end
    repeat (40) begin
      @(posedge clk);
      if (commit_started) begin
        started_again = 1'b1;
      end
    end
    wait_idle();
    check(err_dup_count > dup_before, $sformatf("idle commit flip %0d: detected", copy));
    check(!started_again, $sformatf("idle commit flip %0d: no commit start", copy));
  endtask

  // FLIPS DURING THE COMMIT
  typedef enum int {
    FlipAwLoaded,       // address register before AWVALID rises
    FlipAwHeld,         // length register while AWVALID waits
    FlipBurstCopy,      // address in the second generator copy
    FlipWRegister,      // W data register while WVALID waits
    FlipStagingDouble,
    FlipStagingSingle,
    FlipResponseCount,
    FlipResponsePointer  // FIFO read pointer under the response queue check
  } commit_flip_e;

  logic [AxiAddrWidth-1:0] flip_aw_addr;
  logic [             7:0] flip_aw_len;
  logic [AxiDataWidth-1:0] flip_w_data;
  logic [            63:0] flip_word;
  logic [             2:0] flip_count;

  task automatic commit_flip_case(commit_flip_e which);
    xfer_status_e       status;
    logic               partial;
    logic         [2:0] command;
    int unsigned        dup_before;
    int unsigned        flip_beat;
    int unsigned        aw_start;
    bit                 expect_ok;
    new_job();
    watch_reset();
    set_traffic(80, 6);
    stage_store(random_address(1'b0), 20, MaxN, 6, '1, status);
    job_snapshot();
    dup_before = err_dup_count;
    expect_ok  = (which == FlipStagingSingle);
    aw_start   = aw_count;
    flip_beat  = 10 + random_below(60);
    if (which == FlipStagingDouble || which == FlipStagingSingle) begin
      flip_word =
          u_dma.u_stage.u_staging.gen_macro.gen_row[0].gen_column[0].u_macro.memory[flip_beat];
      flip_word[3] = ~flip_word[3];
      if (which == FlipStagingDouble) begin
        flip_word[40] = ~flip_word[40];
      end
      u_dma.u_stage.u_staging.gen_macro.gen_row[0].gen_column[0].u_macro.memory[flip_beat] =
          flip_word;
    end
    fork
      run_commit(status, partial, command);
      begin
        unique case (which)
          FlipAwLoaded: begin
            @(negedge clk);
            while (!(u_dma.u_write.aw_loaded_q && u_dma.u_write.aw_kind_q
                     && aw_count >= aw_start + 2)) begin
              @(negedge clk);
            end
            flip_aw_addr = u_dma.u_write.aw_addr_q;
            flip_aw_addr[13] = ~flip_aw_addr[13];
            force u_dma.u_write.aw_addr_q = flip_aw_addr;
            #1;
            release u_dma.u_write.aw_addr_q;
          end
          FlipAwHeld: begin
            while (aw_count < aw_start + 1) begin
              @(posedge clk);
            end
            ready_percent_aw = 0;
            @(negedge clk);
            while (!(awvalid && awlen != 0)) begin
              @(negedge clk);
            end
            flip_aw_len = u_dma.u_write.aw_len_q;
            for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
              if (flip_aw_len[bit_index]) begin
                flip_aw_len[bit_index] = 1'b0;
                break;
              end
            end
            force u_dma.u_write.aw_len_q = flip_aw_len;
            #1;
            release u_dma.u_write.aw_len_q;
            repeat (3) @(posedge clk);
            ready_percent_aw = 80;
          end
          FlipBurstCopy: begin
            @(negedge clk);
            while (aw_count < aw_start + 2) begin
              @(negedge clk);
            end
            flip_addr = u_dma.u_burst_copy.beat_addr_q;
            flip_addr[5] = ~flip_addr[5];
            force u_dma.u_burst_copy.beat_addr_q = flip_addr;
            #1;
            release u_dma.u_burst_copy.beat_addr_q;
          end
          FlipWRegister: begin
            while (w_strobed_beats < 5) begin
              @(posedge clk);
            end
            w_hold = 1'b1;
            @(negedge clk);
            while (!(wvalid && wstrb != '0)) begin
              @(negedge clk);
            end
            flip_w_data = u_dma.u_write.w_data_q;
            flip_w_data[1] = ~flip_w_data[1];
            w_flipped = 1'b1;
            force u_dma.u_write.w_data_q = flip_w_data;
            #1;
            release u_dma.u_write.w_data_q;
            #1;
            check(wstrb == '0, "W register flip: strobes cut in the same cycle");
            repeat (3) @(posedge clk);
            w_hold = 1'b0;
            @(posedge clk);
            w_flipped = 1'b0;
          end
          FlipResponseCount: begin
            @(negedge clk);
            while (writes_outstanding < 2) begin
              @(negedge clk);
            end
            flip_count = 3'(u_dma.u_write.u_response_queue.count_copy_q);
            flip_count[0] = ~flip_count[0];
            force u_dma.u_write.u_response_queue.count_copy_q = $bits(
                u_dma.u_write.u_response_queue.count_copy_q
            )'(flip_count);
            #1;
            release u_dma.u_write.u_response_queue.count_copy_q;
          end
          FlipResponsePointer: begin
            @(negedge clk);
            while (writes_outstanding < 2) begin
              @(negedge clk);
            end
            u_dma.u_write.u_response_queue.gen_head_register.u_fifo.read_ptr_q[0] =
                ~u_dma.u_write.u_response_queue.gen_head_register.u_fifo.read_ptr_q[0];
          end
          default: begin
          end
        endcase
      end
    join
    wait_idle();
    check(status == (expect_ok ? XferOk : XferMismatch), $sformatf(
          "commit flip %s: status %s", which.name(), status.name()));
    check((err_dup_count > dup_before) == !expect_ok, $sformatf(
          "commit flip %s: duplicate detector", which.name()));
    check(partial == (!expect_ok && (w_strobed_beats != 0)), $sformatf(
          "commit flip %s: partial", which.name()));
    check_commit_bus($sformatf("commit flip %s", which.name()));
    check_memory(expect_ok ? MemoryAll : MemoryOldOrNew, $sformatf("commit flip %s", which.name()));
    if (which == FlipStagingDouble) begin
      longint unsigned first_beat;
      check(aw_count == aw_start, "staging double error: no AW before the read-back ends");
      check(!started_seen, "staging double error: commit never started");
      check(!partial, "staging double error: not partial");
      first_beat = job_stores[0].address / BeatBytes + flip_beat;
      for (
          longint unsigned byte_addr = first_beat * BeatBytes;
          byte_addr < (first_beat + 1) * BeatBytes;
          byte_addr++
      ) begin
        check(mem_get(byte_addr) == job_before[byte_addr], "staging double error: beat unwritten");
      end
    end
  endtask

  // A flipped read count copy in the middle of a load: detected, and the DMA
  // becomes idle once the bus is quiet
  task automatic read_count_flip_case();
    longint unsigned address;
    coef_list_t      coefs;
    int unsigned     dup_before;
    address = random_address(1'b0);
    coefs   = random_coefs(MaxN, coef_limit(20));
    pack_into(mem, address, 20, coefs);
    set_traffic(80, 10);
    load_ready_percent = 80;
    dup_before = err_dup_count;
    start_transfer(XferLoad, address, 20, MaxN, coef_limit(CoefWidth));
    @(negedge clk);
    while (reads_outstanding < 2) begin
      @(negedge clk);
    end
    flip_count = 3'(u_dma.u_read.u_queue.count_copy_q);
    flip_count[1] = ~flip_count[1];
    force u_dma.u_read.u_queue.count_copy_q = $bits(u_dma.u_read.u_queue.count_copy_q)'(flip_count);
    #1;
    release u_dma.u_read.u_queue.count_copy_q;
    repeat (4) @(posedge clk);
    check(err_dup_count > dup_before, "read count flip: duplicate detector");
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    wait_idle();
    load_seen.delete();
    set_traffic(100, 4);
    load_case(XferLoad, address, 20, 256, coef_limit(CoefWidth), coefs, XferOk, 256,
              "load after a read count flip");
  endtask

  // VALID HELD THROUGH A COUNT FLIP
  // A count copy is flipped while the memory holds READY low for HoldCycles
  // under a raised AWVALID or ARVALID. The VALID and its payload must stay
  // until the handshake, the counts must not restart while it waits, no new
  // address may go out before they restart, and an accepted AW still gets
  // exactly AWLEN + 1 W beats.
  localparam int unsigned HoldCycles = 200;

  task automatic hold_flip_case(bit on_read);
    xfer_status_e                    status;
    logic                            partial;
    logic         [             2:0] command;
    int unsigned                     dup_before;
    int unsigned                     address_count;
    int unsigned                     strobed_at_flip;
    int unsigned                     new_addresses;
    logic         [AxiAddrWidth+7:0] held_payload;
    bit                              held_ok;
    bit                              restarted;
    longint unsigned                 address;
    coef_list_t                      coefs;
    string                           name;
    name = on_read ? "ARVALID held through a count flip" : "AWVALID held through a count flip";
    dup_before = err_dup_count;
    set_traffic(80, 6);
    if (on_read) begin
      address = random_address(1'b0);
      coefs   = random_coefs(MaxN, coef_limit(20));
      pack_into(mem, address, 20, coefs);
      load_ready_percent = 80;
      start_transfer(XferLoad, address, 20, MaxN, coef_limit(CoefWidth));
      @(negedge clk);
      while (ar_count == 0 || reads_outstanding < 1) begin
        @(negedge clk);
      end
      ar_hold = 1'b1;
      @(negedge clk);
      while (!(arvalid && !arready)) begin
        @(negedge clk);
      end
      held_payload  = {araddr, arlen};
      address_count = ar_count;
      flip_count = 3'(u_dma.u_read.u_queue.count_copy_q);
      flip_count[0] = ~flip_count[0];
      force u_dma.u_read.u_queue.count_copy_q = $bits(
          u_dma.u_read.u_queue.count_copy_q
      )'(flip_count);
      #1;
      release u_dma.u_read.u_queue.count_copy_q;
    end else begin
      new_job();
      watch_reset();
      stage_store(random_address(1'b0), 20, MaxN, 6, '1, status);
      job_snapshot();
      fork
        run_commit(status, partial, command);
        begin
          @(negedge clk);
          while (aw_count == 0 || writes_outstanding < 1) begin
            @(negedge clk);
          end
          aw_hold = 1'b1;
          @(negedge clk);
          while (!(awvalid && !awready)) begin
            @(negedge clk);
          end
        end
      join_any
      held_payload  = {awaddr, awlen};
      address_count = aw_count;
      flip_count = 3'(u_dma.u_write.u_response_queue.count_copy_q);
      flip_count[0] = ~flip_count[0];
      force u_dma.u_write.u_response_queue.count_copy_q = $bits(
          u_dma.u_write.u_response_queue.count_copy_q
      )'(flip_count);
      #1;
      release u_dma.u_write.u_response_queue.count_copy_q;

      // The detection is registered at the next edge, so a beat loaded at
      // that edge was chosen before it and may still carry strobes.
      @(negedge clk);
      check(u_dma.flush_q, {name, ": counts flushed a cycle after the flip"});
      strobed_at_flip = w_strobed_beats + ((wvalid && wstrb != '0) ? 1 : 0);
    end

    // READY held low
    held_ok   = 1'b1;
    restarted = 1'b0;
    repeat (HoldCycles) begin
      @(negedge clk);
      if (on_read) begin
        held_ok &= arvalid && ({araddr, arlen} == held_payload);
      end else begin
        held_ok &= awvalid && ({awaddr, awlen} == held_payload);
      end
      restarted |= !u_dma.flush_q;
    end
    check(held_ok, {name, ": VALID and payload held while READY is low"});
    check(!restarted, {name, ": no count restart while VALID is held"});
    check(err_dup_count > dup_before, {name, ": duplicate detector"});

    // Handshake, then nothing new until the counts restart
    ar_hold = 1'b0;
    aw_hold = 1'b0;
    new_addresses = 0;
    while (u_dma.flush_q) begin
      @(negedge clk);
      if (on_read) begin
        new_addresses = ar_count - address_count;
      end else begin
        new_addresses = aw_count - address_count;
      end
    end
    check(new_addresses == 1, $sformatf("%s: %0d addresses during the flush, the held one only",
                                        name, new_addresses));
    if (on_read) begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      wait_idle();
      load_seen.delete();
      set_traffic(100, 4);
      load_case(XferLoad, address, 20, 256, coef_limit(CoefWidth), coefs, XferOk, 256,
                {"load after ", name});
    end else begin
      wait fork;
      wait_idle();
      check(status == XferMismatch, $sformatf("%s: status %s", name, status.name()));
      check_commit_bus(name);
      check(w_strobed_beats <= strobed_at_flip, {name, ": no strobe after the detection"});
      check_memory(MemoryOldOrNew, name);
      set_traffic(100, 4);
      store_job(1, 1'b0, {"store after ", name});
    end
  endtask

  // NO HANG AFTER ANY FLIP
  // One flip of a control register or count during a commit beside a
  // descriptor fetch and a record write. Whatever the flip does to the bus,
  // the commit, the fetch and the record must each end, and the DMA must
  // become idle. Assertions are off here, as the flips break the invariants
  // they check on purpose. Each round ends with a reset of the DMA and of the
  // memory model.
  localparam int unsigned HangSites = 30;

  int unsigned desc_beats_seen;
  int unsigned rec_done_seen;
  int unsigned commit_done_seen;

  xfer_status_e commit_status_seen;

  always @(posedge clk) begin
    if (desc_rsp_valid) begin
      desc_beats_seen++;
    end
    if (commit_done) begin
      commit_status_seen = commit_status;
    end
    if (rec_done) begin
      rec_done_seen++;
    end
    if (commit_done) begin
      commit_done_seen++;
    end
  end

  function automatic string hang_site_name(int unsigned site);
    unique case (site)
      0: return "u_write.aw_loaded_q";
      1: return "u_write.aw_valid_q";
      2: return "u_write.w_valid_q";
      3: return "u_write.w_beat_q";
      4: return "u_write.rec_busy_q";
      5: return "u_write.rec_open_q";
      6: return "u_write.u_write_queue.gen_head_register.u_fifo.count_q";
      7: return "u_write.u_response_queue.gen_head_register.u_fifo.count_q";
      8: return "u_write.store_bursts_q";
      9: return "u_read.u_queue.gen_head_register.u_fifo.count_q";
      10: return "u_read.load_bursts_q";
      11: return "u_read.ar_valid_q";
      12: return "u_read.desc_open_q";
      13: return "u_commit.state_q";
      14: return "u_stage.read_ptr_q";
      15: return "u_write.aw_len_q";
      16: return "flush_q";
      17: return "u_store_fifo.count_copy_q";
      18: return "u_commit.index_q";
      19: return "u_write.u_write_queue.gen_head_register.u_fifo.read_ptr_q";
      20: return "u_read.desc_fill_q";
      21: return "u_write.aw_kind_q";
      22: return "u_commit.stopped_q";
      23: return "u_stage.entries_q";
      24: return "u_stage.u_prefetch.gen_head_register.u_fifo.count_q";
      25: return "u_write.u_response_queue.gen_head_register.u_fifo.write_ptr_q";
      26: return "u_read.u_queue.gen_head_register.u_fifo.read_ptr_q";
      27: return "store_flush_q";
      28: return "u_write.w_last_q";
      default: return "u_write.aw_bad_q";
    endcase
  endfunction

  task automatic flip_hang_site(int unsigned site);
    unique case (site)
      0: u_dma.u_write.aw_loaded_q = ~u_dma.u_write.aw_loaded_q;
      1: u_dma.u_write.aw_valid_q = ~u_dma.u_write.aw_valid_q;
      2: u_dma.u_write.w_valid_q = ~u_dma.u_write.w_valid_q;
      3: u_dma.u_write.w_beat_q[0] = ~u_dma.u_write.w_beat_q[0];
      4: u_dma.u_write.rec_busy_q = ~u_dma.u_write.rec_busy_q;
      5: u_dma.u_write.rec_open_q = ~u_dma.u_write.rec_open_q;
      6: begin
        u_dma.u_write.u_write_queue.gen_head_register.u_fifo.count_q[0] =
            ~u_dma.u_write.u_write_queue.gen_head_register.u_fifo.count_q[0];
      end
      7: begin
        u_dma.u_write.u_response_queue.gen_head_register.u_fifo.count_q[0] =
            ~u_dma.u_write.u_response_queue.gen_head_register.u_fifo.count_q[0];
      end
      8: u_dma.u_write.store_bursts_q[0] = ~u_dma.u_write.store_bursts_q[0];
      9: begin
        u_dma.u_read.u_queue.gen_head_register.u_fifo.count_q[0] =
            ~u_dma.u_read.u_queue.gen_head_register.u_fifo.count_q[0];
      end
      10: u_dma.u_read.load_bursts_q[0] = ~u_dma.u_read.load_bursts_q[0];
      11: u_dma.u_read.ar_valid_q = ~u_dma.u_read.ar_valid_q;
      12: u_dma.u_read.desc_open_q = ~u_dma.u_read.desc_open_q;
      13: u_dma.u_commit.state_q[0] = ~u_dma.u_commit.state_q[0];
      14: u_dma.u_stage.read_ptr_q[0] = ~u_dma.u_stage.read_ptr_q[0];
      15: u_dma.u_write.aw_len_q[0] = ~u_dma.u_write.aw_len_q[0];
      16: u_dma.flush_q = ~u_dma.flush_q;
      17: u_dma.u_store_fifo.count_copy_q[0] = ~u_dma.u_store_fifo.count_copy_q[0];
      18: u_dma.u_commit.index_q[0] = ~u_dma.u_commit.index_q[0];
      19: begin
        u_dma.u_write.u_write_queue.gen_head_register.u_fifo.read_ptr_q[0] =
            ~u_dma.u_write.u_write_queue.gen_head_register.u_fifo.read_ptr_q[0];
      end
      20: u_dma.u_read.desc_fill_q = ~u_dma.u_read.desc_fill_q;
      21: u_dma.u_write.aw_kind_q = type (u_dma.u_write.aw_kind_q)'(!u_dma.u_write.aw_kind_q);
      22: u_dma.u_commit.stopped_q = ~u_dma.u_commit.stopped_q;
      23: u_dma.u_stage.entries_q[0] = ~u_dma.u_stage.entries_q[0];
      24: begin
        u_dma.u_stage.u_prefetch.gen_head_register.u_fifo.count_q[0] =
            ~u_dma.u_stage.u_prefetch.gen_head_register.u_fifo.count_q[0];
      end
      25: begin
        u_dma.u_write.u_response_queue.gen_head_register.u_fifo.write_ptr_q[0] =
            ~u_dma.u_write.u_response_queue.gen_head_register.u_fifo.write_ptr_q[0];
      end
      26: begin
        u_dma.u_read.u_queue.gen_head_register.u_fifo.read_ptr_q[0] =
            ~u_dma.u_read.u_queue.gen_head_register.u_fifo.read_ptr_q[0];
      end
      27: u_dma.store_flush_q = ~u_dma.store_flush_q;
      28: u_dma.u_write.w_last_q = ~u_dma.u_write.w_last_q;
      default: u_dma.u_write.aw_bad_q = ~u_dma.u_write.aw_bad_q;
    endcase
  endtask

  task automatic hang_flip_case(int unsigned site);
    xfer_status_e    status;
    int unsigned     guard;
    int unsigned     delay;
    int unsigned     dup_before;
    int unsigned     record_before;
    bit              aborted;
    longint unsigned desc_address;
    new_job();
    set_traffic(70, 6);
    stage_store(random_address(1'b0), 24, 256, 1, '1, status);
    job_snapshot();
    desc_beats_seen  = 0;
    rec_done_seen    = 0;
    commit_done_seen = 0;
    dup_before       = err_dup_count;
    record_before    = record_fault_count;
    desc_address     = random_address(1'b0) & ~longint'(DescriptorBytes - 1);
    commit         <= 1'b1;
    desc_req_addr  <= desc_address;
    desc_req_valid <= 1'b1;
    rec_req_addr   <= random_address(1'b0) & ~longint'(RecordBytes - 1);
    rec_req_data   <= '0;
    rec_req_valid  <= 1'b1;
    @(posedge clk);
    commit <= 1'b0;
    fork
      begin
        while (desc_req_valid) begin
          if (desc_req_ready) begin
            desc_req_valid <= 1'b0;
          end
          @(posedge clk);
        end
      end
      begin
        while (rec_req_valid) begin
          if (rec_req_ready) begin
            rec_req_valid <= 1'b0;
          end
          @(posedge clk);
        end
      end
      begin
        delay = 2 + random_below(40);
        repeat (delay) @(posedge clk);
        @(negedge clk);
        flip_hang_site(site);
      end
    join
    aborted = 1'b0;
    guard   = 0;
    while (!(idle && !commit_busy && !desc_req_valid && !rec_req_valid
             && (desc_beats_seen == DescriptorBytes / BeatBytes) && (rec_done_seen == 1)
             && (commit_done_seen == 1)) && (guard < 20000)) begin
      if ((err_dup_count != dup_before) && !aborted) begin
        abort <= 1'b1;
        aborted = 1'b1;
      end else begin
        abort <= 1'b0;
      end
      @(posedge clk);
      guard++;
    end
    abort <= 1'b0;
    check(guard < 20000, $sformatf(
          "flip of %s: DMA idle %0b, commit done %0d, descriptor beats %0d, records %0d",
          hang_site_name(site), idle, commit_done_seen, desc_beats_seen, rec_done_seen));
    // A flip that was not reported must have left the destination right
    if ((commit_done_seen == 1) && (commit_status_seen == XferOk)
        && (err_dup_count == dup_before) && (record_fault_count == record_before)) begin
      check_memory(MemoryAll, $sformatf("unreported flip of %s", hang_site_name(site)));
    end
    reset_pulse();
    repeat (2) @(posedge clk);
  endtask

  task automatic hang_flip_sweep();
    $assertoff;
    protocol_checks  = 1'b0;
    monitor_progress = 1'b0;
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned site = 0; site < HangSites; site++) begin
        hang_flip_case(site);
      end
    end
    $asserton;
    protocol_checks  = 1'b1;
    monitor_progress = 1'b1;
    set_traffic(100, 4);
    store_job(1, 1'b0, "store after the flip sweep");
  endtask

  // A flip in the descriptor fetch goes to the ring manager, not the checker
  task automatic desc_fault_case();
    longint unsigned address;
    int unsigned     dup_before;
    int unsigned     beats;
    bit              fault_seen;
    bit              fault_on_last;
    address    = random_address(1'b0) & ~longint'(DescriptorBytes - 1);
    dup_before = err_dup_count;
    set_traffic(100, 6);
    ready_percent_ar = 0;
    desc_req_addr  <= address;
    desc_req_valid <= 1'b1;
    @(posedge clk);
    while (!desc_req_ready) begin
      @(posedge clk);
    end
    desc_req_valid <= 1'b0;
    @(negedge clk);
    while (!arvalid) begin
      @(negedge clk);
    end
    flip_aw_addr = u_dma.u_read.ar_addr_copy_q;
    flip_aw_addr[9] = ~flip_aw_addr[9];
    force u_dma.u_read.ar_addr_copy_q = flip_aw_addr;
    #1;
    release u_dma.u_read.ar_addr_copy_q;
    ready_percent_ar = 100;
    beats = 0;
    fault_seen = 1'b0;
    fault_on_last = 1'b0;
    while (beats < DescriptorBytes / BeatBytes) begin
      @(posedge clk);
      if (desc_fault) begin
        fault_seen = 1'b1;
        fault_on_last = desc_rsp_valid && desc_rsp_last;
      end
      if (desc_rsp_valid) begin
        beats++;
      end
    end
    wait_idle();
    check(fault_seen && fault_on_last, "descriptor flip: fault with the last beat");
    check(err_dup_count == dup_before, "descriptor flip: duplicate detector quiet");
    desc_case(RespOkay, "descriptor after a flipped fetch");
  endtask

  // DESCRIPTOR FETCH AND RECORD WRITE
  task automatic desc_case(logic [1:0] resp, string name);
    longint unsigned address;
    int unsigned     beat;
    bit              data_ok;
    bit              resp_ok;
    bit              last_ok;
    address = random_address(1'b0) & ~longint'(DescriptorBytes - 1);
    if (resp != RespOkay) begin
      error_range_t range;
      range.low      = address + DescriptorBytes / 2;
      range.high     = address + DescriptorBytes - 1;
      range.resp     = resp;
      range.on_write = 1'b0;
      error_ranges.push_back(range);
    end
    desc_req_addr  <= address;
    desc_req_valid <= 1'b1;
    @(posedge clk);
    while (!desc_req_ready) begin
      @(posedge clk);
    end
    desc_req_valid <= 1'b0;
    beat    = 0;
    data_ok = 1'b1;
    resp_ok = 1'b1;
    last_ok = 1'b1;
    while (beat < DescriptorBytes / BeatBytes) begin
      if (desc_rsp_valid) begin
        longint unsigned beat_addr;
        beat_addr = address + longint'(beat) * BeatBytes;
        for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
          if (desc_rsp_data[lane*8+:8] != mem_get(beat_addr + lane)) begin
            data_ok = 1'b0;
          end
        end
        if (desc_rsp_resp != resp_for(beat_addr, 1'b0)) begin
          resp_ok = 1'b0;
        end
        if (desc_rsp_last != (beat == DescriptorBytes / BeatBytes - 1)) begin
          last_ok = 1'b0;
        end
        beat++;
      end
      @(posedge clk);
    end
    check(data_ok, {name, ": descriptor data"});
    check(resp_ok, {name, ": descriptor responses"});
    check(last_ok, {name, ": descriptor last beat"});
    error_ranges.delete();
  endtask

  // Offer one record and hold it until the module takes it
  task automatic send_record(longint unsigned address, record_t record);
    rec_req_addr  <= address;
    rec_req_data  <= record;
    rec_req_valid <= 1'b1;
    @(posedge clk);
    while (!rec_req_ready) begin
      @(posedge clk);
    end
    rec_req_valid <= 1'b0;
  endtask

  task automatic record_case(logic [1:0] resp, string name);
    longint unsigned address;
    record_t         record;
    byte unsigned    guard_before[longint unsigned];
    bit              ok;
    address = random_address(1'b0) & ~longint'(RecordBytes - 1);
    for (int unsigned word = 0; word < 4; word++) begin
      record[word*32+:32] = $urandom();
    end
    if (resp != RespOkay) begin
      error_range_t range;
      range.low      = address;
      range.high     = address + RecordBytes - 1;
      range.resp     = resp;
      range.on_write = 1'b1;
      error_ranges.push_back(range);
    end
    for (longint unsigned byte_addr = address - 16; byte_addr < address + 32; byte_addr++) begin
      guard_before[byte_addr] = mem_get(byte_addr);
    end
    send_record(address, record);
    while (!rec_done) begin
      @(posedge clk);
    end
    check(rec_done_resp == resp, $sformatf("%s: record response %0b", name, rec_done_resp));
    ok = 1'b1;
    foreach (guard_before[byte_addr]) begin
      byte unsigned want;
      want = guard_before[byte_addr];
      if ((resp == RespOkay) && (byte_addr >= address) && (byte_addr < address + RecordBytes)) begin
        want = record[(byte_addr-address)*8+:8];
      end
      if (mem_get(byte_addr) != want) begin
        ok = 1'b0;
      end
    end
    check(ok, {name, ": record bytes and nothing else"});
    @(posedge clk);
    error_ranges.delete();
  endtask

  // RECORD ADDRESS RETRY
  // The record AW address register is flipped before AWVALID rises or while
  // the memory holds AWREADY low. The record must be sent once more at the
  // right address and reported OKAY, with one detection per flip. With
  // both attempts flipped it must end as a slave error that wrote nothing.
  typedef enum int {
    RetryLoaded,  // first attempt, before AWVALID
    RetryHeld,    // first attempt, AWVALID held
    RetryTwice    // both attempts, before AWVALID
  } record_retry_e;

  task automatic flip_record_aw(bit held);
    logic [AxiAddrWidth-1:0] flipped;
    @(negedge clk);
    if (held) begin
      while (!(awvalid && !awready)) begin
        @(negedge clk);
      end
    end else begin
      while (!(u_dma.u_write.aw_loaded_q && u_dma.u_write.aw_kind_q == 1'b0)) begin
        @(negedge clk);
      end
    end
    flipped = u_dma.u_write.aw_addr_q;
    flipped[13] = ~flipped[13];
    force u_dma.u_write.aw_addr_q = flipped;
    #1;
    release u_dma.u_write.aw_addr_q;
  endtask

  task automatic record_retry_case(record_retry_e which);
    longint unsigned address;
    record_t         record;
    byte unsigned    guard_before[longint unsigned];
    bit              ok;
    bit              expect_ok;
    int unsigned     dup_before;
    int unsigned     record_before;
    int unsigned     aw_before;
    int unsigned     w_before;
    int unsigned     strobed_before;
    int unsigned     done_count;
    string           name;
    name      = $sformatf("record retry %s", which.name());
    expect_ok = (which != RetryTwice);
    set_traffic(100, 4);
    address = random_address(1'b0) & ~longint'(RecordBytes - 1);
    for (int unsigned word = 0; word < 4; word++) begin
      record[word*32+:32] = $urandom();
    end
    for (longint unsigned byte_addr = address - 16; byte_addr < address + 32; byte_addr++) begin
      guard_before[byte_addr] = mem_get(byte_addr);
    end
    dup_before     = err_dup_count;
    record_before  = record_fault_count;
    aw_before      = aw_count;
    w_before       = w_beats;
    strobed_before = w_strobed_beats;
    done_count     = 0;
    if (which == RetryHeld) begin
      aw_hold = 1'b1;
    end
    fork
      begin
        send_record(address, record);
        rec_req_addr <= ~address;
        rec_req_data <= ~record;
      end
      begin
        if (which == RetryHeld) begin
          // The flipped address reaches the port on purpose
          protocol_checks = 1'b0;
          $assertoff;
          flip_record_aw(1'b1);
          repeat (8) @(posedge clk);
          aw_hold = 1'b0;
          @(posedge clk);
          $asserton;
          protocol_checks = 1'b1;
        end else begin
          flip_record_aw(1'b0);
          if (which == RetryTwice) begin
            repeat (2) @(posedge clk);
            flip_record_aw(1'b0);
          end
        end
      end
    join
    while (!rec_done) begin
      @(posedge clk);
    end
    check(rec_done_resp == (expect_ok ? RespOkay : RespSlvErr), $sformatf(
          "%s: record response %0b", name, rec_done_resp));
    repeat (40) begin
      @(posedge clk);
      if (rec_done) begin
        done_count++;
      end
    end
    check(done_count == 0, {name, ": one record done"});
    check(record_fault_count == record_before + (which == RetryTwice ? 2 : 1), $sformatf(
          "%s: %0d record detections", name, record_fault_count - record_before));
    check(err_dup_count == dup_before, $sformatf(
          "%s: %0d detections charged to a job", name, err_dup_count - dup_before));
    unique case (which)
      RetryLoaded: check(aw_count == aw_before + 1, {name, ": one AW on the bus"});
      RetryHeld: begin
        check(aw_count == aw_before + 2, {name, ": the held AW and one more"});
        check(w_beats == w_before + 2 * RecordBytes / BeatBytes, {name, ": W beats of both"});
      end
      default: check(aw_count == aw_before, {name, ": no AW on the bus"});
    endcase
    check(w_strobed_beats == strobed_before + (expect_ok ? RecordBytes / BeatBytes : 0), {
          name, ": strobes on the good attempt only"});
    ok = 1'b1;
    foreach (guard_before[byte_addr]) begin
      byte unsigned want;
      want = guard_before[byte_addr];
      if (expect_ok && (byte_addr >= address) && (byte_addr < address + RecordBytes)) begin
        want = record[(byte_addr-address)*8+:8];
      end
      if (mem_get(byte_addr) != want) begin
        ok = 1'b0;
      end
    end
    check(ok, {name, ": record bytes and nothing else"});
    wait_idle();
  endtask

  // A record whose AW is flipped while a commit runs costs a record
  // detection only. The commit must end clean with its bytes written, the
  // duplicate detector must stay quiet and the record must land once.
  task automatic record_retry_beside_commit();
    xfer_status_e          status;
    logic                  partial;
    logic            [2:0] command;
    longint unsigned       address;
    record_t               record;
    int unsigned           dup_before;
    int unsigned           record_before;
    bit                    ok;
    new_job();
    watch_reset();
    stage_store(random_address(1'b1), 20, MaxN, 1, '1, status);
    stage_store(random_address(1'b0) + (longint'(1) << 24), 12, 256, 2, '1, status);
    job_snapshot();
    set_traffic(70, 6);
    address = random_address(1'b0) & ~longint'(RecordBytes - 1);
    for (int unsigned word = 0; word < 4; word++) begin
      record[word*32+:32] = $urandom();
    end
    dup_before    = err_dup_count;
    record_before = record_fault_count;
    fork
      run_commit(status, partial, command);
      begin
        repeat (30) @(posedge clk);
        fork
          send_record(address, record);
          flip_record_aw(1'b0);
        join
        while (!rec_done) begin
          @(posedge clk);
        end
        check(rec_done_resp == RespOkay, $sformatf(
              "record retry beside a commit: record response %0b", rec_done_resp));
      end
    join
    wait_idle();
    check(status == XferOk && !partial, $sformatf(
          "commit beside a record retry: %s %0b", status.name(), partial));
    check(err_dup_count == dup_before, $sformatf(
          "record retry beside a commit: %0d detections charged to the commit",
          err_dup_count - dup_before));
    check(record_fault_count == record_before + 1, $sformatf(
          "record retry beside a commit: %0d record detections", record_fault_count - record_before));
    ok = 1'b1;
    for (int unsigned offset = 0; offset < RecordBytes; offset++) begin
      if (mem_get(address + offset) != record[offset*8+:8]) begin
        ok = 1'b0;
      end
    end
    check(ok, "record retry beside a commit: record bytes");
    check_memory(MemoryAll, "commit beside a record retry");
  endtask

  // Descriptor fetches beside a load, records beside a commit
  task automatic shared_channel_case();
    int unsigned           width;
    longint unsigned       address;
    coef_list_t            coefs;
    xfer_status_e          status;
    logic                  partial;
    logic            [2:0] command;
    width   = 24;
    address = random_address(1'b0);
    coefs   = random_coefs(MaxN, coef_limit(width));
    pack_into(mem, address, width, coefs);
    set_traffic(70, 6);
    load_ready_percent = 70;
    load_seen.delete();
    fork
      begin
        start_transfer(XferLoad, address, width, MaxN, coef_limit(CoefWidth));
        wait_done(status);
        check(status == XferOk, "load beside descriptor fetches: status");
      end
      begin
        repeat (20) @(posedge clk);
        desc_case(RespOkay, "descriptor beside a load");
        desc_case(RespOkay, "second descriptor beside a load");
      end
    join
    check(load_seen.size() == MaxN, "load beside descriptor fetches: length");
    for (int unsigned index = 0; index < MaxN; index++) begin
      if (load_seen[index] != raw_t'(coefs[index])) begin
        check(1'b0, "load beside descriptor fetches: data");
        break;
      end
    end
    wait_idle();

    new_job();
    watch_reset();
    stage_store(random_address(1'b1), 20, MaxN, 1, '1, status);
    stage_store(random_address(1'b0) + (longint'(1) << 24), 12, 256, 2, '1, status);
    job_snapshot();
    fork
      run_commit(status, partial, command);
      begin
        repeat (30) @(posedge clk);
        record_case(RespOkay, "record beside a commit");
        record_case(RespOkay, "second record beside a commit");
      end
    join
    wait_idle();
    check(status == XferOk && !partial, $sformatf(
          "commit beside records: %s %0b", status.name(), partial));
    check_memory(MemoryAll, "commit beside records");
  endtask

  // ABORT TESTS
  task automatic abort_load_case();
    longint unsigned address;
    coef_list_t      coefs;
    int unsigned     ar_at_abort;
    address = random_address(1'b1);
    coefs   = random_coefs(MaxN, coef_limit(CoefWidth));
    pack_into(mem, address, 32, coefs);
    set_traffic(100, 20);
    load_ready_percent = 15;
    load_seen.delete();
    start_transfer(XferLoad, address, 32, MaxN, coef_limit(CoefWidth));
    while (load_seen.size() < 40) begin
      @(posedge clk);
    end
    check(reads_outstanding + read_bursts.size() > 0, "abort load: bursts outstanding");
    abort <= 1'b1;
    abort_rise = cycle;
    abort_watch = 1'b1;
    new_ar_after_abort = 0;
    ar_at_abort = ar_count;
    repeat (30) @(posedge clk);
    abort <= 1'b0;
    wait_idle();
    abort_watch = 1'b0;
    check(new_ar_after_abort == 0, "abort load: no new AR after abort");
    check(r_beats_taken == r_beats_presented, "abort load: every owed R beat taken");
    check(reads_outstanding == 0, "abort load: nothing owed");
    for (int unsigned index = 0; index < load_seen.size(); index++) begin
      if (load_seen[index] != raw_t'(coefs[index])) begin
        check(1'b0, "abort load: values before abort");
        break;
      end
    end
    load_ready_percent = 100;
    set_traffic(100, 4);
    load_case(XferLoad, address, 32, 256, coef_limit(CoefWidth), coefs, XferOk, 256,
              "load after abort");
  endtask

  // DUPLICATE CHECKS
  task automatic flip_case(int unsigned which);
    longint unsigned address;
    coef_list_t      coefs;
    xfer_status_e    status;
    int unsigned     dup_before;
    address = random_address(1'b0);
    coefs   = random_coefs(MaxN, coef_limit(20));
    pack_into(mem, address, 20, coefs);
    set_traffic(80, 6);
    load_ready_percent = 80;
    dup_before = err_dup_count;
    load_seen.delete();
    start_transfer(XferLoad, address, 20, MaxN, coef_limit(CoefWidth));
    repeat (12) @(posedge clk);
    @(negedge clk);
    if (which == 0) begin
      flip_addr = u_dma.u_burst_copy.beat_addr_q;
      flip_addr[6] = ~flip_addr[6];
      force u_dma.u_burst_copy.beat_addr_q = flip_addr;
      #1;
      release u_dma.u_burst_copy.beat_addr_q;
    end else begin
      while (!u_dma.u_read.unpack_pop) begin
        @(negedge clk);
      end
      flip_buffer = u_dma.u_read.u_unpack_copy.buffer_q;
      flip_buffer[3] = ~flip_buffer[3];
      force u_dma.u_read.u_unpack_copy.buffer_q = flip_buffer;
      #1;
      release u_dma.u_read.u_unpack_copy.buffer_q;
    end
    wait_done(status);
    wait_idle();
    check(err_dup_count > dup_before, $sformatf("flip %0d: duplicate detector fired", which));
    check(status == XferMismatch, $sformatf("flip %0d: status %s", which, status.name()));
    check(load_seen.size() < MaxN, $sformatf("flip %0d: load stopped", which));
  endtask

  // A flipped beat total in the generator copy is reported exactly once
  task automatic flip_total_case();
    longint unsigned address;
    coef_list_t      coefs;
    int unsigned     dup_before;
    address = random_address(1'b0);
    coefs   = random_coefs(256, coef_limit(16));
    set_traffic(100, 4);
    load_ready_percent = 100;
    dup_before = err_dup_count;
    fork
      load_case(XferLoad, address, 16, 256, coef_limit(CoefWidth), coefs, XferOk, 256,
                "load with a flipped beat total");
      begin
        repeat (6) @(posedge clk);
        @(negedge clk);
        flip_total = BeatCountWidthTb'(u_dma.u_burst_copy.total_q);
        flip_total[1] = ~flip_total[1];
        force u_dma.u_burst_copy.total_q = $bits(u_dma.u_burst_copy.total_q)'(flip_total);
        #1;
        release u_dma.u_burst_copy.total_q;
      end
    join
    check(err_dup_count == dup_before + 1, $sformatf(
          "flipped beat total: %0d detector pulses", err_dup_count - dup_before));
  endtask

  // Abort in the cycle after the request is taken
  task automatic abort_setup_case();
    int unsigned ar_before;
    ar_before = ar_count;
    set_traffic(100, 4);
    xfer_req.kind  <= XferLoad;
    xfer_req.addr  <= random_address(1'b0);
    xfer_req.width <= 6'd24;
    xfer_req.count <= ($bits(xfer_req.count))'(256);
    xfer_req.p     <= coef_t'('1);
    xfer_req_valid <= 1'b1;
    @(posedge clk);
    while (!xfer_req_ready) begin
      @(posedge clk);
    end
    xfer_req_valid <= 1'b0;
    abort          <= 1'b1;
    repeat (5) @(posedge clk);
    abort <= 1'b0;
    wait_idle();
    check(ar_count == ar_before, "abort in setup: no burst issued");
    load_case(XferParam, random_address(1'b0) & ~longint'(15), 32, 4, 0, random_coefs(4, 0), XferOk,
              4, "param after abort in setup");
  endtask

  // RESET VALUES
  task automatic check_reset_outputs();
    check(!arvalid && !awvalid && !wvalid && !rready && !bready,
          "AXI valid and ready low in reset");
    check(!desc_req_ready && !desc_rsp_valid && !rec_req_ready && !rec_done,
          "host valid and ready low in reset");
    check(!xfer_req_ready && !xfer_done && !ld_valid && !st_credit,
          "sequencer valid and ready low in reset");
    check(!commit_busy && !commit_done && !desc_fault && !progress && !bus_wait,
          "commit and progress outputs low in reset");
  endtask

  // THROUGHPUT
  // With a beat every cycle the load stream, the staging of a store and the
  // W stream of its commit run at one group or beat a cycle.
  task automatic throughput_case();
    longint unsigned       address;
    longint unsigned       started;
    longint unsigned       elapsed;
    coef_list_t            coefs;
    xfer_status_e          status;
    logic                  partial;
    logic            [2:0] command;
    int unsigned           groups;
    int unsigned           beats;
    groups  = MaxN / NumLanes;
    beats   = MaxN * 4 / BeatBytes;
    address = random_address(1'b0) & ~longint'(4095);
    coefs   = random_coefs(MaxN, coef_limit(CoefWidth));
    pack_into(mem, address, 32, coefs);
    set_traffic(100, 10);
    load_ready_percent = 100;
    load_seen.delete();
    start_transfer(XferLoad, address, 32, MaxN, coef_limit(CoefWidth));
    started = cycle;
    wait_done(status);
    elapsed = cycle - started;
    check(status == XferOk && load_seen.size() == MaxN, "full-rate load");
    check(elapsed <= groups + 40, $sformatf(
          "full-rate load took %0d cycles for %0d groups", elapsed, groups));
    $display("load of %0d groups at width 32: %0d cycles", groups, elapsed);
    wait_idle();

    new_job();
    watch_reset();
    begin
      staged_store_t store;
      store.address = address + 8192;
      store.width   = 32;
      store.count   = MaxN;
      store.command = 0;
      store.coefs   = coefs;
      job_stores.push_back(store);
    end
    start_transfer(XferStore, address + 8192, 32, MaxN, 0);
    started = cycle;
    stream_store(coefs, '1, 0);
    wait_done(status);
    elapsed = cycle - started;
    check(status == XferOk, "full-rate staging");
    check(elapsed <= groups + 40, $sformatf(
          "full-rate staging took %0d cycles for %0d groups", elapsed, groups));
    $display("staging of %0d groups at width 32: %0d cycles", groups, elapsed);
    job_snapshot();
    started = cycle;
    run_commit(status, partial, command);
    elapsed = cycle - started;
    check(status == XferOk && !partial, "full-rate commit");
    // The read-back pass reads each beat once, one beat a cycle, ahead of the bursts
    check(elapsed <= 2 * beats + 40, $sformatf(
          "full-rate commit took %0d cycles for %0d beats", elapsed, beats));
    $display("commit of %0d beats: %0d cycles", beats, elapsed);
    wait_idle();
    check_memory(MemoryAll, "full-rate commit");
  endtask

  // RESET IN TRAFFIC
  // The memory model is reset with the DMA, as the interface requires.
  task automatic reset_pulse();
    rst_n          <= 1'b0;
    xfer_req_valid <= 1'b0;
    desc_req_valid <= 1'b0;
    rec_req_valid  <= 1'b0;
    st_valid       <= 1'b0;
    abort          <= 1'b0;
    commit         <= 1'b0;
    stage_clear    <= 1'b0;
    w_hold = 1'b0;
    repeat (2) @(posedge clk);
    check_reset_outputs();
    @(posedge clk);
    check_reset_outputs();
    credits = StoreFifoDepth;
    rst_n <= 1'b1;
  endtask

  task automatic reset_case();
    longint unsigned       address;
    coef_list_t            coefs;
    xfer_status_e          status;
    logic                  partial;
    logic            [2:0] command;
    address = random_address(1'b0);
    coefs   = random_coefs(MaxN, coef_limit(16));
    pack_into(mem, address, 16, coefs);
    set_traffic(60, 8);
    load_ready_percent = 50;
    start_transfer(XferLoad, address, 16, MaxN, coef_limit(CoefWidth));
    repeat (60) @(posedge clk);
    reset_pulse();
    desc_case(RespOkay, "descriptor in the first cycle after reset");
    wait_idle();

    start_transfer(XferStore, random_address(1'b0), 16, MaxN, 0);
    fork
      stream_store(coefs, '1, 0);
      begin
        repeat (80) @(posedge clk);
        reset_pulse();
      end
    join
    load_seen.delete();
    load_case(XferLoad, address, 16, MaxN, coef_limit(CoefWidth), coefs, XferOk, MaxN,
              "load in the first cycle after reset");

    new_job();
    watch_reset();
    set_traffic(60, 8);
    stage_store(random_address(1'b0), 16, MaxN, 1, '1, status);
    job_snapshot();
    fork
      run_commit(status, partial, command);
      begin
        repeat (40) @(posedge clk);
        reset_pulse();
      end
    join_any
    disable fork;
    commit <= 1'b0;
    wait_idle();
    check_memory(MemoryOldOrNew, "reset in a commit");
    store_job(1, 1'b1, "store after reset");
  endtask

  // PROGRESS AND BUS WAIT
  // Checked against the handshakes the memory model sees, while no flip or
  // count restart is under way.
  always @(negedge clk) begin
    if (rst_n && monitor_progress && !u_dma.flush_q) begin
      if ((arvalid && arready) || (rvalid && rready) || (awvalid && awready)
          || (wvalid && wready) || (bvalid && bready)) begin
        check(progress, "progress with every handshake");
      end
      if ((arvalid && !arready) || (awvalid && !awready) || (wvalid && !wready)
          || (reads_outstanding != 0) || (writes_outstanding != 0)) begin
        check(bus_wait, "bus wait while a handshake or a response is owed");
      end
      if (idle) begin
        check(!bus_wait, "no bus wait while idle");
      end
    end
  end

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle              = 0;
    passed             = 0;
    failed             = 0;
    credits            = StoreFifoDepth;
    rst_n              = 1'b1;
    abort              = 1'b0;
    abort_watch        = 1'b0;
    error_watch        = 1'b0;
    w_hold             = 1'b0;
    aw_hold            = 1'b0;
    ar_hold            = 1'b0;
    w_flipped          = 1'b0;
    aw_window_low      = '0;
    aw_window_high     = '1;
    monitor_progress   = 1'b1;
    protocol_checks    = 1'b1;
    desc_req_valid     = 1'b0;
    desc_req_addr      = '0;
    rec_req_valid      = 1'b0;
    rec_req_addr       = '0;
    rec_req_data       = '0;
    xfer_req_valid     = 1'b0;
    xfer_req           = '0;
    st_valid           = 1'b0;
    st_data            = '0;
    st_poison          = '0;
    st_residue         = '0;
    stage_clear        = 1'b0;
    commit             = 1'b0;
    load_ready_percent = 100;
    set_traffic(100, 4);
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    check_reset_outputs();
    rst_n <= 1'b1;
    @(posedge clk);

    desc_case(RespOkay, "descriptor fetch");
    desc_case(RespOkay, "descriptor fetch again");
    record_case(RespOkay, "record write");
    record_case(RespOkay, "record write again");
    $display("cycle %0d: load_sweep()", cycle);
    load_sweep();
    $display("cycle %0d: page_half_wrap_case()", cycle);
    page_half_wrap_case();
    $display("cycle %0d: param_case()", cycle);
    param_case();
    $display("cycle %0d: store_sweep()", cycle);
    store_sweep();
    $display("cycle %0d: multi_store_case()", cycle);
    multi_store_case();
    $display("cycle %0d: full_staging_case()", cycle);
    full_staging_case();
    $display("cycle %0d: empty_commit_case()", cycle);
    empty_commit_case();
    $display("cycle %0d: stall_case()", cycle);
    stall_case();
    $display("cycle %0d: shared_channel_case()", cycle);
    shared_channel_case();
    $display("cycle %0d: load_range_case()", cycle);
    load_range_case();
    $display("cycle %0d: load_error_case(RespSlvErr)", cycle);
    load_error_case(RespSlvErr);
    $display("cycle %0d: load_error_case(RespDecErr)", cycle);
    load_error_case(RespDecErr);
    $display("cycle %0d: commit_error_case(RespSlvErr)", cycle);
    commit_error_case(RespSlvErr);
    $display("cycle %0d: commit_error_case(RespDecErr)", cycle);
    commit_error_case(RespDecErr);
    desc_case(RespSlvErr, "descriptor SLVERR");
    desc_case(RespDecErr, "descriptor DECERR");
    record_case(RespSlvErr, "record SLVERR");
    record_case(RespDecErr, "record DECERR");
    $display("cycle %0d: bad_store_case(1'b0)", cycle);
    bad_store_case(1'b0);
    $display("cycle %0d: bad_store_case(1'b1)", cycle);
    bad_store_case(1'b1);
    $display("cycle %0d: commit_refused_case()", cycle);
    commit_refused_case();
    $display("cycle %0d: abort_load_case()", cycle);
    abort_load_case();
    $display("cycle %0d: abort_before_commit_case(1'b0)", cycle);
    abort_before_commit_case(1'b0);
    $display("cycle %0d: abort_before_commit_case(1'b1)", cycle);
    abort_before_commit_case(1'b1);
    $display("cycle %0d: abort_commit_case()", cycle);
    abort_commit_case();
    $display("cycle %0d: flip_case(0)", cycle);
    flip_case(0);
    $display("cycle %0d: flip_case(1)", cycle);
    flip_case(1);
    $display("cycle %0d: flip_total_case()", cycle);
    flip_total_case();
    $display("cycle %0d: abort_setup_case()", cycle);
    abort_setup_case();
    monitor_progress = 1'b0;
    $display("cycle %0d: commit_flip_case(FlipAwLoaded)", cycle);
    commit_flip_case(FlipAwLoaded);
    $display("cycle %0d: commit_flip_case(FlipAwHeld)", cycle);
    commit_flip_case(FlipAwHeld);
    $display("cycle %0d: commit_flip_case(FlipBurstCopy)", cycle);
    commit_flip_case(FlipBurstCopy);
    $display("cycle %0d: commit_flip_case(FlipWRegister)", cycle);
    commit_flip_case(FlipWRegister);
    $display("cycle %0d: commit_flip_case(FlipStagingDouble)", cycle);
    commit_flip_case(FlipStagingDouble);
    $display("cycle %0d: commit_flip_case(FlipStagingSingle)", cycle);
    commit_flip_case(FlipStagingSingle);
    $display("cycle %0d: commit_flip_case(FlipResponseCount)", cycle);
    commit_flip_case(FlipResponseCount);
    $display("cycle %0d: commit_flip_case(FlipResponsePointer)", cycle);
    commit_flip_case(FlipResponsePointer);
    $display("cycle %0d: beat_count_flip_case()", cycle);
    for (int unsigned which = 0; which < 3; which++) begin
      beat_count_flip_case(which);
    end
    $display("cycle %0d: stage_register_flip_case()", cycle);
    stage_register_flip_case();
    $display("cycle %0d: entries_flip_case()", cycle);
    entries_flip_case(1'b0);
    entries_flip_case(1'b1);
    $display("cycle %0d: desc_open_flip_case()", cycle);
    desc_open_flip_case(1'b1);
    desc_open_flip_case(1'b0);
    $display("cycle %0d: idle_commit_flip_case()", cycle);
    idle_commit_flip_case(1'b0);
    idle_commit_flip_case(1'b1);
    $display("cycle %0d: read_count_flip_case()", cycle);
    read_count_flip_case();
    $display("cycle %0d: record_retry_case()", cycle);
    record_retry_case(RetryLoaded);
    record_retry_case(RetryHeld);
    record_retry_case(RetryTwice);
    record_retry_beside_commit();
    $display("cycle %0d: hold_flip_case()", cycle);
    hold_flip_case(1'b0);
    hold_flip_case(1'b1);
    $display("cycle %0d: desc_fault_case()", cycle);
    desc_fault_case();
    monitor_progress = 1'b1;
    $display("cycle %0d: hang_flip_sweep()", cycle);
    hang_flip_sweep();
    $display("cycle %0d: throughput_case()", cycle);
    throughput_case();
    $display("cycle %0d: reset_case()", cycle);
    reset_case();
    wait_idle();
    check(credits == StoreFifoDepth, "every store credit returned");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "DMA unit test failed");
    end
    $finish;
  end

endmodule
