// MODEL SELF-TEST
// The model against every vector, and its checks of the operands
task test_model_selftest();
  ond_ec_tb_op ops[$];
  int unsigned counts[3];
  read_vectors(cases_dir, ops);
  foreach (ops[i]) begin
    model.predict(ops[i]);
    check_model(ops[i]);
    counts[ops[i].curve]++;
  end
  foreach (counts[curve]) begin
    ond_tb_report::check(counts[curve] != 0, $sformatf("no vectors of %s", curve_name(curve)));
  end
  selftest_outcomes();
endtask

task selftest_outcomes();
  for (int unsigned curve = 0; curve < 2; curve++) begin
    ond_ec_tb_curve params = model.curves[curve];
    big_t mask = params.mask();
    expect_model(curve, 0, '0, '0, '0, ErrBadScalar, "scalar 0");
    expect_model(curve, 1, params.n, params.gx, params.gy, ErrBadScalar, "scalar n");
    expect_model(curve, 0, mask, '0, '0, ErrBadScalar, "scalar of all ones");
    expect_model(curve, 1, 1, params.p, params.gy, ErrBadPoint, "x = p");
    expect_model(curve, 1, 1, params.gx, params.p, ErrBadPoint, "y = p");
    expect_model(curve, 1, 1, params.gx, params.gy + 1, ErrBadPoint, "off the curve");
    expect_model(curve, 1, 1, '0, '0, ErrBadPoint, "point (0, 0)");
    expect_model(curve, 1, '0, params.p, params.p, ErrBadScalar, "bad scalar before bad point");
    expect_model(curve, 0, 1, params.p, params.p, ErrNone, "KEYGEN ignores the point");
  end
  expect_model(3, 0, 1, '0, '0, ErrBadCommand, "curve 3");
  expect_model(15, 0, 1, '0, '0, ErrBadCommand, "curve 15");
  expect_model(0, 2, 1, '0, '0, ErrBadCommand, "operation 2");
  expect_model(2, 15, 1, '0, '0, ErrBadCommand, "operation 15");

  // P-256 ignores words 8 to 11
  begin
    ond_ec_tb_op plain = new("p256 plain");
    ond_ec_tb_op upper = new("p256 upper words");
    plain.curve = 0;
    plain.operation = 1;
    plain.scalar = 5;
    plain.point_x = model.curves[0].gx;
    plain.point_y = model.curves[0].gy;
    upper = plain.copy();
    upper.scalar[383:256] = '1;
    upper.point_x[383:256] = 128'h1234;
    upper.point_y[383:300] = '1;
    model.predict(plain);
    model.predict(upper);
    ond_tb_report::check(plain.error == ErrNone && upper.error == ErrNone
                         && plain.result_x == upper.result_x && plain.result_y == upper.result_y,
                         "model reads P-256 words 8 to 11");
  end

  // X25519 clamps and ignores bit 255 of u and words 8 to 11
  begin
    ond_ec_tb_op plain = new("x25519 plain");
    ond_ec_tb_op other;
    plain.curve = 2;
    plain.operation = 1;
    plain.scalar = 384'h1234_5678_9abc_def0;
    plain.point_x = 9;
    model.predict(plain);
    other = plain.copy();
    other.scalar[2:0] = 3'b111;
    other.scalar[255] = 1'b1;
    other.scalar[383:256] = '1;
    other.point_x[255] = 1'b1;
    other.point_x[383:256] = '1;
    model.predict(other);
    ond_tb_report::check(plain.error == ErrNone && other.result_x == plain.result_x,
                         "model does not clamp the X25519 scalar or mask u");
    other = plain.copy();
    other.point_x = model.curves[2].p + 9;
    model.predict(other);
    ond_tb_report::check(other.result_x == plain.result_x, "model does not reduce u = p + 9");
    other.operation = 0;
    other.point_x = 5;
    model.predict(other);
    ond_tb_report::check(other.result_x == plain.result_x, "model KEYGEN is not X25519(k, 9)");
  end
endtask

task expect_model(int unsigned curve, int unsigned operation, big_t scalar, big_t x, big_t y,
                  int unsigned error, string what);
  ond_ec_tb_op op = new(what);
  op.curve = curve;
  op.operation = operation;
  op.scalar = scalar;
  op.point_x = x;
  op.point_y = y;
  op.result_x = '1;
  model.predict(op);
  ond_tb_report::check(op.error == error && (error != ErrNone || op.result_x != 0)
                       && (error == ErrNone || (op.result_x == 0 && op.result_y == 0)),
                       $sformatf(
                       "model gives error %0d for %s, expected %0d", op.error, op.describe(), error
                       ));
endtask

// HELPERS
function u64_t bound_of(int unsigned curve);
  case (curve)
    0: return BoundP256;
    1: return BoundP384;
    default: return BoundX25519;
  endcase
endfunction

function string curve_tag(int unsigned curve);
  case (curve)
    0: return "p256";
    1: return "p384";
    default: return "x25519";
  endcase
endfunction

// Operations of the vector files of one curve and command, labels matching
task vectors_of(int unsigned curve, int unsigned operation, string prefix,
                ref ond_ec_tb_op selected[$]);
  ond_ec_tb_op ops[$];
  read_vectors(cases_dir, ops);
  foreach (ops[i]) begin
    string name = ops[i].label;
    if (ops[i].curve != curve || ops[i].operation != operation) continue;
    if (!starts_with(name, prefix)) continue;
    selected.push_back(ops[i]);
  end
  ond_tb_report::check(selected.size() != 0, $sformatf(
                       "no vectors of %s %s %s", curve_name(curve), operation_name(operation),
                       prefix));
endtask

// Words the curve ignores are filled with noise, and KEYGEN gets a noisy point
function void add_noise(ond_ec_tb_op op);
  if (op.curve != 1) begin
    op.scalar[383:256] = random_big(128);
    op.point_x[383:256] = random_big(128);
    op.point_y[383:256] = random_big(128);
  end
  if (op.operation == 0) begin
    op.point_x = random_big();
    op.point_y = random_big();
  end
  if (op.curve == 2) op.point_y = random_big();
endfunction

function bit starts_with(string text, string prefix);
  return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
endfunction

// Edge scalars of a curve: 1, 2, n - 1, n - 2, all ones and single bits
function void edge_scalars(int unsigned curve, ref big_t scalars[$]);
  ond_ec_tb_curve params = model.curves[curve];
  if (curve == 2) begin
    scalars.push_back(1);
    scalars.push_back(2);
    scalars.push_back(big_t'({256{1'b1}}));
    scalars.push_back(big_t'(1) << 254);
    scalars.push_back(big_t'(1) << 3);
    scalars.push_back('0);
  end else begin
    scalars.push_back(1);
    scalars.push_back(2);
    scalars.push_back(params.n - 1);
    scalars.push_back(params.n - 2);
    scalars.push_back((big_t'(1) << (params.bits - 1)) - 1);
    scalars.push_back(big_t'(1) << (params.bits - 1));
    scalars.push_back(big_t'(1) << rng.below(params.bits - 1));
  end
endfunction

// OPERATIONS OF ONE CURVE AND COMMAND
// Every vector of the curve and command, then random ones from the model
task test_ops(int unsigned curve, int unsigned operation);
  ond_ec_tb_op ops[$];
  u64_t cycles;
  vectors_of(curve, operation, "", ops);
  foreach (ops[i]) begin
    if (starts_with(ops[i].label, "x25519:ecdh_low_order")) continue;
    if (starts_with(ops[i].label, "x25519:ecdh_noncanonical")) continue;
    if (starts_with(ops[i].label, "x25519:rfc7748")) continue;
    if (i % 2 == 1) add_noise(ops[i]);
    run_op(ops[i], cycles);
  end
  repeat (2) begin
    ond_ec_tb_op op = random_op(curve, operation, $sformatf(
                                "%s random %s", curve_name(curve), operation_name(operation)));
    add_noise(op);
    run_op(op, cycles);
  end
endtask

// RFC 7748 VECTORS
task test_vectors_rfc7748();
  ond_ec_tb_op ops[$];
  u64_t cycles;
  vectors_of(2, 0, "x25519:rfc7748", ops);
  vectors_of(2, 1, "x25519:rfc7748", ops);
  foreach (ops[i]) run_op(ops[i], cycles);
endtask

// X25519 U EDGES
// Every low-order u, with and without bit 255, ends in ZERO_RESULT; a
// non-canonical u is reduced
task test_x25519_u_edges();
  ond_ec_tb_op ops[$];
  u64_t cycles;
  vectors_of(2, 1, "x25519:ecdh_low_order", ops);
  vectors_of(2, 1, "x25519:ecdh_noncanonical", ops);
  foreach (ops[i]) run_op(ops[i], cycles);
endtask

// INVALID POINTS
task test_invalid_points();
  u64_t cycles;
  for (int unsigned curve = 0; curve < 2; curve++) begin
    ond_ec_tb_curve params = model.curves[curve];
    ond_ec_tb_op valid = random_op(curve, 1, "valid");
    big_t x = valid.point_x;
    big_t y = valid.point_y;
    big_t xs[$];
    big_t ys[$];
    xs = '{params.p, x, x, params.add(x, 1), '0, params.mask(), x};
    ys = '{y, params.p, params.add(y, 1), y, '0, params.mask(), params.p - y};
    // the last point, the negation of a valid one, is valid
    foreach (xs[i]) begin
      ond_ec_tb_op op = valid.copy();
      op.label = $sformatf("%s invalid point %0d", curve_name(curve), i);
      op.point_x = xs[i];
      op.point_y = ys[i];
      run_op(op, cycles);
    end
  end
endtask

// OUTCOMES
// BAD_COMMAND, BAD_SCALAR and results that read zero after an error
task test_outcomes();
  u64_t cycles;
  int unsigned commands[$][2] = '{'{3, 0}, '{15, 1}, '{0, 2}, '{2, 15}, '{7, 9}};
  ond_ec_tb_op good = random_op(2, 0, "X25519 KEYGEN before the errors");
  run_op(good, cycles);

  // BAD_COMMAND right after a success clears the results
  foreach (commands[i]) begin
    ond_ec_tb_op op = random_op(0, 1, $sformatf(
                                "curve %0d operation %0d", commands[i][0], commands[i][1]));
    op.curve = commands[i][0];
    op.operation = commands[i][1];
    run_op(op, cycles);
    ond_tb_report::check(cycles < 1000, $sformatf(
                         "BAD_COMMAND took %0d cycles, as if something ran", cycles));
  end

  // BAD_SCALAR on both NIST curves
  for (int unsigned curve = 0; curve < 2; curve++) begin
    ond_ec_tb_curve params = model.curves[curve];
    big_t scalars[$];
    scalars.push_back('0);
    scalars.push_back(params.n);
    scalars.push_back(params.n + 1);
    scalars.push_back(params.mask());
    if (curve == 0) scalars.push_back({128'hFFFF_0000_1234, 256'h0});
    foreach (scalars[i]) begin
      for (int unsigned operation = 0; operation < 2; operation++) begin
        ond_ec_tb_op op = random_op(curve, operation, $sformatf(
                                    "%s %s bad scalar %0d",
                                    curve_name(curve),
                                    operation_name(operation),
                                    i
                                    ));
        op.scalar = scalars[i];
        if (operation == 1 && i == 0) op.point_x = params.p;  // scalar checked first
        run_op(op, cycles);
      end
    end
    // a success, then an error, so the results must go to zero
    begin
      ond_ec_tb_op op = random_op(curve, 0, $sformatf("%s KEYGEN", curve_name(curve)));
      run_op(op, cycles);
    end
  end
  begin
    ond_ec_tb_op op = random_op(0, 1, "P-256 bad point after a success");
    op.point_y = model.curves[0].add(op.point_y, 1);
    run_op(op, cycles);
  end
endtask

// RESULT WORDS
// A 256-bit result after a P-384 one: words 8 to 11 and, for X25519,
// RESULT_Y must read zero
task test_result_words();
  int unsigned steps[][2] = '{'{1, 0}, '{0, 0}, '{1, 1}, '{2, 0}, '{1, 0}, '{0, 1}, '{1, 1},
                                 '{2, 1}};
  u64_t cycles;
  foreach (steps[i]) begin
    ond_ec_tb_op op = random_op(steps[i][0], steps[i][1], $sformatf(
                                "%s %s, step %0d",
                                curve_name(steps[i][0]),
                                operation_name(steps[i][1]),
                                i
                                ));
    run_op(op, cycles);
  end
endtask

// REGISTERS
task test_registers();
  logic [11:0] unmapped[] = '{
      12'h024,
      12'h028,
      12'h0FC,
      12'h130,
      12'h13C,
      12'h170,
      12'h1B0,
      12'h1F0,
      12'h230,
      12'h240,
      12'h800,
      12'hFFC
  };
  logic [11:0] read_only[] = '{AddrId, AddrStatus, AddrFaultCause, AddrOpCount, AddrFaultCount};
  logic [31:0] data;
  logic [1:0] resp;
  ond_ec_tb_op op;
  u64_t cycles;
  check_idle("after reset: ");

  // unmapped addresses
  foreach (unmapped[i]) begin
    write_reg(unmapped[i], 32'hFFFF_FFFF, 4'hF, RespSlverr, "unmapped: ");
    read_reg(unmapped[i], data, RespSlverr, "unmapped: ");
    ond_tb_report::check(data == 0, $sformatf("unmapped %03h reads %08h", unmapped[i], data));
  end

  // read-only registers keep their values; their response is not specified
  foreach (read_only[i]) lite_write_raw(read_only[i], 32'hFFFF_FFFF, 4'hF, resp);
  check_idle("after writes to read-only registers: ");

  // fields that read back, and the bits that read zero
  write_reg(AddrCtrl, CtrlRetryEn);
  retry_en = 1;
  write_reg(AddrCommand, 32'hFFFF_FFFF);
  command = 32'hFFFF_FFFF;
  write_reg(AddrIrqEnable, 32'hFFFF_FFFF);
  irq_enable = IrqDone | IrqError;
  check_idle("after all-ones writes: ");
  write_reg(AddrCtrl, 32'h0);
  retry_en = 0;
  write_reg(AddrCommand, 32'h0000_0102, 4'b0001);
  command = 32'h0000_0F02;
  check_idle("after a COMMAND byte write: ");
  write_reg(AddrCommand, 32'h0000_0000);
  command = '0;

  // address bits 1:0 are ignored
  check_reg(AddrId | 12'h3, EcId, '1, "ID at offset 3: ");
  write_reg(AddrPointX + 12'h6, 32'hCAFE_F00D);
  point_x[63:32] = 32'hCAFE_F00D;

  // window words by byte strobe, SCALAR write-only, RESULT read-only
  write_reg(AddrPointY + 12'h8, 32'h1122_3344);
  write_reg(AddrPointY + 12'h8, 32'hAABB_CCDD, 4'b0101);
  point_y[95:64] = 32'h11BB_33DD;
  write_reg(AddrScalar + 12'h2C, 32'h5555_AAAA);
  write_reg(AddrResultX, 32'h1234_5678, 4'hF, RespSlverr, "RESULT_X: ");
  write_reg(AddrResultY + 12'h2C, 32'h1234_5678, 4'hF, RespSlverr, "RESULT_Y: ");
  check_idle("after window writes: ");
  write_window(AddrPointX, '0);
  write_window(AddrPointY, '0);

  // ABORT while idle, START with CLEAR while idle
  write_reg(AddrCtrl, CtrlAbort);
  write_reg(AddrCtrl, CtrlStart | CtrlClear, 4'hF, RespSlverr, "START with CLEAR: ");
  check_idle("after ABORT and START with CLEAR while idle: ");

  // interrupt: DONE, W1C by byte, masking
  op = random_op(0, 0, "reserved curve for the interrupt");
  op.curve = 5;
  run_op(op, cycles);
  ond_tb_report::check(vif.irq === 1'b1, "irq_o low with ERROR set and enabled");
  write_reg(AddrIrqEnable, IrqDone);
  irq_enable = IrqDone;
  check_idle("with ERROR masked: ");
  write_reg(AddrIrqStatus, IrqError, 4'b0010);
  check_idle("after a W1C without its byte: ");
  write_reg(AddrIrqEnable, IrqDone | IrqError);
  irq_enable = IrqDone | IrqError;
  write_reg(AddrIrqStatus, IrqDone);
  check_idle("after a W1C of DONE: ");
  write_reg(AddrIrqStatus, IrqError);
  irq_status = '0;
  check_idle("after a W1C of ERROR: ");
  op = random_op(2, 0, "X25519 KEYGEN for the interrupt");
  run_op(op, cycles);
  ond_tb_report::check(vif.irq === 1'b1 && irq_status == IrqDone,
                       "irq_o low or ERROR set after a success");
  write_reg(AddrIrqStatus, 32'hFFFF_FFFF);
  irq_status = '0;
  check_idle("after a W1C of all ones: ");
endtask

// TEST SELECTION
task run_own_test(output bit known);
  known = 1;
  case (test_name)
    "model_selftest": test_model_selftest();
    "registers": test_registers();
    "result_words": test_result_words();
    "outcomes": test_outcomes();
    "invalid_points": test_invalid_points();
    "x25519_u_edges": test_x25519_u_edges();
    "vectors_rfc7748": test_vectors_rfc7748();
    "ops_p256_keygen": test_ops(0, 0);
    "ops_p256_ecdh": test_ops(0, 1);
    "ops_p384_keygen": test_ops(1, 0);
    "ops_p384_ecdh": test_ops(1, 1);
    "ops_x25519_keygen": test_ops(2, 0);
    "ops_x25519_ecdh": test_ops(2, 1);
    "busy_access": test_busy_access();
    "abort_p256": test_abort(0);
    "abort_p384": test_abort(1);
    "abort_x25519": test_abort(2);
    "clear": test_clear();
    "status_busy_done": test_status_busy_done();
    "abort_phases_p256": test_abort_phases(0);
    "abort_phases_x25519": test_abort_phases(2);
    "reset_busy": test_reset_busy();
    "entropy_stall": test_entropy_stall();
    "backpressure": test_backpressure();
    "random_ops": test_random_ops();
    "target_e1": test_target_e1();
    "target_e2": test_target_e2();
    default: known = 0;
  endcase
endtask
