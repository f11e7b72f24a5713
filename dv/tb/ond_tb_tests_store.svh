// STORE TEST HELPERS
// Parameters for a chosen prime with no vectors attached
function ond_tb_case prime_case(u64_t p, int unsigned log_n);
  ond_tb_case params = new();
  params.name = $sformatf("p %0d n %0d", p, 1 << log_n);
  params.p = p;
  params.log_n = log_n;
  params.n = 1 << log_n;
  params.psi = find_psi(p, log_n);
  params.p_inv_neg = montgomery_constant(p);
  return params;
endfunction

// Bytes around a buffer that no job may touch
function void fill_guarded(u64_t addr, u64_t length, byte unsigned value);
  mem.fill(addr - 16, length + 32, value);
  model.forget(addr - 16, length + 32);
endfunction

function void check_guards(u64_t addr, u64_t length, byte unsigned value, string what);
  int unsigned changed = 0;
  for (u64_t i = 1; i <= 16; i++) begin
    if (mem.read8(addr - i) != value) changed++;
    if (mem.read8(addr + length - 1 + i) != value) changed++;
  end
  ond_tb_report::check(changed == 0, $sformatf(
                       "%s: %0d bytes beside the buffer changed", what, changed));
endfunction

function void check_bytes_unchanged(u64_t addr, u64_t length, byte unsigned value, string what);
  int unsigned changed = 0;
  int first = -1;
  for (u64_t i = 0; i < length; i++) begin
    if (mem.read8(addr + i) != value) begin
      if (first < 0) first = int'(i);
      changed++;
    end
  end
  ond_tb_report::check(
      changed == 0, $sformatf(
      "%s: %0d of %0d bytes changed, first at byte %0d", what, changed, length, first));
endfunction

// STAGING FILLED EXACTLY, THEN ONE BEAT OVER
// With n = 256 every STORE takes unit * WIDTH beats plus one when its buffer
// is unaligned, unit being 32 / D. The test looks for a number of STOREs and
// of unaligned buffers that reaches 263 beats with at least one aligned
// buffer left, so moving that buffer by a byte gives 264.
task test_staging_fill();
  ond_tb_case params = prime_case(64'd12289, MinLogN);
  int unsigned p_bits = bit_length(params.p);
  int unsigned unit = params.n / (8 * AxiBytes);
  int unsigned stores = 0;
  int unsigned unaligned = 0;
  int unsigned width_sum = 0;
  int unsigned widths[$];
  u64_t addrs[$];
  u64_t values[];
  ond_tb_job job;
  ond_tb_expect expect_q;
  int unsigned total = 0;
  int unsigned tag = 16'hD000;

  for (int unsigned s = 2; s < MaxCommands - 1 && stores == 0; s++) begin
    for (int unsigned k = 0; k < s && stores == 0; k++) begin
      if ((StagingBeats - k) % unit == 0) begin
        int unsigned sum = (StagingBeats - k) / unit;
        if (sum >= s * p_bits && sum <= s * 32) begin
          stores = s;
          unaligned = k;
          width_sum = sum;
        end
      end
    end
  end
  if (stores == 0) give_up("no set of STOREs fills staging exactly");

  for (int unsigned i = 0; i < stores; i++) begin
    int unsigned width = width_sum / stores + ((i < width_sum % stores) ? 1 : 0);
    // The aligned buffers come first, so the one moved later is not the last STORE
    u64_t offset = (i >= stores - unaligned) ? 1 + (2 * i) % (AxiBytes - 1) : 0;
    widths.push_back(width);
    addrs.push_back(result_addr(1 + i) + offset);
    total += store_beats(addrs[i], width, params.n);
  end
  ond_tb_report::check(total == StagingBeats, $sformatf(
                       "chosen STOREs take %0d beats, staging holds %0d", total, StagingBeats));
  $display("INFO: staging_fill: %0d STOREs, %0d unaligned, widths sum %0d, %0d beats", stores,
           unaligned, width_sum, total);

  setup_engine();
  load_params(params);
  values = random_values(params.n, params.p);
  mem.pack(operand_addr(0), 32, values);

  // Exactly full
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  foreach (widths[i]) begin
    fill_guarded(addrs[i], params.n * widths[i] / 8, 8'hC3);
    void'(job.store(0, addrs[i], widths[i]));
  end
  void'(job.add(OpNtt, 1, 0));
  run_job(job, ErrOk, "STOREs that fill staging exactly");
  foreach (widths[i]) begin
    string what = $sformatf("full staging, STORE %0d at width %0d", i, widths[i]);
    compare_buffer(addrs[i], widths[i], values, what);
    check_guards(addrs[i], params.n * widths[i] / 8, 8'hC3, what);
  end

  // One beat more: the first aligned buffer moves up a byte
  addrs[0] += 1;
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  foreach (widths[i]) begin
    fill_guarded(addrs[i], params.n * widths[i] / 8, 8'h3C);
    void'(job.store(0, addrs[i], widths[i]));
  end
  void'(job.add(OpNtt, 1, 0));
  run_job(job, ErrDescriptor, "STOREs one beat over staging");
  expect_q = last_expect;
  ond_tb_report::check(
      expect_q.record.command == stores, $sformatf(
      "model names command %0d, the last STORE is %0d", expect_q.record.command, stores));
  ond_tb_report::check(
      last_record.command == stores, $sformatf(
      "one beat over staging: COMMAND %0d, expected %0d", last_record.command, stores));
  foreach (widths[i]) begin
    check_bytes_unchanged(addrs[i] - 16, params.n * widths[i] / 8 + 32, 8'h3C, $sformatf(
                          "one beat over staging, STORE %0d", i));
  end

  // The engine goes on, with an exactly full job again
  addrs[0] -= 1;
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  foreach (widths[i]) void'(job.store(0, addrs[i], widths[i]));
  run_job(job, ErrOk, "full staging after the overflow");
  foreach (widths[i]) begin
    compare_buffer(addrs[i], widths[i], values, $sformatf("full staging again, STORE %0d", i));
  end
endtask

// STORE, THEN A COMMAND THAT OVERWRITES ITS SLOT
task test_store_then_overwrite();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  u64_t doubled[];
  int unsigned narrow = (bit_length(vector.p) > 29) ? bit_length(vector.p) : 29;
  int unsigned tag = 16'hD100;
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  doubled = new[vector.n];
  foreach (doubled[i]) doubled[i] = mod_add(vector.a[i], vector.a[i], vector.p);

  // Two STOREs at n = 256 is what staging holds in the small build
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  void'(job.store(0, result_addr(0)));
  void'(job.add(OpAdd, 0, 0, 0));
  void'(job.store(0, result_addr(1) + 3, narrow));
  void'(job.load(0, operand_addr(1)));
  void'(job.add(OpNtt, 0, 0));
  run_job(job, ErrOk, "STOREs of a slot that later commands overwrite");
  compare_buffer(result_addr(0), 32, vector.a, "slot as loaded");
  compare_buffer(result_addr(1) + 3, narrow, doubled, "slot after the in-place ADD");

  job = new(tag++);
  void'(job.add(OpIntt, 0, 0));
  void'(job.store(0, result_addr(2) + 7));
  void'(job.add(OpSub, 0, 0, 0));
  run_job(job, ErrOk, "STORE of a slot that a SUB then clears");
  compare_buffer(result_addr(2) + 7, 32, vector.b, "slot after the second LOAD");

  // An in-place transform and its inverse after the STORE
  job = new(tag++);
  void'(job.load(1, operand_addr(0)));
  void'(job.store(1, result_addr(3) + 1));
  void'(job.add(OpNtt, 1, 1));
  void'(job.store(1, result_addr(4), 32, DomainNtt, 0));
  void'(job.add(OpIntt, 1, 1));
  void'(job.add(OpAdd, 1, 1, 1));
  run_job(job, ErrOk, "STORE before in-place NTT, INTT and ADD");
  compare_buffer(result_addr(3) + 1, 32, vector.a, "slot before the in-place NTT");
  compare_buffer(result_addr(4), 32, vector.a_hat, "slot between NTT and INTT");
endtask

// LOAD OVER AN EARLIER STORE OF THE SAME JOB
task test_load_store_overlap();
  ond_tb_case vector = first_case(MinLogN);
  u64_t length = 4 * vector.n;
  u64_t target = result_addr(0) + 3;
  u64_t before_values[];
  u64_t after_values[];
  u64_t old_values[];
  u64_t sum[];
  ond_tb_job job;
  int unsigned tag = 16'hD200;
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  before_values = random_values(vector.n, vector.p);
  after_values = random_values(vector.n, vector.p);
  old_values = random_values(vector.n, vector.p);
  sum = new[vector.n];

  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  run_job(job, ErrOk, "resident source");
  setup_jobs.push_back(job);

  // Overlaps: halfway, by the last byte of the STORE, by its first byte
  fill_guarded(target, length, 8'h96);
  job = new(tag++);
  void'(job.store(0, target));
  void'(job.load(1, target + length / 2));
  run_job(job, ErrDescriptor, "LOAD halfway into an earlier STORE");
  ond_tb_report::check(last_record.command == 1, $sformatf(
                       "LOAD halfway into a STORE: COMMAND %0d", last_record.command));

  job = new(tag++);
  void'(job.store(0, target));
  void'(job.add(OpNtt, 2, 0));
  void'(job.load(1, target + length - 1));
  run_job(job, ErrDescriptor, "LOAD over the last byte of an earlier STORE");
  ond_tb_report::check(last_record.command == 2, $sformatf(
                       "LOAD over the last byte: COMMAND %0d", last_record.command));

  job = new(tag++);
  void'(job.store(0, target));
  void'(job.load(1, target + 1 - length));
  run_job(job, ErrDescriptor, "LOAD over the first byte of an earlier STORE");
  ond_tb_report::check(last_record.command == 1, $sformatf(
                       "LOAD over the first byte: COMMAND %0d", last_record.command));

  // Validation comes before any command runs, so a later overlap wins over an earlier domain error
  job = new(tag++);
  void'(job.add(OpIntt, 2, 0));
  void'(job.store(0, target));
  void'(job.load(1, target + 8));
  run_job(job, ErrDescriptor, "overlap after a command with a domain error");
  ond_tb_report::check(last_record.command == 2, $sformatf(
                       "overlap after a domain error: COMMAND %0d", last_record.command));
  check_bytes_unchanged(target - 16, length + 32, 8'h96, "STORE of the jobs that overlapped");

  // Exactly adjacent on either side
  mem.pack(target + length, 32, after_values);
  mem.pack(target - length, 32, before_values);
  model.forget(target - length, 3 * length);
  job = new(tag++);
  void'(job.store(0, target));
  void'(job.load(1, target + length));
  void'(job.load(2, target - length));
  void'(job.add(OpAdd, 3, 1, 2));
  void'(job.store(3, result_addr(1)));
  run_job(job, ErrOk, "LOADs exactly beside an earlier STORE");
  compare_buffer(target, 32, vector.a, "STORE between the adjacent LOADs");
  foreach (sum[i]) sum[i] = mod_add(after_values[i], before_values[i], vector.p);
  compare_buffer(result_addr(1), 32, sum, "sum of the two adjacent LOADs");

  job = new(tag++);
  void'(job.store(1, result_addr(2) + 5));
  run_job(job, ErrOk, "STORE of the LOAD just after");
  compare_buffer(result_addr(2) + 5, 32, after_values, "LOAD just after the STORE");
  job = new(tag++);
  void'(job.store(2, result_addr(5)));
  run_job(job, ErrOk, "STORE of the LOAD just before");
  compare_buffer(result_addr(5), 32, before_values, "LOAD just before the STORE");

  // A LOAD before a STORE of the same range reads memory from before the job
  mem.pack(result_addr(3) + 2, 32, old_values);
  model.forget(result_addr(3), length + 16);
  job = new(tag++);
  void'(job.load(3, result_addr(3) + 2));
  void'(job.store(0, result_addr(3) + 2));
  void'(job.store(3, result_addr(4)));
  run_job(job, ErrOk, "LOAD, then STORE over the same range");
  compare_buffer(result_addr(3) + 2, 32, vector.a, "range after the STORE");
  compare_buffer(result_addr(4), 32, old_values, "LOAD saw the range as it was");
endtask

// LONG WREADY AND BVALID STALLS IN THE MIDDLE OF A COMMIT
task commit_stall_case(channel_e channel, int unsigned after, int unsigned cycles, int unsigned tag,
                       u64_t out_addr, string what);
  ond_tb_case vector = first_case(MinLogN);
  logic [31:0] faults_before;
  logic [31:0] faults_after;
  lite_read(reg_addr("OND_FAULT_COUNT"), faults_before);
  mem.fill(out_addr, 4 * vector.n, 8'h00);
  model.forget(out_addr, 4 * vector.n);
  ond_tb_knobs::stall(channel, after, cycles);
  run_job(multiply_job(tag, operand_addr(0), operand_addr(1), out_addr), ErrOk, what);
  ond_tb_knobs::stall_clear();
  ond_tb_report::check(ond_tb_knobs::stall_done, $sformatf(
                       "%s: the stall ran its %0d cycles", what, cycles));
  ond_tb_report::check(ond_tb_knobs::stall_waiting_cycles != 0, $sformatf(
                       "%s: the engine waited on the stalled channel", what));
  $display("INFO: %s: engine waited %0d of the %0d stalled cycles", what,
           ond_tb_knobs::stall_waiting_cycles, cycles);
  compare_buffer(out_addr, 32, vector.c, {what, ": product"});
  lite_read(reg_addr("OND_FAULT_COUNT"), faults_after);
  ond_tb_report::check(faults_after == faults_before, $sformatf(
                       "%s: FAULT_COUNT went from %0d to %0d", what, faults_before, faults_after));
endtask

task test_commit_wready_stall();
  ond_tb_case vector = first_case(MinLogN);
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);

  // 20 beats in is the middle of the second burst in either build
  commit_stall_case(ChannelW, 20, 10_000, 16'hD300, result_addr(0) + 5,
                    "WREADY low for 10,000 cycles after 20 beats");
  commit_stall_case(ChannelB, 1, 10_000, 16'hD301, result_addr(1) + 11,
                    "BVALID held back 10,000 cycles after the first response");
endtask

// Write error responses, and the beats with strobes high that follow one
// inside [watch_first, watch_last]. A beat already waiting with WVALID high
// when the response is taken must keep its strobes by the AXI stability
// rule, so it is kept apart in held_beat_addr.
u64_t error_response_cycle;
u64_t first_strobed_cycle;
int unsigned strobed_after_error;
u64_t watch_first;
u64_t watch_last;
bit held_beat;
u64_t held_beat_addr;

task watch_write_error();
  u64_t bursts[$];
  int unsigned beat = 0;
  bit held_pending = 0;
  error_response_cycle = 0;
  first_strobed_cycle = 0;
  strobed_after_error = 0;
  held_beat = 0;
  forever begin
    @(posedge vif.clk);
    if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) bursts.push_back(tb_top.m_axi_awaddr);
    if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && tb_top.m_axi_bresp != 2'b00 &&
        error_response_cycle == 0) begin
      error_response_cycle = cycle;
      held_pending = tb_top.m_axi_wvalid && !tb_top.m_axi_wready;
    end
    if (tb_top.m_axi_wvalid && tb_top.m_axi_wready && bursts.size() != 0) begin
      u64_t addr = (bursts[0] & ~u64_t'(AxiBytes - 1)) + u64_t'(beat) * AxiBytes;
      bit   in_range = bursts[0] >= watch_first && bursts[0] <= watch_last;
      if (held_pending) begin
        held_pending = 0;
        held_beat = tb_top.m_axi_wstrb != 0 && in_range;
        held_beat_addr = addr;
      end else if (tb_top.m_axi_wstrb != 0 && error_response_cycle != 0 &&
                   error_response_cycle != cycle && in_range) begin
        if (strobed_after_error == 0) first_strobed_cycle = cycle;
        strobed_after_error++;
      end
      beat++;
      if (tb_top.m_axi_wlast) begin
        void'(bursts.pop_front());
        beat = 0;
      end
    end
  end
endtask

// WRITE SLVERR IN THE MIDDLE OF A COMMIT WHILE ANOTHER RING WAITS
// WREADY is held low after the failing burst until its response has come
// back, so every later beat is owed after the error and must carry no strobe.
task test_commit_slverr_other_ring();
  ond_tb_case vector = first_case(MinLogN);
  u64_t length = 4 * vector.n;
  u64_t first_out = result_addr(0);
  u64_t second_out = result_addr(1) + 9;
  int unsigned bursts = int'(length / (MaxBurstBeats * AxiBytes));
  int unsigned failing = bursts / 2;
  u64_t failing_first = first_out + u64_t'(failing) * MaxBurstBeats * AxiBytes;
  u64_t written = failing_first - first_out;
  ond_tb_job job = new(16'hD400);
  ond_tb_job waiting;
  ond_tb_expect expect_q;
  int unsigned first_record;
  int unsigned wrong = 0;
  int unsigned changed = 0;
  setup_engine();
  load_params(vector);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  fill_guarded(first_out, length, 8'h69);
  fill_guarded(second_out, length, 8'h69);
  mem.fill(result_addr(2), length, 8'h00);

  void'(job.load(0, operand_addr(0)));
  void'(job.add(OpNtt, 1, 0));
  void'(job.add(OpIntt, 2, 1));
  void'(job.store(2, first_out));
  void'(job.store(0, second_out));
  mem.add_error(failing_first + 3, 8, RespSlverr);
  ond_tb_knobs::stall(ChannelW, (failing + 1) * MaxBurstBeats, 400);
  first_record = record_rings.size();
  watch_first  = first_out & ~u64_t'(AxiBytes - 1);
  watch_last   = second_out + length;
  fork
    watch_write_error();
  join_none
  submit(job, 0);
  expect_q = pending[pending.size()-1];
  waiting  = slot_multiply(16'hD401, 0, 3, operand_addr(0), operand_addr(1), result_addr(2));
  submit(waiting, 1);

  ond_tb_report::check(
      expect_q.record.error == ErrSlverr && expect_q.record.command == 3 &&
                       expect_q.record.partial == 1,
      $sformatf(
      "model: error %0h command %0d partial %0d",
      expect_q.record.error,
      expect_q.record.command,
      expect_q.record.partial
      ));
  collect(2);
  disable fork;
  mem.clear_errors();
  ond_tb_knobs::stall_clear();
  ond_tb_report::check(error_response_cycle != 0, "SLVERR response taken by the engine");
  if (strobed_after_error != 0) begin
    $display(
        "CASE: commit_slverr_other_ring: SLVERR taken at cycle %0d, %0d beats with strobes high after it, the first at cycle %0d",
        error_response_cycle, strobed_after_error, first_strobed_cycle);
  end
  ond_tb_report::check(strobed_after_error == 0, $sformatf(
                       "%0d beats with strobes high after the SLVERR", strobed_after_error));

  if (record_rings.size() >= first_record + 2) begin
    ond_tb_report::check(record_rings[first_record] == 0 && record_rings[first_record+1] == 1,
                         "failing job's record, then the waiting ring's");
  end
  ond_tb_report::check(ond_tb_knobs::stall_done, "WREADY stall after the failing burst ran");

  // Bursts before the failing one hold the data, nothing after it changed
  for (u64_t i = 0; i < written; i++) begin
    if (mem.read8(first_out + i) != expect_q.stores[0].image[i]) wrong++;
  end
  ond_tb_report::check(wrong == 0, $sformatf(
                       "%0d of the %0d bytes before the failing burst are wrong", wrong, written));
  if (held_beat) begin
    $display("INFO: beat at %h was waiting with strobes high when the SLVERR was taken",
             held_beat_addr);
  end
  for (u64_t i = written; i < length; i++) begin
    u64_t addr = first_out + i;
    byte unsigned seen = mem.read8(addr);
    bit in_held = held_beat && addr >= held_beat_addr && addr < held_beat_addr + AxiBytes;
    if (seen != 8'h69 && !(in_held && seen == expect_q.stores[0].image[i])) changed++;
  end
  ond_tb_report::check(changed == 0, $sformatf(
                       "failing burst and the rest of its STORE: %0d bytes changed", changed));
  check_bytes_unchanged(second_out, length, 8'h69, "STORE after the failing one");
  check_guards(first_out, length, 8'h69, "failing STORE");
  check_guards(second_out, length, 8'h69, "STORE after the failing one");
  if (last_record.ring == 1) compare_buffer(result_addr(2), 32, vector.c, "waiting ring's product");
endtask

// WATCHDOG AND IDLE_FAULT_COUNT
task test_watchdog_register();
  ond_tb_case vector = first_case(MinLogN);
  logic [31:0] value;

  lite_read(reg_addr("OND_WATCHDOG"), value);
  ond_tb_report::check(value[15:0] == 16'h0400, $sformatf("WATCHDOG reset value %h", value));
  lite_read(reg_addr("OND_IDLE_FAULT_COUNT"), value);
  ond_tb_report::check(value == 0, $sformatf("IDLE_FAULT_COUNT reset value %h", value));

  ond_tb_report::check(reg_constant("OND_WATCHDOG_RESET") == 32'h400,
                       "register header gives the WATCHDOG reset value");
  ond_tb_report::check(reg_constant("OND_STAGING_BEATS") == StagingBeats,
                       "register header gives the staging size");

  lite_write(reg_addr("OND_WATCHDOG"), 32'h0000_0000);
  lite_read(reg_addr("OND_WATCHDOG"), value);
  ond_tb_report::check(value[15:0] == 16'h0000, $sformatf("WATCHDOG written 0 reads %h", value));
  lite_write(reg_addr("OND_WATCHDOG"), 32'h0000_A5C3);
  lite_read(reg_addr("OND_WATCHDOG"), value);
  ond_tb_report::check(value[15:0] == 16'hA5C3, $sformatf("WATCHDOG written A5C3 reads %h", value));
  lite_write(reg_addr("OND_WATCHDOG"), 32'h0000_3C12, 4'b0010);
  lite_read(reg_addr("OND_WATCHDOG"), value);
  ond_tb_report::check(value[15:0] == 16'h3CC3, $sformatf(
                       "WATCHDOG after a write of byte 1 with 3C reads %h", value));
  lite_write(reg_addr("OND_WATCHDOG"), 32'h0000_0100, 4'b0011);
  lite_read(reg_addr("OND_WATCHDOG"), value);
  ond_tb_report::check(value[15:0] == 16'h0100, $sformatf("WATCHDOG written 0100 reads %h", value));

  lite_write(reg_addr("OND_IDLE_FAULT_COUNT"), 32'hFFFF_FFFF);
  lite_read(reg_addr("OND_IDLE_FAULT_COUNT"), value);
  ond_tb_report::check(value == 0, $sformatf("IDLE_FAULT_COUNT after a write reads %h", value));

  // LIMIT stays at 256, the lowest safe value, while long bus stalls end in success
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  mem.fill(result_addr(0), 4 * vector.n, 8'h00);
  ond_tb_knobs::stall(ChannelR, 40, 5_000);
  run_job(multiply_job(16'hD500, operand_addr(0), operand_addr(1), result_addr(0)), ErrOk,
          "RVALID held back 5,000 cycles, LIMIT 256");
  ond_tb_knobs::stall_clear();
  ond_tb_report::check(ond_tb_knobs::stall_done, "read stall ran");
  compare_buffer(result_addr(0), 32, vector.c, "product after the read stall");

  mem.fill(result_addr(1), 4 * vector.n, 8'h00);
  ond_tb_knobs::stall(ChannelW, 8, 5_000);
  run_job(multiply_job(16'hD501, operand_addr(0), operand_addr(1), result_addr(1)), ErrOk,
          "WREADY low 5,000 cycles, LIMIT 256");
  ond_tb_knobs::stall_clear();
  ond_tb_report::check(ond_tb_knobs::stall_done, "write stall ran");
  compare_buffer(result_addr(1), 32, vector.c, "product after the write stall");

  lite_read(reg_addr("OND_IDLE_FAULT_COUNT"), value);
  ond_tb_report::check(value == 0, $sformatf("IDLE_FAULT_COUNT after clean jobs reads %h", value));
  lite_read(reg_addr("OND_FAULT_COUNT"), value);
  ond_tb_report::check(value == 0, $sformatf("FAULT_COUNT after clean jobs reads %h", value));

  // Reset brings back the reset value
  apply_reset();
  lite_read(reg_addr("OND_WATCHDOG"), value);
  ond_tb_report::check(value[15:0] == 16'h0400, $sformatf("WATCHDOG after reset %h", value));
endtask
