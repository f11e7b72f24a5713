`timescale 1ns / 1ps

module tb_host;
  import ond_pkg::*;

  import "DPI-C" function int ond_reg_offset(input string name);
  import "DPI-C" function int ond_ring_reg_offset(
    input string name,
    input int    ring
  );
  import "DPI-C" function int ond_fatal_record_offset(input int word);
  import "DPI-C" function int ond_reg_constant(input string name);
  import "DPI-C" function int ond_fault_reg(input string name);

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned DescBeats = DescriptorBytes / BeatBytes;
  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  typedef logic [63:0] u64_t;
  typedef logic [31:0] word_t;
  typedef logic [18:0] key_t;  // ring, index, attempt

  typedef struct {
    record_t record;
    bit      last;
  } expect_t;

  typedef struct {
    int unsigned due;
    bit [1:0]    ring;
    bit          last;
    logic [1:0]  resp;
    record_t     record;
  } pending_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // DUT PORTS
  logic        [LiteAddrWidth-1:0] awaddr = '0;
  logic                            awvalid = 1'b0;
  logic                            awready;
  logic        [LiteDataWidth-1:0] wdata = '0;
  logic        [              3:0] wstrb = '0;
  logic                            wvalid = 1'b0;
  logic                            wready;
  logic        [              1:0] bresp;
  logic                            bvalid;
  logic                            bready = 1'b0;
  logic        [LiteAddrWidth-1:0] araddr = '0;
  logic                            arvalid = 1'b0;
  logic                            arready;
  logic        [LiteDataWidth-1:0] rdata;
  logic        [              1:0] rresp;
  logic                            rvalid;
  logic                            rready = 1'b0;
  logic                            desc_req_valid;
  logic                            desc_req_ready = 1'b0;
  addr_t                           desc_req_addr;
  logic                            desc_rsp_valid = 1'b0;
  logic        [ AxiDataWidth-1:0] desc_rsp_data = '0;
  logic                            desc_rsp_last = 1'b0;
  logic        [              1:0] desc_rsp_resp = '0;
  logic                            rec_req_valid;
  logic                            rec_req_ready = 1'b0;
  addr_t                           rec_req_addr;
  record_t                         rec_req_data;
  logic                            rec_done = 1'b0;
  logic        [              1:0] rec_done_resp = '0;
  logic                            job_valid;
  logic                            job_ready = 1'b0;
  job_t                            job;
  logic                            result_valid = 1'b0;
  job_result_t                     result = '0;
  logic                            engine_idle;
  logic                            desc_fault = 1'b0;
  logic                            idle_fault;
  logic                            idle_fault_direct = 1'b0;
  logic                            idle_fault_random = 1'b0;
  logic                            record_fault = 1'b0;
  logic        [             15:0] progress_limit;
  logic                            irq;

  ond_host u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_ready_i(desc_req_ready),
      .desc_req_addr_o (desc_req_addr),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_data_i (desc_rsp_data),
      .desc_rsp_last_i (desc_rsp_last),
      .desc_rsp_resp_i (desc_rsp_resp),
      .desc_fault_i    (desc_fault),
      .rec_req_valid_o (rec_req_valid),
      .rec_req_ready_i (rec_req_ready),
      .rec_req_addr_o  (rec_req_addr),
      .rec_req_data_o  (rec_req_data),
      .rec_done_i      (rec_done),
      .rec_done_resp_i (rec_done_resp),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .engine_idle_i   (engine_idle),
      .idle_fault_i    (idle_fault),
      .record_fault_i  (record_fault),
      .progress_limit_o(progress_limit),
      .irq_o           (irq)
  );

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // RANDOM NUMBERS
  // Xorshift from a fixed seed, so every simulator draws the same sequence
  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return (bound == 0) ? 0 : random_word() % bound;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // REGISTER NAMES
  function automatic logic [11:0] reg_addr(string name);
    int offset = ond_reg_offset(name);
    if (offset < 0) $fatal(1, "unknown register %s", name);
    return offset[11:0];
  endfunction

  function automatic logic [11:0] ring_addr(string name, int ring);
    int offset = ond_ring_reg_offset(name, ring);
    if (offset < 0) $fatal(1, "unknown ring register %s", name);
    return offset[11:0];
  endfunction

  function automatic word_t fault_reg(string name);
    int value = ond_fault_reg(name);
    if (value == -1) $fatal(1, "unknown name %s", name);
    return word_t'(value);
  endfunction

  function automatic word_t constant(string name);
    int value = ond_reg_constant(name);
    if (value == -1) $fatal(1, "unknown constant %s", name);
    return word_t'(value);
  endfunction

  // MEMORY
  logic [7:0] memory[u64_t];

  function automatic logic [7:0] memory_byte(u64_t addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function automatic void memory_write_word(u64_t addr, word_t value);
    for (int i = 0; i < 4; i++) memory[addr+u64_t'(i)] = value[8*i+:8];
  endfunction

  function automatic descriptor_t memory_descriptor(u64_t addr);
    logic [DescriptorBytes*8-1:0] bits;
    for (int i = 0; i < DescriptorBytes; i++) bits[8*i+:8] = memory_byte(addr + u64_t'(i));
    return descriptor_t'(bits);
  endfunction

  // SOFTWARE VIEW OF THE REGISTERS
  u64_t               ring_base_sw                                            [NumRings];
  int unsigned        ring_size_sw                                            [NumRings];
  logic        [15:0] ring_prod_sw                                            [NumRings];
  word_t              ring_ctrl_sw                                            [NumRings];
  word_t              ring_mask_sw                                            [NumRings];
  u64_t               cpl_base_sw;
  int unsigned        cpl_size_sw;
  logic        [15:0] cpl_cons_sw;
  bit                 stop_sw;

  // REFERENCE MODEL STATE
  logic        [15:0] next_index_model                                        [NumRings];
  logic        [15:0] cons_model                                              [NumRings];
  bit                 halted_model                                            [NumRings];
  int unsigned        records_issued;  // record requests accepted
  int unsigned        records_done;  // write responses
  int unsigned        records_ok;
  int unsigned        faults_model;
  int unsigned        ecc_model;
  int unsigned        idle_fault_model;  // pulses and descriptor discards
  int unsigned        reserved_model;  // completion entries claimed
  bit                 fatal_model;
  int unsigned        fatal_since;
  record_t            fatal_record_model;
  bit                 handed                                                  [   key_t];
  expect_t            expected                                                [   key_t];
  expect_t            expected_fetch_error                                    [   key_t];
  bit                 retry_expected;
  int unsigned        retry_result_cycle;
  bit          [ 1:0] retry_ring;
  logic        [15:0] retry_index;
  int unsigned        jobs_handed;
  int unsigned        last_handed_cycle;
  int unsigned        stop_since;

  // Round robin checking, on while every ring's work is loaded up front
  bit                 rr_check;
  int                 rr_last;
  int unsigned        rr_work                                                 [NumRings];

  // Completion entries still claimed by jobs that may retry
  bit                 job_claims_two;

  // AXI4-LITE DRIVER
  int unsigned        lite_order = 0;  // 0: AW first, 1: W first, 2: together
  int unsigned        lite_delay = 2;

  task automatic lite_write(logic [11:0] addr, word_t data, logic [3:0] strb = 4'hF);
    int unsigned delay;
    int unsigned step;
    bit          aw_done;
    bit          w_done;
    // order 0 sends AW first, 1 sends W first, 2 both together
    delay = (lite_order == 2) ? 0 : random_below(lite_delay) + 1;
    step = 0;
    aw_done = 1'b0;
    w_done = 1'b0;
    awaddr <= addr;
    wdata  <= data;
    wstrb  <= strb;
    while (!(aw_done && w_done)) begin
      awvalid <= !aw_done && (lite_order != 1 || step >= delay);
      wvalid  <= !w_done && (lite_order != 0 || step >= delay);
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      step++;
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= chance(50);
    do begin
      @(posedge clk);
      if (!bready) bready <= 1'b1;
    end while (!(bvalid && bready));
    check(bresp == Okay, $sformatf("write 0x%03h response OKAY", addr));
    bready <= 1'b0;
  endtask

  task automatic lite_read(logic [11:0] addr, output word_t data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    rready  <= chance(50);
    do begin
      @(posedge clk);
      if (!rready) rready <= 1'b1;
    end while (!(rvalid && rready));
    data = rdata;
    check(rresp == Okay, $sformatf("read 0x%03h response OKAY", addr));
    rready <= 1'b0;
  endtask

  task automatic expect_read(logic [11:0] addr, word_t value, string what,
                             word_t mask = 32'hFFFF_FFFF);
    word_t data;
    lite_read(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "%s: read 0x%08h, expected 0x%08h", what, data & mask, value & mask));
  endtask

  // SOFTWARE ACTIONS
  task automatic ring_setup(int ring, u64_t base, int unsigned log_size, word_t ctrl,
                            word_t mask = 32'h3FF);
    lite_write(ring_addr("OND_RING_BASE_LO", ring), base[31:0]);
    lite_write(ring_addr("OND_RING_BASE_HI", ring), base[63:32]);
    lite_write(ring_addr("OND_RING_SIZE", ring), log_size);
    lite_write(ring_addr("OND_RING_MASK", ring), mask);
    ring_base_sw[ring] = base;
    ring_size_sw[ring] = log_size;
    ring_mask_sw[ring] = mask;
    ring_write_ctrl(ring, ctrl);
  endtask

  task automatic ring_write_ctrl(int ring, word_t ctrl);
    // the software view changes first, so a job handed meanwhile is judged
    // by the newer value
    ring_ctrl_sw[ring] = ctrl;
    lite_write(ring_addr("OND_RING_CTRL", ring), ctrl);
  endtask

  task automatic cpl_setup(u64_t base, int unsigned log_size);
    lite_write(reg_addr("OND_CPL_BASE_LO"), base[31:0]);
    lite_write(reg_addr("OND_CPL_BASE_HI"), base[63:32]);
    lite_write(reg_addr("OND_CPL_SIZE"), log_size);
    cpl_base_sw = base;
    cpl_size_sw = log_size;
  endtask

  task automatic cpl_consume_all();
    cpl_cons_sw = 16'(records_done);
    lite_write(reg_addr("OND_CPL_CONS"), word_t'(cpl_cons_sw));
  endtask

  task automatic set_stop(bit stop);
    if (!stop) stop_sw = 1'b0;
    lite_write(reg_addr("OND_CTRL"), word_t'(stop));
    if (stop) begin
      stop_since = cycle;
      stop_sw = 1'b1;
    end else if (retry_expected) begin
      retry_result_cycle = cycle;
    end
  endtask

  // Descriptor plan for the sequencer model: word 1 holds the errors of
  // attempts 0 and 1 and the retry permission, word 2 the run time, word 3
  // the corrected ECC count.
  function automatic u64_t descriptor_addr(int ring, logic [15:0] index);
    return ring_base_sw[ring] + u64_t'(index & ((16'd1 << ring_size_sw[ring]) - 16'd1)) * 128;
  endfunction

  function automatic void write_descriptor(int ring, logic [15:0] index, logic [15:0] tag,
                                           error_e error0 = ErrNone, error_e error1 = ErrNone,
                                           bit retry_allowed = 1'b0, int unsigned run_cycles = 20);
    u64_t addr;
    addr = descriptor_addr(ring, index);
    memory_write_word(addr, {11'd0, 1'b0, 1'b0, 3'd1, tag});
    memory_write_word(addr + 4, {15'd0, retry_allowed, 8'(error1), 8'(error0)});
    memory_write_word(addr + 8, run_cycles);
    memory_write_word(addr + 12, random_below(4));
    for (int i = 16; i < DescriptorBytes; i += 4) begin
      memory_write_word(addr + u64_t'(i), random_word());
    end
  endfunction

  task automatic ring_push(int ring, int unsigned count, error_e error0 = ErrNone,
                           error_e error1 = ErrNone, bit retry_allowed = 1'b0,
                           int unsigned run_cycles = 20);
    for (int unsigned i = 0; i < count; i++) begin
      write_descriptor(ring, ring_prod_sw[ring], 16'(random_word()), error0, error1, retry_allowed,
                       run_cycles);
      ring_prod_sw[ring]++;
    end
    lite_write(ring_addr("OND_RING_PROD", ring), word_t'(ring_prod_sw[ring]));
  endtask

  // SEQUENCER MODEL
  bit          seq_busy = 1'b0;
  int unsigned seq_timer;
  job_t        seq_job;
  int unsigned seq_start;
  int unsigned seq_ready_percent = 80;

  logic        engine_idle_q = 1'b1;

  always @(posedge clk) begin
    engine_idle_q <= !seq_busy && !result_valid && (desc_pending.size() == 0)
        && !desc_streaming && (rec_pending.size() == 0);
  end

  assign engine_idle = engine_idle_q;

  function automatic key_t key_of(logic [1:0] ring, logic [15:0] index, logic attempt);
    return {ring, index, attempt};
  endfunction

  bit retry_words_flipped = 1'b0;  // the retry must be failed, not repaired

  function automatic void check_handover(job_t handed_job);
    key_t        key;
    int          ring;
    descriptor_t image;
    int unsigned need;
    int unsigned capacity;
    ring = int'(handed_job.ring);
    key  = key_of(handed_job.ring, handed_job.index, handed_job.attempt);
    check(!handed.exists(key), $sformatf(
          "ring %0d index %0d attempt %0d handed once", ring, handed_job.index, handed_job.attempt
          ));
    handed[key] = 1'b1;
    jobs_handed++;

    image = memory_descriptor(descriptor_addr(ring, handed_job.index));
    if (handed_job.attempt && retry_words_flipped) begin
      check(handed_job.descriptor != image || handed_job.slot_mask != ring_mask_sw[ring][7:0]
            || handed_job.set_mask != ring_mask_sw[ring][9:8], $sformatf(
            "ring %0d index %0d: retry handed over as flipped", ring, handed_job.index));
    end else begin
      check(handed_job.descriptor == image, $sformatf(
            "ring %0d index %0d carries the descriptor now in memory", ring, handed_job.index));
      check(handed_job.slot_mask == ring_mask_sw[ring][7:0], "job slot mask");
      check(handed_job.set_mask == ring_mask_sw[ring][9:8], "job set mask");
    end
    check(!(stop_sw && cycle > stop_since + 2), "no job while STOP");
    check(!(fatal_model && cycle > fatal_since + 3), "no job while FATAL");

    if (!handed_job.attempt) begin
      check(!retry_expected, "a retry goes before the next descriptor");
      check(handed_job.index == next_index_model[ring], $sformatf(
            "ring %0d index %0d is the next entry (%0d)",
            ring,
            handed_job.index,
            next_index_model[ring]
            ));
      check(16'(handed_job.index - cons_model[ring]) < 16'(ring_prod_sw[ring] - cons_model[ring]),
            "entry below the producer index");
      check(ring_ctrl_sw[ring][0] && !halted_model[ring], "ring enabled and not halted");
      next_index_model[ring] = handed_job.index + 16'd1;
      need = ring_ctrl_sw[ring][2] ? 2 : 1;
      job_claims_two = (need == 2);
      reserved_model += need;
      capacity = 1 << cpl_size_sw;
      check(16'(reserved_model - cpl_cons_sw) <= capacity, $sformatf(
            "completion entries reserved (%0d claimed, cons %0d, size %0d)",
            reserved_model,
            cpl_cons_sw,
            capacity
            ));
      if (rr_check) begin
        int expected_ring;
        expected_ring = -1;
        for (int offset = 1; offset <= NumRings; offset++) begin
          int candidate;
          candidate = (rr_last + offset) % NumRings;
          if (expected_ring < 0 && rr_work[candidate] > 0) expected_ring = candidate;
        end
        check(ring == expected_ring, $sformatf(
              "round robin picks ring %0d (got %0d)", expected_ring, ring));
        if (rr_work[ring] > 0) rr_work[ring]--;
        rr_last = ring;
      end
    end else begin
      check(retry_expected && retry_ring == handed_job.ring && retry_index == handed_job.index,
            "attempt 1 repeats the faulted entry");
      if (!stop_sw && seq_ready_percent >= 80) begin
        check(cycle - retry_result_cycle <= 12, $sformatf(
              "retry handed %0d cycles after the fault", cycle - retry_result_cycle));
      end
      retry_expected = 1'b0;
    end
  endfunction

  function automatic job_result_t make_result(job_t running, int unsigned cycles);
    job_result_t made;
    word_t       plan;
    plan = running.descriptor.header.reserved_w1[31:0];
    made = '0;
    made.error = running.attempt ? error_e'(plan[15:8]) : error_e'(plan[7:0]);
    made.detector = (made.error == ErrFault) ? DetResidue : DetNone;
    made.command = running.index[2:0];
    made.partial = running.descriptor.header.tag[15];
    made.slots_invalidated = running.descriptor.header.tag[7:0];
    made.sets_invalidated = running.descriptor.header.tag[9:8];
    made.retry_allowed = plan[16];
    made.ecc_corrected = 16'(running.descriptor.header.reserved_w1[79:64]);
    made.cycles = cycles;
    return made;
  endfunction

  function automatic void expect_result(job_t running, job_result_t made);
    expect_t entry;
    int      ring;
    bit      will_retry;
    ring = int'(running.ring);
    will_retry = job_claims_two && !running.attempt && made.error == ErrFault && made.retry_allowed;
    entry.record = '0;
    entry.record.error = made.error;
    entry.record.detector = made.detector;
    entry.record.command = made.command;
    entry.record.partial = made.partial;
    entry.record.ring = running.ring;
    entry.record.attempt = running.attempt;
    entry.record.index = running.index;
    entry.record.tag = running.descriptor.header.tag;
    entry.record.slots_invalidated = made.slots_invalidated;
    entry.record.sets_invalidated = made.sets_invalidated;
    entry.record.ecc_corrected = made.ecc_corrected;
    entry.record.cycles = made.cycles;
    entry.last = !will_retry;
    expected[key_of(running.ring, running.index, running.attempt)] = entry;
    if (made.error == ErrFault) faults_model++;
    ecc_model += made.ecc_corrected;
    if (made.error != ErrNone && ring_ctrl_sw[ring][1]) halted_model[ring] = 1'b1;
    if (will_retry) begin
      retry_expected = 1'b1;
      retry_result_cycle = cycle;
      retry_ring = running.ring;
      retry_index = running.index;
    end else if (job_claims_two && !running.attempt) begin
      reserved_model--;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy     <= 1'b0;
      job_ready    <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      if (job_valid && job_ready) begin
        check_handover(job);
        seq_job = job;
        seq_busy  <= 1'b1;
        job_ready <= 1'b0;
        seq_timer = job.descriptor.header.reserved_w1[47:32];
        if (seq_timer == 0) seq_timer = 1;
        seq_start = cycle;
      end else if (seq_busy) begin
        seq_timer--;
        if (seq_timer == 0) begin
          result_valid <= 1'b1;
          result <= make_result(seq_job, cycle - seq_start);
          expect_result(seq_job, make_result(seq_job, cycle - seq_start));
          seq_busy <= 1'b0;
        end
      end else if (!result_valid) begin
        job_ready <= chance(seq_ready_percent);
      end
    end
  end

  // DESCRIPTOR PORT MODEL
  typedef struct {
    u64_t        addr;
    int unsigned due;
  } fetch_t;

  fetch_t            desc_pending             [$];
  bit                desc_streaming = 1'b0;
  u64_t              desc_addr;
  int unsigned       desc_beat;
  int unsigned       desc_ready_percent = 70;
  int unsigned       desc_valid_percent = 80;
  int unsigned       fetches;
  // one-shot error on a chosen beat of a chosen descriptor
  bit                fetch_error_armed = 1'b0;
  u64_t              fetch_error_addr;
  int unsigned       fetch_error_beat;
  logic        [1:0] fetch_error_resp;
  bit                fetch_error_this;
  // one-shot detection on a chosen beat of a chosen descriptor, whose beats
  // then arrive corrupted
  bit                desc_fault_armed = 1'b0;
  int unsigned       desc_fault_fetches = 1;  // fetches of that descriptor to fault
  u64_t              desc_fault_addr;
  int unsigned       desc_fault_beat;
  bit                desc_fault_this;
  int unsigned       desc_faults;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
      desc_rsp_last  <= 1'b0;
      desc_streaming = 1'b0;
      desc_pending.delete();
    end else begin
      desc_req_ready <= chance(desc_ready_percent);
      if (desc_req_valid && desc_req_ready) begin
        fetch_t fetch;
        check(desc_req_addr[6:0] == 7'd0, "descriptor address aligned");
        fetch.addr = desc_req_addr;
        fetch.due  = cycle + 2 + random_below(8);
        desc_pending.push_back(fetch);
        fetches++;
      end

      desc_rsp_valid <= 1'b0;
      desc_rsp_last  <= 1'b0;
      if (!desc_streaming && desc_pending.size() != 0 && cycle >= desc_pending[0].due) begin
        desc_addr = desc_pending[0].addr;
        desc_pending.pop_front();
        desc_streaming = 1'b1;
        desc_beat = 0;
        fetch_error_this = fetch_error_armed && (fetch_error_addr == desc_addr);
        if (fetch_error_this) fetch_error_armed = 1'b0;
        desc_fault_this = desc_fault_armed && (desc_fault_addr == desc_addr);
        if (desc_fault_this) begin
          if (desc_fault_fetches > 1) desc_fault_fetches--;
          else desc_fault_armed = 1'b0;
        end
      end
      desc_fault <= 1'b0;
      if (desc_streaming && chance(desc_valid_percent)) begin
        logic [AxiDataWidth-1:0] data;
        for (int i = 0; i < BeatBytes; i++) begin
          data[8*i+:8] = memory_byte(desc_addr + u64_t'(desc_beat * BeatBytes + i));
        end
        if (desc_fault_this) begin
          data[3] = ~data[3];
          if (desc_beat == desc_fault_beat) begin
            desc_fault <= 1'b1;
            desc_faults++;
            idle_fault_model++;
          end
        end
        desc_rsp_valid <= 1'b1;
        desc_rsp_data <= data;
        desc_rsp_last <= (desc_beat == DescBeats - 1);
        desc_rsp_resp  <= (fetch_error_this && desc_beat == fetch_error_beat)
            ? fetch_error_resp : Okay;
        desc_beat++;
        if (desc_beat == DescBeats) desc_streaming = 1'b0;
      end
    end
  end

  // RECORD PORT MODEL
  pending_t    rec_pending[$];
  int unsigned rec_ready_percent = 70;
  int unsigned rec_latency = 8;
  // one-shot error on the write response of a chosen record
  logic [1:0]  rec_error_resp[int unsigned];  // by record number

  function automatic void check_record(addr_t addr, record_t record, output bit last);
    key_t        key;
    int unsigned capacity;
    u64_t        expected_addr;
    capacity = 1 << cpl_size_sw;
    expected_addr = cpl_base_sw + u64_t'(records_issued % capacity) * 16;
    check(addr == expected_addr, $sformatf(
          "record %0d at 0x%0h (expected 0x%0h)", records_issued, addr, expected_addr));
    check(16'(records_issued - cpl_cons_sw) < capacity, "record written into a free entry");
    key  = key_of(record.ring, record.index, record.attempt);
    last = 1'b1;
    if (expected.exists(key)) begin
      check(record == expected[key].record, $sformatf(
            "record of ring %0d index %0d attempt %0d: got %h expected %h",
            record.ring,
            record.index,
            record.attempt,
            record,
            expected[key].record
            ));
      last = expected[key].last;
      expected.delete(key);
    end else if (expected_fetch_error.exists(key)) begin
      check(record == expected_fetch_error[key].record, $sformatf(
            "fetch error record of ring %0d index %0d: got %h expected %h",
            record.ring,
            record.index,
            record,
            expected_fetch_error[key].record
            ));
      expected_fetch_error.delete(key);
      next_index_model[record.ring] = record.index + 16'd1;
      if (record.error != ErrFetchFault || ring_ctrl_sw[record.ring][1]) begin
        halted_model[record.ring] = 1'b1;
      end
      reserved_model++;
    end else begin
      check(1'b0, $sformatf("unexpected record %h", record));
    end
    records_issued++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_req_ready <= 1'b0;
      rec_done <= 1'b0;
      rec_pending.delete();
    end else begin
      rec_req_ready <= chance(rec_ready_percent);
      if (rec_req_valid && rec_req_ready) begin
        pending_t entry;
        bit       last;
        check_record(rec_req_addr, rec_req_data, last);
        for (int i = 0; i < RecordBytes; i++) begin
          memory[rec_req_addr+u64_t'(i)] = rec_req_data[8*i+:8];
        end
        entry.due = cycle + 1 + random_below(rec_latency);
        entry.ring = rec_req_data.ring;
        entry.last = last;
        entry.record = rec_req_data;
        entry.resp = rec_error_resp.exists(records_issued - 1) ? rec_error_resp[records_issued-1] :
            Okay;
        rec_pending.push_back(entry);
      end

      rec_done <= 1'b0;
      if (rec_pending.size() != 0 && cycle >= rec_pending[0].due) begin
        rec_done <= 1'b1;
        rec_done_resp <= rec_pending[0].resp;
        records_done++;
        if (rec_pending[0].last) begin
          check(rec_pending[0].record.index == cons_model[rec_pending[0].ring],
                "final records complete in index order");
          cons_model[rec_pending[0].ring]++;
        end
        if (rec_pending[0].resp == Okay) begin
          records_ok++;
        end else if (!fatal_model) begin
          fatal_model = 1'b1;
          fatal_since = cycle;
          fatal_record_model = rec_pending[0].record;
        end
        rec_pending.pop_front();
      end
    end
  end

  // RESET BEHAVIOUR
  always @(negedge clk) begin
    if (!rst_n) begin
      check(
          !awready && !wready && !bvalid && !arready && !rvalid && !desc_req_valid
            && !rec_req_valid && !job_valid && !irq,
          "outputs low in reset");
    end
  end

  // TEST HELPERS
  function automatic void reset_models();
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_base_sw[ring] = '0;
      ring_size_sw[ring] = 0;
      ring_prod_sw[ring] = '0;
      ring_ctrl_sw[ring] = '0;
      ring_mask_sw[ring] = 32'h3FF;
      next_index_model[ring] = '0;
      cons_model[ring] = '0;
      halted_model[ring] = 1'b0;
      rr_work[ring] = 0;
    end
    cpl_base_sw = '0;
    cpl_size_sw = 0;
    cpl_cons_sw = '0;
    stop_sw = 1'b0;
    records_issued = 0;
    records_done = 0;
    records_ok = 0;
    faults_model = 0;
    ecc_model = 0;
    idle_fault_model = 0;
    idle_fault_pulses = 0;
    desc_fault_armed = 1'b0;
    desc_fault_fetches = 1;
    desc_faults = 0;
    reserved_model = 0;
    fatal_model = 1'b0;
    handed.delete();
    expected.delete();
    expected_fetch_error.delete();
    retry_expected = 1'b0;
    jobs_handed = 0;
    rr_check = 1'b0;
    rr_last = 0;
    fetch_error_armed = 1'b0;
    rec_error_resp.delete();
    fetches = 0;
  endfunction

  task automatic apply_reset(int unsigned cycles = 3);
    @(posedge clk);
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    repeat (cycles) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
  endtask

  // IDLE FAULT SOURCE
  int unsigned idle_fault_percent = 0;
  int unsigned idle_fault_pulses;

  always @(posedge clk) begin
    if (rst_n && idle_fault) begin
      idle_fault_model++;
      idle_fault_pulses++;
    end
    if (rst_n && record_fault) begin
      idle_fault_model++;
    end
    idle_fault_random <= (idle_fault_percent != 0) && chance(idle_fault_percent);
  end

  assign idle_fault = idle_fault_direct || idle_fault_random;

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_for(string what, int unsigned limit, ref bit condition);
    int unsigned start;
    start = cycle;
    while (!condition && cycle < start + limit) @(posedge clk);
    check(condition, what);
  endtask

  function automatic bit work_left();
    bit left;
    left = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (ring_ctrl_sw[ring][0] && !halted_model[ring] && !stop_sw && !fatal_model
          && next_index_model[ring] != ring_prod_sw[ring]) begin
        left = 1'b1;
      end
    end
    return left;
  endfunction

  // Wait until every record is written and the engine reports idle
  task automatic drain(string what, int unsigned limit = 20000);
    int unsigned start;
    word_t status;
    start = cycle;
    do begin
      wait_cycles(20);
      cpl_consume_all();
      lite_read(reg_addr("OND_STATUS"), status);
    end while (!(status[0] && expected.size() == 0 && expected_fetch_error.size() == 0 &&
                 rec_pending.size() == 0 && !seq_busy && !work_left()) && cycle < start + limit);
    check(status[0] && expected.size() == 0 && expected_fetch_error.size() == 0 && !work_left(),
          $sformatf(
          "%s: drained (status %0h, %0d records owed)",
          what,
          status,
          expected.size() + expected_fetch_error.size()
          ));
  endtask

  task automatic check_counters(string what);
    for (int ring = 0; ring < NumRings; ring++) begin
      expect_read(ring_addr("OND_RING_CONS", ring), word_t'(cons_model[ring]), $sformatf(
                  "%s: RING_CONS %0d", what, ring));
      expect_read(ring_addr("OND_RING_STATUS", ring), word_t'(halted_model[ring]), $sformatf(
                  "%s: RING_STATUS %0d", what, ring));
    end
    expect_read(reg_addr("OND_CPL_PROD"), word_t'(16'(records_done)), {what, ": CPL_PROD"});
    expect_read(reg_addr("OND_JOB_COUNT"), records_ok, {what, ": JOB_COUNT"});
    expect_read(reg_addr("OND_FAULT_COUNT"), faults_model, {what, ": FAULT_COUNT"});
    expect_read(reg_addr("OND_ECC_COUNT"), ecc_model, {what, ": ECC_COUNT"});
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), idle_fault_model, {what, ": IDLE_FAULT_COUNT"});
  endtask

  // TESTS
  task automatic test_reset_values();
    word_t build;
    build = {4'd0, 8'(AxiDataWidth / 8), 4'(NumSlots), 8'(CoefWidth), 4'(MaxLogN), 4'(NumLanes)};
    expect_read(reg_addr("OND_ID"), constant("OND_ID_VALUE"), "ID");
    expect_read(reg_addr("OND_BUILD"), build, "BUILD");
    expect_read(reg_addr("OND_CTRL"), 0, "CTRL reset");
    expect_read(reg_addr("OND_STATUS"), constant("OND_STATUS_IDLE"), "STATUS reset");
    expect_read(reg_addr("OND_IRQ_STATUS"), 0, "IRQ_STATUS reset");
    expect_read(reg_addr("OND_IRQ_ENABLE"), 0, "IRQ_ENABLE reset");
    expect_read(reg_addr("OND_CPL_BASE_LO"), 0, "CPL_BASE_LO reset");
    expect_read(reg_addr("OND_CPL_BASE_HI"), 0, "CPL_BASE_HI reset");
    expect_read(reg_addr("OND_CPL_SIZE"), 0, "CPL_SIZE reset");
    expect_read(reg_addr("OND_CPL_PROD"), 0, "CPL_PROD reset");
    expect_read(reg_addr("OND_CPL_CONS"), 0, "CPL_CONS reset");
    expect_read(reg_addr("OND_JOB_COUNT"), 0, "JOB_COUNT reset");
    expect_read(reg_addr("OND_FAULT_COUNT"), 0, "FAULT_COUNT reset");
    expect_read(reg_addr("OND_ECC_COUNT"), 0, "ECC_COUNT reset");
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 0, "IDLE_FAULT_COUNT reset");
    expect_read(fault_reg("OND_WATCHDOG"), fault_reg("OND_WATCHDOG_RESET"), "WATCHDOG reset");
    check(progress_limit == 16'(fault_reg("OND_WATCHDOG_RESET")), "progress limit after reset");
    for (int word = 0; word < 4; word++) begin
      expect_read(12'(ond_fatal_record_offset(word)), 0, "FATAL_RECORD reset");
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      expect_read(ring_addr("OND_RING_BASE_LO", ring), 0, "RING_BASE_LO reset");
      expect_read(ring_addr("OND_RING_BASE_HI", ring), 0, "RING_BASE_HI reset");
      expect_read(ring_addr("OND_RING_SIZE", ring), 0, "RING_SIZE reset");
      expect_read(ring_addr("OND_RING_PROD", ring), 0, "RING_PROD reset");
      expect_read(ring_addr("OND_RING_CONS", ring), 0, "RING_CONS reset");
      expect_read(ring_addr("OND_RING_CTRL", ring), 0, "RING_CTRL reset");
      expect_read(ring_addr("OND_RING_MASK", ring), constant("OND_RING_MASK_RESET"),
                  "RING_MASK reset");
      expect_read(ring_addr("OND_RING_STATUS", ring), 0, "RING_STATUS reset");
    end
    expect_read(12'h018, 0, "unmapped offset reads 0");
    expect_read(12'h0FC, 0, "unmapped offset reads 0");
    expect_read(12'h180, 0, "offset past the rings reads 0");
    expect_read(12'hFFC, 0, "last offset reads 0");
  endtask

  task automatic test_read_write();
    word_t pattern;
    for (int order = 0; order < 3; order++) begin
      lite_order = order;
      pattern = random_word();
      lite_write(reg_addr("OND_CPL_BASE_LO"), pattern);
      expect_read(reg_addr("OND_CPL_BASE_LO"), pattern & constant("OND_CPL_BASE_LO_MASK"),
                  $sformatf("CPL_BASE_LO low bits read 0 (order %0d)", order));
      pattern = random_word();
      lite_write(reg_addr("OND_CPL_BASE_HI"), pattern);
      expect_read(reg_addr("OND_CPL_BASE_HI"), pattern, "CPL_BASE_HI");
      for (int ring = 0; ring < NumRings; ring++) begin
        pattern = random_word();
        lite_write(ring_addr("OND_RING_BASE_LO", ring), pattern);
        expect_read(ring_addr("OND_RING_BASE_LO", ring), pattern & constant("OND_RING_BASE_LO_MASK"
                    ), "RING_BASE_LO");
        pattern = random_word();
        lite_write(ring_addr("OND_RING_BASE_HI", ring), pattern);
        expect_read(ring_addr("OND_RING_BASE_HI", ring), pattern, "RING_BASE_HI");
        lite_write(ring_addr("OND_RING_SIZE", ring), 32'hFFFF_FFF5);
        expect_read(ring_addr("OND_RING_SIZE", ring), 5, "RING_SIZE field");
        lite_write(ring_addr("OND_RING_MASK", ring), 32'hFFFF_F0A5);
        expect_read(ring_addr("OND_RING_MASK", ring), 32'h0A5, "RING_MASK field");
        lite_write(ring_addr("OND_RING_CONS", ring), 32'h1234);
        expect_read(ring_addr("OND_RING_CONS", ring), 0, "RING_CONS read only");
      end
    end
    lite_order = 0;

    // byte strobes
    lite_write(reg_addr("OND_CPL_BASE_HI"), 32'h1122_3344);
    lite_write(reg_addr("OND_CPL_BASE_HI"), 32'hAABB_CCDD, 4'b0101);
    expect_read(reg_addr("OND_CPL_BASE_HI"), 32'h11BB_33DD, "partial write");
    lite_write(reg_addr("OND_CPL_BASE_HI"), 32'hEEEE_EEEE, 4'b0000);
    expect_read(reg_addr("OND_CPL_BASE_HI"), 32'h11BB_33DD, "write with no strobes");
    lite_write(ring_addr("OND_RING_MASK", 2), 32'h0000_0155, 4'b0010);
    expect_read(ring_addr("OND_RING_MASK", 2), 32'h1A5, "partial write of RING_MASK");

    // read-only and control registers
    lite_write(reg_addr("OND_ID"), 32'h0);
    expect_read(reg_addr("OND_ID"), constant("OND_ID_VALUE"), "ID read only");
    lite_write(reg_addr("OND_JOB_COUNT"), 32'h55);
    expect_read(reg_addr("OND_JOB_COUNT"), 0, "JOB_COUNT read only");
    lite_write(reg_addr("OND_CPL_PROD"), 32'h55);
    expect_read(reg_addr("OND_CPL_PROD"), 0, "CPL_PROD read only");
    lite_write(reg_addr("OND_CTRL"), constant("OND_CTRL_CLEAR_FATAL"));
    expect_read(reg_addr("OND_CTRL"), 0, "CLEAR_FATAL reads 0");
    lite_write(reg_addr("OND_IRQ_ENABLE"), 32'hFFFF_FFFF);
    expect_read(reg_addr("OND_IRQ_ENABLE"), 32'h7, "IRQ_ENABLE field");
    lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
    expect_read(reg_addr("OND_IRQ_STATUS"), 0, "IRQ_STATUS stays clear");
    check(!irq, "no interrupt without status");
    lite_write(reg_addr("OND_CTRL"), constant("OND_CTRL_STOP"));
    expect_read(reg_addr("OND_STATUS"), constant("OND_STATUS_IDLE") | constant("OND_STATUS_STOPPED"
                ), "STOPPED while idle");
    lite_write(reg_addr("OND_CTRL"), 0);
    lite_write(12'h018, 32'hFFFF_FFFF);
    expect_read(12'h018, 0, "unmapped write ignored");
  endtask

  // An access in the first cycle after reset, then after a reset in traffic
  task automatic test_first_cycle(logic [11:0] write_addr, word_t write_data,
                                  logic [11:0] read_addr, word_t read_value);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    reset_models();
    rst_n   <= 1'b1;
    awaddr  <= write_addr;
    awvalid <= 1'b1;
    wdata   <= write_data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= read_addr;
    arvalid <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!(awvalid && awready));
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!(wvalid && wready));
        wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!(arvalid && arready));
        arvalid <= 1'b0;
        rready  <= 1'b1;
        do @(posedge clk); while (!rvalid);
        check(rdata == read_value, $sformatf(
              "read of %03h in the first cycle after reset (%08h)", read_addr, rdata));
        rready <= 1'b0;
      end
    join
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    expect_read(write_addr, write_data, $sformatf(
                "write of %03h in the first cycle after reset", write_addr));
  endtask

  task automatic test_reset_in_traffic();
    word_t data;
    cpl_setup(64'h0000_0001_0000_0000, 4);
    ring_setup(0, 64'h0000_0000_1000_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    ring_setup(1, 64'h0000_0000_2000_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    ring_push(0, 6, ErrNone, ErrNone, 1'b0, 30);
    ring_push(1, 6, ErrNone, ErrNone, 1'b0, 30);
    wait_cycles(150);
    check(jobs_handed != 0, "traffic running before the reset");
    apply_reset(2);
    lite_read(ring_addr("OND_RING_CTRL", 0), data);
    check(data == 0, "RING_CTRL reset after a reset in traffic");
    expect_read(reg_addr("OND_CPL_PROD"), 0, "CPL_PROD reset after a reset in traffic");
    expect_read(ring_addr("OND_RING_PROD", 1), 0, "RING_PROD reset after a reset in traffic");
    expect_read(reg_addr("OND_STATUS"), 1, "idle after a reset in traffic");
    wait_cycles(30);
    check(jobs_handed == 0, "no job after a reset in traffic");
  endtask

  task automatic test_one_ring();
    cpl_setup(64'h0000_0001_0000_0040, 3);
    lite_write(reg_addr("OND_IRQ_ENABLE"), constant("OND_IRQ_RECORD"));
    ring_setup(0, 64'h0000_0000_4000_0080, 2, constant("OND_RING_CTRL_ENABLE"));
    // the rings and the completion ring wrap several times
    for (int round = 0; round < 6; round++) begin
      ring_push(0, 4, ErrNone, ErrNone, 1'b0, 5 + random_below(30));
      drain("one ring");
      cpl_consume_all();
    end
    check_counters("one ring");
    check(next_index_model[0] == 24, "24 entries run");
    expect_read(reg_addr("OND_IRQ_STATUS"), constant("OND_IRQ_RECORD"), "RECORD interrupt");
    wait_cycles(2);
    check(irq, "irq_o with RECORD enabled");
    lite_write(reg_addr("OND_IRQ_STATUS"), constant("OND_IRQ_RECORD"));
    wait_cycles(2);
    check(!irq, "irq_o low after W1C");
    expect_read(reg_addr("OND_IRQ_STATUS"), 0, "IRQ_STATUS cleared");
    lite_write(reg_addr("OND_IRQ_ENABLE"), 0);
  endtask

  task automatic test_round_robin();
    cpl_setup(64'h0000_0002_0000_0000, 6);
    set_stop(1'b1);
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_setup(ring, 64'h0000_0000_5000_0000 + u64_t'(ring) * 64'h1_0000, 3, constant(
                 "OND_RING_CTRL_ENABLE"));
      ring_push(ring, 3 + ring, ErrNone, ErrNone, 1'b0, 10 + random_below(20));
      rr_work[ring] = 3 + ring;
    end
    rr_check = 1'b1;
    rr_last  = 0;
    set_stop(1'b0);
    drain("round robin");
    rr_check = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      check(rr_work[ring] == 0, "round robin served every entry");
    end
    check_counters("round robin");
    cpl_consume_all();
  endtask

  task automatic test_retry();
    word_t ctrl;
    ctrl = constant("OND_RING_CTRL_ENABLE") | constant("OND_RING_CTRL_RETRY");
    cpl_setup(64'h0000_0003_0000_0000, 5);
    ring_setup(0, 64'h0000_0000_6000_0000, 3, ctrl);
    ring_setup(1, 64'h0000_0000_6100_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    // fault then success, fault twice, fault not retryable, other errors
    ring_push(1, 3, ErrNone, ErrNone, 1'b0, 15);
    ring_push(0, 2, ErrFault, ErrNone, 1'b1, 15);
    ring_push(0, 1, ErrFault, ErrFault, 1'b1, 15);
    ring_push(0, 1, ErrFault, ErrNone, 1'b0, 15);
    ring_push(0, 1, ErrSlot, ErrNone, 1'b1, 15);
    ring_push(0, 2, ErrNone, ErrNone, 1'b0, 15);
    // a ring without RETRY never retries
    ring_push(1, 1, ErrFault, ErrNone, 1'b1, 15);
    drain("retry");
    // a retry waits while STOP is set
    ring_push(0, 1, ErrFault, ErrNone, 1'b1, 150);
    while (!seq_busy) @(posedge clk);
    set_stop(1'b1);
    wait_cycles(300);
    check(!handed.exists(key_of(0, ring_prod_sw[0] - 16'd1, 1)), "no retry while STOP");
    expect_read(reg_addr("OND_STATUS"), 32'h3, "IDLE and STOPPED while STOP holds a retry");
    set_stop(1'b0);
    drain("retry after STOP");
    check(handed.exists(key_of(0, ring_prod_sw[0] - 16'd1, 1)), "retry runs after STOP");
    check(handed.exists(key_of(0, 0, 1)) && handed.exists(key_of(0, 1, 1)) && handed.exists(
          key_of(0, 2, 1)), "faulted entries retried");
    check(!handed.exists(key_of(0, 3, 1)) && !handed.exists(key_of(0, 4, 1)) && !handed.exists(
          key_of(1, 3, 1)), "no retry where not allowed");
    check_counters("retry");
    cpl_consume_all();
  endtask

  task automatic test_halt();
    word_t ctrl;
    ctrl = constant("OND_RING_CTRL_ENABLE") | constant("OND_RING_CTRL_HALT_ON_ERROR");
    cpl_setup(64'h0000_0004_0000_0000, 4);
    lite_write(reg_addr("OND_IRQ_ENABLE"), constant("OND_IRQ_HALT"));
    ring_setup(2, 64'h0000_0000_7000_0000, 3, ctrl);
    ring_setup(3, 64'h0000_0000_7100_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    // The failing job runs long, so entry 2 is prefetched while it runs and
    // must be dropped when the ring halts.
    write_descriptor(2, 0, 16'h1000, ErrNone, ErrNone, 1'b0, 10);
    write_descriptor(2, 1, 16'h1001, ErrOperand, ErrNone, 1'b0, 200);
    write_descriptor(2, 2, 16'h1002, ErrNone, ErrNone, 1'b0, 10);
    write_descriptor(2, 3, 16'h1003, ErrNone, ErrNone, 1'b0, 10);
    ring_prod_sw[2] = 4;
    lite_write(ring_addr("OND_RING_PROD", 2), 4);
    drain("halt");
    check(halted_model[2], "ring 2 halted by the error");
    check(!handed.exists(key_of(2, 2, 0)), "no job of a halted ring");
    check(irq, "HALT interrupt");
    expect_read(reg_addr("OND_IRQ_STATUS"), constant("OND_IRQ_HALT"), "IRQ_STATUS.HALT", constant(
                "OND_IRQ_HALT"));
    check_counters("halted");
    // other rings go on while ring 2 is halted
    ring_push(3, 2, ErrNone, ErrNone, 1'b0, 10);
    drain("other ring while halted");
    check(!handed.exists(key_of(2, 2, 0)), "still no job of a halted ring");
    // clear the halt: the rest of ring 2 runs once each
    lite_write(reg_addr("OND_IRQ_STATUS"), constant("OND_IRQ_HALT"));
    halted_model[2] = 1'b0;
    lite_write(ring_addr("OND_RING_STATUS", 2), constant("OND_RING_STATUS_HALTED"));
    drain("after halt clear");
    check(handed.exists(key_of(2, 2, 0)) && handed.exists(key_of(2, 3, 0)),
          "remaining entries run after the halt clears");
    check_counters("after halt clear");
    lite_write(reg_addr("OND_IRQ_ENABLE"), 0);
    cpl_consume_all();
  endtask

  // Ring 1's entry is prefetched while ring 0 runs; ring 1 is disabled, the
  // entry edited and ring 1 enabled again before ring 0's job ends.
  // With in_flight set the edit lands while the descriptor's beats arrive.
  task automatic test_discard(string how, bit in_flight);
    int unsigned fetches_before;
    bit          fetched;
    cpl_setup(64'h0000_0005_0000_0000, 4);
    ring_setup(0, 64'h0000_0000_8000_0000, 2, constant("OND_RING_CTRL_ENABLE"));
    ring_setup(1, 64'h0000_0000_8100_0000, 2, constant("OND_RING_CTRL_ENABLE"));
    write_descriptor(0, ring_prod_sw[0], 16'h2000, ErrNone, ErrNone, 1'b0, 600);
    ring_prod_sw[0]++;
    lite_write(ring_addr("OND_RING_PROD", 0), word_t'(ring_prod_sw[0]));
    while (!seq_busy) @(posedge clk);
    fetches_before = fetches;
    if (in_flight) desc_valid_percent = 4;
    write_descriptor(1, ring_prod_sw[1], 16'h2100, ErrNone, ErrNone, 1'b0, 10);
    ring_prod_sw[1]++;
    lite_write(ring_addr("OND_RING_PROD", 1), word_t'(ring_prod_sw[1]));
    // ring 1's descriptor arrives while ring 0's job runs
    fetched = 1'b0;
    for (int i = 0; i < 300 && !fetched; i++) begin
      @(posedge clk);
      fetched = (fetches >= fetches_before + 1) && (desc_streaming == in_flight)
          && (desc_pending.size() == 0) && seq_busy;
    end
    check(fetched, {how, ": ring 1 prefetched while ring 0 runs"});
    if (!in_flight) wait_cycles(4);
    if (how == "disable") begin
      ring_write_ctrl(1, 0);
      write_descriptor(1, ring_prod_sw[1] - 16'd1, 16'h2101, ErrNone, ErrNone, 1'b0, 10);
      ring_write_ctrl(1, constant("OND_RING_CTRL_ENABLE"));
    end else begin
      // move ring 1 to a new base that holds another entry
      u64_t old_base;
      old_base = ring_base_sw[1];
      ring_base_sw[1] = 64'h0000_0000_8200_0000;
      write_descriptor(1, ring_prod_sw[1] - 16'd1, 16'h2102, ErrNone, ErrNone, 1'b0, 10);
      lite_write(ring_addr("OND_RING_BASE_LO", 1), 32'h8200_0000);
      check(old_base != ring_base_sw[1], "base moved");
    end
    check(seq_busy && seq_job.ring == 0, {how, ": ring 0 still running during the edit"});
    if (in_flight) check(desc_streaming, {how, ": fetch still in flight after the edit"});
    desc_valid_percent = 80;
    drain(how);
    check(jobs_handed != 0 && handed.exists(key_of(1, ring_prod_sw[1] - 16'd1, 0)), {
          how, ": ring 1 entry ran"});
    check_counters(how);
    cpl_consume_all();
  endtask

  task automatic test_completion_full();
    int unsigned handed_before;
    cpl_setup(64'h0000_0006_0000_0000, 1);
    ring_setup(0, 64'h0000_0000_9000_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    ring_push(0, 5, ErrNone, ErrNone, 1'b0, 8);
    wait_cycles(300);
    check(records_issued - cpl_cons_sw == 2, "two records fill the completion ring");
    handed_before = jobs_handed;
    wait_cycles(100);
    check(jobs_handed == handed_before, "engine waits while the completion ring is full");
    expect_read(reg_addr("OND_STATUS"), 1, "idle while waiting for entries");
    cpl_consume_all();
    wait_cycles(300);
    cpl_consume_all();
    wait_cycles(300);
    cpl_consume_all();
    drain("completion ring full");
    check(next_index_model[0] == ring_prod_sw[0], "every entry ran after space was freed");
    check_counters("completion ring full");
    cpl_consume_all();
    // a ring with RETRY needs two free entries
    ring_setup(1, 64'h0000_0000_9100_0000, 3, constant("OND_RING_CTRL_ENABLE") | constant(
               "OND_RING_CTRL_RETRY"));
    ring_push(1, 3, ErrFault, ErrNone, 1'b1, 8);
    ring_push(1, 4, ErrNone, ErrNone, 1'b1, 8);
    wait_cycles(400);
    check(records_issued - cpl_cons_sw <= 2, "no record past a full completion ring");
    for (int i = 0; i < 8; i++) begin
      cpl_consume_all();
      wait_cycles(150);
    end
    drain("completion ring full with retry");
    check_counters("completion ring full with retry");
    cpl_consume_all();
  endtask

  task automatic test_record_error();
    int unsigned handed_before;
    word_t       data;
    cpl_setup(64'h0000_0007_0000_0000, 4);
    lite_write(reg_addr("OND_IRQ_ENABLE"), constant("OND_IRQ_FATAL"));
    ring_setup(0, 64'h0000_0000_A000_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    // two failed writes in a row: the first one is kept
    rec_error_resp[records_issued+1] = SlvErr;
    rec_error_resp[records_issued+2] = DecErr;
    // slow write responses, so the second failure arrives while FATAL is set
    rec_latency = 150;
    ring_push(0, 4, ErrNone, ErrNone, 1'b0, 3);
    wait_cycles(400);
    rec_latency = 8;
    check(records_done >= 3, "both failed writes answered before CLEAR_FATAL");
    check(fatal_model, "record write error seen");
    expect_read(reg_addr("OND_STATUS"), constant("OND_STATUS_FATAL"), "STATUS.FATAL", constant(
                "OND_STATUS_FATAL"));
    expect_read(reg_addr("OND_IRQ_STATUS"), constant("OND_IRQ_FATAL"), "IRQ_STATUS.FATAL", constant(
                "OND_IRQ_FATAL"));
    check(irq, "FATAL interrupt");
    for (int word = 0; word < 4; word++) begin
      expect_read(12'(ond_fatal_record_offset(word)), fatal_record_model[32*word+:32], $sformatf(
                  "FATAL_RECORD%0d", word));
    end
    check(!handed.exists(key_of(0, fatal_record_model.index, 1)), "failed record not rerun");
    handed_before = jobs_handed;
    wait_cycles(200);
    check(jobs_handed == handed_before, "no job while FATAL");
    check_counters("record error");
    // clearing FATAL lets the rest run
    lite_write(reg_addr("OND_CTRL"), constant("OND_CTRL_CLEAR_FATAL"));
    fatal_model = 1'b0;
    lite_write(reg_addr("OND_IRQ_STATUS"), constant("OND_IRQ_FATAL"));
    drain("after CLEAR_FATAL");
    lite_read(reg_addr("OND_STATUS"), data);
    check(!data[2], "FATAL cleared");
    check(next_index_model[0] == ring_prod_sw[0], "every entry ran once after CLEAR_FATAL");
    check_counters("after CLEAR_FATAL");
    lite_write(reg_addr("OND_IRQ_ENABLE"), 0);
    cpl_consume_all();
  endtask

  task automatic test_fetch_error(logic [1:0] resp);
    expect_t entry;
    logic [15:0] index;
    cpl_setup(64'h0000_0008_0000_0000, 4);
    ring_setup(3, 64'h0000_0000_B000_0000, 2, constant("OND_RING_CTRL_ENABLE"));
    index = ring_prod_sw[3] + 16'd1;
    fetch_error_armed = 1'b1;
    fetch_error_addr = descriptor_addr(3, index);
    fetch_error_beat = random_below(DescBeats);
    fetch_error_resp = resp;
    // the entry before the failed one runs long, so the fetch fails under it
    ring_push(3, 1, ErrNone, ErrNone, 1'b0, 300);
    ring_push(3, 2, ErrNone, ErrNone, 1'b0, 10);
    entry.record = '0;
    entry.record.error = (resp == DecErr) ? ErrFetchDecErr : ErrFetchSlvErr;
    entry.record.ring = 2'd3;
    entry.record.index = index;
    entry.record.tag = memory_descriptor(fetch_error_addr).header.tag;
    entry.last = 1'b1;
    expected_fetch_error[key_of(3, index, 0)] = entry;
    drain("fetch error");
    check(!handed.exists(key_of(3, index, 0)), "no job for a failed fetch");
    check(!handed.exists(key_of(3, index + 16'd1, 0)), "ring halted after a fetch error");
    check_counters("fetch error");
    halted_model[3] = 1'b0;
    lite_write(ring_addr("OND_RING_STATUS", 3), constant("OND_RING_STATUS_HALTED"));
    drain("after fetch error");
    check(handed.exists(key_of(3, index + 16'd1, 0)), "next entry runs after the halt clears");
    check_counters("after fetch error");
    lite_write(ring_addr("OND_RING_CTRL", 3), 0);
    ring_ctrl_sw[3] = 0;
    cpl_consume_all();
  endtask

  task automatic test_stop();
    int unsigned handed_before;
    word_t       status;
    cpl_setup(64'h0000_0009_0000_0000, 5);
    ring_setup(2, 64'h0000_0000_C000_0000, 4, constant("OND_RING_CTRL_ENABLE"));
    ring_push(2, 10, ErrNone, ErrNone, 1'b0, 40);
    wait_cycles(100);
    set_stop(1'b1);
    handed_before = jobs_handed;
    do begin
      wait_cycles(10);
      lite_read(reg_addr("OND_STATUS"), status);
    end while (!status[1] && cycle < stop_since + 2000);
    check(status[1] && status[0], "STOPPED reached");
    check(jobs_handed <= handed_before + 1, "STOP takes no new job");
    check(jobs_handed < 10, "work left while stopped");
    set_stop(1'b0);
    drain("after STOP");
    check(next_index_model[2] == ring_prod_sw[2], $sformatf(
          "every entry ran once after STOP (%0d of %0d)", next_index_model[2], ring_prod_sw[2]));
    check_counters("after STOP");
    cpl_consume_all();
  endtask

  task automatic test_random();
    word_t ctrl;
    cpl_setup(64'h0000_000A_0000_0000, 5);
    desc_ready_percent = 50;
    desc_valid_percent = 60;
    rec_ready_percent = 40;
    seq_ready_percent = 50;
    rec_latency = 20;
    for (int ring = 0; ring < NumRings; ring++) begin
      ctrl = constant("OND_RING_CTRL_ENABLE");
      if (ring == 1 || ring == 3) ctrl |= constant("OND_RING_CTRL_RETRY");
      ring_setup(ring, 64'h0000_0000_D000_0000 + u64_t'(ring) * 64'h10_0000, 3, ctrl,
                 32'h3FF >> ring);
    end
    for (int round = 0; round < 12; round++) begin
      int ring;
      ring = random_below(NumRings);
      for (int i = 0; i < 1 + random_below(4); i++) begin
        error_e error0;
        error0 = chance(30) ? ErrFault : (chance(10) ? ErrDomain : ErrNone);
        ring_push(ring, 1, error0, chance(20) ? ErrFault : ErrNone, chance(70), 1 + random_below(60
                  ));
      end
      wait_cycles(random_below(200));
      if (chance(40)) cpl_consume_all();
      if (16'(ring_prod_sw[ring] - cons_model[ring]) > 4) begin
        drain("random round");
        cpl_consume_all();
      end
    end
    drain("random");
    check_counters("random");
    desc_ready_percent = 70;
    desc_valid_percent = 80;
    rec_ready_percent = 70;
    seq_ready_percent = 80;
    rec_latency = 8;
  endtask

  task automatic test_watchdog();
    word_t limit_mask;
    limit_mask = fault_reg("OND_WATCHDOG_LIMIT_MASK");
    lite_write(fault_reg("OND_WATCHDOG"), 32'hFFFF_1234);
    expect_read(fault_reg("OND_WATCHDOG"), 32'h1234 & limit_mask, "WATCHDOG field");
    check(progress_limit == 16'h1234, "progress limit follows WATCHDOG");
    lite_write(fault_reg("OND_WATCHDOG"), 32'h0000_AB00, 4'b0010);
    expect_read(fault_reg("OND_WATCHDOG"), 32'hAB34, "partial write of WATCHDOG");
    check(progress_limit == 16'hAB34, "progress limit after a partial write");
    lite_write(fault_reg("OND_WATCHDOG"), 32'h0);
    expect_read(fault_reg("OND_WATCHDOG"), 32'h0, "WATCHDOG holds 0");
    check(progress_limit == 16'h0, "progress limit 0 is passed on as written");
    lite_write(fault_reg("OND_WATCHDOG"), 32'hFFFF_FFFF);
    expect_read(fault_reg("OND_WATCHDOG"), limit_mask, "WATCHDOG all ones");
    lite_write(fault_reg("OND_IDLE_FAULT_COUNT"), 32'h77);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 0, "IDLE_FAULT_COUNT read only");

    // a reset brings the limit back
    apply_reset();
    wait_cycles(2);
    expect_read(fault_reg("OND_WATCHDOG"), fault_reg("OND_WATCHDOG_RESET"), "WATCHDOG after reset");
    check(progress_limit == 16'(fault_reg("OND_WATCHDOG_RESET")), "progress limit after reset");
  endtask

  // One-cycle pulse on the record and idle fault inputs
  task automatic pulse_faults(bit record, bit idle);
    @(posedge clk) begin
      record_fault      <= record;
      idle_fault_direct <= idle;
    end
    @(posedge clk) begin
      record_fault      <= 1'b0;
      idle_fault_direct <= 1'b0;
    end
  endtask

  task automatic test_idle_fault_count();
    // single pulses, then back to back
    for (int i = 0; i < 5; i++) begin
      pulse_faults(1'b0, 1'b1);
      wait_cycles(random_below(4));
    end
    @(posedge clk) idle_fault_direct <= 1'b1;
    wait_cycles(7);
    idle_fault_direct <= 1'b0;
    wait_cycles(2);
    check(idle_fault_model == 12, $sformatf("12 idle faults pulsed (%0d)", idle_fault_model));
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 12, "IDLE_FAULT_COUNT counts pulses");

    // record path detections, alone and in the same cycle as the others
    pulse_faults(1'b1, 1'b0);
    wait_cycles(2);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 13, "IDLE_FAULT_COUNT counts a record detection");
    pulse_faults(1'b1, 1'b1);
    wait_cycles(2);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 15, "IDLE_FAULT_COUNT takes two in one cycle");
    @(negedge clk);
    force u_dut.fetch_fault = 1'b1;
    force u_dut.idle_fault_i = 1'b1;
    force u_dut.record_fault_i = 1'b1;
    @(negedge clk);
    release u_dut.fetch_fault;
    release u_dut.idle_fault_i;
    release u_dut.record_fault_i;
    wait_cycles(2);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 18, "IDLE_FAULT_COUNT takes three in one cycle");
    idle_fault_model = 18;

    // the count stops at all ones
    @(negedge clk);
    force u_dut.u_regs.idle_fault_count_q = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.u_regs.idle_fault_count_q;
    for (int i = 0; i < 4; i++) begin
      @(posedge clk) idle_fault_direct <= 1'b1;
    end
    @(posedge clk) idle_fault_direct <= 1'b0;
    wait_cycles(2);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 32'hFFFF_FFFF, "IDLE_FAULT_COUNT saturates");
    pulse_faults(1'b1, 1'b1);
    wait_cycles(2);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 32'hFFFF_FFFF,
                "IDLE_FAULT_COUNT stays saturated with two at once");
    apply_reset();
    wait_cycles(2);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 0, "IDLE_FAULT_COUNT after reset");
  endtask

  // The fetch of one entry of ring 0 reports a DMA detection on the given
  // beat and delivers corrupted beats. The entry must be fetched again and run
  // once, from the clean copy. The faulted entry is either entry 1, prefetched
  // while entry 0 runs, or entry 0, which would be handed over as soon as its
  // last beat is in.
  task automatic test_desc_fault(int unsigned beat, int unsigned idle_percent, bit under_job);
    int unsigned fetches_before;
    cpl_setup(64'h0000_000B_0000_0000, 4);
    ring_setup(0, 64'h0000_0000_E000_0000, 3, constant("OND_RING_CTRL_ENABLE"));
    desc_fault_armed = 1'b1;
    desc_fault_addr = descriptor_addr(0, ring_prod_sw[0] + 16'(under_job));
    desc_fault_beat = beat;
    idle_fault_percent = idle_percent;
    fetches_before = fetches;
    ring_push(0, 1, ErrNone, ErrNone, 1'b0, 200);
    ring_push(0, 2, ErrNone, ErrNone, 1'b0, 20);
    drain("descriptor fault");
    idle_fault_percent = 0;
    wait_cycles(2);
    check(desc_faults == 1, "one fetch reported a detection");
    check(fetches == fetches_before + 4, $sformatf(
          "faulted descriptor fetched again (%0d fetches for 3 entries)", fetches - fetches_before
          ));
    for (int index = 0; index < 3; index++) begin
      check(handed.exists(key_of(0, 16'(index), 0)), $sformatf("entry %0d ran", index));
    end
    check(jobs_handed == 3, "each entry ran once");
    check(idle_percent == 0 || idle_fault_pulses != 0, "idle faults pulsed alongside");
    check_counters("descriptor fault");
    cpl_consume_all();
  endtask

  // Ring 1's entry waits in the prefetch buffer while ring 0 runs. One bit of
  // the held copy, or of its parity, is flipped there. The entry must be
  // dropped, fetched again and run from memory.
  task automatic test_held_parity(bit flip_parity);
    int unsigned                                           fetches_before;
    bit                                                    fetched;
    logic        [        DescBeats-1:0][AxiDataWidth-1:0] held;
    logic        [DescriptorBytes/4-1:0]                   parity;
    int unsigned                                           position;
    cpl_setup(64'h0000_000C_0000_0000, 4);
    ring_setup(0, 64'h0000_0000_F000_0000, 2, constant("OND_RING_CTRL_ENABLE"));
    ring_setup(1, 64'h0000_0000_F100_0000, 2, constant("OND_RING_CTRL_ENABLE"));
    ring_push(0, 1, ErrNone, ErrNone, 1'b0, 600);
    while (!seq_busy) @(posedge clk);
    fetches_before = fetches;
    ring_push(1, 1, ErrNone, ErrNone, 1'b0, 10);
    fetched = 1'b0;
    for (int i = 0; i < 300 && !fetched; i++) begin
      @(posedge clk);
      fetched = (fetches == fetches_before + 1) && !desc_streaming && (desc_pending.size() == 0)
          && seq_busy;
    end
    check(fetched, "ring 1 prefetched while ring 0 runs");
    wait_cycles(4);
    expect_read(fault_reg("OND_IDLE_FAULT_COUNT"), 0, "no idle fault before the flip");

    // flip for one cycle; the buffer keeps the value after the release
    @(negedge clk);
    if (flip_parity) begin
      position = random_below(DescriptorBytes / 4);
      parity = u_dut.u_ring_mgr.pf_parity_q;
      parity[position] = ~parity[position];
      force u_dut.u_ring_mgr.pf_parity_q = parity;
      @(negedge clk);
      release u_dut.u_ring_mgr.pf_parity_q;
    end else begin
      position = random_below(DescriptorBytes * 8);
      held = u_dut.u_ring_mgr.pf_data_q;
      held[position/AxiDataWidth][position%AxiDataWidth] =
          ~held[position/AxiDataWidth][position%AxiDataWidth];
      force u_dut.u_ring_mgr.pf_data_q = held;
      @(negedge clk);
      release u_dut.u_ring_mgr.pf_data_q;
    end
    idle_fault_model++;

    check(seq_busy && seq_job.ring == 0, "ring 0 still running after the flip");
    drain("held parity");
    check(fetches == fetches_before + 2, $sformatf(
          "held descriptor fetched again after a flip at %0d (%0d fetches)",
          position,
          fetches - fetches_before
          ));
    check(handed.exists(key_of(1, 0, 0)) && jobs_handed == 2, "ring 1 entry ran once");
    check_counters("held parity");
    cpl_consume_all();
  endtask

  // A detection in both fetches of one entry. The entry gets a FETCH_FAULT
  // record with the tag as fetched (the model flips data bit 3 of every beat
  // of a faulted fetch), is never run, and its ring halts only with
  // HALT_ON_ERROR. The other entries run.
  task automatic test_fetch_fault(bit halt_on_error);
    expect_t     entry;
    logic [15:0] index;
    int unsigned fetches_before;
    word_t       ctrl;
    cpl_setup(64'h0000_000D_0000_0000, 4);
    ctrl = constant("OND_RING_CTRL_ENABLE");
    if (halt_on_error) ctrl |= constant("OND_RING_CTRL_HALT_ON_ERROR");
    ring_setup(2, 64'h0000_0000_D200_0000, 3, ctrl);
    index = ring_prod_sw[2] + 16'd1;
    desc_fault_armed = 1'b1;
    desc_fault_fetches = 2;
    desc_fault_addr = descriptor_addr(2, index);
    desc_fault_beat = random_below(DescBeats);
    fetches_before = fetches;
    ring_push(2, 1, ErrNone, ErrNone, 1'b0, 300);
    ring_push(2, 2, ErrNone, ErrNone, 1'b0, 10);
    entry.record = '0;
    entry.record.error = ErrFetchFault;
    entry.record.detector = DetDma;
    entry.record.ring = 2'd2;
    entry.record.index = index;
    entry.record.tag = memory_descriptor(desc_fault_addr).header.tag ^ 16'h0008;
    entry.last = 1'b1;
    expected_fetch_error[key_of(2, index, 0)] = entry;
    drain("fetch fault");
    check(desc_faults == 2, $sformatf("two fetches reported a detection (%0d)", desc_faults));
    check(!handed.exists(key_of(2, index, 0)), "no job for an entry that failed twice");
    if (halt_on_error) begin
      check(fetches == fetches_before + 3, $sformatf(
            "failed entry fetched twice, ring halted (%0d fetches)", fetches - fetches_before));
      check(!handed.exists(key_of(2, index + 16'd1, 0)), "ring halted after a fetch fault");
      check_counters("fetch fault, halted");
      halted_model[2] = 1'b0;
      lite_write(ring_addr("OND_RING_STATUS", 2), constant("OND_RING_STATUS_HALTED"));
      drain("after fetch fault");
    end
    check(fetches == fetches_before + 4, $sformatf(
          "failed entry fetched exactly twice (%0d fetches for 3 entries)",
          fetches - fetches_before));
    check(handed.exists(key_of(2, index - 16'd1, 0)) && handed.exists(key_of(2, index + 16'd1, 0)),
          "the entries around the failed one ran");
    check_counters("fetch fault");
    lite_write(ring_addr("OND_RING_CTRL", 2), 0);
    ring_ctrl_sw[2] = 0;
    cpl_consume_all();
  endtask

  // One bit of a copy of the record fields is flipped while the job runs (a
  // force released at once, so the register keeps the flipped value until its
  // next write). The ring manager reports it once, to end the job, and the
  // record still names the right ring, index, tag and attempt.
  int unsigned job_fault_pulses;

  always @(posedge clk) begin
    if (rst_n && u_dut.job_fault_o) job_fault_pulses++;
  end

  task automatic test_record_fields(bit flip_check_copy);
    localparam int unsigned JobAttemptBit = NumSets + 8;
    localparam int unsigned JobTagBit = JobAttemptBit + 1 + 16 + RingIdWidth;
    int unsigned position;
    logic [$bits(job_t)-1:0] value;
    cpl_setup(64'h0000_000E_0000_0000, 4);
    ring_setup(1, 64'h0000_0000_E100_0000, 2, constant("OND_RING_CTRL_ENABLE"));
    ring_push(1, 1, ErrNone, ErrNone, 1'b0, 200);
    while (!seq_busy) @(posedge clk);
    wait_cycles(5);
    job_fault_pulses = 0;
    @(negedge clk);
    if (flip_check_copy) begin
      position = random_below($bits(u_dut.u_ring_mgr.u_handover.fields_check_n_q));
      value = '0;
      value[63:0] = 64'(u_dut.u_ring_mgr.u_handover.fields_check_n_q);
      value[position] = ~value[position];
      force u_dut.u_ring_mgr.u_handover.fields_check_n_q = value[63:0];
      #1;
      release u_dut.u_ring_mgr.u_handover.fields_check_n_q;
    end else begin
      // attempt, index, ring or TAG in the hand-over register
      position = JobAttemptBit + random_below(JobTagBit + 16 - JobAttemptBit);
      value = u_dut.u_ring_mgr.job_q;
      value[position] = ~value[position];
      force u_dut.u_ring_mgr.job_q = value;
      #1;
      release u_dut.u_ring_mgr.job_q;
    end
    drain("record fields");
    check(job_fault_pulses == 1, $sformatf(
          "record field flip at bit %0d reported once (%0d)", position, job_fault_pulses));
    check_counters("record fields");
    lite_write(ring_addr("OND_RING_CTRL", 1), 0);
    ring_ctrl_sw[1] = 0;
    cpl_consume_all();
  endtask

  // RETRY WORD CHECK
  // One bit of a held command word, of its word parity, of two command
  // words, two bits of one command word, one mask bit, or one mask bit and
  // one bit of the mask copy, are flipped while the first attempt runs, which
  // ends with a retryable FAULT. One flipped word, parity bit or mask must be
  // repaired before the retry is handed over. The others must hand the retry
  // over as it is, with job_fault_o raised from the cycle after its accept
  // until its result.
  typedef enum int {
    FlipOneWord,
    FlipParityBit,
    FlipTwoWords,
    FlipTwiceInWord,
    FlipMask,
    FlipMaskAndCopy
  } word_flip_e;

  int unsigned retry_accept_cycle;
  int unsigned retry_result_seen;
  int unsigned retry_fault_first;
  int unsigned retry_fault_last;
  int unsigned retry_fault_cycles;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready && job.attempt) retry_accept_cycle = cycle;
    if (rst_n && result_valid && seq_job.attempt) retry_result_seen = cycle;
    if (rst_n && u_dut.job_fault_o) begin
      if (retry_fault_cycles == 0) retry_fault_first = cycle;
      retry_fault_last = cycle;
      retry_fault_cycles++;
    end
  end

  task automatic test_retry_words(word_flip_e how);
    localparam int unsigned DescWords = DescriptorBytes / 4;
    localparam int unsigned FirstCommandWord = 4;
    localparam int unsigned CommandWords = DescWords - FirstCommandWord;
    logic        [DescWords-1:0][31:0] words;
    logic        [DescWords-1:0]       parity;
    logic        [DescWords-1:0]       parity_want;
    job_t                              value;
    descriptor_t                       image;
    logic        [             15:0] index;
    int unsigned                       first;
    int unsigned                       second;
    int unsigned                       bit_a;
    int unsigned                       bit_b;
    int unsigned                       mask_bit;
    logic        [      8+NumSets-1:0] copy;
    int unsigned                       fetches_before;
    bit                                fail;
    string                             what;
    fail = how inside {FlipTwoWords, FlipTwiceInWord, FlipMaskAndCopy};
    what = $sformatf("retry words, %s", how.name());
    cpl_setup(64'h0000_000F_0000_0000, 4);
    ring_setup(3, 64'h0000_0000_C300_0000, 2,
               constant("OND_RING_CTRL_ENABLE") | constant("OND_RING_CTRL_RETRY"));
    index = ring_prod_sw[3];
    fetches_before = fetches;
    ring_push(3, 1, ErrFault, ErrNone, 1'b1, 200);
    while (!seq_busy) @(posedge clk);
    wait_cycles(5);
    first = FirstCommandWord + random_below(CommandWords);
    second = FirstCommandWord + (first - FirstCommandWord + 1 + random_below(CommandWords - 1))
        % CommandWords;
    bit_a = random_below(32);
    bit_b = (bit_a + 1 + random_below(31)) % 32;
    retry_words_flipped = fail;
    retry_fault_cycles = 0;
    retry_accept_cycle = 0;
    retry_result_seen = 0;
    @(negedge clk);
    if (how == FlipParityBit) begin
      parity = u_dut.u_ring_mgr.job_parity_q.words;
      parity[first] = ~parity[first];
      force u_dut.u_ring_mgr.job_parity_q.words = parity;
      #1;
      release u_dut.u_ring_mgr.job_parity_q.words;
    end else if (how inside {FlipMask, FlipMaskAndCopy}) begin
      value = u_dut.u_ring_mgr.job_q;
      mask_bit = random_below(8 + NumSets);
      if (mask_bit < 8) value.slot_mask[mask_bit] = ~value.slot_mask[mask_bit];
      else value.set_mask[mask_bit-8] = ~value.set_mask[mask_bit-8];
      force u_dut.u_ring_mgr.job_q = value;
      if (how == FlipMaskAndCopy) begin
        copy = u_dut.u_ring_mgr.u_scrub.masks_copy_n_q;
        copy[random_below(8 + NumSets)] ^= 1'b1;
        force u_dut.u_ring_mgr.u_scrub.masks_copy_n_q = copy;
      end
      #1;
      release u_dut.u_ring_mgr.job_q;
      release u_dut.u_ring_mgr.u_scrub.masks_copy_n_q;
    end else begin
      value = u_dut.u_ring_mgr.job_q;
      words = value.descriptor;
      words[first][bit_a] = ~words[first][bit_a];
      if (how == FlipTwoWords) words[second][bit_a] = ~words[second][bit_a];
      if (how == FlipTwiceInWord) words[first][bit_b] = ~words[first][bit_b];
      value.descriptor = descriptor_t'(words);
      force u_dut.u_ring_mgr.job_q = value;
      #1;
      release u_dut.u_ring_mgr.job_q;
    end
    drain(what);
    retry_words_flipped = 1'b0;
    check(handed.exists(key_of(3, index, 1)), {what, ": retry handed over"});
    check(fetches == fetches_before + 1, $sformatf(
          "%s: descriptor fetched once (%0d fetches)", what, fetches - fetches_before));
    if (fail) begin
      check(retry_fault_cycles != 0 && retry_fault_first == retry_accept_cycle + 1, $sformatf(
            "%s: job fault from the cycle after the accept (accept %0d, fault %0d, %0d cycles)",
            what, retry_accept_cycle, retry_fault_first, retry_fault_cycles));
      check(retry_fault_last >= retry_result_seen, $sformatf(
            "%s: job fault held until the result (fault ends %0d, result %0d)",
            what, retry_fault_last, retry_result_seen));
    end else begin
      check(retry_fault_cycles == 0, $sformatf(
            "%s: no job fault (%0d cycles)", what, retry_fault_cycles));
      image = memory_descriptor(descriptor_addr(3, index));
      words = image;
      for (int unsigned word = 0; word < DescWords; word++) parity_want[word] = ^words[word];
      check(u_dut.u_ring_mgr.job_parity_q.words == parity_want, {what, ": word parity repaired"});
      check(u_dut.u_ring_mgr.job_parity_q.masks == ^{ring_mask_sw[3][7:0], ring_mask_sw[3][9:8]},
            {what, ": mask parity repaired"});
    end
    check_counters(what);
    lite_write(ring_addr("OND_RING_CTRL", 3), 0);
    ring_ctrl_sw[3] = 0;
    cpl_consume_all();
  endtask

  // SEQUENCE
  task automatic announce(string name);
    $display("cycle %0d: %s (%0d passed, %0d failed)", cycle, name, passed, failed);
  endtask

  word_flip_e word_flips[6] = '{
      FlipOneWord, FlipParityBit, FlipTwoWords, FlipTwiceInWord, FlipMask, FlipMaskAndCopy
  };

  initial begin
    reset_models();
    apply_reset();
    announce("test_first_cycle");
    test_first_cycle(fault_reg("OND_WATCHDOG"), 32'h0000_2345, fault_reg("OND_IDLE_FAULT_COUNT"),
                     0);
    announce("test_first_cycle");
    test_first_cycle(reg_addr("OND_IRQ_ENABLE"), 32'h5, reg_addr("OND_ID"), constant("OND_ID_VALUE"
                     ));
    lite_write(reg_addr("OND_IRQ_ENABLE"), 0);
    apply_reset();
    announce("test_reset_values");
    test_reset_values();
    announce("test_read_write");
    test_read_write();
    apply_reset();
    announce("test_one_ring");
    test_one_ring();
    apply_reset();
    announce("test_round_robin");
    test_round_robin();
    apply_reset();
    announce("test_retry");
    test_retry();
    apply_reset();
    announce("test_halt");
    test_halt();
    apply_reset();
    announce("test_discard");
    test_discard("disable", 1'b0);
    apply_reset();
    announce("test_discard");
    test_discard("base", 1'b0);
    apply_reset();
    announce("test_discard");
    test_discard("disable", 1'b1);
    apply_reset();
    announce("test_discard");
    test_discard("base", 1'b1);
    apply_reset();
    announce("test_completion_full");
    test_completion_full();
    apply_reset();
    announce("test_record_error");
    test_record_error();
    apply_reset();
    announce("test_fetch_error");
    test_fetch_error(SlvErr);
    apply_reset();
    announce("test_fetch_error");
    test_fetch_error(DecErr);
    apply_reset();
    announce("test_stop");
    test_stop();
    apply_reset();
    announce("test_reset_in_traffic");
    test_reset_in_traffic();
    apply_reset();
    announce("test_watchdog");
    test_watchdog();
    apply_reset();
    announce("test_idle_fault_count");
    test_idle_fault_count();
    apply_reset();
    announce("test_desc_fault");
    test_desc_fault(0, 0, 1'b1);
    apply_reset();
    announce("test_desc_fault");
    test_desc_fault(DescBeats - 1, 0, 1'b1);
    apply_reset();
    announce("test_desc_fault");
    test_desc_fault(DescBeats - 1, 0, 1'b0);
    apply_reset();
    announce("test_desc_fault");
    test_desc_fault(0, 0, 1'b0);
    apply_reset();
    announce("test_desc_fault");
    test_desc_fault(random_below(DescBeats), 30, 1'b1);
    apply_reset();
    announce("test_held_parity");
    test_held_parity(1'b0);
    apply_reset();
    announce("test_held_parity");
    test_held_parity(1'b1);
    apply_reset();
    announce("test_fetch_fault");
    test_fetch_fault(1'b0);
    apply_reset();
    announce("test_fetch_fault");
    test_fetch_fault(1'b1);
    apply_reset();
    announce("test_record_fields");
    test_record_fields(1'b0);
    apply_reset();
    announce("test_record_fields");
    test_record_fields(1'b1);
    apply_reset();
    foreach (word_flips[k]) begin
      announce("test_retry_words");
      test_retry_words(word_flips[k]);
      apply_reset();
    end
    announce("test_random");
    test_random();
    wait_cycles(10);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "host unit test failed");
    $finish;
  end

endmodule
