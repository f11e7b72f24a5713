// Unit test of the butterfly array: every mode against a modular model, and injected faults
module tb_ond_bfly_array;
  import ond_pkg::*;

  localparam int unsigned Width = CoefWidth;
  localparam longint unsigned Radix = 64'd1 << Width;
  localparam int unsigned CyclesPerModulus = 2500;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned Seed = 1;
  localparam int unsigned NumModes = 6;
  localparam int unsigned NumSources = 5;

  typedef logic [127:0] wide_t;

  localparam int unsigned NumModuli = 5;
  localparam longint unsigned SmallModuli[NumModuli] = '{
      64'd16777213,
      64'd7681,
      64'd12289,
      64'd8380417,
      64'd786433
  };
  localparam longint unsigned LargeModuli[NumModuli] = '{
      64'd2147483647,
      64'd2147483629,
      64'd2013265921,
      64'd12289,
      64'd8380417
  };

  typedef struct {
    longint unsigned issue_cycle;
    longint unsigned out0;
    longint unsigned out1;
    bit              poison;
    bit              faulted;      // only poison is checked
  } expected_t;

  logic                      clk;
  logic                      rst_n;
  lane_ctrl_t [NumLanes-1:0] ctrl;
  lane_ctrl_t [NumLanes-1:0] ctrl_check;
  operand_t   [NumLanes-1:0] group_x;
  operand_t   [NumLanes-1:0] group_y;
  operand_t   [NumLanes-1:0] group_w;
  operand_t   [NumLanes-1:0] twiddle;
  operand_t   [NumLanes-1:0] imm_x;
  operand_t   [NumLanes-1:0] imm_y;
  operand_t   [NumLanes-1:0] imm_w;
  coef_t                     p;
  coef_t                     p_inv_neg;
  logic       [NumLanes-1:0] out_valid;
  operand_t   [NumLanes-1:0] out0;
  operand_t   [NumLanes-1:0] out1;
  logic                      err_residue;
  logic                      err_counter;

  ond_bfly_array u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .ctrl_i       (ctrl),
    .ctrl_check_i (ctrl_check),
    .group_x_i    (group_x),
    .group_y_i    (group_y),
    .group_w_i    (group_w),
    .twiddle_i    (twiddle),
    .imm_x_i      (imm_x),
    .imm_y_i      (imm_y),
    .imm_w_i      (imm_w),
    .p_i          (p),
    .p_inv_neg_i  (p_inv_neg),
    .out_valid_o  (out_valid),
    .out0_o       (out0),
    .out1_o       (out1),
    .err_residue_o(err_residue),
    .err_counter_o(err_counter)
  );

  // CLOCK AND WATCHDOG
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // REFERENCE MODEL
  longint unsigned modulus;
  longint unsigned r_inverse;

  function automatic longint unsigned power_mod(longint unsigned base, longint unsigned exponent,
                                                longint unsigned divisor);
    wide_t result;
    wide_t square;
    result = 1;
    square = wide_t'(base) % wide_t'(divisor);
    while (exponent != 0) begin
      if (exponent[0]) result = (result * square) % wide_t'(divisor);
      square = (square * square) % wide_t'(divisor);
      exponent >>= 1;
    end
    return longint'(result);
  endfunction

  function automatic longint unsigned negated_inverse(longint unsigned divisor);
    longint unsigned inverse;
    inverse = divisor;
    for (int step = 0; step < 6; step++) begin
      inverse = inverse * (64'd2 - divisor * inverse);
    end
    return (Radix - (inverse % Radix)) % Radix;
  endfunction

  function automatic longint unsigned mont(longint unsigned lhs, longint unsigned rhs);
    wide_t value;
    value = (wide_t'(lhs) * wide_t'(rhs)) % wide_t'(modulus);
    return longint'((value * wide_t'(r_inverse)) % wide_t'(modulus));
  endfunction

  function automatic longint unsigned add_model(longint unsigned lhs, longint unsigned rhs);
    return (lhs + rhs) % modulus;
  endfunction

  function automatic longint unsigned sub_model(longint unsigned lhs, longint unsigned rhs);
    return (lhs + modulus - rhs) % modulus;
  endfunction

  function automatic operand_t source_operand(int unsigned lane, operand_src_e source,
                                              operand_t immediate);
    unique case (source)
      SrcGroupX:  return group_x[lane];
      SrcGroupY:  return group_y[lane];
      SrcGroupW:  return group_w[lane];
      SrcTwiddle: return twiddle[lane];
      default:    return immediate;
    endcase
  endfunction

  function automatic expected_t model_lane(int unsigned lane);
    expected_t  expected;
    operand_t   x;
    operand_t   y;
    operand_t   w;
    lane_mode_e mode;
    x = source_operand(lane, ctrl[lane].x_src, imm_x[lane]);
    y = source_operand(lane, ctrl[lane].y_src, imm_y[lane]);
    w = source_operand(lane, ctrl[lane].w_src, imm_w[lane]);
    mode = ctrl[lane].mode;
    expected.issue_cycle = cycle;
    expected.out1 = 0;
    expected.faulted = 1'b0;
    unique case (mode)
      LaneCt: begin
        expected.out0   = add_model(x.value, mont(w.value, y.value));
        expected.out1   = sub_model(x.value, mont(w.value, y.value));
        expected.poison = x.poison | y.poison | w.poison;
      end
      LaneGs: begin
        expected.out0   = add_model(x.value, y.value);
        expected.out1   = mont(w.value, sub_model(x.value, y.value));
        expected.poison = x.poison | y.poison | w.poison;
      end
      LaneMul: begin
        expected.out0   = mont(w.value, y.value);
        expected.poison = y.poison | w.poison;
      end
      LaneMac: begin
        expected.out0   = add_model(x.value, mont(w.value, y.value));
        expected.poison = x.poison | y.poison | w.poison;
      end
      LaneAdd: begin
        expected.out0   = add_model(x.value, y.value);
        expected.poison = x.poison | y.poison;
      end
      default: begin
        expected.out0   = sub_model(x.value, y.value);
        expected.poison = x.poison | y.poison;
      end
    endcase
    return expected;
  endfunction

  // SCOREBOARD
  expected_t expected_q[NumLanes][$];
  int unsigned passed;
  int unsigned failed;
  int unsigned residue_pulses;
  int unsigned counter_pulses;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s", what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_residue) residue_pulses++;
      if (err_counter) counter_pulses++;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (out_valid[lane]) begin
          expected_t expected;
          if (expected_q[lane].size() == 0) begin
            check(1'b0, $sformatf("lane %0d output with no operation", lane));
          end else begin
            expected = expected_q[lane].pop_front();
            check(cycle == expected.issue_cycle + LaneLatency, $sformatf(
                  "lane %0d latency %0d", lane, cycle - expected.issue_cycle));
            if (expected.faulted) begin
              check(
                  out0[lane].poison && out1[lane].poison, $sformatf(
                  "lane %0d faulted operation of cycle %0d not poisoned", lane, expected.issue_cycle
                  ));
            end else begin
              check(
                  longint'(out0[lane].value) == expected.out0 && longint'(out1[lane].value)
                    == expected.out1,
                  $sformatf(
                  "lane %0d outputs %0d %0d expected %0d %0d (cycle %0d)",
                  lane,
                  out0[lane].value,
                  out1[lane].value,
                  expected.out0,
                  expected.out1,
                  expected.issue_cycle
                  ));
              check(
                  longint'(out0[lane].residue) == expected.out0 % 127
                    && longint'(out1[lane].residue) == expected.out1 % 127,
                  $sformatf(
                  "lane %0d residues %0d %0d (cycle %0d)",
                  lane,
                  out0[lane].residue,
                  out1[lane].residue,
                  expected.issue_cycle
                  ));
              check(out0[lane].poison == expected.poison && out1[lane].poison == expected.poison,
                    $sformatf(
                    "lane %0d poison %0b expected %0b (cycle %0d)",
                    lane,
                    out0[lane].poison,
                    expected.poison,
                    expected.issue_cycle
                    ));
            end
          end
        end else if (expected_q[lane].size() != 0
                     && cycle > expected_q[lane][0].issue_cycle + LaneLatency) begin
          check(1'b0, $sformatf("lane %0d output missing", lane));
          void'(expected_q[lane].pop_front());
        end
      end
    end
  end

  // STIMULUS
  function automatic longint unsigned random_below(longint unsigned limit);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    return value % limit;
  endfunction

  function automatic operand_t random_operand(int unsigned poison_weight);
    operand_t        operand;
    longint unsigned value;
    unique case ($urandom_range(
        15
    ))
      0:       value = 0;
      1:       value = 1;
      2:       value = modulus - 1;
      default: value = random_below(modulus);
    endcase
    operand.value   = coef_t'(value);
    operand.residue = residue_t'(value % 127);
    operand.poison  = (poison_weight != 0) && ($urandom_range(poison_weight - 1) == 0);
    return operand;
  endfunction

  function automatic lane_ctrl_t random_ctrl();
    lane_ctrl_t lane_ctrl;
    lane_ctrl.valid = ($urandom_range(9) != 0);
    lane_ctrl.mode  = lane_mode_e'($urandom_range(NumModes - 1));
    lane_ctrl.x_src = operand_src_e'($urandom_range(NumSources - 1));
    lane_ctrl.y_src = operand_src_e'($urandom_range(NumSources - 1));
    lane_ctrl.w_src = operand_src_e'($urandom_range(NumSources - 1));
    return lane_ctrl;
  endfunction

  // One cycle of random operands on every lane; the caller may then change
  // lane 0 before the scoreboard entries are made by commit_cycle
  task automatic randomize_cycle(int unsigned poison_weight, bit issue);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      ctrl[lane] = random_ctrl();
      if (!issue) ctrl[lane].valid = 1'b0;
      ctrl_check[lane] = ctrl[lane];
      group_x[lane] = random_operand(poison_weight);
      group_y[lane] = random_operand(poison_weight);
      group_w[lane] = random_operand(poison_weight);
      twiddle[lane] = random_operand(poison_weight);
      imm_x[lane] = random_operand(poison_weight);
      imm_y[lane] = random_operand(poison_weight);
      imm_w[lane] = random_operand(poison_weight);
    end
  endtask

  task automatic commit_cycle(bit lane0_faulted);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (ctrl[lane].valid) begin
        expected_t expected;
        expected = model_lane(lane);
        if (lane == 0 && lane0_faulted) expected.faulted = 1'b1;
        expected_q[lane].push_back(expected);
      end
    end
    @(posedge clk);
    #1;
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) begin
      randomize_cycle(0, 1'b0);
      commit_cycle(1'b0);
    end
  endtask

  task automatic set_modulus(longint unsigned value);
    idle_cycles(LaneLatency + 2);
    modulus = value;
    r_inverse = power_mod(Radix % modulus, modulus - 2, modulus);
    p = coef_t'(value);
    p_inv_neg = coef_t'(negated_inverse(value));
    idle_cycles(2);
  endtask

  task automatic random_traffic(int unsigned cycles, int unsigned poison_weight);
    repeat (cycles) begin
      randomize_cycle(poison_weight, 1'b1);
      commit_cycle(1'b0);
    end
  endtask

  task automatic expect_clean(string what);
    idle_cycles(LaneLatency + 2);
    check(residue_pulses == 0, $sformatf("%s: %0d residue error pulses", what, residue_pulses));
    check(counter_pulses == 0, $sformatf("%s: %0d counter error pulses", what, counter_pulses));
    foreach (expected_q[lane]) begin
      check(expected_q[lane].size() == 0, $sformatf("%s: lane %0d not drained", what, lane));
    end
  endtask

  task automatic expect_detected(string what, bit residue, bit counter);
    idle_cycles(LaneLatency + 2);
    if (residue) check(residue_pulses != 0, $sformatf("%s: no residue error", what));
    if (counter) check(counter_pulses != 0, $sformatf("%s: no counter error", what));
    residue_pulses = 0;
    counter_pulses = 0;
  endtask

  // Lane 0 gets one operation of the given mode, with w from the twiddle
  // port and chosen by the caller; the other lanes carry random traffic
  task automatic issue_lane0(lane_mode_e mode, longint unsigned w_value, bit faulted, bit traffic);
    randomize_cycle(0, traffic);
    ctrl[0].valid = 1'b1;
    ctrl[0].mode = mode;
    ctrl[0].w_src = SrcTwiddle;
    twiddle[0].value = coef_t'(w_value);
    twiddle[0].residue = residue_t'(w_value % 127);
    ctrl_check[0] = ctrl[0];
    commit_cycle(faulted);
  endtask

  // FAULT INJECTION
  coef_t        forced_value;
  mul_operand_t forced_copies;

  localparam int unsigned NumCopies = 4;

  function automatic coef_t copy_bits(mul_operand_t copies, int unsigned copy);
    unique case (copy)
      0: return coef_t'(copies.low_low);
      1: return coef_t'(copies.low_high);
      2: return coef_t'(copies.high_low);
      default: return coef_t'(copies.high_high);
    endcase
  endfunction

  // Clears one set bit of one copy, so the operand stays below p as the
  // multiplier expects
  function automatic mul_operand_t clear_copy_bit(mul_operand_t copies, int unsigned copy);
    coef_t       bits;
    int unsigned bit_index;
    bits = copy_bits(copies, copy);
    do bit_index = $urandom_range(Width - 1); while (!bits[bit_index]);
    bits[bit_index] = 1'b0;
    unique case (copy)
      0: copies.low_low = bits[MulLowWidth-1:0];
      1: copies.low_high = bits[MulLowWidth-1:0];
      2: copies.high_low = bits[MulHighWidth-1:0];
      default: copies.high_high = bits[MulHighWidth-1:0];
    endcase
    return copies;
  endfunction

  // Each flip is forced just after the clock edge that loads the register and
  // released before the next one, so exactly one cycle sees it. The tasks run
  // beside commit_cycle, which drives that cycle's traffic.
  task automatic flip_operand_copy(bit operand_a, int unsigned copy);
    if (operand_a) begin
      forced_copies = clear_copy_bit(u_dut.gen_lane[0].u_lane.mul_a_q, copy);
      force u_dut.gen_lane[0].u_lane.mul_a_q = forced_copies;
      #8;
      release u_dut.gen_lane[0].u_lane.mul_a_q;
    end else begin
      forced_copies = clear_copy_bit(u_dut.gen_lane[0].u_lane.mul_b_q, copy);
      force u_dut.gen_lane[0].u_lane.mul_b_q = forced_copies;
      #8;
      release u_dut.gen_lane[0].u_lane.mul_b_q;
    end
  endtask

  task automatic flip_early_quotient();
    forced_value = u_dut.gen_lane[0].u_lane.u_mont_mul.m_q[4] ^
        (coef_t'(1) << $urandom_range(Width - 1));
    force u_dut.gen_lane[0].u_lane.u_mont_mul.m_q[4] = forced_value;
    #8;
    release u_dut.gen_lane[0].u_lane.u_mont_mul.m_q[4];
  endtask

  task automatic flip_quotient();
    forced_value = u_dut.gen_lane[0].u_lane.u_mont_mul.m_q[7] ^
        (coef_t'(1) << $urandom_range(Width - 1));
    force u_dut.gen_lane[0].u_lane.u_mont_mul.m_q[7] = forced_value;
    #8;
    release u_dut.gen_lane[0].u_lane.u_mont_mul.m_q[7];
  endtask

  task automatic flip_output();
    forced_value = u_dut.gen_lane[0].u_lane.out1_q ^ (coef_t'(1) << $urandom_range(Width - 1));
    force u_dut.gen_lane[0].u_lane.out1_q = forced_value;
    #1;
    check(out0[0].poison && out1[0].poison, "output flip not poisoned in its own cycle");
    #7;
    release u_dut.gen_lane[0].u_lane.out1_q;
  endtask

  task automatic flip_check_mode();
    force u_dut.gen_lane[0].u_lane.u_predict.mode_q[1] = LaneMul;
    #8;
    release u_dut.gen_lane[0].u_lane.u_predict.mode_q[1];
  endtask

  // The other operand is a nonzero multiple of 127, so w * y hides any change
  // of the flipped one from the output residue and only the operand register
  // check can see it. Every copy of both operands is flipped in turn.
  task automatic fault_operand_copy(bit operand_a, int unsigned copy);
    longint unsigned multiple;
    mul_operand_t    loaded;
    string           what;
    multiple = 127 * (random_below(modulus / 127 - 1) + 1);
    randomize_cycle(0, 1'b1);
    ctrl[0].valid = 1'b1;
    ctrl[0].mode  = LaneMul;
    ctrl[0].w_src = SrcTwiddle;
    ctrl[0].y_src = SrcImmediate;
    if (operand_a) begin
      imm_y[0] = '{coef_t'(multiple), residue_t'(0), 1'b0};
    end else begin
      twiddle[0] = '{coef_t'(multiple), residue_t'(0), 1'b0};
    end
    ctrl_check[0] = ctrl[0];
    commit_cycle(1'b1);
    loaded = operand_a ? u_dut.gen_lane[0].u_lane.mul_a_q : u_dut.gen_lane[0].u_lane.mul_b_q;
    if (copy_bits(loaded, copy) == '0) begin
      // Nothing to clear in this copy
      expected_q[0][$].faulted = 1'b0;
      idle_cycles(1);
      return;
    end
    randomize_cycle(0, 1'b1);
    fork
      commit_cycle(1'b0);
      flip_operand_copy(operand_a, copy);
    join
    what = $sformatf("flip in copy %0d of operand %s", copy, operand_a ? "a" : "b");
    expect_detected(what, 1'b1, 1'b0);
  endtask

  task automatic fault_quotient(bit early);
    issue_lane0(LaneCt, random_below(modulus), 1'b1, 1'b1);
    idle_cycles(early ? 4 : 7);
    randomize_cycle(0, 1'b1);
    fork
      commit_cycle(1'b0);
      if (early) flip_early_quotient();
      else flip_quotient();
    join
    expect_detected(early ? "quotient flip before m * p" : "quotient flip at the output", 1'b1,
                    1'b0);
  endtask

  task automatic fault_output();
    issue_lane0(LaneCt, random_below(modulus), 1'b1, 1'b1);
    idle_cycles(LaneLatency - 1);
    randomize_cycle(0, 1'b1);
    fork
      commit_cycle(1'b0);
      flip_output();
    join
    expect_detected("output flip", 1'b1, 1'b0);
  endtask

  // The copy reads MUL where the lane runs CT, which moves the predicted
  // output 0 by the residue of x, so x is kept nonzero mod 127
  task automatic fault_check_copy();
    randomize_cycle(0, 1'b1);
    ctrl[0].valid = 1'b1;
    ctrl[0].mode  = LaneCt;
    ctrl[0].x_src = SrcImmediate;
    if (imm_x[0].residue == '0) imm_x[0] = '{coef_t'(1), residue_t'(1), 1'b0};
    ctrl_check[0] = ctrl[0];
    commit_cycle(1'b1);
    randomize_cycle(0, 1'b1);
    fork
      commit_cycle(1'b0);
      flip_check_mode();
    join
    expect_detected("control copy register flip", 1'b1, 1'b0);
  endtask

  typedef enum {
    CopyValid,
    CopyMode,
    CopySource
  } copy_field_e;

  task automatic fault_ctrl_mismatch(copy_field_e field);
    randomize_cycle(0, 1'b1);
    ctrl[0].valid = 1'b1;
    ctrl_check[0] = ctrl[0];
    unique case (field)
      CopyValid:  ctrl_check[0].valid = 1'b0;
      CopyMode:   ctrl_check[0].mode = lane_mode_e'((ctrl[0].mode + 1) % NumModes);
      CopySource: ctrl_check[0].x_src = operand_src_e'((ctrl[0].x_src + 1) % NumSources);
    endcase
    commit_cycle(1'b1);
    expect_detected(field.name(), 1'b0, 1'b1);
  endtask

  // A valid bit raised in mid-pipeline makes an output that nothing issued;
  // the control copy has no operation there, so the output must be poisoned
  task automatic fault_spurious_valid();
    idle_cycles(LaneLatency + 2);
    randomize_cycle(0, 1'b0);
    fork
      commit_cycle(1'b0);
      begin
        expected_t expected;
        expected.issue_cycle = cycle - 5;
        expected.faulted = 1'b1;
        expected_q[0].push_back(expected);
        force u_dut.gen_lane[0].u_lane.valid_q[5] = 1'b1;
        #8;
        release u_dut.gen_lane[0].u_lane.valid_q[5];
      end
    join
    expect_detected("spurious valid", 1'b0, 1'b1);
  endtask

  // A flip of bit j in -p^-1 changes m by T * 2^j mod R, so it matters, and
  // must be found, exactly when that is not zero
  task automatic fault_wrong_inverse();
    coef_t           saved;
    int unsigned     bit_index;
    longint unsigned t_value;
    bit              matters;
    saved = p_inv_neg;
    bit_index = $urandom_range(Width - 1);
    idle_cycles(LaneLatency + 2);
    p_inv_neg = p_inv_neg ^ (coef_t'(1) << bit_index);
    randomize_cycle(0, 1'b0);
    ctrl[0].valid = 1'b1;
    ctrl[0].mode = LaneMul;
    ctrl[0].y_src = SrcImmediate;
    ctrl[0].w_src = SrcTwiddle;
    ctrl_check[0] = ctrl[0];
    t_value = longint'(twiddle[0].value) * longint'(imm_y[0].value);
    matters = ((t_value << bit_index) % Radix) != 0;
    commit_cycle(matters);
    idle_cycles(LaneLatency + 2);
    p_inv_neg = saved;
    if (matters) begin
      expect_detected("wrong -p^-1", 1'b1, 1'b0);
    end else begin
      expect_clean("harmless flip of -p^-1");
    end
  endtask

  // UNUSED ENCODINGS
  // A source or mode code outside the enumeration gives a poisoned result and
  // no detector pulse, because both control copies agree on it.
  task automatic unused_encodings();
    for (int unsigned code = NumSources; code < 8; code++) begin
      randomize_cycle(0, 1'b1);
      ctrl[0].valid = 1'b1;
      ctrl[0].mode  = LaneAdd;
      ctrl[0].x_src = operand_src_e'(code);
      ctrl_check[0] = ctrl[0];
      commit_cycle(1'b1);
    end
    for (int unsigned code = NumModes; code < 8; code++) begin
      randomize_cycle(0, 1'b1);
      ctrl[0].valid = 1'b1;
      ctrl[0].mode  = lane_mode_e'(code);
      ctrl_check[0] = ctrl[0];
      commit_cycle(1'b1);
    end
    expect_clean("unused encodings");
  endtask

  // RESET
  // Reset falls in mid-traffic and the lanes must drop everything in flight;
  // operations are offered in every reset cycle and from the first cycle after.
  task automatic reset_mid_traffic();
    random_traffic(6, 0);
    rst_n = 1'b0;
    foreach (expected_q[lane]) expected_q[lane].delete();
    repeat (3) begin
      randomize_cycle(0, 1'b1);
      @(posedge clk);
      #1;
      check(out_valid == '0 && !err_residue && !err_counter, "lanes not quiet in reset");
    end
    rst_n = 1'b1;
    random_traffic(200, 0);
    expect_clean("traffic from the first cycle after reset");
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(Seed));
    passed = 0;
    failed = 0;
    residue_pulses = 0;
    counter_pulses = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl = '0;
    ctrl_check = '0;
    group_x = '0;
    group_y = '0;
    group_w = '0;
    twiddle = '0;
    imm_x = '0;
    imm_y = '0;
    imm_w = '0;
    p = '0;
    p_inv_neg = '0;
    modulus = 3;
    r_inverse = 1;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Every mode, source and back-to-back pattern on clean data
    for (int unsigned index = 0; index < NumModuli; index++) begin
      longint unsigned value;
      value = (Width == 24) ? SmallModuli[index] : LargeModuli[index];
      set_modulus(value);
      random_traffic(CyclesPerModulus, 0);
      expect_clean($sformatf("clean traffic, p = %0d", value));
    end

    // Input poison follows the operands each mode uses
    random_traffic(CyclesPerModulus, 12);
    expect_clean("poisoned operands");

    unused_encodings();
    reset_mid_traffic();

    // Injected faults, each detected and its operation poisoned
    for (int unsigned trial = 0; trial < 20; trial++) begin
      for (int unsigned copy = 0; copy < NumCopies; copy++) begin
        fault_operand_copy(1'b0, copy);
        fault_operand_copy(1'b1, copy);
      end
      fault_quotient(1'b0);
      fault_quotient(1'b1);
      fault_output();
      fault_check_copy();
      fault_ctrl_mismatch(CopyValid);
      fault_ctrl_mismatch(CopyMode);
      fault_ctrl_mismatch(CopySource);
      fault_spurious_valid();
    end
    fault_wrong_inverse();

    random_traffic(200, 0);
    expect_clean("clean traffic after the faults");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "butterfly array unit test failed");
    $finish;
  end

endmodule
