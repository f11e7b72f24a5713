// CONTROL HELPERS
// ABORT of the running operation, which must end ABORTED within the bound
task abort_op(ond_ec_tb_op op, string what);
  u64_t abort_cycle;
  irq_rise_cycle = 0;
  write_reg(AddrCtrl, CtrlAbort | (retry_en ? CtrlRetryEn : 32'h0), 4'hF, RespOkay, what);
  abort_cycle = write_response_cycle;
  while (irq_rise_cycle == 0 && vif.cycle - abort_cycle <= AbortBound + 100) begin
    @(posedge vif.clk);
  end
  ond_tb_report::check(irq_rise_cycle != 0 && irq_rise_cycle <= abort_cycle + AbortBound,
                       $sformatf(
                       "%sno end within %0d cycles of ABORT (irq_o rose %0d cycles after it)",
                       what,
                       AbortBound,
                       irq_rise_cycle > abort_cycle ? irq_rise_cycle - abort_cycle : 0
                       ));
  $display("INFO: %sABORT %0d cycles after START, ended %0d cycles later", what,
           abort_cycle - start_cycle,
           irq_rise_cycle > abort_cycle ? irq_rise_cycle - abort_cycle : 0);
  op.error = ErrAborted;
  op.result_x = '0;
  op.result_y = '0;
  end_op(op, what);
endtask

task wait_until(u64_t target);
  while (vif.cycle < target) @(posedge vif.clk);
endtask

// STATUS and windows while an operation runs
task check_busy(string what);
  check_reg(AddrStatus, 32'h0000_0101, 32'h0000_13F7, what);
  check_reg(AddrFaultCause, '0, '1, what);
  check_reg(AddrCommand, command & 32'h0000_0F0F, '1, what);
  check_reg(AddrOpCount, op_count, '1, what);
  check_window(AddrPointX, '0, what);
  check_window(AddrResultX, '0, what);
  check_reg(AddrResultY, '0, '1, what);
  check_reg(AddrScalar, '0, '1, what);
endtask

// ACCESSES WHILE BUSY
task test_busy_access();
  ond_ec_tb_op op = random_op(2, 1, "X25519 ECDH with accesses while busy");
  ond_ec_tb_op next = random_op(0, 0, "P-256 KEYGEN after it");
  u64_t cycles;
  string what = "while busy: ";
  load_op(op);
  start_op(op);
  check_busy(what);
  write_reg(AddrCtrl, CtrlStart, 4'hF, RespSlverr, "START while busy: ");
  write_reg(AddrCtrl, CtrlClear, 4'hF, RespSlverr, "CLEAR while busy: ");
  write_reg(AddrCtrl, CtrlStart | CtrlClear, 4'hF, RespSlverr, "START and CLEAR while busy: ");
  write_reg(AddrCommand, 32'h0000_0001, 4'hF, RespSlverr, "COMMAND while busy: ");
  write_reg(AddrScalar, 32'h1234_5678, 4'hF, RespSlverr, "SCALAR while busy: ");
  write_reg(AddrPointX + 12'h4, 32'h1234_5678, 4'hF, RespSlverr, "POINT_X while busy: ");
  write_reg(AddrPointY + 12'h2C, 32'h1234_5678, 4'hF, RespSlverr, "POINT_Y while busy: ");
  write_reg(AddrResultX, 32'h1234_5678, 4'hF, RespSlverr, "RESULT_X while busy: ");
  write_reg(AddrIrqEnable, IrqDone | IrqError);
  check_busy(what);
  wait_cycles(int'(rng.below(20_000)));
  check_busy(what);
  wait_end(cycles, OpTimeout, what);
  end_op(op, what);

  // the window writes refused while busy changed nothing
  write_window(AddrScalar, next.scalar);
  set_command(next.curve, next.operation);
  start_op(next);
  wait_end(cycles, OpTimeout, next.label);
  end_op(next, {next.label, ": "});
endtask

// ABORT
// One full operation gives the cycle count, then ABORT in mid-ladder and
// again in the inverse, each followed by a correct operation. The inverse
// takes about 23,000 cycles at s = 8 and 50,000 at s = 12 and ends about 4,000
// cycles before the interrupt, so ABORT 14,000 or 28,000 cycles before the
// end lands in it.
task test_abort(int unsigned curve);
  u64_t total;
  u64_t cycles;
  u64_t points[2];
  string phases[2] = '{"mid-ladder", "inverse"};
  ond_ec_tb_op op = random_op(curve, 1, $sformatf("%s ECDH, full", curve_name(curve)));
  run_op(op, total);
  points[0] = total / 2;
  points[1] = total - ((curve == 1) ? 28_000 : 14_000);
  foreach (points[i]) begin
    ond_ec_tb_op aborted = random_op(curve, i, $sformatf(
                                     "%s %s, ABORT %s",
                                     curve_name(curve),
                                     operation_name(i),
                                     phases[i]
                                     ));
    ond_ec_tb_op next = random_op(curve, 1 - i, $sformatf(
                                  "%s %s after ABORT", curve_name(curve), operation_name(1 - i)));
    load_op(aborted);
    start_op(aborted);
    wait_until(start_cycle + points[i]);
    ond_tb_report::check(vif.irq !== 1'b1, $sformatf(
                         "%s: ended before the ABORT point", aborted.label));
    abort_op(aborted, {aborted.label, ": "});
    run_op(next, cycles);
  end
endtask

// CLEAR
task test_clear();
  ond_ec_tb_op op = random_op(0, 1, "P-256 ECDH before CLEAR");
  ond_ec_tb_op next = random_op(2, 1, "X25519 ECDH after CLEAR");
  u64_t cycles;
  logic [31:0] status;
  run_op(op, cycles);
  write_window(AddrScalar, random_big());
  write_window(AddrPointX, random_big());
  write_window(AddrPointY, random_big());
  write_reg(AddrCtrl, CtrlClear);
  read_reg(AddrStatus, status);
  ond_tb_report::check(status[0] && !status[12] && !status[1],
                       $sformatf("STATUS reads %08h right after CLEAR", status));
  write_reg(AddrCtrl, CtrlStart, 4'hF, RespSlverr, "START while clearing: ");
  write_reg(AddrPointX, 32'h1, 4'hF, RespSlverr, "window write while clearing: ");
  write_reg(AddrCtrl, CtrlAbort, 4'hF, RespOkay, "ABORT while clearing: ");
  wait_ready("CLEAR");
  done = 0;
  attempt_known = 0;
  scalar = '0;
  point_x = '0;
  point_y = '0;
  result_x = '0;
  result_y = '0;
  check_idle("after CLEAR: ");
  run_op(next, cycles);
  write_reg(AddrCtrl, CtrlClear);
  wait_ready("second CLEAR");
  done = 0;
  attempt_known = 0;
  result_x = '0;
  check_idle("after CLEAR of an X25519 result: ");
endtask

// RESET
// Reset in mid-operation of each curve, an access in the first cycle after
// it, then a correct operation. The first-cycle window write may be answered
// either way, and what the window holds afterwards must agree with the answer.
task test_reset_busy();
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned curve = round % 3;
    ond_ec_tb_op op = random_op(curve, round % 2, $sformatf(
                                "%s %s, reset in mid-operation",
                                curve_name(curve),
                                operation_name(round % 2)
                                ));
    ond_ec_tb_op next = random_op(curve, 1 - round % 2, $sformatf(
                                  "%s %s after reset", curve_name(curve),
                                  operation_name(1 - round % 2)));
    u64_t cycles;
    load_op(op);
    start_op(op);
    wait_cycles(1000 + int'(rng.below(60_000)));
    reset_with_access(round, $sformatf("reset round %0d: ", round));
    wait_ready("after reset");
    check_idle("after reset in mid-operation: ");
    write_reg(AddrIrqEnable, IrqDone | IrqError);
    irq_enable = IrqDone | IrqError;
    run_op(next, cycles);
  end
endtask

// Reset, and the given access in the first cycle after it
task reset_with_access(int unsigned kind, string what);
  logic [31:0] data;
  logic [1:0] resp;
  vif.rst_n <= 1'b0;
  vif.s_axil_awvalid <= 1'b0;
  vif.s_axil_wvalid <= 1'b0;
  vif.s_axil_bready <= 1'b0;
  vif.s_axil_arvalid <= 1'b0;
  vif.s_axil_rready <= 1'b0;
  in_reset = 1;
  wait_cycles(ResetCycles);
  clear_expected();
  in_reset = 0;
  vif.rst_n <= 1'b1;
  case (kind % 4)
    0: begin
      lite_read_raw(AddrId, data, resp);
      ond_tb_report::check(data == EcId && resp == RespOkay, $sformatf(
                           "%sID in the first cycle reads %08h, answer %0d", what, data, resp));
    end
    1: begin
      lite_write_raw(AddrIrqEnable, IrqDone, 4'hF, resp);
      ond_tb_report::check(resp == RespOkay, $sformatf(
                           "%sIRQ_ENABLE write in the first cycle answered %0d", what, resp));
      irq_enable = IrqDone;
    end
    2: begin
      lite_read_raw(AddrPointY, data, resp);
      ond_tb_report::check(data == 0 && resp == RespOkay, $sformatf(
                           "%sPOINT_Y read in the first cycle gives %08h, answer %0d",
                           what,
                           data,
                           resp
                           ));
    end
    default: begin
      logic [31:0] status;
      lite_write_raw(AddrPointX + 12'h8, 32'hA5A5_0F0F, 4'hF, resp);
      read_reg(AddrStatus, status, RespOkay, what);
      ond_tb_report::check(resp == RespOkay || resp == RespSlverr, $sformatf(
                           "%sPOINT_X write in the first cycle answered %0d", what, resp));
      if (resp == RespOkay) point_x[95:64] = 32'hA5A5_0F0F;
      $display("INFO: %sfirst-cycle window write answered %0d, STATUS then %08h", what, resp,
               status);
    end
  endcase
endtask

// ENTROPY STALLS
// Entropy idle for 50,000 cycles from START, then random gaps, then ABORT
// during a stall; none of it may count a fault.
task test_entropy_stall();
  ond_ec_tb_op op = random_op(2, 1, "X25519 ECDH, 50,000-cycle entropy stall");
  ond_ec_tb_op baseline = random_op(2, 1, "X25519 ECDH, no stall");
  ond_ec_tb_op gaps = random_op(0, 0, "P-256 KEYGEN, entropy gaps");
  ond_ec_tb_op aborted = random_op(1, 1, "P-384 ECDH, ABORT in a stall");
  ond_ec_tb_op next = random_op(1, 0, "P-384 KEYGEN after it");
  u64_t base_cycles;
  u64_t cycles;
  u64_t words;
  run_op(baseline, base_cycles);

  ond_tb_knobs::entropy_gap_percent = 100;
  load_op(op);
  start_op(op);
  words = entropy_words;
  wait_cycles(50_000);
  ond_tb_report::check(entropy_words <= words + 1, "entropy words taken during the stall");
  check_reg(AddrStatus, StatusBusy, StatusBusy, "in the stall: ");
  ond_tb_knobs::entropy_gap_percent = 0;
  wait_end(cycles, OpTimeout, op.label);
  $display("INFO: %0d cycles with the stall, %0d without", cycles, base_cycles);
  end_op(op, {op.label, ": "});

  ond_tb_knobs::entropy_gap_percent = 95;
  run_op(gaps, cycles);

  ond_tb_knobs::entropy_gap_percent = 100;
  load_op(aborted);
  start_op(aborted);
  wait_cycles(5_000);
  abort_op(aborted, {aborted.label, ": "});
  ond_tb_knobs::entropy_gap_percent = 0;
  run_op(next, cycles);
endtask

// AXI4-LITE BACKPRESSURE
task test_backpressure();
  u64_t cycles;
  valid_gap_percent = 40;
  ready_gap_percent = 70;
  addr_data_order = 1;
  check_idle("under backpressure: ");
  for (int unsigned curve = 0; curve < 3; curve++) begin
    ond_ec_tb_op op = random_op(curve, curve % 2, $sformatf(
                                "%s %s under backpressure",
                                curve_name(curve),
                                operation_name(curve % 2)
                                ));
    add_noise(op);
    run_op(op, cycles);
  end
  begin
    ond_ec_tb_op op = random_op(0, 1, "reserved operation under backpressure");
    op.operation = 3;
    run_op(op, cycles);
  end

  // a read and a write outstanding together
  for (int unsigned round = 0; round < 20; round++) begin
    logic [31:0] data;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    logic [31:0] value = 32'(rng.next());
    logic [11:0] word = 12'(4 * rng.below(WindowWords));
    fork
      lite_write_raw(AddrPointY + word, value, 4'hF, write_resp);
      lite_read_raw(round % 2 ? AddrId : AddrIrqEnable, data, read_resp);
    join
    point_y[8*word+:32] = value;
    ond_tb_report::check(write_resp == RespOkay && read_resp == RespOkay
                         && data == (round % 2 ? EcId : irq_enable), $sformatf(
                         "read and write together: answers %0d and %0d, read data %08h",
                         write_resp,
                         read_resp,
                         data
                         ));
  end
  check_idle("after reads and writes together: ");
endtask

// MIXED OPERATIONS
// Random curves, commands and operands, some of them invalid, with RETRY_EN,
// traffic, entropy gaps, ABORT and CLEAR drawn per operation
task test_random_ops();
  int unsigned count;
  u64_t cycles;
  if (!$value$plusargs("ops=%d", count)) count = 8;
  for (int unsigned index = 0; index < count; index++) begin
    int unsigned curve = int'(rng.below(3));
    int unsigned operation = int'(rng.below(2));
    ond_ec_tb_op op = random_op(curve, operation, $sformatf("random op %0d", index));
    int unsigned flavour = int'(rng.below(10));
    op.retry_en = rng.chance(50);
    if (rng.chance(50)) add_noise(op);
    case (flavour)
      0: op.curve = 3 + int'(rng.below(13));
      1: if (curve != 2) op.scalar = rng.chance(50) ? '0 : model.curves[curve].n;
      2: if (curve != 2) op.point_y = model.curves[curve].add(op.point_y, 1);
      default: ;
    endcase
    valid_gap_percent = rng.chance(30) ? int'(rng.below(60)) : 0;
    ready_gap_percent = rng.chance(30) ? int'(rng.below(80)) : 0;
    addr_data_order = rng.chance(50);
    ond_tb_knobs::entropy_gap_percent = rng.chance(30) ? int'(rng.below(90)) : 0;
    op.label = $sformatf("random op %0d, %s", index, curve_name(op.curve));
    if (flavour == 9) begin
      load_op(op);
      start_op(op);
      wait_cycles(100 + int'(rng.below(80_000)));
      if (vif.irq === 1'b1) begin
        wait_end(cycles, OpTimeout, op.label);
        end_op(op, {op.label, ": "});
      end else begin
        abort_op(op, {op.label, ": "});
      end
    end else begin
      run_op(op, cycles);
    end
    if (rng.chance(15)) begin
      write_reg(AddrCtrl, CtrlClear | (retry_en ? CtrlRetryEn : 32'h0));
      wait_ready("CLEAR");
      done = 0;
      attempt_known = 0;
      result_x = '0;
      result_y = '0;
      check_idle("after CLEAR: ");
    end
  end
  valid_gap_percent = 0;
  ready_gap_percent = 0;
  ond_tb_knobs::entropy_gap_percent = 0;
endtask

// TARGETS
// E1: cycles from the START response to irq_o, entropy valid every cycle
task test_target_e1();
  for (int unsigned curve = 0; curve < 3; curve++) begin
    for (int unsigned operation = 0; operation < 2; operation++) begin
      ond_ec_tb_op op = random_op(curve, operation, $sformatf(
                                  "%s %s for E1", curve_name(curve), operation_name(operation)));
      u64_t cycles;
      run_op(op, cycles);
      $display("TARGET E1 %s %s %0d %0d", curve_tag(curve), operation_name(operation), cycles,
               bound_of(curve));
      ond_tb_report::check(cycles <= bound_of(curve), $sformatf(
                           "target E1 missed: %s %s took %0d cycles, bound %0d",
                           curve_name(curve),
                           operation_name(operation),
                           cycles,
                           bound_of(curve)
                           ));
    end
  end
endtask

// E2: one cycle count per curve and command over edge and random scalars,
// the generator and random points. Every operation starts from a reset, so
// that it sees the same entropy words and only the scalar and point differ.
// A second count per curve and command without the reset shows how much the
// randomizers' draws alone move it, and is printed only.
task test_target_e2();
  for (int unsigned curve = 0; curve < 3; curve++) begin
    for (int unsigned operation = 0; operation < 2; operation++) begin
      big_t scalars[$];
      u64_t counts[$];
      u64_t first;
      u64_t free_cycles;
      bit same = 1;
      ond_ec_tb_op free_op;
      edge_scalars(curve, scalars);
      scalars.push_back((curve == 2) ? random_big(256) : random_below(model.curves[curve].n));
      foreach (scalars[i]) begin
        ond_ec_tb_op op = random_op(curve, operation, $sformatf(
                                    "%s %s edge scalar %0d for E2",
                                    curve_name(curve),
                                    operation_name(operation),
                                    i
                                    ));
        u64_t cycles;
        op.scalar = scalars[i];
        if (operation == 1 && i == 0) begin
          op.point_x = model.curves[curve].gx;
          op.point_y = model.curves[curve].gy;
        end
        apply_reset();
        wait_ready("E2 reset");
        write_reg(AddrIrqEnable, IrqDone | IrqError);
        irq_enable = IrqDone | IrqError;
        run_op(op, cycles);
        counts.push_back(cycles);
      end
      first = counts[0];
      foreach (counts[i]) same &= counts[i] == first;
      $display("TARGET E2 %s %s %0d %s over %0d operations", curve_tag(curve),
               operation_name(operation), first, same ? "constant" : "VARIES", counts.size());
      ond_tb_report::check(same, $sformatf("target E2 missed: %s %s cycle counts %p",
                                           curve_name(curve), operation_name(operation), counts));
      free_op = random_op(curve, operation, $sformatf(
                          "%s %s without reset", curve_name(curve), operation_name(operation)));
      run_op(free_op, free_cycles);
      $display("INFO: E2 %s %s %0d cycles with other entropy words", curve_tag(curve),
               operation_name(operation), free_cycles);
    end
  end
endtask

// STATUS FROM START TO DONE
// STATUS is read back to back from a START or ABORT response until it shows
// DONE. BUSY must fall in the cycle in which DONE rises, so every read before
// the DONE read shows BUSY and the DONE read does not.
localparam int unsigned StatusReservedRounds = 40;
localparam int unsigned StatusAbortRounds = 16;
localparam int unsigned StatusMaxGap = 4;
localparam u64_t StatusAbortMin = 20;
localparam u64_t StatusAbortMax = 3000;

// A success runs a ladder of 255 steps of ten products each, over 5,000
// cycles, so a back-to-back poll of it gives far more reads than this.
localparam int unsigned StatusSuccessReads = 100;

// STATUS reads until the first that shows DONE, which must carry the outcome
// of op. A DONE read that still shows BUSY is followed until BUSY falls, so
// that the checks of the end see the engine idle.
task poll_status(ond_ec_tb_op op, u64_t from_cycle, string what, output int unsigned reads,
                 output int unsigned broken);
  logic [31:0] status;
  bit success;
  reads = 0;
  broken = 0;
  do begin
    read_reg(AddrStatus, status, RespOkay, what);
    reads++;
    if (!status[0] && !status[1]) begin
      broken++;
      ond_tb_report::check(0, $sformatf(
                           "%sread %0d shows neither BUSY nor DONE (%08h), %0d cycles on",
                           what,
                           reads,
                           status,
                           vif.cycle - from_cycle
                           ));
    end
    if (vif.cycle - from_cycle > OpTimeout) give_up($sformatf("%sSTATUS.DONE never set", what));
  end while (!status[1]);

  success = op.error == ErrNone;
  if (status[0] || status[2] != success || status[7:4] != 4'(op.error)) begin
    broken++;
    ond_tb_report::check(0, $sformatf(
                         "%sDONE read %0d gives %08h, expected BUSY low, SUCCESS %0b, ERROR %0d",
                         what,
                         reads,
                         status,
                         success,
                         op.error
                         ));
  end
  while (status[0]) begin
    read_reg(AddrStatus, status, RespOkay, what);
    if (vif.cycle - from_cycle > OpTimeout) give_up($sformatf("%sSTATUS.BUSY never fell", what));
  end
endtask

task test_status_busy_done();
  int unsigned checked[3];
  int unsigned broken[3];
  int unsigned broken_by_gap[StatusMaxGap+1];
  int unsigned required;
  int unsigned total_checked;
  int unsigned total_broken;
  string cases[3] = '{"reserved command", "ABORT", "success"};

  // reserved command, every gap before the first read
  for (int unsigned round = 0; round < StatusReservedRounds; round++) begin
    ond_ec_tb_op op = new($sformatf("reserved command, round %0d", round));
    int unsigned gap = round % (StatusMaxGap + 1);
    string what = {op.label, ": "};
    int unsigned reads;
    int unsigned bad;
    op.curve = 3;
    op.operation = 15;
    wait_ready(what);
    set_command(op.curve, op.operation);
    start_op(op);
    wait_cycles(gap);
    poll_status(op, start_cycle, what, reads, bad);
    checked[0] += reads;
    broken[0] += bad;
    broken_by_gap[gap] += bad;
    end_op(op, what);
  end

  // X25519 KEYGEN aborted at a random point
  for (int unsigned round = 0; round < StatusAbortRounds; round++) begin
    ond_ec_tb_op op = random_op(2, 0, $sformatf("X25519 KEYGEN aborted, round %0d", round));
    u64_t delay = StatusAbortMin + rng.below(StatusAbortMax - StatusAbortMin + 1);
    int unsigned gap = round % (StatusMaxGap + 1);
    string what = {op.label, ": "};
    int unsigned reads;
    int unsigned bad;
    wait_ready(what);
    load_op(op);
    start_op(op);
    wait_until(start_cycle + delay);
    ond_tb_report::check(vif.irq !== 1'b1, $sformatf("%sended before the ABORT", what));
    write_reg(AddrCtrl, CtrlAbort, 4'hF, RespOkay, what);
    op.error = ErrAborted;
    op.result_x = '0;
    op.result_y = '0;
    wait_cycles(gap);
    poll_status(op, write_response_cycle, what, reads, bad);
    checked[1] += reads;
    broken[1] += bad;
    end_op(op, what);
  end

  // the cheapest success, every gap before the first read
  for (int unsigned round = 0; round <= StatusMaxGap; round++) begin
    ond_ec_tb_op op = random_op(2, 0, $sformatf("X25519 KEYGEN to success, round %0d", round));
    string what = {op.label, ": "};
    int unsigned reads;
    int unsigned bad;
    wait_ready(what);
    load_op(op);
    start_op(op);
    ond_tb_report::check(op.error == ErrNone, $sformatf("%smodel predicts error %0d", what,
                                                        op.error));
    wait_cycles(round);
    poll_status(op, start_cycle, what, reads, bad);
    checked[2] += reads;
    broken[2] += bad;
    ond_tb_report::check(reads >= StatusSuccessReads, $sformatf(
                         "%sonly %0d STATUS reads before DONE", what, reads));
    end_op(op, what);
  end

  foreach (checked[i]) begin
    $display("INFO: STATUS reads after %s: %0d checked, %0d broken", cases[i], checked[i],
             broken[i]);
    total_checked += checked[i];
    total_broken += broken[i];
  end
  foreach (broken_by_gap[gap]) begin
    $display("INFO: reserved command, %0d idle cycles before the first read: %0d broken", gap,
             broken_by_gap[gap]);
  end
  required = StatusReservedRounds + StatusAbortRounds + (StatusMaxGap + 1) * StatusSuccessReads;
  $display("STATUS READS %0d checked, %0d broken", total_checked, total_broken);
  ond_tb_report::check(total_broken == 0, $sformatf(
                       "%0d STATUS reads broke the rule on BUSY and DONE", total_broken));
  ond_tb_report::check(total_checked >= required, $sformatf(
                       "%0d STATUS reads checked, at least %0d expected", total_checked, required));
endtask
