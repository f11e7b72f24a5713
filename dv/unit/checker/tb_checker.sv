// Unit test of the fault checker against an independent polynomial model
module tb_checker;
  import ond_pkg::*;

  localparam int unsigned TimeoutCycles = 2000000;
  localparam int unsigned MaxLatency = 40;
  localparam int unsigned TableLatency = 3;
  localparam int unsigned Seed = 1;

  typedef longint unsigned u64_t;

  typedef struct packed {
    chk_tap_t                tap;
    operand_t [NumLanes-1:0] data0;
    operand_t [NumLanes-1:0] data1;
  } beat_t;

  // CLOCK, RESET AND COUNTERS
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "timeout after %0d cycles", TimeoutCycles);
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) begin
        $display("FAIL %s (cycle %0d)", what, cycle);
      end
    end
  endfunction

  // DEVICE UNDER TEST
  logic                            entropy_valid;
  logic                            entropy_ready;
  logic                            entropy_wait;
  logic                            entropy_hold;
  logic         [EntropyWidth-1:0] entropy_data;
  logic                            cmd_valid;
  logic                            cmd_ready;
  chk_cmd_t                        cmd;
  logic                            idle;
  logic                            set;
  coef_t                           p_port;
  coef_t                           p_inv_neg_port;
  log_n_t                          log_n_port;
  logic                            tw_rd_valid;
  logic                            tw_rd_ready;
  logic                            tw_rd_set;
  table_index_t                    tw_rd_index;
  logic                            tw_rd_data_valid;
  operand_t                        tw_rd_data;
  chk_tap_t                        tap_rd;
  operand_t     [    NumLanes-1:0] tap_rd_data0;
  operand_t     [    NumLanes-1:0] tap_rd_data1;
  chk_tap_t                        tap_wr;
  operand_t     [    NumLanes-1:0] tap_wr_data0;
  operand_t     [    NumLanes-1:0] tap_wr_data1;
  logic         [             5:0] det;
  logic                            abort;
  detector_e                       detector;
  logic                            clear;
  logic                            job_active;
  logic                            idle_fault;

  ond_checker u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .entropy_valid_i   (entropy_valid),
      .entropy_ready_o   (entropy_ready),
      .entropy_wait_o    (entropy_wait),
      .entropy_data_i    (entropy_data),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .idle_o            (idle),
      .set_i             (set),
      .p_i               (p_port),
      .p_inv_neg_i       (p_inv_neg_port),
      .log_n_i           (log_n_port),
      .tw_rd_valid_o     (tw_rd_valid),
      .tw_rd_ready_i     (tw_rd_ready),
      .tw_rd_set_o       (tw_rd_set),
      .tw_rd_index_o     (tw_rd_index),
      .tw_rd_data_valid_i(tw_rd_data_valid),
      .tw_rd_data_i      (tw_rd_data),
      .tap_rd_i          (tap_rd),
      .tap_rd_data0_i    (tap_rd_data0),
      .tap_rd_data1_i    (tap_rd_data1),
      .tap_wr_i          (tap_wr),
      .tap_wr_data0_i    (tap_wr_data0),
      .tap_wr_data1_i    (tap_wr_data1),
      .det_scratch_ecc_i (det[0]),
      .det_twiddle_ecc_i (det[1]),
      .det_residue_i     (det[2]),
      .det_counter_i     (det[3]),
      .det_parity_i      (det[4]),
      .det_dma_i         (det[5]),
      .job_active_i      (job_active),
      .abort_o           (abort),
      .detector_o        (detector),
      .idle_fault_o      (idle_fault),
      .clear_i           (clear)
  );

  // MODULAR ARITHMETIC MODEL
  u64_t p;
  int   n;
  int   log_n;
  u64_t psi;
  u64_t r_normal;
  int   secret;

  function automatic u64_t mul_mod(u64_t a, u64_t b);
    return (a * b) % p;
  endfunction

  function automatic u64_t add_mod(u64_t a, u64_t b);
    return (a + b) % p;
  endfunction

  function automatic u64_t sub_mod(u64_t a, u64_t b);
    return (a + p - b) % p;
  endfunction

  function automatic u64_t pow_mod(u64_t base, u64_t exponent);
    u64_t result;
    u64_t square;
    result = 1;
    square = base % p;
    while (exponent != 0) begin
      if (exponent[0]) begin
        result = mul_mod(result, square);
      end
      square   = mul_mod(square, square);
      exponent = exponent >> 1;
    end
    return result;
  endfunction

  function automatic u64_t to_mont(u64_t value);
    return (value << CoefWidth) % p;
  endfunction

  function automatic int reverse_bits(int value, int width);
    int result;
    result = 0;
    for (int index = 0; index < width; index++) begin
      result = (result << 1) | ((value >> index) & 1);
    end
    return result;
  endfunction

  // Value of a polynomial (normal form coefficients) at x
  function automatic u64_t evaluate(u64_t coefs[], u64_t x);
    u64_t acc;
    acc = 0;
    for (int index = n - 1; index >= 0; index--) begin
      acc = add_mod(mul_mod(acc, x), coefs[index]);
    end
    return acc;
  endfunction

  // Schoolbook product mod x^n + 1
  function automatic void negacyclic(u64_t a[], u64_t b[], ref u64_t c[]);
    c = new[n];
    for (int index = 0; index < n; index++) begin
      c[index] = 0;
    end
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        if (i + j < n) begin
          c[i+j] = add_mod(c[i+j], mul_mod(a[i], b[j]));
        end else begin
          c[i+j-n] = sub_mod(c[i+j-n], mul_mod(a[i], b[j]));
        end
      end
    end
  endfunction

  function automatic void random_poly(ref u64_t coefs[]);
    coefs = new[n];
    for (int index = 0; index < n; index++) begin
      coefs[index] = {$urandom(), $urandom()} % p;
    end
  endfunction

  // Sets up p, n, psi and -p^-1 mod R for one prime
  function automatic void choose_params(u64_t prime, int log_size);
    u64_t inverse;
    u64_t r_mask;
    p = prime;
    log_n = log_size;
    n = 1 << log_size;
    psi = 0;
    for (u64_t generator = 2; generator < 1000 && psi == 0; generator++) begin
      u64_t candidate;
      candidate = pow_mod(generator, (p - 1) / (2 * n));
      if (pow_mod(candidate, u64_t'(n)) == p - 1) begin
        psi = candidate;
      end
    end
    r_mask  = (u64_t'(1) << CoefWidth) - 1;
    inverse = p;
    for (int step = 0; step < 6; step++) begin
      inverse = (inverse * (2 - p * inverse)) & r_mask;
    end
    p_port = coef_t'(p);
    p_inv_neg_port = coef_t'(((u64_t'(1) << CoefWidth) - inverse) & r_mask);
    log_n_port = log_n_t'(log_size);
  endfunction

  // TWIDDLE STORE MODEL
  u64_t twiddle_f[MaxN];
  u64_t table_pipe_value[TableLatency];
  bit table_pipe_valid[TableLatency];
  int table_reads;

  function automatic void build_table();
    for (int index = 0; index < n; index++) begin
      twiddle_f[index] = to_mont(pow_mod(psi, u64_t'(reverse_bits(index, log_n))));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_rd_ready      <= 1'b0;
      tw_rd_data_valid <= 1'b0;
      tw_rd_data       <= '0;
      for (int stage = 0; stage < TableLatency; stage++) begin
        table_pipe_valid[stage] = 1'b0;
      end
    end else begin
      tw_rd_data_valid   <= table_pipe_valid[TableLatency-1];
      tw_rd_data.value   <= coef_t'(table_pipe_value[TableLatency-1]);
      tw_rd_data.residue <= residue_t'(table_pipe_value[TableLatency-1] % 127);
      tw_rd_data.poison  <= 1'b0;
      for (int stage = TableLatency - 1; stage > 0; stage--) begin
        table_pipe_valid[stage] = table_pipe_valid[stage-1];
        table_pipe_value[stage] = table_pipe_value[stage-1];
      end
      table_pipe_valid[0] = tw_rd_valid && tw_rd_ready;
      if (tw_rd_valid && tw_rd_ready) begin
        table_reads++;
        if (int'(tw_rd_index) >= n || tw_rd_set != set) begin
          failed++;
          $display("FAIL table read outside F: index %0d set %0d", tw_rd_index, tw_rd_set);
        end
        table_pipe_value[0] = twiddle_f[int'(tw_rd_index)%n];
      end
      tw_rd_ready <= ($urandom() % 8) != 0;
    end
  end

  // ENTROPY MODEL
  int unsigned entropy_taken[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entropy_valid <= 1'b0;
      entropy_data  <= '0;
    end else begin
      if (entropy_valid && entropy_ready) begin
        entropy_taken.push_back(entropy_data);
        entropy_valid <= 1'b0;
      end else if (!entropy_valid && !entropy_hold && ($urandom() % 4) == 0) begin
        entropy_valid <= 1'b1;
        entropy_data  <= $urandom();
      end
    end
  end

  // OUTPUT MONITORS
  int idle_faults;
  int entropy_wait_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (idle_fault) begin
        idle_faults++;
      end
      if (entropy_wait) begin
        entropy_wait_cycles++;
        if (entropy_valid) begin
          failed++;
          $display("FAIL entropy wait with a word offered (cycle %0d)", cycle);
        end
      end
    end
  end

  // TAP DRIVERS
  beat_t read_beats[$];
  beat_t write_beats[$];
  int    read_last_cycle;
  int    write_last_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_rd       <= '0;
      tap_rd_data0 <= '0;
      tap_rd_data1 <= '0;
      tap_wr       <= '0;
      tap_wr_data0 <= '0;
      tap_wr_data1 <= '0;
    end else begin
      beat_t beat;
      if (read_beats.size() != 0) begin
        beat = read_beats.pop_front();
        if (beat.tap.last) begin
          read_last_cycle <= cycle;
        end
      end else begin
        beat = '0;
      end
      tap_rd       <= beat.tap;
      tap_rd_data0 <= beat.data0;
      tap_rd_data1 <= beat.data1;
      if (write_beats.size() != 0) begin
        beat = write_beats.pop_front();
        if (beat.tap.last) begin
          write_last_cycle <= cycle;
        end
      end else begin
        beat = '0;
      end
      tap_wr       <= beat.tap;
      tap_wr_data0 <= beat.data0;
      tap_wr_data1 <= beat.data1;
    end
  end

  function automatic operand_t operand(u64_t value);
    operand_t result;
    result.value   = coef_t'(value);
    result.residue = residue_t'(value % 127);
    result.poison  = 1'b0;
    return result;
  endfunction

  function automatic void push_beat(tap_port_e port, beat_t beat);
    if (port == TapPortRead) begin
      read_beats.push_back(beat);
    end else begin
      write_beats.push_back(beat);
    end
  endfunction

  // Natural order, B Montgomery-form coefficients a cycle. Halves without a
  // stream carry junk, and gaps are idle cycles in between.
  function automatic void push_natural(tap_port_e port, u64_t half0[], u64_t half1[], bit use0,
                                       bit use1, int gap_percent);
    int groups;
    groups = n / NumLanes;
    for (int group = 0; group < groups; group++) begin
      beat_t beat;
      while (gap_percent != 0 && ($urandom() % 100) < gap_percent) begin
        push_beat(port, '0);
      end
      beat = '0;
      beat.tap.kind = TapNatural;
      beat.tap.last = (group == groups - 1);
      for (int lane = 0; lane < NumLanes; lane++) begin
        int position;
        position = group * NumLanes + lane;
        beat.tap.lane_en[lane] = 1'b1;
        beat.tap.pos0[lane]    = pos_t'(position);
        beat.tap.pos1[lane]    = pos_t'(position);
        beat.data0[lane] = operand(use0 ? half0[position] : {$urandom(), $urandom()} % p);
        beat.data1[lane] = operand(use1 ? half1[position] : {$urandom(), $urandom()} % p);
      end
      push_beat(port, beat);
    end
  endfunction

  // First forward layer: data 0 at j, data 1 at j + n/2
  function automatic void push_layer(tap_port_e port, u64_t values[], int gap_percent);
    int groups;
    groups = n / (2 * NumLanes);
    for (int group = 0; group < groups; group++) begin
      beat_t beat;
      while (gap_percent != 0 && ($urandom() % 100) < gap_percent) begin
        push_beat(port, '0);
      end
      beat = '0;
      beat.tap.kind = TapLayer;
      beat.tap.last = (group == groups - 1);
      for (int lane = 0; lane < NumLanes; lane++) begin
        int position;
        position = group * NumLanes + lane;
        beat.tap.lane_en[lane] = 1'b1;
        beat.tap.pos0[lane]    = pos_t'(position);
        beat.tap.pos1[lane]    = pos_t'(position + n / 2);
        beat.data0[lane] = operand(values[position]);
        beat.data1[lane] = operand(values[position+n/2]);
      end
      push_beat(port, beat);
    end
  endfunction

  // Last forward layer: butterfly m on positions 2m and 2m + 1
  function automatic void push_pairs(tap_port_e port, u64_t values[]);
    int groups;
    groups = n / (2 * NumLanes);
    for (int group = 0; group < groups; group++) begin
      beat_t beat;
      beat = '0;
      beat.tap.kind = TapCapture;
      beat.tap.last = (group == groups - 1);
      for (int lane = 0; lane < NumLanes; lane++) begin
        int butterfly;
        butterfly = group * NumLanes + lane;
        beat.tap.lane_en[lane] = 1'b1;
        beat.tap.pos0[lane]    = pos_t'(2 * butterfly);
        beat.tap.pos1[lane]    = pos_t'(2 * butterfly + 1);
        beat.data0[lane] = operand(values[2*butterfly]);
        beat.data1[lane] = operand(values[2*butterfly+1]);
      end
      push_beat(port, beat);
    end
  endfunction

  // A STORE pass over an NTT slot: values on data 0 at pos0, in natural or
  // bit-reversed order, junk on data 1
  function automatic void push_store_capture(u64_t values[], bit reversed);
    int groups;
    groups = n / NumLanes;
    for (int group = 0; group < groups; group++) begin
      beat_t beat;
      beat = '0;
      beat.tap.kind = TapCapture;
      beat.tap.last = (group == groups - 1);
      for (int lane = 0; lane < NumLanes; lane++) begin
        int position;
        position = group * NumLanes + lane;
        if (reversed) begin
          position = reverse_bits(position, log_n);
        end
        beat.tap.lane_en[lane] = 1'b1;
        beat.tap.pos0[lane]    = pos_t'(position);
        beat.tap.pos1[lane]    = pos_t'($urandom() % n);
        beat.data0[lane]       = operand(values[position]);
        beat.data1[lane]       = operand({$urandom(), $urandom()} % p);
      end
      push_beat(TapPortWrite, beat);
    end
  endfunction

  function automatic void to_mont_poly(u64_t normal[], ref u64_t mont[]);
    mont = new[n];
    for (int index = 0; index < n; index++) begin
      mont[index] = to_mont(normal[index]);
    end
  endfunction

  // NTT-domain slot image: random everywhere but position brv(t), which holds value
  function automatic void ntt_image(u64_t value, ref u64_t mont[]);
    mont = new[n];
    for (int index = 0; index < n; index++) begin
      mont[index] = {$urandom(), $urandom()} % p;
    end
    mont[reverse_bits(secret, log_n)] = to_mont(value);
  endfunction

  // SEQUENCER SIDE
  int starts;

  task automatic send(chk_op_e op, tap_port_e port, logic [1:0] halves, int dst, int a, int b);
    cmd_valid  <= 1'b1;
    cmd.op     <= op;
    cmd.port   <= port;
    cmd.halves <= halves;
    cmd.dst    <= slot_id_t'(dst);
    cmd.a      <= slot_id_t'(a);
    cmd.b      <= slot_id_t'(b);
    @(posedge clk);
    while (!cmd_ready) begin
      @(posedge clk);
    end
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_idle(int limit, string what);
    int waited;
    waited = 0;
    @(posedge clk);
    while (!idle && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(idle, $sformatf("%s: checker idle within %0d cycles", what, limit));
  endtask

  task automatic wait_taps();
    while (read_beats.size() != 0 || write_beats.size() != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic start_job();
    int sent;
    send(ChkStart, TapPortRead, 2'b00, 0, 0, 0);
    sent = cycle;
    wait_idle(400, "job start");
    if (starts == 0) begin
      $display("job start: idle %0d cycles after ChkStart", cycle - sent);
    end
    secret = int'(entropy_taken[starts] & ((1 << log_n) - 1));
    starts++;
    r_normal = pow_mod(psi, u64_t'(2 * secret + 1));
  endtask

  task automatic end_job(bit expect_abort, detector_e expect_code, string what);
    send(ChkEnd, TapPortRead, 2'b00, 0, 0, 0);
    wait_idle(200, what);
    check(abort == expect_abort, $sformatf("%s: abort %0d expected %0d", what, abort, expect_abort
          ));
    if (expect_abort) begin
      check(detector == expect_code, $sformatf(
            "%s: detector %0d expected %0d", what, detector, expect_code));
    end
    if (abort) begin
      @(posedge clk);
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
      @(posedge clk);
      check(!abort && detector == DetNone, $sformatf("%s: clear drops abort", what));
    end
  endtask

  // Cycles from the last tapped beat to idle, or to abort when one is due
  task automatic measure(tap_port_e port, bit expect_abort, string what);
    int done_cycle;
    int last_cycle;
    wait_taps();
    @(posedge clk);
    while (!(expect_abort ? abort : idle) && cycle < TimeoutCycles) begin
      @(posedge clk);
    end
    done_cycle = cycle;
    last_cycle = (port == TapPortRead) ? read_last_cycle : write_last_cycle;
    $display("%s: %0d cycles from last tap to %s", what, done_cycle - last_cycle,
             expect_abort ? "abort" : "idle");
    check(done_cycle - last_cycle <= MaxLatency, $sformatf(
          "%s: latency %0d", what, done_cycle - last_cycle));
  endtask

  // JOBS
  u64_t poly_a[];
  u64_t poly_b[];
  u64_t poly_c[];
  u64_t mont_a[];
  u64_t mont_b[];
  u64_t mont_c[];
  u64_t image [];

  // Evaluations on both ports and the first layer, checked through captures
  task automatic job_eval_capture();
    u64_t  value_a;
    u64_t  value_b;
    u64_t  value_c;
    string name;
    name = $sformatf("p=%0d n=%0d eval/capture", p, n);
    start_job();
    random_poly(poly_a);
    random_poly(poly_b);
    random_poly(poly_c);
    to_mont_poly(poly_a, mont_a);
    to_mont_poly(poly_b, mont_b);
    to_mont_poly(poly_c, mont_c);
    value_a = evaluate(poly_a, r_normal);
    value_b = evaluate(poly_b, r_normal);
    value_c = evaluate(poly_c, r_normal);

    // natural streams on both ports at once, one of them with gaps
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    send(ChkEval, TapPortWrite, 2'b10, 0, 2, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 20);
    push_natural(TapPortWrite, mont_c, mont_c, 1'b0, 1'b1, 0);
    wait_taps();

    // first layer on the write port
    send(ChkEval, TapPortWrite, 2'b11, 0, 1, 0);
    push_layer(TapPortWrite, mont_b, 0);

    // shadows against NTT images: pairs, natural half 1, pairs on read
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 0, 0);
    ntt_image(value_a, image);
    push_pairs(TapPortWrite, image);
    measure(TapPortWrite, 1'b0, {name, " capture compare"});
    send(ChkCompareCapture, TapPortRead, 2'b10, 0, 1, 0);
    ntt_image(value_b, image);
    push_natural(TapPortRead, image, image, 1'b0, 1'b1, 0);
    wait_taps();
    send(ChkCompareCapture, TapPortRead, 2'b11, 0, 2, 0);
    ntt_image(value_c, image);
    push_pairs(TapPortRead, image);

    // a full queue of four streams on one port holds off the next command,
    // then the four run back to back with no idle cycle between them
    send(ChkEval, TapPortRead, 2'b01, 0, 2, 0);
    send(ChkEval, TapPortRead, 2'b01, 0, 3, 0);
    send(ChkEval, TapPortRead, 2'b01, 0, 4, 0);
    send(ChkEval, TapPortRead, 2'b01, 0, 5, 0);
    @(posedge clk);
    check(!cmd_ready, {name, ": full stream queue holds off commands"});
    push_natural(TapPortRead, mont_c, mont_c, 1'b1, 1'b0, 0);
    push_natural(TapPortRead, mont_b, mont_b, 1'b1, 1'b0, 0);
    push_natural(TapPortRead, mont_c, mont_c, 1'b1, 1'b0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 2, 0);
    ntt_image(value_c, image);
    push_pairs(TapPortWrite, image);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 3, 0);
    ntt_image(value_b, image);
    push_pairs(TapPortWrite, image);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 4, 0);
    ntt_image(value_c, image);
    push_pairs(TapPortWrite, image);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 5, 0);
    ntt_image(value_a, image);
    push_pairs(TapPortWrite, image);
    wait_taps();

    // the same A again as a clean compare, measured
    send(ChkCompareEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    measure(TapPortRead, 1'b0, {name, " clean compare"});
    check(!abort, {name, ": no abort on clean streams"});
    end_job(1'b0, DetNone, name);
  endtask

  // Two sources on one port, shadow arithmetic, product against the
  // schoolbook negacyclic product
  task automatic job_arithmetic();
    u64_t  value_a;
    u64_t  value_b;
    u64_t  value_c;
    u64_t  expected;
    string name;
    name = $sformatf("p=%0d n=%0d arithmetic", p, n);
    start_job();
    random_poly(poly_a);
    random_poly(poly_b);
    random_poly(poly_c);
    to_mont_poly(poly_a, mont_a);
    to_mont_poly(poly_b, mont_b);
    to_mont_poly(poly_c, mont_c);
    value_a = evaluate(poly_a, r_normal);
    value_b = evaluate(poly_b, r_normal);
    value_c = evaluate(poly_c, r_normal);

    // A and B read together, then C
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    send(ChkEval, TapPortRead, 2'b10, 0, 1, 0);
    push_natural(TapPortRead, mont_a, mont_b, 1'b1, 1'b1, 0);
    wait_taps();
    send(ChkEval, TapPortWrite, 2'b01, 0, 2, 0);
    push_natural(TapPortWrite, mont_c, mont_c, 1'b1, 1'b0, 0);

    send(ChkAdd, TapPortRead, 2'b00, 3, 0, 1);  // 3 = a + b
    send(ChkSub, TapPortRead, 2'b00, 4, 0, 1);  // 4 = a - b
    send(ChkCopy, TapPortRead, 2'b00, 5, 2, 0);  // 5 = c
    send(ChkMac, TapPortRead, 2'b00, 5, 3, 4);  // 5 = c + (a + b)(a - b)
    send(ChkMul, TapPortRead, 2'b00, 2, 0, 1);  // 2 = a b

    // slot 0 is evaluated again only after the product has read it, while
    // half 1 of the same port checks slot 4 through a capture
    random_poly(poly_c);
    to_mont_poly(poly_c, mont_c);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    send(ChkCompareCapture, TapPortRead, 2'b10, 0, 4, 0);
    ntt_image(sub_mod(value_a, value_b), image);
    push_natural(TapPortRead, mont_c, image, 1'b1, 1'b1, 0);

    expected = add_mod(value_c, mul_mod(add_mod(value_a, value_b), sub_mod(value_a, value_b)));
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 5, 0);
    ntt_image(expected, image);
    push_pairs(TapPortWrite, image);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 4, 0);
    ntt_image(sub_mod(value_a, value_b), image);
    push_pairs(TapPortWrite, image);
    wait_taps();

    negacyclic(poly_a, poly_b, poly_c);
    to_mont_poly(poly_c, mont_c);
    send(ChkCompareEval, TapPortWrite, 2'b01, 0, 2, 0);
    push_natural(TapPortWrite, mont_c, mont_c, 1'b1, 1'b0, 0);
    measure(TapPortWrite, 1'b0, {name, " product compare"});
    end_job(1'b0, DetNone, name);
  endtask

  // Streams of two commands on one port, both queued before the first pass.
  // Their halves do not overlap, yet each must bind to its own pass.
  task automatic job_queued_passes();
    string name;
    name = $sformatf("p=%0d n=%0d queued passes", p, n);
    start_job();
    random_poly(poly_a);
    random_poly(poly_b);
    to_mont_poly(poly_a, mont_a);
    to_mont_poly(poly_b, mont_b);

    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    send(ChkCopy, TapPortRead, 2'b00, 1, 0, 0);  // 1 = a
    send(ChkEval, TapPortRead, 2'b10, 0, 2, 0);
    push_natural(TapPortRead, mont_a, mont_b, 1'b1, 1'b0, 0);
    push_natural(TapPortRead, mont_a, mont_b, 1'b0, 1'b1, 0);
    wait_taps();

    send(ChkCompareEval, TapPortWrite, 2'b01, 0, 1, 0);
    push_natural(TapPortWrite, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkCompareEval, TapPortWrite, 2'b01, 0, 2, 0);
    push_natural(TapPortWrite, mont_b, mont_b, 1'b1, 1'b0, 0);
    measure(TapPortWrite, 1'b0, {name, " compare"});
    end_job(1'b0, DetNone, name);
  endtask

  // One wrong coefficient, a wrong capture, a capture elsewhere, poison
  task automatic job_faults();
    u64_t value_a;
    int position;
    string name;
    name = $sformatf("p=%0d n=%0d faults", p, n);

    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    position = $urandom() % n;
    mont_a[position] = (mont_a[position] + 1 + u64_t'($urandom()) % (p - 1)) % p;
    send(ChkCompareEval, TapPortWrite, 2'b01, 0, 0, 0);
    push_natural(TapPortWrite, mont_a, mont_a, 1'b1, 1'b0, 0);
    measure(TapPortWrite, 1'b1, {name, " corrupted coefficient"});
    end_job(1'b1, DetCheck, {name, " corrupted coefficient"});

    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    value_a = evaluate(poly_a, r_normal);
    send(ChkEval, TapPortWrite, 2'b11, 0, 1, 0);
    push_layer(TapPortWrite, mont_a, 10);
    ntt_image(value_a, image);
    position = (reverse_bits(secret, log_n) + 1 + $urandom() % (n - 1)) % n;
    image[position] = (image[position] + 1) % p;
    send(ChkCompareCapture, TapPortRead, 2'b11, 0, 1, 0);
    push_pairs(TapPortRead, image);
    wait_taps();
    wait_idle(100, {name, " change away from brv(t)"});
    check(!abort, {name, ": change away from brv(t) passes"});
    position = reverse_bits(secret, log_n);
    image[position] = (image[position] + 1) % p;
    send(ChkCompareCapture, TapPortRead, 2'b11, 0, 1, 0);
    push_pairs(TapPortRead, image);
    measure(TapPortRead, 1'b1, {name, " corrupted capture"});
    end_job(1'b1, DetCheck, {name, " corrupted capture"});

    // a poisoned coefficient alone, then with a detector in the same cycle
    for (int with_detector = 0; with_detector < 2; with_detector++) begin
      start_job();
      random_poly(poly_a);
      to_mont_poly(poly_a, mont_a);
      if (with_detector == 0) begin
        send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
        push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
        read_beats[5].data0[0].poison = 1'b1;
        read_beats[6].data1[0].poison = 1'b1;  // half without a stream
      end else begin
        send(ChkEval, TapPortRead, 2'b10, 0, 0, 0);
        push_natural(TapPortRead, mont_a, mont_a, 1'b0, 1'b1, 0);
        read_beats[5].data1[NumLanes-1].poison = 1'b1;
      end
      if (with_detector != 0) begin
        while (read_beats.size() > n / NumLanes - 5) begin
          @(posedge clk);
        end
        det[0] <= 1'b1;
        @(posedge clk);
        det[0] <= 1'b0;
      end
      wait_taps();
      wait_idle(100, {name, " poison"});
      end_job(1'b1, (with_detector != 0) ? DetScratchEcc : DetCheck, {name, " poison"});
    end
  endtask

  // Store compares: the STORE pass carries coefficients converted out of
  // Montgomery form, while the shadows stay in Montgomery form
  task automatic job_store();
    u64_t  value_a;
    u64_t  normal_image[];
    int    position;
    string name;
    name = $sformatf("p=%0d n=%0d store", p, n);

    // COEF slot, clean
    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkStoreEval, TapPortWrite, 2'b01, 0, 0, 0);
    push_natural(TapPortWrite, poly_a, poly_a, 1'b1, 1'b0, 0);
    measure(TapPortWrite, 1'b0, {name, " eval"});
    end_job(1'b0, DetNone, {name, " eval"});

    // COEF slot, one coefficient wrong
    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 3, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    position = $urandom() % n;
    poly_a[position] = (poly_a[position] + 1 + u64_t'($urandom()) % (p - 1)) % p;
    send(ChkStoreEval, TapPortWrite, 2'b01, 0, 3, 0);
    push_natural(TapPortWrite, poly_a, poly_a, 1'b1, 1'b0, 0);
    measure(TapPortWrite, 1'b1, {name, " eval corrupted coefficient"});
    end_job(1'b1, DetCheck, {name, " eval corrupted coefficient"});

    // COEF slot stored without the conversion: the scaling must not match
    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 1, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkStoreEval, TapPortWrite, 2'b01, 0, 1, 0);
    push_natural(TapPortWrite, mont_a, mont_a, 1'b1, 1'b0, 0);
    measure(TapPortWrite, 1'b1, {name, " eval unconverted"});
    end_job(1'b1, DetCheck, {name, " eval unconverted"});

    // NTT slot in both orders, then a change away from brv(t), then at it
    for (int reversed = 0; reversed < 2; reversed++) begin
      string order;
      order = (reversed != 0) ? " bit-reversed" : " natural";
      start_job();
      value_a = {$urandom(), $urandom()} % p;
      send(ChkCapture, TapPortWrite, 2'b11, 0, 2, 0);
      ntt_image(value_a, image);
      push_pairs(TapPortWrite, image);
      normal_image = new[n];
      for (int index = 0; index < n; index++) begin
        normal_image[index] = {$urandom(), $urandom()} % p;
      end
      normal_image[reverse_bits(secret, log_n)] = value_a;
      send(ChkStoreCapture, TapPortWrite, 2'b01, 0, 2, 0);
      push_store_capture(normal_image, reversed != 0);
      measure(TapPortWrite, 1'b0, {name, order, " capture"});
      position = (reverse_bits(secret, log_n) + 1 + $urandom() % (n - 1)) % n;
      normal_image[position] = (normal_image[position] + 1) % p;
      send(ChkStoreCapture, TapPortWrite, 2'b01, 0, 2, 0);
      push_store_capture(normal_image, reversed != 0);
      wait_taps();
      wait_idle(100, {name, order, " capture change away from brv(t)"});
      check(!abort, {name, order, ": change away from brv(t) passes"});
      position = reverse_bits(secret, log_n);
      normal_image[position] = (normal_image[position] + 1) % p;
      send(ChkStoreCapture, TapPortWrite, 2'b01, 0, 2, 0);
      push_store_capture(normal_image, reversed != 0);
      measure(TapPortWrite, 1'b1, {name, order, " corrupted capture"});
      end_job(1'b1, DetCheck, {name, order, " corrupted capture"});
    end
  endtask

  // Detector inputs: each code, first one kept, lowest code on a tie
  task automatic job_detectors();
    string name;
    name = "detectors";
    for (int input_index = 0; input_index < 6; input_index++) begin
      start_job();
      det <= 6'(1 << input_index);
      @(posedge clk);
      det <= '0;
      @(posedge clk);
      det <= 6'b000001;
      @(posedge clk);
      det <= '0;
      end_job(1'b1, detector_e'(input_index + 1), $sformatf("%s input %0d", name, input_index));
    end
    start_job();
    det <= 6'b101010;
    @(posedge clk);
    det <= '0;
    end_job(1'b1, DetTwiddleEcc, {name, " three at once"});

    // A tap that no stream expects is a detection. Its assertion is switched
    // off for this case.
    start_job();
    $assertoff(0, u_dut.u_bind);
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    push_natural(TapPortWrite, mont_a, mont_a, 1'b1, 1'b0, 0);
    wait_taps();
    repeat (4) @(posedge clk);
    $asserton(0, u_dut.u_bind);
    end_job(1'b1, DetCheck, {name, " orphan tap"});

    // A clear drops a stream that never came, and a ChkStart taken in the
    // cycle of the clear opens the next job, which runs clean
    start_job();
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    det <= 6'b010000;
    @(posedge clk);
    det <= '0;
    repeat (3) @(posedge clk);
    check(abort && detector == DetParity, {name, ": parity code"});
    check(!idle, {name, ": unfinished stream keeps the checker busy"});
    while (!cmd_ready) begin
      @(posedge clk);
    end
    clear     <= 1'b1;
    cmd_valid <= 1'b1;
    cmd       <= '0;
    cmd.op    <= ChkStart;
    @(posedge clk);
    check(cmd_ready, {name, ": start taken with the clear"});
    clear     <= 1'b0;
    cmd_valid <= 1'b0;
    wait_idle(400, {name, " clear flushes"});
    check(!abort, {name, ": clear drops abort"});
    secret = int'(entropy_taken[starts] & ((1 << log_n) - 1));
    starts++;
    r_normal = pow_mod(psi, u64_t'(2 * secret + 1));
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 0, 0);
    ntt_image(evaluate(poly_a, r_normal), image);
    push_pairs(TapPortWrite, image);
    wait_taps();
    end_job(1'b0, DetNone, {name, " job after clear"});
  endtask

  // Detections outside a job are counted and fail no job. One in the last
  // cycles of a job stays with that job and is gone after its clear.
  int expected_idle_faults;

  task automatic clean_job(string what);
    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 0, 0);
    ntt_image(evaluate(poly_a, r_normal), image);
    push_pairs(TapPortWrite, image);
    wait_taps();
    end_job(1'b0, DetNone, what);
  endtask

  task automatic expect_idle_faults(int added, string what);
    repeat (3) @(posedge clk);
    expected_idle_faults += added;
    check(idle_faults == expected_idle_faults, $sformatf(
          "%s: %0d idle faults expected %0d", what, idle_faults, expected_idle_faults));
    check(!abort, {what, ": no abort"});
  endtask

  task automatic job_idle_faults();
    int    position;
    string name;
    name = "outside a job";

    // every detector input alone, one cycle each
    job_active <= 1'b0;
    for (int input_index = 0; input_index < 6; input_index++) begin
      det <= 6'(1 << input_index);
      @(posedge clk);
      det <= '0;
      expect_idle_faults(1, $sformatf("%s input %0d", name, input_index));
    end

    // a level held for four cycles is one event, two inputs at once are one
    det <= 6'b000100;
    repeat (4) @(posedge clk);
    det <= 6'b100001;
    @(posedge clk);
    det <= '0;
    expect_idle_faults(2, {name, " held level"});

    // a tap that no stream expects, an internal check
    $assertoff(0, u_dut.u_bind);
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    push_natural(TapPortWrite, mont_a, mont_a, 1'b1, 1'b0, 0);
    wait_taps();
    repeat (4) @(posedge clk);
    $asserton(0, u_dut.u_bind);
    expect_idle_faults(1, {name, " orphan tap"});
    job_active <= 1'b1;
    clean_job({name, " next job"});

    // a detection in the cycle of the clear is counted, not kept
    start_job();
    det <= 6'b001000;
    @(posedge clk);
    det <= '0;
    @(posedge clk);
    check(abort && detector == DetCounter, {name, ": counter code in the job"});
    det   <= 6'b000010;
    clear <= 1'b1;
    @(posedge clk);
    det <= '0;
    clear <= 1'b0;
    job_active <= 1'b0;
    expect_idle_faults(1, {name, " detection with the clear"});
    job_active <= 1'b1;
    clean_job({name, " job after the clear"});

    // a compare that fails as the job's last check: abort is up by the
    // first cycle the checker reports idle
    start_job();
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    position = $urandom() % n;
    mont_a[position] = (mont_a[position] + 1) % p;
    send(ChkCompareEval, TapPortWrite, 2'b01, 0, 0, 0);
    push_natural(TapPortWrite, mont_a, mont_a, 1'b1, 1'b0, 0);
    wait_taps();
    @(posedge clk);
    while (!idle) begin
      @(posedge clk);
    end
    check(abort && detector == DetCheck, {name, ": abort up when idle after a failed compare"});
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    job_active <= 1'b0;
    expect_idle_faults(0, {name, " failed last compare"});
    job_active <= 1'b1;
    clean_job({name, " job after the failed compare"});
  endtask

  // The checker waits on the entropy port only when a job start has no word
  task automatic job_entropy_wait();
    string name;
    int    waited;
    name = "entropy wait";

    // a start with a word already held does not wait
    while (entropy_ready) begin
      @(posedge clk);
    end
    waited = entropy_wait_cycles;
    start_job();
    check(entropy_wait_cycles == waited, {name, ": no wait with a word held"});
    end_job(1'b0, DetNone, {name, " held word"});

    // with the port dry, the next start waits until a word comes
    entropy_hold = 1'b1;
    for (int attempt = 0; attempt < 3 && (entropy_valid || !entropy_ready); attempt++) begin
      start_job();
      end_job(1'b0, DetNone, {name, " draining"});
    end
    check(!entropy_valid && entropy_ready, {name, ": port drained"});
    waited = entropy_wait_cycles;
    send(ChkStart, TapPortRead, 2'b00, 0, 0, 0);
    repeat (50) @(posedge clk);
    check(entropy_wait && !idle, {name, ": start waits on the port"});
    check(entropy_wait_cycles - waited >= 49, $sformatf(
          "%s: %0d wait cycles", name, entropy_wait_cycles - waited));
    entropy_hold = 1'b0;
    wait_idle(400, {name, " start after the word"});
    check(!entropy_wait, {name, ": wait drops with the word"});
    secret = int'(entropy_taken[starts] & ((1 << log_n) - 1));
    starts++;
    r_normal = pow_mod(psi, u64_t'(2 * secret + 1));
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    send(ChkCompareCapture, TapPortWrite, 2'b11, 0, 0, 0);
    ntt_image(evaluate(poly_a, r_normal), image);
    push_pairs(TapPortWrite, image);
    wait_taps();
    end_job(1'b0, DetNone, {name, " job after the wait"});
  endtask

  // MAIN
  initial begin
    u64_t primes[$];
    int   sizes [$];
    void'($urandom(Seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    starts = 0;
    table_reads = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    clear = 1'b0;
    det = '0;
    job_active = 1'b1;
    entropy_hold = 1'b0;
    idle_faults = 0;
    expected_idle_faults = 0;
    entropy_wait_cycles = 0;
    set = 1'b1;
    p_port = '0;
    p_inv_neg_port = '0;
    log_n_port = '0;
    read_last_cycle = 0;
    write_last_cycle = 0;

    // outputs in reset
    repeat (3) @(posedge clk);
    check(!entropy_ready && !cmd_ready && !tw_rd_valid && !abort && !idle,
          "ready and valid outputs low in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    if (CoefWidth == 24) begin
      primes = '{u64_t'(12289), u64_t'(12289), u64_t'(7681), u64_t'(16770049)};
      sizes  = '{8, 9, 8, 9};
    end else begin
      primes = '{
          u64_t'(12289),
          u64_t'(12289),
          u64_t'(7681),
          u64_t'(2147473409),
          u64_t'(2147473409)
      };
      sizes = '{8, 10, 8, 9, 10};
    end
    for (int config_index = 0; config_index < primes.size(); config_index++) begin
      choose_params(primes[config_index], sizes[config_index]);
      build_table();
      $display("p = %0d, n = %0d, psi = %0d", p, n, psi);
      job_eval_capture();
      job_arithmetic();
      job_queued_passes();
      job_faults();
      job_store();
    end
    job_detectors();
    job_idle_faults();
    job_entropy_wait();

    // mid-traffic reset, then a clean job
    start_job();
    send(ChkEval, TapPortRead, 2'b01, 0, 0, 0);
    random_poly(poly_a);
    to_mont_poly(poly_a, mont_a);
    push_natural(TapPortRead, mont_a, mont_a, 1'b1, 1'b0, 0);
    repeat (10) @(posedge clk);
    rst_n <= 1'b0;
    read_beats.delete();
    entropy_taken.delete();
    starts = 0;
    @(posedge clk);
    check(!entropy_ready && !cmd_ready && !tw_rd_valid && !abort && !idle,
          "outputs low in a reset under traffic");
    rst_n <= 1'b1;
    job_eval_capture();

    check(idle_faults == expected_idle_faults, $sformatf(
          "%0d idle faults in all, expected %0d", idle_faults, expected_idle_faults));
    $display("%0d table reads", table_reads);
    if (failed != 0) begin
      $error("checker unit test failed");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
