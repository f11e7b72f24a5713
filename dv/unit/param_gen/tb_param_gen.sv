// Unit test of the parameter generator against a lane model and modular arithmetic
module tb_param_gen;
  import ond_pkg::*;

  localparam int unsigned ForwardDelay = LaneLatency + 2;
  localparam int unsigned WatchdogCycles = 200000;

  logic         clk;
  logic         rst_n;
  logic         abort;
  logic         start;
  logic         set;
  param_block_t block;
  logic         busy;
  logic         done;
  logic         ok;
  lane_ctrl_t   lane_ctrl;
  lane_ctrl_t   lane_ctrl_check;
  operand_t     imm_x;
  operand_t     imm_y;
  operand_t     imm_w;
  coef_t        lane_p;
  coef_t        lane_p_inv_neg;
  logic         lane_valid;
  operand_t     lane_out0;
  tw_wr_t       tw_wr;
  logic         const_wr_valid;
  param_const_t const_wr;
  logic         set_validate;

  ond_param_gen u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .abort_i          (abort),
      .start_i          (start),
      .set_i            (set),
      .block_i          (block),
      .busy_o           (busy),
      .done_o           (done),
      .ok_o             (ok),
      .lane_ctrl_o      (lane_ctrl),
      .lane_ctrl_check_o(lane_ctrl_check),
      .imm_x_o          (imm_x),
      .imm_y_o          (imm_y),
      .imm_w_o          (imm_w),
      .lane_p_o         (lane_p),
      .lane_p_inv_neg_o (lane_p_inv_neg),
      .lane_valid_i     (lane_valid),
      .lane_out0_i      (lane_out0),
      .lane_out1_i      ('0),
      .tw_wr_o          (tw_wr),
      .const_wr_valid_o (const_wr_valid),
      .const_wr_o       (const_wr),
      .set_validate_o   (set_validate)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODULAR ARITHMETIC
  typedef longint unsigned u64;

  function automatic u64 mul_mod(u64 a, u64 b, u64 p);
    return (a * b) % p;
  endfunction

  function automatic u64 pow_mod(u64 base, u64 exponent, u64 p);
    u64 result;
    result = 1;
    base   = base % p;
    while (exponent != 0) begin
      if (exponent[0]) result = mul_mod(result, base, p);
      base = mul_mod(base, base, p);
      exponent = exponent >> 1;
    end
    return result;
  endfunction

  function automatic u64 to_mont(u64 x, u64 p);
    return (x << CoefWidth) % p;
  endfunction

  function automatic int unsigned reverse_bits(int unsigned x, int unsigned bits);
    int unsigned r;
    r = 0;
    for (int unsigned i = 0; i < bits; i++) begin
      r = (r << 1) | ((x >> i) & 1);
    end
    return r;
  endfunction

  // LANE MODEL
  u64 model_p;
  u64 model_r_inv;
  int unsigned flip_at;  // product number whose result is corrupted, 0 for none
  int unsigned product_count;
  logic [ForwardDelay-1:0] valid_pipe;
  coef_t value_pipe[ForwardDelay];
  int unsigned residue_errors;

  logic clear_counts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear_counts) begin
      valid_pipe     <= '0;
      product_count  <= 0;
      residue_errors <= 0;
    end else begin
      valid_pipe <= {valid_pipe[ForwardDelay-2:0], lane_ctrl.valid};
      for (int i = ForwardDelay - 1; i > 0; i--) value_pipe[i] <= value_pipe[i-1];
      if (lane_ctrl.valid) begin
        u64 product;
        product =
            mul_mod(mul_mod(u64'(imm_w.value), u64'(imm_y.value), model_p), model_r_inv, model_p);
        product_count <= product_count + 1;
        if (product_count + 1 == flip_at) product = product ^ 64'h4;
        value_pipe[0] <= coef_t'(product);
        if (u64'(imm_y.residue) != u64'(imm_y.value) % 127 || u64'(imm_w.residue) != u64'(imm_w.value) % 127) begin
          residue_errors <= residue_errors + 1;
        end
        if (lane_ctrl != lane_ctrl_check || lane_ctrl.mode != LaneMul) begin
          residue_errors <= residue_errors + 1;
        end
      end
    end
  end

  assign lane_valid = valid_pipe[ForwardDelay-1];
  assign lane_out0  = '{value: value_pipe[ForwardDelay-1], residue: '0, poison: 1'b0};

  // TWIDDLE STORE MODEL
  coef_t table_model[NumSets][TableEntries];
  logic written[NumSets][TableEntries];
  int unsigned write_count;

  always_ff @(posedge clk) begin
    if (clear_counts) begin
      write_count <= 0;
      for (int s = 0; s < NumSets; s++)
      for (int k = 0; k < TableEntries; k++) written[s][k] <= 1'b0;
    end else if (tw_wr.valid) begin
      table_model[tw_wr.set][tw_wr.index] <= tw_wr.value;
      written[tw_wr.set][tw_wr.index] <= 1'b1;
      write_count <= write_count + 1;
    end
  end

  // CHECKS
  int unsigned last_cycles;  // of the last complete run
  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s", what);
    end
  endtask

  task automatic run(input u64 p, input u64 psi, input int unsigned log_n, input u64 p_inv_neg,
                     input logic target_set, input bit expect_ok, input int unsigned flip,
                     input string name);
    int unsigned n;
    int unsigned cycles;
    u64 r_mod;
    u64 n_inv;
    u64 psi_inv;
    u64 omega_inv;
    int unsigned mismatches;
    bit saw_validate;
    bit ok_seen;
    n = 1 << log_n;
    model_p = p;
    r_mod = (u64'(1) << CoefWidth) % p;
    model_r_inv = pow_mod(r_mod, p - 2, p);
    flip_at = flip;
    clear_counts <= 1'b1;
    @(posedge clk);
    clear_counts <= 1'b0;
    block <= '{
        p: raw_t'(p),
        psi: raw_t'(psi),
        log_n: raw_t'(log_n),
        p_inv_neg: raw_t'(p_inv_neg)
    };
    set <= target_set;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    cycles = 0;
    saw_validate = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycles++;
      if (set_validate) saw_validate = 1'b1;
      if (cycles > WatchdogCycles) $fatal(1, "watchdog: %s", name);
    end
    ok_seen = ok;
    if (set_validate) saw_validate = 1'b1;
    @(posedge clk);
    if (set_validate) saw_validate = 1'b1;
    last_cycles = cycles;
    $display("%s: p=%0d n=%0d done after %0d cycles ok=%0b", name, p, n, cycles, ok_seen);
    check(ok_seen == expect_ok, {name, ": ok flag"});
    check(saw_validate == expect_ok, {name, ": set validated only on success"});
    check(residue_errors == 0, {name, ": lane operands carry their residues and one control"});
    if (expect_ok) begin
      psi_inv = pow_mod(psi, 2 * n - 1, p);
      omega_inv = mul_mod(psi_inv, psi_inv, p);
      n_inv = pow_mod(n, p - 2, p);
      mismatches = 0;
      for (int unsigned k = 0; k < n; k++) begin
        if (!written[target_set][k] || u64'(table_model[target_set][k]) != to_mont(
                pow_mod(psi, reverse_bits(k, log_n), p), p
            ))
          mismatches++;
      end
      for (int unsigned k = 0; k < n / 2; k++) begin
        if (!written[target_set][n+k] || u64'(table_model[target_set][n+k]) != to_mont(
                pow_mod(omega_inv, reverse_bits(k, log_n - 1), p), p
            ))
          mismatches++;
      end
      for (int unsigned k = 0; k < n; k++) begin
        if (!written[target_set][n+n/2+k] || u64'(table_model[target_set][n+n/2+k]) != to_mont(
                mul_mod(pow_mod(psi_inv, k, p), n_inv, p), p
            ))
          mismatches++;
      end
      check(mismatches == 0, $sformatf("%s: %0d table words wrong", name, mismatches));
      check(write_count == 5 * n / 2, $sformatf("%s: %0d table writes", name, write_count));
      check(
          u64'(const_wr.p) == p && u64'(const_wr.p_inv_neg) == p_inv_neg
            && u64'(const_wr.r2) == mul_mod(
          r_mod, r_mod, p) && u64'(const_wr.n_inv) == to_mont(n_inv, p
          ) && const_wr.log_n == log_n_t'(log_n), {name, ": constants"});
      check(cycles < 4 * n + 1000, $sformatf("%s: generation took %0d cycles", name, cycles));
    end
  endtask

  // Abort after a given number of cycles, held for a few cycles as the
  // sequencer holds it through recovery
  task automatic run_abort(input u64 p, input u64 psi, input int unsigned log_n,
                           input u64 p_inv_neg, input logic target_set, input int unsigned abort_at,
                           input string name);
    int unsigned early_done;
    int unsigned late_events;
    model_p = p;
    model_r_inv = pow_mod((u64'(1) << CoefWidth) % p, p - 2, p);
    flip_at = 0;
    clear_counts <= 1'b1;
    @(posedge clk);
    clear_counts <= 1'b0;
    block <= '{
        p: raw_t'(p),
        psi: raw_t'(psi),
        log_n: raw_t'(log_n),
        p_inv_neg: raw_t'(p_inv_neg)
    };
    set <= target_set;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    early_done = 0;
    for (int unsigned cycle = 1; cycle < abort_at; cycle++) begin
      @(posedge clk);
      if (done || set_validate) early_done++;
    end
    check(early_done == 0 && busy, {name, ": still generating when the abort comes"});

    abort <= 1'b1;
    late_events = 0;
    @(posedge clk);
    #1;
    check(!busy, {name, ": idle one cycle after the abort"});
    repeat (3) begin
      if (busy || done || set_validate || const_wr_valid || tw_wr.valid) late_events++;
      @(posedge clk);
      #1;
    end
    abort <= 1'b0;
    repeat (ForwardDelay + 20) begin
      if (busy || done || set_validate || const_wr_valid || tw_wr.valid || lane_ctrl.valid) begin
        late_events++;
      end
      @(posedge clk);
      #1;
    end
    check(
        late_events == 0, $sformatf(
        "%s: %0d cycles with activity, a result or a table write after the abort", name, late_events
        ));
  endtask

  initial begin
    u64 p;
    u64 psi;
    u64 p_inv_neg;
    passed = 0;
    failed = 0;
    start = 1'b0;
    abort = 1'b0;
    set = 1'b0;
    block = '0;
    flip_at = 0;
    clear_counts = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(!busy && !done && !const_wr_valid && !set_validate && !tw_wr.valid && !lane_ctrl.valid,
          "no strobe or valid output in reset");
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (CoefWidth == 24) begin
      run(16770049, 5885764, 8, 15721471, 1'b0, 1'b1, 0, "limit_n256");
      run(16770049, 12355684, 9, 15721471, 1'b1, 1'b1, 0, "limit_n512");
      run(12289, 10302, 9, 12287, 1'b0, 1'b1, 0, "small_prime_n512");
      p = 12289;
      p_inv_neg = 12287;
      psi = 10302;
    end else begin
      run(2147483137, 365034239, 8, 2013003263, 1'b0, 1'b1, 0, "limit_n256");
      run(2147473409, 383167813, 10, 2042615807, 1'b1, 1'b1, 0, "limit_n1024");
      run(12289, 3400, 8, 1996500991, 1'b0, 1'b1, 0, "small_prime_n256");
      p = 12289;
      p_inv_neg = 1996500991;
      psi = 1945;
      run(p, psi, 10, p_inv_neg, 1'b1, 1'b1, 0, "small_prime_n1024");
      psi = 10302;
    end

    // Aborts on n = 512 with p = 12289, then a clean run on the same set
    run(p, psi, 9, p_inv_neg, 1'b1, 1'b1, 0, "before_abort");
    run_abort(p, psi, 9, p_inv_neg, 1'b1, 20, "abort_in_checks");
    run_abort(p, psi, 9, p_inv_neg, 1'b1, 900, "abort_in_tables");
    run_abort(p, psi, 9, p_inv_neg, 1'b1, last_cycles - 1, "abort_at_finish");
    run(p, psi, 9, p_inv_neg, 1'b1, 1'b1, 0, "after_abort");

    // Negative cases on n = 512 with p = 12289
    run(p + 1, psi, 9, p_inv_neg, 1'b0, 1'b0, 0, "even_modulus");
    run(p, psi, 11, p_inv_neg, 1'b0, 1'b0, 0, "log_n_out_of_range");
    run(7681, 62, 9, p_inv_neg, 1'b0, 1'b0, 0, "modulus_not_1_mod_2n");
    run(p, pow_mod(psi, 2, p), 9, p_inv_neg, 1'b0, 1'b0, 0, "psi_not_primitive");
    run(p, psi, 9, p_inv_neg ^ 2, 1'b0, 1'b0, 0, "wrong_montgomery_constant");
    run(p, psi, 9, p_inv_neg, 1'b0, 1'b0, 40, "lane_flip_in_f_chain");
    run(p, psi, 9, p_inv_neg, 1'b0, 1'b0, 700, "lane_flip_in_w_chain");
    run(p, psi, 9, p_inv_neg, 1'b0, 1'b0, 1200, "lane_flip_in_p_chain");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "param_gen unit test failed");
    $finish;
  end

endmodule
