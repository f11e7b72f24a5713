// DIRECTED TEST HELPERS
// After a disagreement the model follows the DUT's scrub, so one case does not
// cascade into the next
function void follow_scrub();
  for (int s = 0; s < NumSlots; s++) begin
    if (last_record.slots[s]) model.slots[s].valid = 0;
  end
endfunction

task set_ring_mask(int unsigned ring, int unsigned mask);
  ring_mask[ring] = mask;
  lite_write(ring_reg_addr("OND_RING_MASK", ring), mask);
endtask

// Submits one job, waits for its record and checks the error code
ond_tb_expect last_expect;

task run_job(ond_tb_job job, int unsigned error, string what, int unsigned ring = 0);
  ond_tb_expect expect_q;
  current_job = what;
  submit(job, ring);
  expect_q = pending[pending.size()-1];
  last_expect = expect_q;
  ond_tb_report::check(
      expect_q.record.error == error, $sformatf(
      "model gives %0h for %s, test expects %0h", expect_q.record.error, what, error));
  collect_timed_out = 0;
  collect(1, 100_000, 1);
  if (collect_timed_out) begin
    $display("CASE: %s: expected error %0h, no record (hang)", what, expect_q.record.error);
    ond_tb_report::check(0, {what, ": no completion record"});
    recover_engine();
  end else if (last_record.error != expect_q.record.error) begin
    $display("CASE: %s: expected error %0h, seen %0h (detector %0d, command %0d)", what,
             expect_q.record.error, last_record.error, last_record.detector, last_record.command);
    follow_scrub();
  end
  current_job = "";
endtask

function ond_tb_case first_case(int unsigned log_n);
  foreach (cases[k]) if (cases[k].log_n == log_n) return cases[k];
  return null;
endfunction

// DESCRIPTOR, SLOT, DOMAIN, SET AND OPERAND ERRORS
task test_descriptor_errors();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  u64_t values[];
  int unsigned tag = 16'h1000;
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);

  // Resident COEF slot 0 and NTT slot 1
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  void'(job.add(OpNtt, 1, 0));
  run_job(job, ErrOk, "setup");
  setup_jobs.push_back(job);

  job = new(tag++);
  void'(job.load(2, operand_addr(0), 32, DomainCoef, 1));
  run_job(job, ErrDescriptor, "LOAD of COEF data in bit-reversed order");

  job = new(tag++);
  void'(job.store(0, result_addr(0), 32, DomainCoef, 1));
  run_job(job, ErrDescriptor, "STORE of COEF data in bit-reversed order");

  job = new(tag++);
  void'(job.param(1, param_addr(0)));
  void'(job.load(2, operand_addr(0)));
  run_job(job, ErrDescriptor, "PARAM mixed with LOAD");

  job = new(tag++);
  void'(job.store(0, result_addr(0), bit_length(vector.p) - 1));
  run_job(job, ErrDescriptor, "STORE narrower than p");

  for (int i = 0; i < 3; i++) begin
    int unsigned opcode = (i == 0) ? 0 : (i == 1) ? 10 : 15;
    job = new(tag++);
    void'(job.add(opcode, 2, 0, 0));
    run_job(job, ErrDescriptor, $sformatf("opcode %0h", opcode));
  end

  job = new(tag++);
  void'(job.load(2, operand_addr(0), 11));
  run_job(job, ErrDescriptor, "LOAD width 11");

  job = new(tag++);
  void'(job.store(0, result_addr(0), 33));
  run_job(job, ErrDescriptor, "STORE width 33");

  job = new(tag++);
  void'(job.load(2, operand_addr(0)));
  job.count = 0;
  run_job(job, ErrDescriptor, "COUNT 0");

  // A failed job scrubs its destinations, so slot 3 is invalid afterwards
  job = new(tag++);
  void'(job.add(OpNtt, 3, 0));
  void'(job.add(OpIntt, 4, 0));
  run_job(job, ErrDomain, "INTT of a COEF slot after a good NTT");

  job = new(tag++);
  void'(job.add(OpPmul, 5, 3, 1));
  run_job(job, ErrSlot, "PMUL reading a slot scrubbed by an error");

  job = new(tag++);
  void'(job.add(OpNtt, 2, 1));
  run_job(job, ErrDomain, "NTT of an NTT slot");

  job = new(tag++);
  void'(job.add(OpAdd, 2, 0, 1));
  run_job(job, ErrDomain, "ADD across domains");

  job = new(tag++);
  void'(job.add(OpPmul, 2, 0, 0));
  run_job(job, ErrDomain, "PMUL of COEF slots");

  job = new(tag++);
  void'(job.store(1, result_addr(0), 32, DomainCoef, 0));
  run_job(job, ErrDomain, "STORE of an NTT slot as COEF");

  job = new(tag++);
  void'(job.add(OpPmac, 5, 1, 1));
  run_job(job, ErrSlot, "PMAC into an invalid destination");

  if (NumSlots < 8) begin
    job = new(tag++);
    void'(job.add(OpNtt, NumSlots, 0));
    run_job(job, ErrSlot, "destination slot outside the build");
    job = new(tag++);
    void'(job.store(NumSlots + 1, result_addr(0)));
    run_job(job, ErrSlot, "source slot outside the build");
  end

  job = new(tag++, 1);
  void'(job.load(2, operand_addr(0)));
  run_job(job, ErrSetInvalid, "job on an unloaded set");

  values = new[vector.n];
  foreach (values[i]) values[i] = vector.a[i];
  values[vector.n/2] = vector.p;
  mem.pack(operand_addr(2), 32, values);
  job = new(tag++);
  void'(job.load(2, operand_addr(2)));
  run_job(job, ErrOperand, "coefficient equal to p");

  // Ring masks
  set_ring_mask(0, 'h3FF & ~(1 << 2));
  job = new(tag++);
  void'(job.load(2, operand_addr(0)));
  run_job(job, ErrPermission, "slot outside the ring mask");
  set_ring_mask(0, 'h1FF);
  job = new(tag++);
  void'(job.param(1, param_addr(0)));
  run_job(job, ErrPermission, "set outside the ring mask");
  set_ring_mask(0, 'h3FF);

  // Parameter checks
  write_param_block(1, vector.p, 1, vector.log_n, vector.p_inv_neg);
  job = new(tag++);
  void'(job.param(1, param_addr(1)));
  run_job(job, ErrParamCheck, "psi of 1");
  write_param_block(1, vector.p, vector.psi, vector.log_n, vector.p_inv_neg ^ 2);
  job = new(tag++);
  void'(job.param(1, param_addr(1)));
  run_job(job, ErrParamCheck, "wrong Montgomery constant");
  write_param_block(1, vector.p, mod_mul(vector.psi, vector.psi, vector.p), vector.log_n - 1,
                    vector.p_inv_neg);
  job = new(tag++);
  void'(job.param(1, param_addr(1)));
  run_job(job, ErrParamCheck, "log2 n below the range");
  write_param_block(1, vector.p + 2, vector.psi, vector.log_n, vector.p_inv_neg);
  job = new(tag++);
  void'(job.param(1, param_addr(1)));
  run_job(job, ErrParamCheck, "p not 1 mod 2n");

  // The engine goes on without a reset
  job = multiply_job(tag++, operand_addr(0), operand_addr(1), result_addr(1));
  run_job(job, ErrOk, "multiply after the errors");
  compare_buffer(result_addr(1), 32, vector.c, "product after the errors");
endtask

// EVERY WIDTH FROM UNALIGNED ADDRESSES
task test_widths();
  ond_tb_case  vector = first_case(MinLogN);
  int unsigned p_bits = bit_length(vector.p);
  int unsigned tag = 16'h2000;
  setup_engine();
  load_params(vector);
  for (int unsigned width = 12; width <= 32; width++) begin
    ond_tb_job job;
    u64_t values[];
    u64_t in_addr = operand_addr(4) + 1 + width % 13;
    u64_t out_addr = result_addr(4) + 3 + width % 7;
    u64_t ntt_addr = result_addr(5) + 5 + width % 11;
    int unsigned out_width = (width < p_bits) ? 32 : width;
    int unsigned length = vector.n * out_width / 8;
    string name = $sformatf("width %0d", width);
    u64_t transform[];

    values = random_values(vector.n, (width < p_bits) ? (u64_t'(1) << width) : vector.p);
    mem.pack(in_addr, width, values);
    mem.fill(out_addr - 16, length + 32, 8'h5A);
    mem.fill(ntt_addr - 16, length + 32, 8'h5A);

    job = new(tag++);
    void'(job.load(2, in_addr, width));
    void'(job.store(2, out_addr, out_width));
    void'(job.add(OpNtt, 3, 2));
    void'(job.store(3, ntt_addr, out_width, DomainNtt, 0));
    run_job(job, ErrOk, name);
    compare_buffer(out_addr, out_width, values, {name, ": stored copy"});
    ond_tb_report::check(mem.read8(out_addr - 1) == 8'h5A && mem.read8(out_addr + length) == 8'h5A,
                         {name, ": bytes beside the buffer"});
    ond_tb_report::check(mem.read8(ntt_addr - 1) == 8'h5A && mem.read8(ntt_addr + length) == 8'h5A,
                         {name, ": bytes beside the transform"});

    if (width < p_bits) begin
      job = new(tag++);
      void'(job.store(2, out_addr, width));
      run_job(job, ErrDescriptor, {name, ": STORE narrower than p"});
    end
  end
endtask

// POINTWISE COMMANDS, ALIASED SLOTS AND TWO PARAMETER SETS
task test_pointwise();
  ond_tb_case first = first_case(MinLogN);
  ond_tb_case second = null;
  ond_tb_job job;
  int unsigned tag = 16'h3000;
  u64_t expected[];
  foreach (cases[k]) begin
    if (second == null && cases[k].log_n == MinLogN + 1) second = cases[k];
  end
  setup_engine();
  load_params(first, 0);
  load_params(second, 1);
  mem.pack(operand_addr(0), 32, first.a);
  mem.pack(operand_addr(1), 32, first.b);
  mem.pack(operand_addr(2), 32, second.a);
  mem.pack(operand_addr(3), 32, second.b);

  // ADD, SUB in the coefficient domain, aliased sources
  job = new(tag++, 0);
  void'(job.load(0, operand_addr(0)));
  void'(job.load(1, operand_addr(1)));
  void'(job.add(OpAdd, 2, 0, 1));
  void'(job.add(OpSub, 3, 0, 1));
  void'(job.add(OpSub, 4, 0, 0));
  void'(job.store(2, result_addr(0)));
  void'(job.store(3, result_addr(1)));
  run_job(job, ErrOk, "ADD and SUB, COEF");
  expected = new[first.n];
  foreach (expected[i]) expected[i] = mod_add(first.a[i], first.b[i], first.p);
  compare_buffer(result_addr(0), 32, expected, "ADD against the inputs");
  foreach (expected[i]) expected[i] = mod_sub(first.a[i], first.b[i], first.p);
  compare_buffer(result_addr(1), 32, expected, "SUB against the inputs");

  job = new(tag++, 0);
  void'(job.store(4, result_addr(2)));
  void'(job.add(OpAdd, 0, 0, 0));
  void'(job.store(0, result_addr(3)));
  run_job(job, ErrOk, "a - a and in-place a + a");
  foreach (expected[i]) expected[i] = 0;
  compare_buffer(result_addr(2), 32, expected, "a - a");
  foreach (expected[i]) expected[i] = mod_add(first.a[i], first.a[i], first.p);
  compare_buffer(result_addr(3), 32, expected, "a + a in place");

  // In-place transforms, NTT-domain ADD and SUB, PMAC and squaring in place
  job = new(tag++, 0);
  void'(job.load(0, operand_addr(0)));
  void'(job.add(OpNtt, 0, 0));
  void'(job.add(OpNtt, 1, 1));
  void'(job.add(OpAdd, 2, 0, 1));
  void'(job.add(OpSub, 3, 0, 1));
  void'(job.add(OpPmul, 4, 0, 1));
  void'(job.add(OpPmac, 4, 0, 1));
  run_job(job, ErrOk, "in-place NTT, NTT-domain ADD, SUB, PMUL, PMAC");

  // Three 32-bit STOREs at n = 256 would overflow staging in the small build
  job = new(tag++, 0);
  void'(job.add(OpIntt, 4, 4));
  void'(job.store(4, result_addr(4)));
  void'(job.add(OpIntt, 2, 2));
  void'(job.store(2, result_addr(5)));
  void'(job.add(OpPmul, 3, 3, 3));
  run_job(job, ErrOk, "in-place INTT and squaring");
  job = new(tag++, 0);
  void'(job.store(3, result_addr(6), 32, DomainNtt, 1));
  run_job(job, ErrOk, "STORE of the squared slot");
  foreach (expected[i]) expected[i] = mod_add(first.c[i], first.c[i], first.p);
  compare_buffer(result_addr(4), 32, expected, "PMAC gives 2ab");
  foreach (expected[i]) expected[i] = mod_add(first.a[i], first.b[i], first.p);
  compare_buffer(result_addr(5), 32, expected, "INTT of the NTT-domain sum");

  // Second parameter set, then a slot of the other set
  job = multiply_job(tag++, operand_addr(2), operand_addr(3), result_addr(7));
  job.set = 1;
  run_job(job, ErrOk, "multiply on set 1");
  compare_buffer(result_addr(7), 32, second.c, "product on set 1");

  job = new(tag++, 0);
  void'(job.add(OpNtt, 3, 5));
  run_job(job, ErrSlot, "set 0 job reading a set 1 slot");

  job = multiply_job(tag++, operand_addr(0), operand_addr(1), result_addr(8));
  run_job(job, ErrOk, "multiply on set 0 after set 1");
  compare_buffer(result_addr(8), 32, first.c, "product on set 0");
endtask

// SLVERR AND DECERR
task test_bus_errors();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  ond_tb_expect expect_q;
  int unsigned tag = 16'h4000;
  u64_t buffer_bytes = 4 * vector.n;
  logic [31:0] status;
  setup_engine(32'h3);  // ENABLE and HALT_ON_ERROR on ring 0
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);

  mem.add_error(operand_addr(1) + buffer_bytes / 2, 16, RespSlverr);
  job = multiply_job(tag++, operand_addr(0), operand_addr(1), result_addr(0));
  run_job(job, ErrSlverr, "SLVERR halfway through a LOAD");
  mem.clear_errors();
  lite_write(ring_reg_addr("OND_RING_STATUS", 0), 1);

  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  run_job(job, ErrOk, "LOAD after the SLVERR");

  mem.add_error(result_addr(1) + buffer_bytes / 2, 16, RespDecerr);
  job = new(tag++);
  void'(job.store(0, result_addr(1)));
  run_job(job, ErrDecerr, "DECERR halfway through a STORE");
  mem.clear_errors();
  lite_read(ring_reg_addr("OND_RING_STATUS", 0), status);
  ond_tb_report::check(status[0] == 1, "ring halted after the DECERR");
  lite_write(ring_reg_addr("OND_RING_STATUS", 0), 1);
  lite_read(ring_reg_addr("OND_RING_STATUS", 0), status);
  ond_tb_report::check(status[0] == 0, "halt cleared");

  // Descriptor fetch error: record for that descriptor, ring halts
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  mem.add_error(ring_base(0) + DescriptorBytes * (ring_prod[0] % (1 << RingSizeLog2)), 16,
                RespSlverr);
  submit(job);
  expect_q = pending[pending.size()-1];
  expect_q.record.error = ErrFetchSlverr;
  expect_q.check_tag = 0;
  expect_q.check_command = 0;
  expect_q.check_slots = 0;
  collect();
  mem.clear_errors();
  lite_read(ring_reg_addr("OND_RING_STATUS", 0), status);
  ond_tb_report::check(status[0] == 1, "ring halted after the fetch error");
  lite_write(ring_reg_addr("OND_RING_STATUS", 0), 1);

  // The model ran the fetched-in-error job, so forget its slot effects
  model.slots[0].valid = 0;
  job = multiply_job(tag++, operand_addr(0), operand_addr(1), result_addr(2));
  run_job(job, ErrOk, "multiply after the bus errors");
  compare_buffer(result_addr(2), 32, vector.c, "product after the bus errors");
endtask

// RESET IN MID-TRAFFIC
task test_reset_traffic();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  logic [31:0] value;
  int unsigned tag = 16'h5000;
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  job = multiply_job(tag++, operand_addr(0), operand_addr(1), result_addr(0));
  submit(job);
  void'(pending.pop_back());
  wait_cycles(200 + rng.below(400));

  // Memory model and engine go down together; a read starts in the first cycle after
  vif.rst_n <= 1'b0;
  vif.s_axil_arvalid <= 1'b0;
  vif.s_axil_awvalid <= 1'b0;
  vif.s_axil_wvalid <= 1'b0;
  wait_cycles(5);
  vif.rst_n <= 1'b1;
  lite_read(reg_addr("OND_ID"), value);
  ond_tb_report::check(value == 32'h4F4E_5454, $sformatf(
                       "ID read in the first cycle after reset: %h", value));
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value == 32'h1, $sformatf("STATUS after reset: %h", value));
  lite_read(reg_addr("OND_CPL_PROD"), value);
  ond_tb_report::check(value == 0, $sformatf("CPL_PROD after reset: %h", value));
  lite_read(ring_reg_addr("OND_RING_CONS", 0), value);
  ond_tb_report::check(value == 0, $sformatf("RING_CONS after reset: %h", value));
  lite_read(ring_reg_addr("OND_RING_MASK", 0), value);
  ond_tb_report::check(value == 32'h3FF, $sformatf("RING_MASK after reset: %h", value));

  // A write in the first cycle after a second reset
  apply_reset(3);
  lite_write(reg_addr("OND_IRQ_ENABLE"), 32'h5);
  lite_read(reg_addr("OND_IRQ_ENABLE"), value);
  ond_tb_report::check(value == 32'h5, $sformatf("IRQ_ENABLE written right after reset: %h", value
                       ));

  // Sets and slots are invalid after reset
  model.reset();
  mem.revoke_all_buffers();
  setup_engine();
  job = new(tag++);
  void'(job.store(5, result_addr(1)));
  run_job(job, ErrSetInvalid, "job on a set invalidated by reset");
  load_params(vector);
  job = multiply_job(tag++, operand_addr(0), operand_addr(1), result_addr(2));
  run_job(job, ErrOk, "multiply after reset");
  compare_buffer(result_addr(2), 32, vector.c, "product after reset");
endtask

// FOUR RINGS, ROUND ROBIN AND THE INTERRUPT
task test_rings();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'h6000;
  int unsigned first;
  logic [31:0] value;
  bit in_order = 1;
  setup_engine();
  load_params(vector);
  for (int r = 0; r < NumRings; r++) begin
    set_ring_mask(r, (1 << 8) | (1 << r));
    lite_write(ring_reg_addr("OND_RING_CTRL", r), 1);
  end

  // Two jobs on every ring, doorbells together
  for (int round = 0; round < 2; round++) begin
    for (int r = 0; r < NumRings; r++) begin
      ond_tb_job job = new(tag++);
      u64_t values[] = random_values(vector.n, vector.p);
      mem.pack(operand_addr(8 + 4 * round + r), 32, values);
      void'(job.load(r, operand_addr(8 + 4 * round + r)));
      void'(job.add(OpNtt, r, r));
      void'(job.add(OpIntt, r, r));
      void'(job.store(r, result_addr(8 + 4 * round + r)));
      submit(job, r, 0);
    end
  end
  first = record_rings.size();
  for (int r = 0; r < NumRings; r++) begin
    lite_write(ring_reg_addr("OND_RING_PROD", r), ring_prod[r] & 16'hFFFF);
  end
  collect(2 * NumRings);

  for (int i = first + 1; i < record_rings.size(); i++) begin
    if (record_rings[i] != (record_rings[i-1] + 1) % NumRings) in_order = 0;
  end
  ond_tb_report::check(in_order && record_rings[first] == 0, "records in round-robin ring order");
  if (!in_order) begin
    string order = "";
    for (int i = first; i < record_rings.size(); i++)
    order = {order, $sformatf(" %0d", record_rings[i])};
    $display("CASE: four rings with two jobs each: expected ring order 0 1 2 3 0 1 2 3, seen%s",
             order);
  end

  for (int r = 0; r < NumRings; r++) begin
    lite_read(ring_reg_addr("OND_RING_CONS", r), value);
    ond_tb_report::check(value[15:0] == ring_prod[r][15:0], $sformatf(
                         "ring %0d consumer index %0d, expected %0d", r, value[15:0], ring_prod[r]
                         ));
  end

  // Interrupt on records, cleared by writing one
  wait_cycles(4);
  ond_tb_report::check(vif.irq == 1'b1, "interrupt raised by records");
  lite_read(reg_addr("OND_IRQ_STATUS"), value);
  ond_tb_report::check(value[0] == 1'b1, "IRQ_STATUS.RECORD set");
  lite_write(reg_addr("OND_IRQ_STATUS"), 32'h1);
  wait_cycles(4);
  ond_tb_report::check(vif.irq == 1'b0, "interrupt cleared");
  lite_read(reg_addr("OND_JOB_COUNT"), value);
  ond_tb_report::check(value == 2 * NumRings + 1, $sformatf("JOB_COUNT %0d", value));
endtask

// MEMORY STALLS ON EVERY CHANNEL AND ENTROPY GAPS
task test_backpressure();
  int unsigned tag = 16'h7000;
  bit done[int unsigned];
  if (backpressure == 0) set_backpressure(50);
  setup_engine();
  foreach (cases[k]) begin
    ond_tb_case  vector = cases[k];
    ond_tb_job   job;
    int unsigned width = bit_length(vector.p) + k % 3;
    if (done.exists(vector.n)) continue;
    done[vector.n] = 1;
    load_params(vector);
    mem.pack(operand_addr(0) + 3, width, vector.a);
    mem.pack(operand_addr(1) + 1, width, vector.b);
    job = new(tag++);
    void'(job.load(0, operand_addr(0) + 3, width));
    void'(job.load(1, operand_addr(1) + 1, width));
    void'(job.add(OpNtt, 2, 0));
    void'(job.add(OpNtt, 3, 1));
    void'(job.add(OpPmul, 4, 2, 3));
    void'(job.add(OpIntt, 5, 4));
    void'(job.store(5, result_addr(0) + 5, width));
    run_job(job, ErrOk, $sformatf("n %0d multiply under stalls", vector.n));
    compare_buffer(result_addr(0) + 5, width, vector.c, $sformatf(
                   "n %0d product under stalls", vector.n));
  end
endtask

// REGISTER RESET VALUES, FIELDS AND PARTIAL WRITES
task test_registers();
  logic [31:0] value;
  logic [31:0] build;
  build[3:0]   = NumLanes;
  build[7:4]   = MaxLogN;
  build[15:8]  = ModulusBits;
  build[19:16] = NumSlots;
  build[27:20] = AxiBytes;
  build[31:28] = 0;

  lite_read(reg_addr("OND_ID"), value);
  ond_tb_report::check(value == 32'h4F4E_5454, $sformatf("ID %h", value));
  lite_read(reg_addr("OND_BUILD"), value);
  ond_tb_report::check(value == build, $sformatf("BUILD %h, expected %h", value, build));
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value == 32'h1, $sformatf("STATUS %h", value));
  for (int r = 0; r < NumRings; r++) begin
    lite_read(ring_reg_addr("OND_RING_MASK", r), value);
    ond_tb_report::check(value == 32'h3FF, $sformatf("RING_MASK %0d reset %h", r, value));
  end

  // Unmapped offsets read 0 and ignore writes
  lite_write(12'h0F0, 32'hFFFF_FFFF);
  lite_read(12'h0F0, value);
  ond_tb_report::check(value == 0, $sformatf("unmapped offset reads %h", value));

  // Low address bits of the bases read 0
  lite_write(reg_addr("OND_CPL_BASE_LO"), 32'h1234_567F);
  lite_read(reg_addr("OND_CPL_BASE_LO"), value);
  ond_tb_report::check(value == 32'h1234_5670, $sformatf("CPL_BASE_LO %h", value));
  lite_write(ring_reg_addr("OND_RING_BASE_LO", 2), 32'h1234_56FF);
  lite_read(ring_reg_addr("OND_RING_BASE_LO", 2), value);
  ond_tb_report::check(value == 32'h1234_5680, $sformatf("RING_BASE_LO %h", value));

  // Partial writes change only the enabled bytes
  lite_write(ring_reg_addr("OND_RING_BASE_HI", 1), 32'h1122_3344);
  lite_write(ring_reg_addr("OND_RING_BASE_HI", 1), 32'hAABB_CCDD, 4'b0101);
  lite_read(ring_reg_addr("OND_RING_BASE_HI", 1), value);
  ond_tb_report::check(value == 32'h11BB_33DD, $sformatf("partial write gives %h", value));

  // STOP and STOPPED, CLEAR_FATAL reads 0
  lite_write(reg_addr("OND_CTRL"), 32'h3);
  lite_read(reg_addr("OND_CTRL"), value);
  ond_tb_report::check(value == 32'h1, $sformatf("CTRL %h", value));
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value == 32'h3, $sformatf("STATUS when stopped %h", value));
  lite_write(reg_addr("OND_CTRL"), 32'h0);

  // IRQ_ENABLE without a pending bit keeps the interrupt low
  lite_write(reg_addr("OND_IRQ_ENABLE"), 32'h7);
  wait_cycles(2);
  ond_tb_report::check(vif.irq == 1'b0, "interrupt low with nothing pending");
endtask

// COMMANDS ON RESIDENT SLOTS, ONE A JOB
task test_resident_ops();
  ond_tb_case  vector = first_case(MinLogN);
  ond_tb_job   job;
  int unsigned tag = 16'h9000;
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);
  mem.pack(operand_addr(2), 32, bit_reversed(vector.a_hat, vector.log_n));

  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  void'(job.load(1, operand_addr(1)));
  run_job(job, ErrOk, "LOAD a and b");

  job = new(tag++);
  void'(job.add(OpAdd, 2, 0, 1));
  run_job(job, ErrOk, "ADD of two resident COEF slots");

  job = new(tag++);
  void'(job.add(OpSub, 2, 2, 0));
  run_job(job, ErrOk, "SUB in place on a resident slot");

  job = new(tag++);
  void'(job.add(OpAdd, 3, 2, 2));
  void'(job.store(3, result_addr(0)));
  run_job(job, ErrOk, "ADD of a resident slot with itself, then STORE");

  job = new(tag++);
  void'(job.add(OpNtt, 4, 0));
  run_job(job, ErrOk, "NTT of a resident slot");

  job = new(tag++);
  void'(job.add(OpPmul, 5, 4, 4));
  run_job(job, ErrOk, "PMUL squaring a resident NTT slot");

  job = new(tag++);
  void'(job.add(OpPmac, 5, 4, 4));
  run_job(job, ErrOk, "PMAC into a resident NTT slot");

  job = new(tag++);
  void'(job.add(OpSub, 5, 5, 4));
  void'(job.store(5, result_addr(1), 32, DomainNtt, 0));
  run_job(job, ErrOk, "SUB in place on a resident NTT slot, then STORE");

  job = new(tag++);
  void'(job.load(0, operand_addr(2), 32, DomainNtt, 1));
  run_job(job, ErrOk, "LOAD of NTT data in bit-reversed order");

  job = new(tag++);
  void'(job.add(OpAdd, 1, 0, 4));
  void'(job.store(1, result_addr(2), 32, DomainNtt, 0));
  run_job(job, ErrOk, "ADD of a loaded and a computed NTT slot, then STORE");

  job = new(tag++);
  void'(job.add(OpIntt, 1, 1));
  void'(job.store(1, result_addr(3)));
  run_job(job, ErrOk, "INTT in place on a resident slot, then STORE");

  job = new(tag++);
  void'(job.add(OpNtt, 3, 1));
  void'(job.store(3, result_addr(4), 32, DomainNtt, 0));
  run_job(job, ErrOk, "NTT of a resident slot that an INTT wrote, then STORE");

  job = new(tag++);
  void'(job.add(OpNtt, 2, 3));
  run_job(job, ErrDomain, "NTT of a resident NTT slot");

  job = new(tag++);
  void'(job.add(OpSub, 2, 3, 3));
  void'(job.store(2, result_addr(5), 32, DomainNtt, 1));
  run_job(job, ErrOk, "SUB of a resident NTT slot from itself, then STORE");
endtask

// CTRL.STOP AND A FULL COMPLETION RING
task test_flow_control();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  logic [31:0] value;
  int unsigned tag = 16'hA000;
  setup_engine();
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  // No job starts while STOP is set
  lite_write(reg_addr("OND_CTRL"), 32'h1);
  job = new(tag++);
  void'(job.load(0, operand_addr(0)));
  submit(job);
  wait_cycles(3000);
  lite_read(reg_addr("OND_CPL_PROD"), value);
  ond_tb_report::check(value[15:0] == cpl_cons[15:0], $sformatf(
                       "record written while stopped (CPL_PROD %0d)", value[15:0]));
  lite_read(reg_addr("OND_STATUS"), value);
  ond_tb_report::check(value[1:0] == 2'b11, $sformatf("STATUS while stopped and idle %h", value));
  lite_write(reg_addr("OND_CTRL"), 32'h0);
  collect();
  ond_tb_report::check(last_record.error == ErrOk, "job runs once STOP clears");

  // Two-entry completion ring: the engine waits for software
  cpl_size_log2 = 1;
  lite_read(reg_addr("OND_CPL_PROD"), value);
  cpl_cons = value[15:0];
  lite_write(reg_addr("OND_CPL_CONS"), cpl_cons);
  lite_write(reg_addr("OND_CPL_SIZE"), 1);
  for (int j = 0; j < 4; j++) begin
    job = new(tag++);
    void'(job.load(j % 2, operand_addr(0)));
    submit(job);
  end
  wait_cycles(4000);
  lite_read(reg_addr("OND_CPL_PROD"), value);
  ond_tb_report::check(
      value[15:0] == ((cpl_cons + 2) & 16'hFFFF), $sformatf(
      "CPL_PROD %0d with a full two-entry ring, expected %0d", value[15:0], cpl_cons + 2));
  collect(4);
endtask

// HALT WITH A PREFETCHED DESCRIPTOR, AND A STORE ERROR WHILE ANOTHER RING WAITS
task test_ring_errors();
  ond_tb_case vector = first_case(MinLogN);
  ond_tb_job job;
  logic [31:0] value;
  int unsigned tag = 16'hB000;
  int unsigned failing;
  setup_engine(32'h3);
  load_params(vector);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), 32'h1);
  mem.pack(operand_addr(0), 32, vector.a);

  // Ring 0 fails, its second descriptor must wait for the halt to clear
  failing = ring_prod[0];
  job = new(tag++);
  void'(job.load(0, operand_addr(0), 32, DomainCoef, 1));
  submit(job, 0, 0);
  job = new(tag++);
  void'(job.load(1, operand_addr(0)));
  submit(job, 0, 0);
  job = new(tag++);
  void'(job.load(2, operand_addr(0)));
  void'(job.store(2, result_addr(0)));
  submit(job, 1, 0);
  lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0]);
  lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1]);
  collect(2);
  wait_cycles(2000);
  lite_read(reg_addr("OND_CPL_PROD"), value);
  ond_tb_report::check(value[15:0] == cpl_cons[15:0], "no job of a halted ring runs");
  lite_read(ring_reg_addr("OND_RING_STATUS", 0), value);
  ond_tb_report::check(value[0] == 1'b1, "ring 0 halted after its error");
  lite_read(ring_reg_addr("OND_RING_CONS", 0), value);
  ond_tb_report::check(
      value[15:0] == failing + 1, $sformatf(
      "ring 0 consumer index %0d while halted, expected %0d", value[15:0], failing + 1));
  lite_write(ring_reg_addr("OND_RING_STATUS", 0), 32'h1);
  collect(1);
  ond_tb_report::check(last_record.ring == 0 && last_record.index == failing + 1,
                       "the held descriptor runs once the halt clears");

  // DECERR halfway through a store of ring 0 while ring 1 waits
  mem.add_error(result_addr(1) + 2 * vector.n, 16, RespDecerr);
  job = new(tag++);
  void'(job.load(3, operand_addr(0)));
  void'(job.store(3, result_addr(1)));
  submit(job, 0, 0);
  job = new(tag++);
  void'(job.load(4, operand_addr(0)));
  void'(job.store(4, result_addr(2)));
  submit(job, 1, 0);
  lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0]);
  lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1]);
  collect(2);
  mem.clear_errors();
  compare_buffer(result_addr(2), 32, vector.a, "ring 1 store after the ring 0 DECERR");
endtask
