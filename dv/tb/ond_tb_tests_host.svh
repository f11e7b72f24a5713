// HOST TEST HELPERS
localparam logic [11:0] FatalRecordAddr = 12'h050;
localparam int unsigned StatusStopped = 1;
localparam int unsigned StatusFatal = 2;
localparam int unsigned IrqHalt = 1;
localparam int unsigned IrqFatal = 2;
localparam int unsigned RingEnable = 1;
localparam int unsigned RingRetry = 4;

// Cover points of the host tests, sampled on every record they read
class ond_tb_host_cover;
  int unsigned error;
  int unsigned ring;
  int unsigned attempt;
  int unsigned partial;
  int unsigned scenario;

  covergroup record_cg;
    coverpoint error {
      bins ok = {ErrOk};
      bins slot = {ErrSlot};
      bins slverr = {ErrSlverr};
      bins fault = {ErrFault};
      bins fetch_slverr = {ErrFetchSlverr};
    }
    coverpoint ring {bins ring[] = {[0 : 3]};}
    coverpoint attempt {bins attempt[] = {0, 1};}
    coverpoint partial {bins partial[] = {0, 1};}
  endgroup

  // Host events the tests reach, one bin each
  covergroup scenario_cg;
    coverpoint scenario {
      bins prefetch_discarded = {1};
      bins completion_ring_full = {2};
      bins retry_ring_waits_for_two = {3};
      bins fatal_record = {4};
      bins fetch_halt = {5};
      bins reset_stopped = {6};
      bins reset_with_reads = {7};
      bins reset_with_writes = {8};
      bins store_error_ring_waits = {9};
      bins two_sets_interleaved = {10};
      bins failed_load_scrub = {11};
      bins store_flip = {12};
    }
  endgroup

  function new();
    record_cg = new();
    scenario_cg = new();
  endfunction

  function void record(ond_tb_record seen);
    error = seen.error;
    ring = seen.ring;
    attempt = seen.attempt;
    partial = seen.partial;
    record_cg.sample();
  endfunction

  function void reached(int unsigned event_id);
    scenario = event_id;
    scenario_cg.sample();
  endfunction
endclass

ond_tb_host_cover host_cover;

function void host_cover_init();
  if (host_cover == null) host_cover = new();
endfunction

function u64_t descriptor_addr(int unsigned ring, int unsigned index);
  return ring_base(ring) + DescriptorBytes * (index % (1 << RingSizeLog2));
endfunction

// Places a descriptor without the model, for jobs whose outcome the test predicts
task post_raw(ond_tb_job job, int unsigned ring, bit doorbell = 1);
  job.write(mem, descriptor_addr(ring, ring_prod[ring]));
  ring_prod[ring]++;
  if (doorbell) lite_write(ring_reg_addr("OND_RING_PROD", ring), ring_prod[ring] & 16'hFFFF);
endtask

function ond_tb_expect expect_error(int unsigned ring, int unsigned index, int unsigned error);
  ond_tb_expect expect_q = new();
  expect_q.record.ring = ring;
  expect_q.record.index = index & 16'hFFFF;
  expect_q.record.error = error;
  expect_q.check_tag = 0;
  expect_q.check_command = 0;
  expect_q.check_slots = 0;
  return expect_q;
endfunction

// Reads the next record without the scoreboard, or sets timed_out
task take_record(output ond_tb_record record, output bit timed_out, input u64_t timeout = 100_000);
  u64_t start = cycle;
  logic [31:0] produced;
  record = new();
  timed_out = 0;
  do begin
    lite_read(reg_addr("OND_CPL_PROD"), produced);
    if (produced[15:0] == cpl_cons[15:0]) wait_cycles(16);
    if (cycle - start > timeout) begin
      timed_out = 1;
      return;
    end
  end while (produced[15:0] == cpl_cons[15:0]);
  record.read(mem, record_addr(cpl_cons));
  host_cover.record(record);
  if (verbose) $display("INFO: cycle %0d record %s", cycle, record.describe());
  cpl_cons++;
  lite_write(reg_addr("OND_CPL_CONS"), cpl_cons & 16'hFFFF);
endtask

// collect() with the records also sampled for coverage
task collect_covered(int unsigned count = 1);
  for (int unsigned k = 0; k < count; k++) begin
    collect();
    host_cover.record(last_record);
  end
endtask

task read_field(logic [11:0] addr, int unsigned bit_index, output bit value);
  logic [31:0] word;
  lite_read(addr, word);
  value = word[bit_index];
endtask

// Polls a register bit until it reads as wanted
task wait_bit(logic [11:0] addr, int unsigned bit_index, bit wanted, u64_t timeout,
              output bit reached);
  u64_t start = cycle;
  bit value;
  reached = 0;
  while (cycle - start < timeout) begin
    read_field(addr, bit_index, value);
    if (value == wanted) begin
      reached = 1;
      return;
    end
    wait_cycles(8);
  end
endtask

task check_cpl_prod(int unsigned expected, string what);
  logic [31:0] value;
  lite_read(reg_addr("OND_CPL_PROD"), value);
  ond_tb_report::check(value[15:0] == expected[15:0], $sformatf(
                       "%s: CPL_PROD %0d, expected %0d", what, value[15:0], expected[15:0]));
endtask

task check_ring_cons(int unsigned ring, int unsigned expected, string what);
  logic [31:0] value;
  lite_read(ring_reg_addr("OND_RING_CONS", ring), value);
  ond_tb_report::check(value[15:0] == expected[15:0], $sformatf(
                       "%s: ring %0d RING_CONS %0d, expected %0d", what, ring, value[15:0],
                       expected[15:0]));
endtask

// Manager port activity, from the testbench top
int unsigned reads_outstanding;
int unsigned writes_outstanding;
u64_t fetch_cycles[$];
u64_t fetch_watch_addr;

task watch_bus();
  reads_outstanding = 0;
  writes_outstanding = 0;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) begin
      reads_outstanding = 0;
      writes_outstanding = 0;
    end else begin
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready) begin
        reads_outstanding++;
        if (tb_top.m_axi_araddr == fetch_watch_addr) fetch_cycles.push_back(cycle);
      end
      if (tb_top.m_axi_rvalid && tb_top.m_axi_rready && tb_top.m_axi_rlast) reads_outstanding--;
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) writes_outstanding++;
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready) writes_outstanding--;
    end
  end
endtask

// Multiply on three slots of the caller's choice
function ond_tb_job slot_multiply(int unsigned tag, int unsigned set, int unsigned first_slot,
                                  u64_t a_addr, u64_t b_addr, u64_t c_addr);
  ond_tb_job job = new(tag, set);
  void'(job.load(first_slot, a_addr));
  void'(job.load(first_slot + 1, b_addr));
  void'(job.add(OpNtt, first_slot, first_slot));
  void'(job.add(OpNtt, first_slot + 1, first_slot + 1));
  void'(job.add(OpPmul, first_slot + 2, first_slot, first_slot + 1));
  void'(job.add(OpIntt, first_slot + 2, first_slot + 2));
  void'(job.store(first_slot + 2, c_addr));
  return job;
endfunction

// Model state and engine set-up after a reset
task restart_after_reset(ond_tb_case vector);
  model.reset();
  mem.revoke_all_buffers();
  pending.delete();
  scoreboard.detector_events = 0;
  setup_engine();
  load_params(vector);
endtask

// STORE FAULT WITH RETRY
// Flips one value bit of the lane output that carries store coefficient
// `coefficient`, counting store beats on the sequencer's st_valid_o.
bit store_flip_done;
static ond_pkg::operand_t [NumLanes-1:0] store_flip_value;

task flip_store_coefficient(int unsigned coefficient, int unsigned bit_index);
  int unsigned pulses = 0;
  int unsigned target = coefficient / NumLanes;
  int unsigned lane = coefficient % NumLanes;
  store_flip_done = 0;
  forever begin
    @(negedge vif.clk);
    if (tb_top.dut.u_seq.st_valid_o === 1'b1) begin
      if (pulses == target) begin
        store_flip_value = tb_top.dut.u_bfly_array.out0_o;
        store_flip_value[lane].value[bit_index] = ~store_flip_value[lane].value[bit_index];
        force tb_top.dut.u_bfly_array.out0_o = store_flip_value;
        @(posedge vif.clk);
        #1;
        release tb_top.dut.u_bfly_array.out0_o;
        store_flip_done = 1;
        return;
      end
      pulses++;
    end
  end
endtask

task test_store_fault_retry();
  ond_tb_case vector = first_case(MinLogN);
  u64_t x_addr = operand_addr(0);
  u64_t y_addr = operand_addr(1);
  int unsigned bytes = 4 * vector.n;
  ond_tb_job job = new(16'hC000);
  ond_tb_record record;
  bit timed_out;
  bit wrong_success = 0;
  int unsigned records = 0;
  int unsigned first_error = ErrOk;
  int unsigned index;
  u64_t seen[];
  host_cover_init();
  setup_engine(RingEnable | RingRetry);
  load_params(vector);
  mem.pack(x_addr, 32, vector.a);
  mem.pack(y_addr, 32, vector.b);
  mem.allow(x_addr, bytes, 16'hC000);

  void'(job.load(0, x_addr));
  void'(job.load(1, y_addr));
  void'(job.add(OpNtt, 0, 0));
  void'(job.add(OpNtt, 1, 1));
  void'(job.add(OpPmul, 0, 0, 1));
  void'(job.add(OpIntt, 0, 0));
  void'(job.store(0, x_addr));
  fork
    flip_store_coefficient(vector.n / 2, 3);
  join_none
  index = ring_prod[0];
  post_raw(job, 0);

  // Every record of the job, first attempt and any retry
  do begin
    take_record(record, timed_out, 50_000);
    if (timed_out) break;
    if (records == 0) first_error = record.error;
    records++;
    ond_tb_report::check(record.ring == 0 && record.index == index, $sformatf(
                         "record of the faulted job: %s", record.describe()));
    mem.unpack(x_addr, 32, vector.n, seen);
    if (record.error == ErrOk) begin
      if (scoreboard.detector_events != 0) begin
        wrong_success = 1;
        $display("CASE: store_fault_retry: success record (attempt %0d) after %0d detector events",
                 record.attempt, scoreboard.detector_events);
      end
      if (seen != vector.c) begin
        int first = -1;
        int unsigned wrong = 0;
        foreach (seen[i]) begin
          if (seen[i] != vector.c[i]) begin
            if (first < 0) first = i;
            wrong++;
          end
        end
        wrong_success = 1;
        $display("CASE: store_fault_retry: success record (attempt %0d) with %0d wrong coefficients in X, first at %0d (%h, expected %h)",
                 record.attempt, wrong, first, seen[first], vector.c[first]);
      end
    end else if (record.attempt == 0) begin
      ond_tb_report::check(record.partial == 0, $sformatf(
                           "attempt 0 ended before its commit with PARTIAL %0d", record.partial));
      if (seen != vector.a) begin
        $display("CASE: store_fault_retry: attempt 0 ended %02h (partial %0d), X no longer holds its input",
                 record.error, record.partial);
        ond_tb_report::check(0, "X left untouched by the failed attempt");
      end else begin
        ond_tb_report::check(1, "X left untouched by the failed attempt");
      end
    end
    scoreboard.detector_events = 0;
  end while (record.error != ErrOk && record.attempt == 0);
  disable fork;

  ond_tb_report::check(store_flip_done, "bit flipped in store coefficient 128");
  if (store_flip_done) host_cover.reached(12);
  ond_tb_report::check(records != 0, "a record for the faulted job");
  ond_tb_report::check(first_error == ErrFault, $sformatf(
                       "flip in the staged STORE ends attempt 0 with FAULT (error %0h)", first_error));
  if (first_error == ErrFault) begin
    ond_tb_report::check(records == 2, "retry record after the FAULT record");
    if (records != 2) $display("CASE: store_fault_retry: FAULT on attempt 0 of a RETRY ring, no attempt 1 record");
    else ond_tb_report::check(record.error == ErrOk && record.attempt == 1, $sformatf(
                              "retry succeeds: %s", record.describe()));
  end
  ond_tb_report::check(!wrong_success, "no success record with a wrong product");
  mem.revoke(16'hC000);

  // A clean multiply afterwards
  mem.pack(x_addr, 32, vector.a);
  job = multiply_job(16'hC001, x_addr, y_addr, result_addr(0));
  model.reset();
  load_params(vector);
  run_job(job, ErrOk, "multiply after the store fault");
  compare_buffer(result_addr(0), 32, vector.c, "product after the store fault");
endtask

// FAILED LOAD INVALIDATES ITS DESTINATION
task test_load_error_slot();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  int unsigned ring = 3;
  host_cover_init();
  setup_engine();
  load_params(vector);
  lite_write(ring_reg_addr("OND_RING_CTRL", ring), RingEnable);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);

  job = new(16'hC100);
  void'(job.load(2, operand_addr(0)));
  run_job(job, ErrOk, "LOAD a valid COEF polynomial into slot 2", ring);
  host_cover.record(last_record);

  // SLVERR from coefficient n/2 on
  mem.add_error(operand_addr(1) + 4 * (vector.n / 2), 16, RespSlverr);
  job = new(16'hC101);
  void'(job.load(2, operand_addr(1)));
  run_job(job, ErrSlverr, "LOAD into slot 2 with SLVERR halfway", ring);
  host_cover.record(last_record);
  ond_tb_report::check(last_record.slots[2] == 1'b1, $sformatf(
                       "record of the failed LOAD names slot 2 as scrubbed (slots %02h)",
                       last_record.slots));
  mem.clear_errors();

  job = new(16'hC102);
  void'(job.add(OpNtt, 3, 2));
  run_job(job, ErrSlot, "NTT of slot 2 after the failed LOAD", ring);
  host_cover.record(last_record);
  if (last_record.error == ErrSlot) host_cover.reached(11);

  // The slot is usable again once loaded
  job = new(16'hC103);
  void'(job.load(2, operand_addr(0)));
  void'(job.add(OpNtt, 3, 2));
  void'(job.store(3, result_addr(0), 32, DomainNtt, 0));
  run_job(job, ErrOk, "reload of slot 2 and its transform", ring);
  compare_buffer(result_addr(0), 32, vector.a_hat, "transform of the reloaded slot");
endtask

// PREFETCHED DESCRIPTOR DISCARDED BY A DISABLE
task test_prefetch_discard();
  ond_tb_case vector = first_case(MaxLogN);
  ond_tb_job long_job = new(16'hC200);
  ond_tb_job old_job = new(16'hC2F0);
  ond_tb_job new_job = new(16'hC201);
  u64_t old_values[];
  u64_t new_values[];
  u64_t untouched[];
  logic [31:0] produced;
  int unsigned first_record;
  host_cover_init();
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  old_values = random_values(vector.n, vector.p);
  new_values = random_values(vector.n, vector.p);
  mem.pack(operand_addr(2), 32, old_values);
  mem.pack(operand_addr(3), 32, new_values);
  mem.fill(result_addr(2), 4 * vector.n, 8'hC3);
  mem.fill(result_addr(3), 4 * vector.n, 8'hC3);
  mem.unpack(result_addr(2), 32, vector.n, untouched);

  // Ring 0: several transforms, long enough to cover the whole exchange
  void'(long_job.load(0, operand_addr(0)));
  for (int i = 0; i < 3; i++) begin
    void'(long_job.add(OpNtt, 1, 0));
    void'(long_job.add(OpIntt, 0, 1));
  end
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  first_record = record_cycles.size();
  submit(long_job, 0);

  // Ring 1's old entry, placed behind the model's back
  fetch_watch_addr = descriptor_addr(1, ring_prod[1]);
  fork
    watch_bus();
  join_none
  void'(old_job.load(4, operand_addr(2)));
  void'(old_job.store(4, result_addr(2)));
  old_job.write(mem, descriptor_addr(1, ring_prod[1]));
  lite_write(ring_reg_addr("OND_RING_PROD", 1), (ring_prod[1] + 1) & 16'hFFFF);
  wait_cycles(400);

  // Disable, rewrite, enable, all while ring 0 still runs
  ond_tb_report::check(fetch_cycles.size() == 1, $sformatf(
                       "old entry prefetched once before the disable (%0d fetches)",
                       fetch_cycles.size()));
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), 0);
  void'(new_job.load(5, operand_addr(3)));
  void'(new_job.store(5, result_addr(3)));
  submit(new_job, 1, 0);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  lite_read(reg_addr("OND_CPL_PROD"), produced);
  ond_tb_report::check(record_cycles.size() == first_record && produced[15:0] == cpl_cons[15:0],
                       "ring 0 job still running when ring 1 is enabled again");

  collect_covered(2);
  ond_tb_report::check(last_record.ring == 1 && last_record.tag == new_job.tag, $sformatf(
                       "ring 1 record belongs to the rewritten entry: %s", last_record.describe()));
  if (last_record.tag == new_job.tag) host_cover.reached(1);
  else $display("CASE: prefetch_discard: ring 1 ran tag %04h, expected %04h", last_record.tag,
                new_job.tag);
  compare_buffer(result_addr(3), 32, new_values, "store of the rewritten entry");
  compare_buffer(result_addr(2), 32, untouched, "old entry's buffer untouched");
  wait_cycles(2000);
  check_cpl_prod(cpl_cons, "no further record after the rewritten entry");
  check_ring_cons(1, 1, "rewritten entry consumed once");
  ond_tb_report::check(fetch_cycles.size() == 2, $sformatf(
                       "entry fetched again after the enable (%0d fetches)", fetch_cycles.size()));
  disable fork;
endtask

// RESETS
task test_reset_idle();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  logic [31:0] value;
  bit reached;
  host_cover_init();
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  run_job(multiply_job(16'hC300, operand_addr(0), operand_addr(1), result_addr(0)), ErrOk,
          "multiply before the stop");

  // STOP, then reset once nothing is outstanding
  lite_write(reg_addr("OND_CTRL"), 32'h1);
  wait_bit(reg_addr("OND_STATUS"), StatusStopped, 1, 10_000, reached);
  ond_tb_report::check(reached, "STATUS.STOPPED after CTRL.STOP");
  vif.rst_n <= 1'b0;
  wait_cycles(4);
  vif.rst_n <= 1'b1;
  host_cover.reached(6);

  // Read in the first cycle after reset
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value == 32'h1, $sformatf("STATUS read right after reset: %h", value));
  lite_read(reg_addr("OND_CTRL"), value);
  ond_tb_report::check(value == 32'h0, $sformatf("CTRL after reset: %h", value));
  lite_read(reg_addr("OND_JOB_COUNT"), value);
  ond_tb_report::check(value == 32'h0, $sformatf("JOB_COUNT after reset: %h", value));

  // Write in the first cycle after a second reset
  apply_reset(4);
  lite_write(reg_addr("OND_CPL_SIZE"), 32'h3);
  lite_read(reg_addr("OND_CPL_SIZE"), value);
  ond_tb_report::check(value == 32'h3, $sformatf("CPL_SIZE written right after reset: %h", value));

  restart_after_reset(vector);
  mem.fill(result_addr(1), 4 * vector.n, 8'h00);
  run_job(multiply_job(16'hC301, operand_addr(0), operand_addr(1), result_addr(1)), ErrOk,
          "multiply after the idle reset");
  compare_buffer(result_addr(1), 32, vector.c, "product after the idle reset");
endtask

// Reset in the middle of a multiply, memory model included
task reset_mid_job(ond_tb_case vector, bit during_store, int unsigned tag);
  ond_tb_job job = multiply_job(tag, operand_addr(0), operand_addr(1), result_addr(4));
  logic [31:0] value;
  u64_t start = cycle;
  bit seen = 0;
  int unsigned bursts = mem.write_bursts.size();
  if (during_store) ond_tb_knobs::write_latency = 400;
  else ond_tb_knobs::read_latency = 80;
  fork
    watch_bus();
  join_none
  submit(job);
  void'(pending.pop_back());

  // Reads: reset while the loads wait on the slow memory.
  // Writes: reset once a store burst has gone out and its response is held back.
  if (!during_store) begin
    wait_cycles(150);
  end else begin
    while (!seen && cycle - start < 100_000) begin
      wait_cycles(1);
      for (int i = bursts; i < mem.write_bursts.size(); i++) begin
        if (mem.write_bursts[i].addr >= result_addr(4) &&
            mem.write_bursts[i].addr < result_addr(5)) begin
          seen = 1;
        end
      end
    end
    wait_cycles(20);
  end
  if (during_store) begin
    ond_tb_report::check(seen, "store burst seen before the reset");
    ond_tb_report::check(writes_outstanding != 0, $sformatf(
                         "writes outstanding at the reset (%0d)", writes_outstanding));
  end else begin
    ond_tb_report::check(reads_outstanding != 0, $sformatf(
                         "reads outstanding at the reset (%0d)", reads_outstanding));
  end
  $display("INFO: reset with %0d reads and %0d writes outstanding", reads_outstanding,
           writes_outstanding);
  disable fork;
  vif.rst_n <= 1'b0;
  vif.s_axil_arvalid <= 1'b0;
  vif.s_axil_awvalid <= 1'b0;
  vif.s_axil_wvalid <= 1'b0;
  wait_cycles(3);
  vif.rst_n <= 1'b1;
  ond_tb_knobs::read_latency = 10;
  ond_tb_knobs::write_latency = 2;
  host_cover.reached(during_store ? 8 : 7);

  lite_read(reg_addr("OND_ID"), value);
  ond_tb_report::check(value == 32'h4F4E_5454, $sformatf("ID read right after reset: %h", value));
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value == 32'h1, $sformatf("STATUS after reset: %h", value));
endtask

task test_reset_busy();
  ond_tb_case vector = first_case(MinLogN);
  host_cover_init();
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);

  reset_mid_job(vector, 0, 16'hC400);
  restart_after_reset(vector);
  mem.fill(result_addr(0), 4 * vector.n, 8'h00);
  run_job(multiply_job(16'hC401, operand_addr(0), operand_addr(1), result_addr(0)), ErrOk,
          "multiply after a reset with reads outstanding");
  compare_buffer(result_addr(0), 32, vector.c, "product after a reset with reads outstanding");

  reset_mid_job(vector, 1, 16'hC402);
  restart_after_reset(vector);
  mem.fill(result_addr(1), 4 * vector.n, 8'h00);
  run_job(multiply_job(16'hC403, operand_addr(0), operand_addr(1), result_addr(1)), ErrOk,
          "multiply after a reset with writes outstanding");
  compare_buffer(result_addr(1), 32, vector.c, "product after a reset with writes outstanding");
  wait_cycles(1000);
endtask

// COMPLETION RECORD WRITE ERROR
task test_record_write_error();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job = new(16'hC500);
  ond_tb_job next_job;
  logic [31:0] words[4];
  logic [31:0] value;
  ond_tb_record fatal = new();
  int unsigned index;
  bit reached;
  host_cover_init();
  setup_engine();
  load_params(vector);
  index = ring_prod[0];
  mem.pack(operand_addr(0), 32, vector.a);
  mem.fill(result_addr(1), 4 * vector.n, 8'h00);

  lite_write(reg_addr("OND_IRQ_ENABLE"), 32'h1 << IrqFatal);
  mem.add_error(record_addr(cpl_cons), RecordBytes, RespSlverr);
  void'(job.load(0, operand_addr(0)));
  void'(job.store(0, result_addr(0)));
  submit(job);
  void'(pending.pop_back());
  wait_bit(reg_addr("OND_STATUS"), StatusFatal, 1, 50_000, reached);
  ond_tb_report::check(reached, "STATUS.FATAL after the record write error");
  if (!reached) $display("CASE: record_write_error: SLVERR on the record write, STATUS.FATAL never set");
  lite_read(reg_addr("OND_IRQ_STATUS"), value);
  ond_tb_report::check(value[IrqFatal] == 1'b1, $sformatf("IRQ_STATUS.FATAL set (%h)", value));
  ond_tb_report::check(vif.irq == 1'b1, "interrupt raised on the fatal error");
  compare_buffer(result_addr(0), 32, vector.a, "store of the job whose record failed");

  for (int w = 0; w < 4; w++) lite_read(FatalRecordAddr + 12'(4 * w), words[w]);
  fatal.decode(words[0], words[1], words[2], words[3]);
  ond_tb_report::check(fatal.error == ErrOk && fatal.ring == 0 && fatal.index == index &&
                       fatal.tag == job.tag && fatal.attempt == 0, $sformatf(
                       "FATAL_RECORD holds the lost record: %s", fatal.describe()));
  check_ring_cons(0, index + 1, "consumer index past the job whose record failed");
  if (reached) host_cover.reached(4);

  // Nothing runs until CLEAR_FATAL
  mem.clear_errors();
  lite_read(reg_addr("OND_CPL_PROD"), value);
  cpl_cons = value[15:0];
  lite_write(reg_addr("OND_CPL_CONS"), cpl_cons & 16'hFFFF);
  next_job = new(16'hC501);
  void'(next_job.load(1, operand_addr(0)));
  void'(next_job.store(1, result_addr(1)));
  submit(next_job);
  wait_cycles(3000);
  check_cpl_prod(cpl_cons, "no record while FATAL is set");
  check_ring_cons(0, index + 1, "no job taken while FATAL is set");
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value[StatusFatal] == 1'b1, "STATUS.FATAL held until cleared");

  lite_write(reg_addr("OND_CTRL"), 32'h2);
  lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value[StatusFatal] == 1'b0, $sformatf("STATUS.FATAL cleared (%h)", value));
  collect_covered(1);
  ond_tb_report::check(last_record.index == index + 1, $sformatf(
                       "first record after the clear is the next job: %s", last_record.describe()));
  compare_buffer(result_addr(1), 32, vector.a, "store of the job after the clear");
  wait_cycles(2000);
  check_cpl_prod(cpl_cons, "the job whose record failed is not run again");
  check_ring_cons(0, index + 2, "consumer index after the clear");
endtask

// STORE ERROR WHILE ANOTHER RING WAITS
task test_store_error_other_ring();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job failing = new(16'hC600);
  ond_tb_job waiting;
  ond_tb_expect expect_q;
  u64_t error_at = result_addr(0) + 2 * vector.n;
  u64_t seen[];
  int unsigned written = 0;
  host_cover_init();
  setup_engine();
  load_params(vector);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  mem.fill(result_addr(0), 4 * vector.n, 8'h00);

  mem.add_error(error_at, 16, RespSlverr);
  void'(failing.load(0, operand_addr(0)));
  void'(failing.add(OpNtt, 1, 0));
  void'(failing.add(OpIntt, 2, 1));
  void'(failing.store(2, result_addr(0)));
  submit(failing, 0);
  expect_q = pending[pending.size()-1];
  waiting = slot_multiply(16'hC601, 0, 3, operand_addr(0), operand_addr(1), result_addr(1));
  submit(waiting, 1);

  collect_covered(1);
  ond_tb_report::check(last_record.ring == 0 && last_record.error == ErrSlverr &&
                       last_record.command == 3, $sformatf(
                       "failing store ends with SLVERR on command 3: %s", last_record.describe()));
  mem.unpack(result_addr(0), 32, vector.n, seen);
  for (int unsigned i = 0; i < vector.n; i++) if (seen[i] == vector.a[i] && seen[i] != 0) written++;
  ond_tb_report::check(last_record.partial == 1, $sformatf(
                       "PARTIAL %0d with %0d coefficients written", last_record.partial, written));
  if (last_record.partial != 1)
    $display("CASE: store_error_other_ring: SLVERR at byte %0d of the store, %0d coefficients written, PARTIAL %0d",
             2 * vector.n, written, last_record.partial);
  mem.clear_errors();

  collect_covered(1);
  ond_tb_report::check(last_record.ring == 1, "the waiting ring's job runs next");
  compare_buffer(result_addr(1), 32, vector.c, "product of the waiting ring");
  if (last_record.ring == 1 && last_record.error == ErrOk) host_cover.reached(9);
endtask

// TWO PARAMETER SETS ON TWO RINGS
task test_two_sets();
  ond_tb_case first = first_case(MinLogN);
  ond_tb_case second = null;
  ond_tb_job job;
  int unsigned tag = 16'hC700;
  foreach (cases[k]) begin
    if (second == null && cases[k].log_n == MinLogN + 1 && cases[k].p != first.p) second = cases[k];
  end
  host_cover_init();
  ond_tb_report::check(second != null, "a second case with another n and p");
  if (second == null) return;
  setup_engine();
  load_params(first, 0);
  load_params(second, 1, 16'h0A01);
  set_ring_mask(0, (1 << 8) | 'h07);
  set_ring_mask(1, (1 << 9) | 'h38);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  mem.pack(operand_addr(0), 32, first.a);
  mem.pack(operand_addr(1), 32, first.b);
  mem.pack(operand_addr(2), 32, second.a);
  mem.pack(operand_addr(3), 32, second.b);

  // Three jobs a ring, doorbells together so the rings alternate
  for (int round = 0; round < 3; round++) begin
    u64_t a0 = operand_addr(0);
    u64_t b0 = operand_addr(1);
    u64_t a1 = operand_addr(2);
    u64_t b1 = operand_addr(3);
    if (round != 0) begin
      a0 = operand_addr(4 + 4 * round);
      b0 = operand_addr(5 + 4 * round);
      a1 = operand_addr(6 + 4 * round);
      b1 = operand_addr(7 + 4 * round);
      mem.pack(a0, 32, random_values(first.n, first.p));
      mem.pack(b0, 32, random_values(first.n, first.p));
      mem.pack(a1, 32, random_values(second.n, second.p));
      mem.pack(b1, 32, random_values(second.n, second.p));
    end
    submit(slot_multiply(tag++, 0, 0, a0, b0, result_addr(2 * round)), 0, 0);
    submit(slot_multiply(tag++, 1, 3, a1, b1, result_addr(2 * round + 1)), 1, 0);
  end
  lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0]);
  lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1]);
  collect_covered(6);
  compare_buffer(result_addr(0), 32, first.c, $sformatf("set 0 product, n %0d", first.n));
  compare_buffer(result_addr(1), 32, second.c, $sformatf("set 1 product, n %0d", second.n));
  for (int i = record_rings.size() - 5; i < record_rings.size(); i++) begin
    ond_tb_report::check(record_rings[i] != record_rings[i-1], $sformatf(
                         "rings alternate, record %0d", i));
  end
  host_cover.reached(10);

  // A set 1 job may not read a set 0 slot
  job = new(tag++, 1);
  void'(job.add(OpNtt, 3, 0));
  set_ring_mask(1, 'h3FF);
  run_job(job, ErrSlot, "set 1 job reading a set 0 slot", 1);
  host_cover.record(last_record);
endtask

// FULL COMPLETION RING
task test_cpl_ring_full();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  int unsigned tag = 16'hC800;
  logic [31:0] value;
  host_cover_init();
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  cpl_size_log2 = 1;
  lite_write(reg_addr("OND_CPL_SIZE"), 1);
  for (int j = 0; j < 5; j++) begin
    job = new(tag++);
    void'(job.load(j % 3, operand_addr(0)));
    void'(job.store(j % 3, result_addr(j)));
    submit(job, 0, 0);
  end
  lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0]);

  // Two records fill the ring, and each freed entry lets one more through
  wait_cycles(5000);
  check_cpl_prod(cpl_cons + 2, "full two-entry ring");
  check_ring_cons(0, ring_prod[0] - 3, "engine waits on the full ring");
  host_cover.reached(2);
  for (int step = 0; step < 2; step++) begin
    collect_covered(1);
    wait_cycles(3000);
    check_cpl_prod(cpl_cons + 2, $sformatf("after freeing entry %0d", step));
  end
  collect_covered(3);
  for (int j = 0; j < 5; j++) compare_buffer(result_addr(j), 32, vector.a, $sformatf("store %0d", j));

  // A retrying ring needs two free entries
  lite_write(ring_reg_addr("OND_RING_CTRL", 0), RingEnable | RingRetry);
  for (int j = 0; j < 3; j++) begin
    job = new(tag++);
    void'(job.load(j, operand_addr(0)));
    submit(job, 0, 0);
  end
  lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0]);
  wait_cycles(5000);
  check_cpl_prod(cpl_cons + 1, "retrying ring stops with one entry left");
  collect_covered(1);
  wait_cycles(3000);
  check_cpl_prod(cpl_cons + 1, "retrying ring takes one job for two free entries");
  lite_read(ring_reg_addr("OND_RING_CONS", 0), value);
  if (value[15:0] == ring_prod[0] - 1) host_cover.reached(3);
  collect_covered(2);
endtask

// DESCRIPTOR FETCH ERROR
task test_fetch_error();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job = new(16'hC900);
  int unsigned index;
  int unsigned ring = 2;
  logic [31:0] value;
  host_cover_init();
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
  lite_write(reg_addr("OND_IRQ_ENABLE"), 32'h1 << IrqHalt);
  lite_write(ring_reg_addr("OND_RING_CTRL", ring), RingEnable);

  // HALT_ON_ERROR is off: a fetch error halts the ring anyway
  index = ring_prod[ring];
  void'(job.load(0, operand_addr(0)));
  mem.add_error(descriptor_addr(ring, index), 16, RespSlverr);
  pending.push_back(expect_error(ring, index, ErrFetchSlverr));
  post_raw(job, ring);
  collect_covered(1);
  mem.clear_errors();
  lite_read(ring_reg_addr("OND_RING_STATUS", ring), value);
  ond_tb_report::check(value[0] == 1'b1, "ring halted after the fetch error");
  lite_read(reg_addr("OND_IRQ_STATUS"), value);
  ond_tb_report::check(value[IrqHalt] == 1'b1, $sformatf("IRQ_STATUS.HALT set (%h)", value));
  ond_tb_report::check(vif.irq == 1'b1, "interrupt raised on the halt");
  check_ring_cons(ring, index + 1, "failed descriptor consumed");
  if (value[IrqHalt]) host_cover.reached(5);

  // Held while halted, then runs once the halt clears
  submit(multiply_job(16'hC901, operand_addr(0), operand_addr(1), result_addr(0)), ring);
  wait_cycles(3000);
  check_cpl_prod(cpl_cons, "no job runs on the halted ring");
  lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
  lite_write(ring_reg_addr("OND_RING_STATUS", ring), 1);
  collect_covered(1);
  compare_buffer(result_addr(0), 32, vector.c, "product after the halt cleared");
  wait_cycles(1000);
  check_cpl_prod(cpl_cons, "failed descriptor not run again");
  check_ring_cons(ring, index + 2, "consumer index after the clear");
endtask
