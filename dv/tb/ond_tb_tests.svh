// TEST HELPERS
function coef_array_t random_values(int unsigned count, u64_t bound);
  coef_array_t values = new[count];
  foreach (values[i]) values[i] = rng.below(bound);
  return values;
endfunction

function coef_array_t bit_reversed(coef_array_t values, int unsigned log_n);
  coef_array_t reversed = new[values.size()];
  foreach (values[i]) reversed[i] = values[bit_reverse(i, log_n)];
  return reversed;
endfunction

// Model image of a stored buffer, read back the way memory will hold it
function void check_model_buffer(u64_t addr, int unsigned width, coef_array_t expected,
                                 string what);
  u64_t seen[];
  int unsigned wrong = 0;
  model.read_coefs(addr, width, expected.size(), seen);
  foreach (expected[i]) if (seen[i] != expected[i]) wrong++;
  ond_tb_report::check(wrong == 0, $sformatf(
                       "%s: %0d of %0d coefficients differ", what, wrong, expected.size()));
endfunction

function void check_error(ond_tb_expect expect_q, int unsigned error, string what);
  ond_tb_report::check(expect_q.record.error == error, $sformatf(
                       "%s: error %0h, expected %0h", what, expect_q.record.error, error));
endfunction

function ond_tb_job multiply_job(int unsigned tag, u64_t a_addr, u64_t b_addr, u64_t c_addr);
  ond_tb_job job = new(tag);
  void'(job.load(0, a_addr));
  void'(job.load(1, b_addr));
  void'(job.add(OpNtt, 2, 0));
  void'(job.add(OpNtt, 3, 1));
  void'(job.add(OpPmul, 4, 2, 3));
  void'(job.add(OpIntt, 5, 4));
  void'(job.store(5, c_addr));
  return job;
endfunction

// Target cycle bound of a full multiply, (2n + 1.5 n lg n) / B + 100
function u64_t multiply_bound(int unsigned log_n);
  u64_t n = u64_t'(1) << log_n;
  return (2 * n + 3 * n * log_n / 2) / NumLanes + 100;
endfunction

// MODEL SELF-TEST
// Checks the reference model against the Python vectors without the DUT.
task test_model_selftest();
  vif.dut_checks_en = 1'b0;
  foreach (cases[k]) begin
    ond_tb_case vector = cases[k];
    string name = $sformatf("n %0d p %h", vector.n, vector.p);
    ond_tb_job job;
    ond_tb_expect expect_q;
    u64_t expected[];
    u64_t sum[];
    u64_t difference[];

    write_param_block(0, vector.p, vector.psi, vector.log_n, vector.p_inv_neg);
    job = new(1);
    void'(job.param(0, param_addr(0)));
    check_error(model.execute(job, 0, 0), ErrOk, {name, " PARAM"});

    mem.pack(operand_addr(0), 32, vector.a);
    mem.pack(operand_addr(1), 32, vector.b);
    check_error(model.execute(
                multiply_job(2, operand_addr(0), operand_addr(1), result_addr(0)), 0, 1), ErrOk, {
                name, " multiply"});
    check_model_buffer(result_addr(0), 32, vector.c, {name, " product against schoolbook"});

    // Transform in both orders, then back, one STORE a job to stay within staging
    job = new(3);
    void'(job.store(2, result_addr(1), 32, DomainNtt, 0));
    check_error(model.execute(job, 0, 2), ErrOk, {name, " transform store"});
    job = new(3);
    void'(job.store(2, result_addr(2), 32, DomainNtt, 1));
    check_error(model.execute(job, 0, 2), ErrOk, {name, " bit-reversed transform store"});
    job = new(3);
    void'(job.add(OpIntt, 0, 2));
    void'(job.store(0, result_addr(3)));
    check_error(model.execute(job, 0, 2), ErrOk, {name, " inverse store"});
    check_model_buffer(result_addr(1), 32, vector.a_hat, {name, " forward against galois"});
    expected = bit_reversed(vector.a_hat, vector.log_n);
    check_model_buffer(result_addr(2), 32, expected, {name, " forward, bit-reversed"});
    check_model_buffer(result_addr(3), 32, vector.a, {name, " inverse of forward"});

    // Multiply-accumulate doubles the product
    job = new(4);
    void'(job.add(OpPmac, 4, 2, 3));
    void'(job.add(OpIntt, 1, 4));
    void'(job.store(1, result_addr(4)));
    check_error(model.execute(job, 0, 3), ErrOk, {name, " PMAC"});
    expected = new[vector.n];
    foreach (expected[i]) expected[i] = mod_add(vector.c[i], vector.c[i], vector.p);
    check_model_buffer(result_addr(4), 32, expected, {name, " PMAC"});

    // Add and subtract in the coefficient domain
    job = new(5);
    void'(job.load(0, operand_addr(0)));
    void'(job.load(1, operand_addr(1)));
    void'(job.add(OpAdd, 2, 0, 1));
    void'(job.add(OpSub, 3, 0, 1));
    void'(job.store(2, result_addr(5)));
    check_error(model.execute(job, 0, 4), ErrOk, {name, " ADD and SUB"});
    job = new(6);
    void'(job.store(3, result_addr(6)));
    check_error(model.execute(job, 0, 5), ErrOk, {name, " SUB store"});
    sum = new[vector.n];
    difference = new[vector.n];
    foreach (sum[i]) begin
      sum[i] = mod_add(vector.a[i], vector.b[i], vector.p);
      difference[i] = mod_sub(vector.a[i], vector.b[i], vector.p);
    end
    check_model_buffer(result_addr(5), 32, sum, {name, " ADD"});
    check_model_buffer(result_addr(6), 32, difference, {name, " SUB"});
  end

  // Error codes on the last case
  begin
    ond_tb_case vector = cases[cases.size()-1];
    ond_tb_job job;
    u64_t values[];

    job = new(10);
    void'(job.param(0, param_addr(0)));
    void'(job.load(0, operand_addr(0)));
    check_error(model.execute(job, 0, 10), ErrDescriptor, "PARAM mixed with LOAD");

    job = new(11);
    void'(job.load(0, operand_addr(0), 32, DomainCoef, 1));
    check_error(model.execute(job, 0, 11), ErrDescriptor, "COEF in bit-reversed order");

    job = new(12);
    void'(job.load(0, operand_addr(0)));
    void'(job.store(0, result_addr(0), bit_length(vector.p) - 1));
    check_error(model.execute(job, 0, 12), ErrDescriptor, "STORE narrower than p");

    job = new(13);
    void'(job.load(0, operand_addr(0)));
    void'(job.add(OpNtt, 4, 0));
    check_error(model.execute(job, 0, 13), ErrOk, "setup of the domain cases");

    job = new(14);
    void'(job.add(OpNtt, 1, 4));
    check_error(model.execute(job, 0, 14), ErrDomain, "NTT of an NTT slot");

    job = new(15);
    void'(job.add(OpIntt, 2, 0));
    check_error(model.execute(job, 0, 15), ErrDomain, "INTT of a COEF slot");

    job = new(16);
    void'(job.add(OpAdd, 3, 0, 4));
    check_error(model.execute(job, 0, 16), ErrDomain, "ADD across domains");

    job = new(17);
    void'(job.add(OpNtt, 5, 1));
    check_error(model.execute(job, 0, 17), ErrSlot, "NTT of a slot scrubbed by an error");

    values = new[vector.n];
    foreach (values[i]) values[i] = i;
    values[vector.n-1] = vector.p;
    mem.pack(operand_addr(7), 32, values);
    job = new(18);
    void'(job.load(0, operand_addr(7)));
    check_error(model.execute(job, 0, 16), ErrOperand, "coefficient equal to p");

    job = new(19, 1);
    void'(job.load(0, operand_addr(0)));
    check_error(model.execute(job, 0, 19), ErrSetInvalid, "job on an unloaded set");

    job = new(20);
    void'(job.load(0, operand_addr(0)));
    check_error(model.execute(job, 0, 20, 'h3FE), ErrPermission, "slot outside the ring mask");

    write_param_block(1, vector.p, 1, vector.log_n, vector.p_inv_neg);
    job = new(21);
    void'(job.param(1, param_addr(1)));
    check_error(model.execute(job, 0, 21), ErrParamCheck, "psi of 1");
  end

  // Staging, overlap, commit errors and retry on the last case
  begin
    ond_tb_case vector = cases[cases.size()-1];
    int unsigned length = 4 * vector.n;
    int unsigned beats = store_beats(result_addr(20) + 1, 32, vector.n);
    int unsigned fit = StagingBeats / beats;
    ond_tb_job job;
    ond_tb_expect expect_q;
    ond_tb_expect retry_q;
    u64_t values[];

    write_param_block(0, vector.p, vector.psi, vector.log_n, vector.p_inv_neg);
    job = new(30);
    void'(job.param(0, param_addr(0)));
    check_error(model.execute(job, 0, 30), ErrOk, "PARAM for the staging cases");
    job = new(31);
    void'(job.load(0, operand_addr(0)));
    check_error(model.execute(job, 0, 31), ErrOk, "LOAD for the staging cases");

    // As many unaligned STOREs as fit, then one more if the job has room
    if (fit < MaxCommands) begin
      job = new(32);
      for (int unsigned i = 0; i <= fit; i++) void'(job.store(0, result_addr(20 + i) + 1));
      expect_q = model.execute(job, 0, 32);
      check_error(expect_q, ErrDescriptor, "STOREs past the staging capacity");
      ond_tb_report::check(expect_q.record.command == fit, $sformatf(
                           "capacity: COMMAND %0d, expected %0d", expect_q.record.command, fit));
    end
    job = new(33);
    for (int unsigned i = 0; i < fit && i < MaxCommands; i++) begin
      void'(job.store(0, result_addr(20 + i) + 1));
    end
    check_error(model.execute(job, 0, 33), ErrOk, "STOREs within the staging capacity");

    mem.fill(result_addr(28), 2 * length, 8'h77);
    job = new(34);
    void'(job.store(0, result_addr(28)));
    void'(job.load(1, result_addr(28) + length - 1));
    expect_q = model.execute(job, 0, 34);
    check_error(expect_q, ErrDescriptor, "LOAD over the last byte of a STORE");
    ond_tb_report::check(expect_q.record.command == 1 && model.read8(result_addr(28)) == 8'h77,
                         "overlap names the LOAD and leaves memory alone");
    job = new(35);
    void'(job.load(1, result_addr(28) + length, 12));
    void'(job.store(0, result_addr(28)));
    void'(job.load(2, result_addr(28) + length, 12));
    check_error(model.execute(job, 0, 35), ErrOk, "LOADs beside a STORE");
    model.slot_data(2, values);
    ond_tb_report::check(values[0] == 'h777 && values == model.slots[1].data,
                         "adjacent LOAD reads memory from before the job");

    // A SLVERR on the third burst writes the first two and names the STORE
    mem.fill(result_addr(30), length, 8'h00);
    mem.add_error(result_addr(30) + 2 * MaxBurstBeats * AxiBytes + 5, 1, RespSlverr);
    job = new(36);
    void'(job.add(OpNtt, 3, 0));
    void'(job.store(0, result_addr(30)));
    expect_q = model.execute(job, 0, 36);
    mem.clear_errors();
    check_error(expect_q, ErrSlverr, "SLVERR in the commit");
    ond_tb_report::check(
        expect_q.record.command == 1 && expect_q.record.partial == 1 &&
                         expect_q.stores[0].written == 2 * MaxBurstBeats * AxiBytes &&
                         expect_q.record.slots == (1 << 3),
        "commit SLVERR: command, PARTIAL, bytes written and scrub");

    // A faulted first attempt leaves memory and resident slots as they were
    job = new(37);
    void'(job.add(OpNtt, 4, 0));
    void'(job.add(OpIntt, 0, 4));
    void'(job.store(0, result_addr(31)));
    expect_q = model.execute(job, 0, 37, 'h3FF);
    retry_q  = model.retry(expect_q);
    check_error(retry_q, ErrSlot, "retry after an in-place destination was scrubbed");
    ond_tb_report::check(retry_q.record.attempt == 1 && model.read8(result_addr(31)) == 8'h00,
                         "retry is attempt 1 and the faulted STORE never reached memory");
  end

  // Packing at every width from unaligned addresses
  for (int unsigned width = 12; width <= 32; width++) begin
    u64_t values[];
    u64_t seen[];
    u64_t addr = operand_addr(8) + width;
    int unsigned length = 256 * width / 8;
    int unsigned wrong = 0;
    values = random_values(256, u64_t'(1) << width);
    mem.fill(addr - 1, length + 2, 8'hA5);
    mem.pack(addr, width, values);
    mem.unpack(addr, width, 256, seen);
    foreach (values[i]) if (seen[i] != values[i]) wrong++;
    ond_tb_report::check(wrong == 0 && mem.read8(addr - 1) == 8'hA5 && mem.read8(addr + length
                         ) == 8'hA5, $sformatf("packing at width %0d", width));
  end
endtask

// MULTIPLY AGAINST THE VECTORS
task test_param_and_multiply();
  setup_engine();
  foreach (cases[k]) begin
    ond_tb_case vector = cases[k];
    string name = $sformatf("n %0d p %h", vector.n, vector.p);
    u64_t model_values[];
    load_params(vector, 0, 16'h0100 + k);
    mem.pack(operand_addr(0), 32, vector.a);
    mem.pack(operand_addr(1), 32, vector.b);
    mem.fill(result_addr(0), 4 * vector.n, 8'h00);
    submit(multiply_job(16'h0200 + k, operand_addr(0), operand_addr(1), result_addr(0)));
    collect();
    compare_buffer(result_addr(0), 32, vector.c, {name, ": product"});
    model.slot_data(5, model_values);
    ond_tb_report::check(model_values == vector.c, {name, ": model product"});
    $display("INFO: %s product %s in %0d cycles", name,
             (last_record.error == ErrOk) ? "done" : "failed", last_record.cycles);
  end
endtask

// ROUND TRIP AND TRANSFORM ORDER
task test_roundtrip();
  setup_engine();
  foreach (cases[k]) begin
    ond_tb_case vector = cases[k];
    string name = $sformatf("n %0d p %h", vector.n, vector.p);
    ond_tb_job job;
    u64_t reversed[];
    load_params(vector, 0, 16'h0100 + k);
    mem.pack(operand_addr(0), 32, vector.a);

    // One STORE a job, as a polynomial of the largest n at 32 bits fills staging
    job = new(16'h0300 + k);
    void'(job.load(0, operand_addr(0)));
    void'(job.add(OpNtt, 1, 0));
    void'(job.add(OpIntt, 2, 1));
    void'(job.store(2, result_addr(0)));
    submit(job);
    collect();
    job = new(16'h0310 + k);
    void'(job.store(1, result_addr(1), 32, DomainNtt, 0));
    submit(job);
    collect();
    job = new(16'h0320 + k);
    void'(job.store(1, result_addr(2), 32, DomainNtt, 1));
    submit(job);
    collect();
    compare_buffer(result_addr(0), 32, vector.a, {name, ": INTT(NTT(a))"});
    compare_buffer(result_addr(1), 32, vector.a_hat, {name, ": NTT in natural order"});
    reversed = bit_reversed(vector.a_hat, vector.log_n);
    compare_buffer(result_addr(2), 32, reversed, {name, ": NTT in bit-reversed order"});

    // NTT-domain loads in both orders
    mem.pack(operand_addr(2), 32, vector.a_hat);
    mem.pack(operand_addr(3), 32, reversed);
    job = new(16'h0400 + k);
    void'(job.load(3, operand_addr(2), 32, DomainNtt, 0));
    void'(job.load(4, operand_addr(3), 32, DomainNtt, 1));
    void'(job.add(OpIntt, 3, 3));
    void'(job.add(OpIntt, 4, 4));
    void'(job.store(3, result_addr(3)));
    submit(job);
    collect();
    job = new(16'h0410 + k);
    void'(job.store(4, result_addr(4)));
    submit(job);
    collect();
    compare_buffer(result_addr(3), 32, vector.a, {name, ": INTT of a natural-order load"});
    compare_buffer(result_addr(4), 32, vector.a, {name, ": INTT of a bit-reversed load"});
  end
endtask

// TARGET 1 AND THE LARGE MULTIPLY
task test_target_multiply();
  bit measured[int unsigned];
  setup_engine();
  foreach (cases[k]) begin
    ond_tb_case vector = cases[k];
    ond_tb_job job;
    u64_t span;
    u64_t bound = multiply_bound(vector.log_n);
    int unsigned first_record;
    if (measured.exists(vector.n)) continue;
    if (NumLanes > 1 && vector.n != 256) continue;
    measured[vector.n] = 1;

    load_params(vector, 0, 16'h0100 + k);
    mem.pack(operand_addr(0), 32, vector.a);
    mem.pack(operand_addr(1), 32, vector.b);
    job = new(16'h0500 + k);
    void'(job.load(0, operand_addr(0)));
    void'(job.load(1, operand_addr(1)));
    submit(job);
    collect();

    // Timed job, operands resident and result left in a slot
    job = new(16'h0600 + k);
    void'(job.add(OpNtt, 2, 0));
    void'(job.add(OpNtt, 3, 1));
    void'(job.add(OpPmul, 4, 2, 3));
    void'(job.add(OpIntt, 5, 4));
    first_record   = record_cycles.size();
    doorbell_cycle = 0;
    submit(job);
    collect();
    if (record_cycles.size() <= first_record || doorbell_cycle == 0) begin
      ond_tb_report::check(0, $sformatf("n %0d: no doorbell or record write seen", vector.n));
      continue;
    end
    span = record_cycles[first_record] - doorbell_cycle;
    $display(
        "RESULT: target_multiply n = %0d: %0d cycles from doorbell to record, bound %0d (record says %0d)",
        vector.n, span, bound, last_record.cycles);
    ond_tb_report::check(span <= bound, $sformatf(
                         "n %0d multiply took %0d cycles, bound %0d", vector.n, span, bound));

    // The timed result must also be right
    job = new(16'h0700 + k);
    void'(job.store(5, result_addr(0)));
    submit(job);
    collect();
    compare_buffer(result_addr(0), 32, vector.c, $sformatf("n %0d: timed product", vector.n));
  end
endtask

// TARGET 2, BUTTERFLY BUSY RATIO
task test_target_busy();
  ond_tb_case vector;
  ond_tb_job job;
  u64_t span;
  real ratio;
  int unsigned first_record;
  if (NumLanes == 1) begin
    $display("INFO: target_busy measures the large build only");
    return;
  end
  foreach (cases[k]) begin
    if (vector == null && cases[k].log_n == MaxLogN) vector = cases[k];
  end
  setup_engine();
  load_params(vector, 0, 16'h0100);
  mem.pack(operand_addr(0), 32, vector.a);
  job = new(16'h0800);
  void'(job.load(0, operand_addr(0)));
  submit(job);
  collect();

  // Measured from the doorbell to the record, as every target is; the span
  // from the first lane issue is printed beside it
  job = new(16'h0801);
  void'(job.add(OpNtt, 1, 0));
  first_record = record_cycles.size();
  first_lane_cycle = 0;
  lane_cycles = 0;
  lane_count_en = 1;
  doorbell_cycle = 0;
  submit(job);
  collect();
  lane_count_en = 0;
  if (record_cycles.size() <= first_record || first_lane_cycle == 0 || doorbell_cycle == 0) begin
    ond_tb_report::check(0, "no doorbell, lane activity or record write seen");
  end else begin
    u64_t lane_span = record_cycles[first_record] - first_lane_cycle + 1;
    real  lane_ratio = real'(lane_cycles) / (real'(NumLanes) * real'(lane_span));
    span  = record_cycles[first_record] - doorbell_cycle;
    ratio = real'(lane_cycles) / (real'(NumLanes) * real'(span));
    $display(
        "RESULT: target_busy n = %0d: %0d lane-cycles in %0d cycles from doorbell to record, busy %0.2f%%, bound 95%% (from the first lane issue: %0d cycles, %0.2f%%)",
        vector.n, lane_cycles, span, 100.0 * ratio, lane_span, 100.0 * lane_ratio);
    ond_tb_report::check(ratio >= 0.95, $sformatf(
                         "busy ratio %0.4f from doorbell to record, below 0.95", ratio));
  end

  job = new(16'h0802);
  void'(job.store(1, result_addr(0), 32, DomainNtt, 0));
  submit(job);
  collect();
  compare_buffer(result_addr(0), 32, vector.a_hat, "timed transform");
endtask
