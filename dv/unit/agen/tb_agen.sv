// Unit test of the address generator against a slot model and a plain-integer lane model
module tb_agen;
  import ond_pkg::*;
  import ond_seq_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned DrainCycles = IssueToCommit + 2;
  localparam int unsigned ModelSlots = 6;
  localparam int unsigned MaxMessages = 8;
  localparam longint NoWrite = -1000;
  localparam longint Unread = -1;

  // DEVICE UNDER TEST
  logic   clk;
  logic   rst_n;
  logic   abort;
  logic   start;
  logic   armed;
  pass_t  pass;
  logic   ready;
  logic   busy;
  logic   hold;
  logic   ld_valid;
  logic   st_room;
  issue_t issue;

  assign start = armed && ready;

  ond_seq_agen u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .abort_i   (abort),
      .start_i   (start),
      .pass_i    (pass),
      .ready_o   (ready),
      .busy_o    (busy),
      .hold_i    (hold),
      .ld_valid_i(ld_valid),
      .st_room_i (st_room),
      .issue_o   (issue)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

  // RANDOM NUMBERS
  // Own xorshift generators keep the sequences the same in every simulator
  int unsigned data_state;
  int unsigned stall_state;

  function automatic int unsigned xorshift(int unsigned state);
    int unsigned value;
    value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  function automatic int unsigned next_data();
    data_state = xorshift(data_state);
    return data_state;
  endfunction

  // MODULAR ARITHMETIC
  longint modulus;

  function automatic longint mod_add(longint a, longint b);
    return (a + b) % modulus;
  endfunction

  function automatic longint mod_sub(longint a, longint b);
    return (a - b + modulus) % modulus;
  endfunction

  function automatic longint mod_mul(longint a, longint b);
    return (a * b) % modulus;
  endfunction

  function automatic longint mod_pow(longint base, longint exponent);
    longint result;
    longint power;
    longint remaining;
    result = 1;
    power = base % modulus;
    remaining = exponent;
    while (remaining > 0) begin
      if (remaining[0]) result = mod_mul(result, power);
      power = mod_mul(power, power);
      remaining = remaining >> 1;
    end
    return result;
  endfunction

  function automatic longint mod_inv(longint a);
    return mod_pow(a, modulus - 2);
  endfunction

  function automatic int unsigned reverse_bits(int unsigned value, int unsigned bits);
    int unsigned result;
    result = 0;
    for (int unsigned b = 0; b < bits; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  // TEST PARAMETERS AND TABLES
  int unsigned log_n;
  int unsigned n;
  longint      psi        [NumSets];
  longint      table_value[NumSets] [TableEntries];

  task automatic configure(input longint p, input int unsigned log_size);
    longint generator;
    longint root;
    longint omega_inv;
    longint psi_inv;
    longint n_inv;
    modulus = p;
    log_n = log_size;
    n = 1 << log_size;

    // primitive 2n-th root: psi^n = -1
    root = 0;
    generator = 2;
    while (root == 0) begin
      root = mod_pow(generator, (p - 1) / (2 * n));
      if (mod_pow(root, longint'(n)) != p - 1) root = 0;
      generator++;
    end
    psi[0] = root;
    psi[1] = mod_pow(root, 3);

    for (int unsigned set = 0; set < NumSets; set++) begin
      omega_inv = mod_inv(mod_mul(psi[set], psi[set]));
      psi_inv = mod_inv(psi[set]);
      n_inv = mod_inv(longint'(n));
      for (int unsigned k = 0; k < n; k++) begin
        table_value[set][k] = mod_pow(psi[set], longint'(reverse_bits(k, log_n)));
        table_value[set][n+n/2+k] = mod_mul(mod_pow(psi_inv, longint'(k)), n_inv);
      end
      for (int unsigned k = 0; k < n / 2; k++) begin
        table_value[set][n+k] = mod_pow(omega_inv, longint'(reverse_bits(k, log_n - 1)));
      end
    end
  endtask

  // SLOT MODEL
  typedef struct packed {
    longint commit;
    int     slot;
    int     pos;
    longint value;
  } write_t;

  longint slot_data[ModelSlots][MaxN];
  longint last_write[ModelSlots][MaxN];
  write_t pending[$];
  longint load_stream[MaxN];
  longint store_stream[$];

  // MONITOR STATE
  longint cycle;
  pass_t current;
  int unsigned issue_count;
  int unsigned load_index;
  int unsigned passes_started;
  int unsigned passes_finished;
  bit expect_busy;
  int unsigned hazard_errors;
  int unsigned conflict_errors;
  int unsigned field_errors;
  int unsigned tap_errors;
  int unsigned count_errors;
  int unsigned flow_errors;
  longint closest_read;  // fewest cycles from a write to a read of its position

  function automatic void report(input string what, input int unsigned count);
    if (count < MaxMessages) $display("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int unsigned actual_pos(sp_req_t request, int unsigned lane);
    if (request.reverse) return reverse_bits(int'(request.pos[lane]), log_n);
    return int'(request.pos[lane]);
  endfunction

  function automatic int unsigned expected_issues(pass_t value);
    int unsigned layer_issues;
    layer_issues = log_n * n / (2 * NumLanes);
    case (value.kind)
      PassNtt:  return layer_issues;
      PassIntt: return layer_issues + n / NumLanes;
      default:  return n / NumLanes;
    endcase
  endfunction

  // Request fields every valid group must carry
  function automatic void check_group(input sp_req_t request, input string name);
    if (!request.valid) return;
    if (request.log_n != log_n_t'(log_n) || request.lane_en != '1
        || int'(request.slot) >= ModelSlots) begin
      field_errors++;
      report({name, ": wrong slot, log_n or lane enables"}, field_errors);
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (actual_pos(request, lane) >= n) begin
        field_errors++;
        report({name, ": position out of range"}, field_errors);
      end
    end
  endfunction

  // Every pair of accesses to one slot in one cycle must hit different banks
  function automatic void check_banks(input sp_req_t first, input sp_req_t second,
                                      input string name);
    for (int unsigned a = 0; a < NumLanes; a++) begin
      for (int unsigned b = 0; b < NumLanes; b++) begin
        if (first.valid && second.valid && first.slot == second.slot && bank_of(
                pos_t'(actual_pos(first, a))
            ) == bank_of(
                pos_t'(actual_pos(second, b))
            )) begin
          conflict_errors++;
          report(
              $sformatf(
              "%s: bank conflict at %0d and %0d", name, actual_pos(first, a), actual_pos(second, b)
              ), conflict_errors);
        end
      end
    end
  endfunction

  function automatic void check_banks_within(input sp_req_t group, input string name);
    for (int unsigned a = 0; a < NumLanes; a++) begin
      for (int unsigned b = a + 1; b < NumLanes; b++) begin
        if (group.valid && bank_of(
                pos_t'(actual_pos(group, a))
            ) == bank_of(
                pos_t'(actual_pos(group, b))
            )) begin
          conflict_errors++;
          report(
              $sformatf(
              "%s: bank conflict at %0d and %0d", name, actual_pos(group, a), actual_pos(group, b)),
              conflict_errors);
        end
      end
    end
  endfunction

  // Read a group at issue; a write issued IssueToCommit cycles ago or less has
  // not reached the banks yet
  function automatic void read_group(input sp_req_t request, output longint values[NumLanes]);
    int unsigned pos;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      values[lane] = Unread;
      if (request.valid && int'(request.slot) < ModelSlots) begin
        pos = actual_pos(request, lane) % n;
        ReadAfterCommit :
        assert (cycle - last_write[request.slot][pos] > longint'(IssueToCommit))
        else begin
          hazard_errors++;
          report($sformatf(
                 "hazard: slot %0d position %0d read %0d cycles after its write",
                 request.slot,
                 pos,
                 cycle - last_write[request.slot][pos]
                 ), hazard_errors);
        end
        if (cycle - last_write[request.slot][pos] < closest_read) begin
          closest_read = cycle - last_write[request.slot][pos];
        end
        values[lane] = slot_data[request.slot][pos];
      end
    end
  endfunction

  function automatic longint pick(input operand_src_e source, input int unsigned lane,
                                  input longint x_data[NumLanes], input longint y_data[NumLanes],
                                  input longint w_data[NumLanes], input longint tw_data[NumLanes],
                                  input longint immediate);
    longint value;
    case (source)
      SrcGroupX: value = x_data[lane];
      SrcGroupY: value = y_data[lane];
      SrcGroupW: value = w_data[lane];
      SrcTwiddle: value = tw_data[lane];
      SrcImmediate: value = immediate;
      default: value = Unread;
    endcase
    if (value == Unread) begin
      field_errors++;
      report($sformatf("lane %0d takes an operand from an unread source %0d", lane, source),
             field_errors);
      value = 0;
    end
    return value;
  endfunction

  function automatic void check_tap(input chk_tap_t tap, input tap_kind_e kind, input bit last,
                                    input sp_req_t group0, input sp_req_t group1,
                                    input bit use_group1, input string name);
    bit wrong;
    wrong = (tap.kind != kind);
    if (kind == TapNone) begin
      wrong |= tap.last;
    end else begin
      wrong |= (tap.last != last) || (tap.lane_en != '1);
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        wrong |= (int'(tap.pos0[lane]) != actual_pos(group0, lane));
        if (use_group1) wrong |= (int'(tap.pos1[lane]) != actual_pos(group1, lane));
      end
    end
    if (wrong) begin
      tap_errors++;
      report($sformatf(
             "%s: tap kind %0d last %0d, expected kind %0d last %0d",
             name,
             tap.kind,
             tap.last,
             kind,
             last
             ), tap_errors);
    end
  endfunction

  function automatic void check_taps();
    int unsigned layer_issues;
    int unsigned layer;
    bit          layer_last;
    bit          pass_last;
    tap_kind_e   data_kind;
    layer_issues = n / (2 * NumLanes);
    layer = issue_count / layer_issues;
    layer_last = (issue_count % layer_issues) == layer_issues - 1;
    pass_last = (issue_count + 1 == expected_issues(current));
    data_kind = (current.domain == DomainNtt) ? TapCapture : TapNatural;
    case (current.kind)
      PassNtt: begin
        check_tap(issue.tap_rd, (layer == 0 && current.tap_rd_en) ? TapLayer : TapNone, layer_last,
                  issue.rd_x, issue.rd_y, 1'b1, "ntt read tap");
        check_tap(issue.tap_wr, (layer == log_n - 1 && current.tap_wr_en) ? TapCapture : TapNone,
                  layer_last, issue.wr0, issue.wr1, 1'b1, "ntt write tap");
      end
      PassIntt: begin
        check_tap(issue.tap_rd, (layer == 0 && current.tap_rd_en) ? TapCapture : TapNone,
                  layer_last, issue.rd_x, issue.rd_y, 1'b1, "intt read tap");
        check_tap(issue.tap_wr, (layer >= log_n && current.tap_wr_en) ? TapNatural : TapNone,
                  pass_last, issue.wr0, issue.wr0, 1'b0, "intt write tap");
      end
      PassPointwise: begin
        check_tap(issue.tap_rd, current.tap_rd_en ? data_kind : TapNone, pass_last, issue.rd_x,
                  issue.rd_x, 1'b1, "pointwise read tap");
        check_tap(issue.tap_wr, current.tap_wr_en ? data_kind : TapNone, pass_last, issue.wr0,
                  issue.wr0, 1'b0, "pointwise write tap");
      end
      PassLoad: begin
        check_tap(issue.tap_rd, TapNone, 1'b0, issue.wr0, issue.wr0, 1'b0, "load read tap");
        check_tap(issue.tap_wr, current.tap_wr_en ? data_kind : TapNone, pass_last, issue.wr0,
                  issue.wr0, 1'b0, "load write tap");
      end
      default: begin
        check_tap(issue.tap_rd, current.tap_rd_en ? data_kind : TapNone, pass_last, issue.rd_x,
                  issue.rd_x, 1'b0, "store read tap");
        check_tap(issue.tap_wr, current.tap_wr_en ? data_kind : TapNone, pass_last, issue.rd_x,
                  issue.rd_x, 1'b0, "store write tap");
      end
    endcase
  endfunction

  // One issue through the lane model: operands now, writes IssueToCommit later
  function automatic void model_issue();
    longint     x_data     [NumLanes];
    longint     y_data     [NumLanes];
    longint     w_data     [NumLanes];
    longint     tw_data    [NumLanes];
    longint     out0       [NumLanes];
    longint     out1       [NumLanes];
    longint     x;
    longint     y;
    longint     w;
    longint     product;
    longint     load_value;
    lane_ctrl_t ctrl;
    write_t     entry;

    check_group(issue.rd_x, "rd_x");
    check_group(issue.rd_y, "rd_y");
    check_group(issue.rd_w, "rd_w");
    check_group(issue.wr0, "wr0");
    check_group(issue.wr1, "wr1");
    check_banks_within(issue.rd_x, "rd_x");
    check_banks_within(issue.rd_y, "rd_y");
    check_banks_within(issue.rd_w, "rd_w");
    check_banks_within(issue.wr0, "wr0");
    check_banks_within(issue.wr1, "wr1");
    check_banks(issue.rd_x, issue.rd_y, "rd_x/rd_y");
    check_banks(issue.rd_x, issue.rd_w, "rd_x/rd_w");
    check_banks(issue.rd_y, issue.rd_w, "rd_y/rd_w");
    check_banks(issue.wr0, issue.wr1, "wr0/wr1");

    read_group(issue.rd_x, x_data);
    read_group(issue.rd_y, y_data);
    read_group(issue.rd_w, w_data);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      tw_data[lane] = Unread;
      if (issue.tw.valid) begin
        if (issue.tw.set != current.set || issue.tw.lane_en != '1
            || int'(issue.tw.index[lane]) >= (5 * n) / 2) begin
          field_errors++;
          report("twiddle request with a wrong set, enable or index", field_errors);
        end else begin
          tw_data[lane] = table_value[issue.tw.set][issue.tw.index[lane]];
        end
      end
    end

    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      ctrl = issue.lane[lane];
      load_value = (current.kind == PassLoad) ? load_stream[(load_index+lane)%n] : 0;
      out0[lane] = Unread;
      out1[lane] = Unread;
      if (!ctrl.valid) begin
        field_errors++;
        report("lane control not valid on an issue", field_errors);
      end
      case (ctrl.mode)
        LaneCt: begin
          x = pick(ctrl.x_src, lane, x_data, y_data, w_data, tw_data, 0);
          y = pick(ctrl.y_src, lane, x_data, y_data, w_data, tw_data, load_value);
          w = pick(ctrl.w_src, lane, x_data, y_data, w_data, tw_data, 1);
          product = mod_mul(w, y);
          out0[lane] = mod_add(x, product);
          out1[lane] = mod_sub(x, product);
        end
        LaneGs: begin
          x = pick(ctrl.x_src, lane, x_data, y_data, w_data, tw_data, 0);
          y = pick(ctrl.y_src, lane, x_data, y_data, w_data, tw_data, load_value);
          w = pick(ctrl.w_src, lane, x_data, y_data, w_data, tw_data, 1);
          out0[lane] = mod_add(x, y);
          out1[lane] = mod_mul(mod_sub(x, y), w);
        end
        LaneMul: begin
          y = pick(ctrl.y_src, lane, x_data, y_data, w_data, tw_data, load_value);
          w = pick(ctrl.w_src, lane, x_data, y_data, w_data, tw_data, 1);
          out0[lane] = mod_mul(w, y);
        end
        LaneMac: begin
          x = pick(ctrl.x_src, lane, x_data, y_data, w_data, tw_data, 0);
          y = pick(ctrl.y_src, lane, x_data, y_data, w_data, tw_data, load_value);
          w = pick(ctrl.w_src, lane, x_data, y_data, w_data, tw_data, 1);
          out0[lane] = mod_add(x, mod_mul(w, y));
        end
        LaneAdd: begin
          x = pick(ctrl.x_src, lane, x_data, y_data, w_data, tw_data, 0);
          y = pick(ctrl.y_src, lane, x_data, y_data, w_data, tw_data, load_value);
          out0[lane] = mod_add(x, y);
        end
        LaneSub: begin
          x = pick(ctrl.x_src, lane, x_data, y_data, w_data, tw_data, 0);
          y = pick(ctrl.y_src, lane, x_data, y_data, w_data, tw_data, load_value);
          out0[lane] = mod_sub(x, y);
        end
        default: begin
          field_errors++;
          report("unknown lane mode", field_errors);
        end
      endcase
    end

    // writes land IssueToCommit cycles later
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (issue.wr0.valid) begin
        entry.commit = cycle + longint'(IssueToCommit);
        entry.slot = int'(issue.wr0.slot) % ModelSlots;
        entry.pos = actual_pos(issue.wr0, lane) % n;
        entry.value = out0[lane];
        if (out0[lane] == Unread) begin
          field_errors++;
          report("write of an output the lane does not produce", field_errors);
        end
        last_write[entry.slot][entry.pos] = cycle;
        pending.push_back(entry);
      end
      if (issue.wr1.valid) begin
        entry.commit = cycle + longint'(IssueToCommit);
        entry.slot = int'(issue.wr1.slot) % ModelSlots;
        entry.pos = actual_pos(issue.wr1, lane) % n;
        entry.value = out1[lane];
        if (out1[lane] == Unread) begin
          field_errors++;
          report("write of an output the lane does not produce", field_errors);
        end
        last_write[entry.slot][entry.pos] = cycle;
        pending.push_back(entry);
      end
      if (issue.to_store) store_stream.push_back(out0[lane]);
    end

    // pass bookkeeping
    if (issue.to_store != (current.kind == PassStore)) begin
      field_errors++;
      report("to_store does not match the pass", field_errors);
    end
    if (current.kind == PassLoad) load_index += NumLanes;
    check_taps();
    if (issue.last != (issue_count + 1 == expected_issues(current))) begin
      count_errors++;
      report($sformatf("last flag at issue %0d of %0d", issue_count + 1, expected_issues(current)),
             count_errors);
    end
    issue_count++;
    if (issue.last) passes_finished++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      current = '0;
      issue_count = 0;
      expect_busy = 1'b0;
    end else if (abort) begin
      // The sequencer blocks the writes still in flight
      pending.delete();
      current = '0;
      issue_count = 0;
      expect_busy = 1'b0;
    end else begin
      // flow: issue exactly when the pass has work and nothing stalls it
      if (expect_busy && !busy) begin
        flow_errors++;
        report("no pass running in the cycle after a start", flow_errors);
      end
      expect_busy = 1'b0;
      if (!busy && (issue.valid || !ready)) begin
        flow_errors++;
        report("idle but issuing or not ready", flow_errors);
      end
      if (busy && issue.valid != (!hold && (current.kind != PassLoad || ld_valid)
                                  && (current.kind != PassStore || st_room))) begin
        flow_errors++;
        report("issue valid does not follow the stalls", flow_errors);
      end

      if (issue.valid) model_issue();

      while (pending.size() > 0 && pending[0].commit <= cycle) begin
        slot_data[pending[0].slot][pending[0].pos] = pending[0].value;
        void'(pending.pop_front());
      end

      if (start) begin
        if (busy && !(issue.valid && issue.last)) begin
          flow_errors++;
          report("start taken while a pass still has work", flow_errors);
        end
        current = pass;
        issue_count = 0;
        load_index = 0;
        passes_started++;
        expect_busy = 1'b1;
      end
    end
    cycle++;
  end

  // STALLS
  int unsigned hold_percent;
  int unsigned load_percent;  // chance a load group is there
  int unsigned room_percent;  // chance the store FIFO has room

  always @(posedge clk) begin
    stall_state = xorshift(stall_state);
    hold <= (stall_state % 100) < hold_percent;
    stall_state = xorshift(stall_state);
    ld_valid <= (stall_state % 100) < load_percent;
    stall_state = xorshift(stall_state);
    st_room <= (stall_state % 100) < room_percent;
  end

  task automatic set_stalls(input int unsigned hold_value, input int unsigned load_value,
                            input int unsigned room_value);
    hold_percent = hold_value;
    load_percent = load_value;
    room_percent = room_value;
  endtask

  // CHECKS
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

  task automatic clear_monitor();
    hazard_errors = 0;
    conflict_errors = 0;
    field_errors = 0;
    tap_errors = 0;
    count_errors = 0;
    flow_errors = 0;
  endtask

  task automatic check_monitor(input string name);
    check(hazard_errors == 0, $sformatf("%s: %0d read-after-write hazards", name, hazard_errors));
    check(conflict_errors == 0, $sformatf("%s: %0d bank conflicts", name, conflict_errors));
    check(field_errors == 0, $sformatf("%s: %0d request or lane field errors", name, field_errors));
    check(tap_errors == 0, $sformatf("%s: %0d tap errors", name, tap_errors));
    check(count_errors == 0, $sformatf("%s: %0d issue count errors", name, count_errors));
    check(flow_errors == 0, $sformatf("%s: %0d flow errors", name, flow_errors));
    check(passes_started == passes_finished, $sformatf(
          "%s: %0d passes started, %0d finished", name, passes_started, passes_finished));
  endtask

  // PASS DRIVER
  bit tap_read;
  bit tap_write;

  function automatic pass_t make_pass(input pass_kind_e kind, input lane_mode_e mode, input int dst,
                                      input int src_a, input int src_b, input domain_e domain,
                                      input bit reverse, input bit set);
    pass_t value;
    value = '0;
    value.kind = kind;
    value.mode = mode;
    value.dst = slot_id_t'(dst);
    value.src_a = slot_id_t'(src_a);
    value.src_b = slot_id_t'(src_b);
    value.domain = domain;
    value.reverse = reverse;
    value.log_n = log_n_t'(log_n);
    value.set = set;
    value.tap_rd_en = tap_read;
    value.tap_wr_en = tap_write;
    return value;
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (busy || armed);
    repeat (DrainCycles) @(posedge clk);
  endtask

  // A chained pass is offered at once and starts in the last issue cycle of
  // the one before; any other pass waits until the pipeline has drained
  task automatic run_pass(input pass_t value, input bit chain);
    if (!chain) wait_idle();
    pass  <= value;
    armed <= 1'b1;
    do @(posedge clk); while (!start);
    armed <= 1'b0;
    if (chain) check(busy && issue.valid && issue.last, "chained pass starts with the last issue");
  endtask

  // REFERENCE MODELS
  typedef longint poly_t[MaxN];

  function automatic void random_poly(output poly_t poly);
    for (int unsigned i = 0; i < MaxN; i++) begin
      poly[i] = (i < n) ? longint'(next_data()) % modulus : 0;
    end
  endfunction

  // Slot position k holds a(psi^(2 brv(k) + 1))
  function automatic void reference_ntt(input poly_t poly, input longint root,
                                        output poly_t result);
    longint point;
    longint sum;
    for (int unsigned k = 0; k < MaxN; k++) result[k] = 0;
    for (int unsigned k = 0; k < n; k++) begin
      point = mod_pow(root, 2 * reverse_bits(k, log_n) + 1);
      sum   = 0;
      for (int i = int'(n) - 1; i >= 0; i--) sum = mod_add(mod_mul(sum, point), poly[i]);
      result[k] = sum;
    end
  endfunction

  function automatic void negacyclic_product(input poly_t a, input poly_t b, output poly_t result);
    longint product;
    for (int unsigned k = 0; k < MaxN; k++) result[k] = 0;
    for (int unsigned i = 0; i < n; i++) begin
      for (int unsigned j = 0; j < n; j++) begin
        product = mod_mul(a[i], b[j]);
        if (i + j < n) result[i+j] = mod_add(result[i+j], product);
        else result[i+j-n] = mod_sub(result[i+j-n], product);
      end
    end
  endfunction

  function automatic void write_slot(input int slot, input poly_t poly);
    for (int unsigned i = 0; i < MaxN; i++) slot_data[slot][i] = poly[i];
  endfunction

  function automatic void read_slot(input int slot, output poly_t poly);
    for (int unsigned i = 0; i < MaxN; i++) poly[i] = slot_data[slot][i];
  endfunction

  function automatic int unsigned slot_mismatches(input int slot, input poly_t expected);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < n; i++) begin
      if (slot_data[slot][i] != expected[i]) count++;
    end
    return count;
  endfunction

  task automatic check_slot(input int slot, input poly_t expected, input string name);
    int unsigned mismatches;
    mismatches = slot_mismatches(slot, expected);
    check(mismatches == 0, $sformatf(
          "%s: %0d of %0d positions of slot %0d wrong", name, mismatches, n, slot));
  endtask

  // TESTS
  task automatic test_load_store(input string config_name);
    poly_t coef;
    poly_t ntt_data;
    poly_t expected;
    string name;
    name = {config_name, " load/store"};
    clear_monitor();
    set_stalls(10, 60, 50);

    random_poly(coef);
    for (int unsigned i = 0; i < n; i++) load_stream[i] = coef[i];
    run_pass(make_pass(PassLoad, LaneMul, 0, 0, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    wait_idle();
    check_slot(0, coef, {name, " natural load"});

    random_poly(ntt_data);
    for (int unsigned i = 0; i < n; i++) load_stream[i] = ntt_data[i];
    run_pass(make_pass(PassLoad, LaneMul, 3, 0, 0, DomainNtt, 1'b1, 1'b1), 1'b0);
    wait_idle();
    for (int unsigned i = 0; i < MaxN; i++) expected[i] = 0;
    for (int unsigned i = 0; i < n; i++) expected[reverse_bits(i, log_n)] = ntt_data[i];
    check_slot(3, expected, {name, " reversed load"});

    // stores, the second chained to the first
    store_stream.delete();
    run_pass(make_pass(PassStore, LaneMul, 0, 0, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    run_pass(make_pass(PassStore, LaneMul, 0, 3, 0, DomainNtt, 1'b1, 1'b0), 1'b1);
    wait_idle();
    check(store_stream.size() == 2 * n, $sformatf(
          "%s: %0d stored of %0d", name, store_stream.size(), 2 * n));
    if (store_stream.size() == 2 * n) begin
      int unsigned mismatches;
      mismatches = 0;
      for (int unsigned i = 0; i < n; i++) begin
        if (store_stream[i] != coef[i]) mismatches++;
        if (store_stream[n+i] != ntt_data[i]) mismatches++;
      end
      check(mismatches == 0, $sformatf("%s: %0d stored coefficients out of order", name, mismatches
            ));
    end

    // load chained behind a store of another slot
    store_stream.delete();
    for (int unsigned i = 0; i < n; i++) load_stream[i] = ntt_data[i];
    run_pass(make_pass(PassStore, LaneMul, 0, 0, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    run_pass(make_pass(PassLoad, LaneMul, 5, 0, 0, DomainNtt, 1'b0, 1'b0), 1'b1);
    wait_idle();
    check_slot(5, ntt_data, {name, " load after store"});
    check(store_stream.size() == n, {name, ": chained store length"});
    check_monitor(name);
  endtask

  task automatic test_transforms(input string config_name, input bit set,
                                 input int unsigned hold_value);
    poly_t coef;
    poly_t forward;
    string name;
    name = $sformatf("%s transforms set %0d hold %0d%%", config_name, set, hold_value);
    clear_monitor();
    set_stalls(hold_value, 100, 100);
    tap_read  = !set;
    tap_write = !set;

    random_poly(coef);
    write_slot(0, coef);
    reference_ntt(coef, psi[set], forward);

    run_pass(make_pass(PassNtt, LaneCt, 1, 0, 0, DomainCoef, 1'b0, set), 1'b0);
    wait_idle();
    check_slot(1, forward, {name, " ntt"});
    check_slot(0, coef, {name, " ntt source kept"});

    run_pass(make_pass(PassIntt, LaneGs, 2, 1, 1, DomainNtt, set, set), 1'b0);
    wait_idle();
    check_slot(2, coef, {name, " intt(ntt(a))"});
    check_slot(1, forward, {name, " intt source kept"});

    // in place, and the inverse chained behind the forward transform
    write_slot(4, coef);
    run_pass(make_pass(PassNtt, LaneCt, 4, 4, 4, DomainCoef, 1'b0, set), 1'b0);
    wait_idle();
    check_slot(4, forward, {name, " in-place ntt"});
    run_pass(make_pass(PassNtt, LaneCt, 4, 0, 0, DomainCoef, 1'b0, set), 1'b0);
    run_pass(make_pass(PassIntt, LaneGs, 4, 4, 4, DomainNtt, 1'b0, set), 1'b1);
    wait_idle();
    check_slot(4, coef, {name, " chained in-place intt(ntt(a))"});
    check_monitor(name);
    tap_read  = 1'b1;
    tap_write = 1'b1;
  endtask

  task automatic test_pointwise(input string config_name);
    string name;
    poly_t original[ModelSlots];
    poly_t expected;
    int    dst;
    int    src_a;
    int    src_b;
    lane_mode_e mode;
    domain_e domain;
    int    alias_dst[5];
    int    alias_a[5];
    int    alias_b[5];
    alias_dst = '{2, 0, 1, 4, 3};
    alias_a = '{0, 0, 0, 5, 3};
    alias_b = '{1, 1, 1, 5, 3};
    name = {config_name, " pointwise"};
    clear_monitor();
    set_stalls(25, 100, 100);

    // every mode against every way the three slots can coincide
    for (int unsigned step = 0; step < 4 * 5; step++) begin
      case (step % 4)
        0: mode = LaneMul;
        1: mode = LaneMac;
        2: mode = LaneAdd;
        default: mode = LaneSub;
      endcase
      dst = alias_dst[step/4];
      src_a = alias_a[step/4];
      src_b = alias_b[step/4];
      domain = step[0] ? DomainNtt : DomainCoef;
      tap_read = (step % 3) != 1;
      tap_write = (step % 3) != 2;

      for (int slot = 0; slot < ModelSlots; slot++) begin
        random_poly(original[slot]);
        write_slot(slot, original[slot]);
      end
      for (int unsigned i = 0; i < MaxN; i++) begin
        case (mode)
          LaneMul: expected[i] = mod_mul(original[src_a][i], original[src_b][i]);
          LaneMac:
          expected[i] = mod_add(original[dst][i], mod_mul(original[src_a][i], original[src_b][i]));
          LaneAdd: expected[i] = mod_add(original[src_a][i], original[src_b][i]);
          default: expected[i] = mod_sub(original[src_a][i], original[src_b][i]);
        endcase
      end

      // the order field only steers loads and stores
      run_pass(make_pass(PassPointwise, mode, dst, src_a, src_b, domain, step[1], 1'b0), 1'b0);
      wait_idle();
      check_slot(dst, expected, $sformatf(
                 "%s mode %0d dst %0d a %0d b %0d", name, mode, dst, src_a, src_b));
      for (int slot = 0; slot < ModelSlots; slot++) begin
        if (slot != dst) begin
          check_slot(slot, original[slot], $sformatf("%s mode %0d untouched", name, mode));
        end
      end
    end
    check_monitor(name);
    tap_read  = 1'b1;
    tap_write = 1'b1;
  endtask

  // NTT, NTT, PMUL, INTT back to back, then a store
  task automatic test_multiply(input string config_name);
    string name;
    poly_t a;
    poly_t b;
    poly_t product;
    poly_t sum;
    int unsigned mismatches;
    name = {config_name, " multiply"};
    clear_monitor();
    set_stalls(10, 100, 70);

    random_poly(a);
    random_poly(b);
    write_slot(0, a);
    write_slot(4, b);
    negacyclic_product(a, b, product);

    run_pass(make_pass(PassNtt, LaneCt, 1, 0, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    run_pass(make_pass(PassNtt, LaneCt, 5, 4, 4, DomainCoef, 1'b0, 1'b0), 1'b1);
    run_pass(make_pass(PassPointwise, LaneMul, 1, 1, 5, DomainNtt, 1'b0, 1'b0), 1'b1);
    run_pass(make_pass(PassIntt, LaneGs, 1, 1, 1, DomainNtt, 1'b0, 1'b0), 1'b1);
    wait_idle();
    check_slot(1, product, {name, " negacyclic product"});

    store_stream.delete();
    run_pass(make_pass(PassStore, LaneMul, 0, 1, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    wait_idle();
    mismatches = 0;
    for (int unsigned i = 0; i < n; i++) begin
      if (i >= store_stream.size() || store_stream[i] != product[i]) mismatches++;
    end
    check(mismatches == 0 && store_stream.size() == n, $sformatf(
          "%s: %0d stored product coefficients wrong", name, mismatches));

    // add and subtract chained through one slot
    for (int unsigned i = 0; i < MaxN; i++) sum[i] = mod_add(a[i], b[i]);
    run_pass(make_pass(PassPointwise, LaneAdd, 2, 0, 4, DomainCoef, 1'b0, 1'b0), 1'b0);
    run_pass(make_pass(PassPointwise, LaneSub, 3, 2, 4, DomainCoef, 1'b0, 1'b0), 1'b1);
    wait_idle();
    check_slot(2, sum, {name, " chained add"});
    check_slot(3, a, {name, " chained subtract"});
    check_monitor(name);
  endtask

  // Reset in the middle of a transform, then a load in the first cycle after it
  task automatic test_reset(input string config_name);
    string name;
    poly_t coef;
    name = {config_name, " reset"};
    clear_monitor();
    set_stalls(0, 100, 100);

    run_pass(make_pass(PassNtt, LaneCt, 1, 0, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    repeat (n / (4 * NumLanes) + 3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    check(!busy && ready && !issue.valid, {name, ": idle and ready in reset"});
    @(posedge clk);
    random_poly(coef);
    for (int unsigned i = 0; i < n; i++) load_stream[i] = coef[i];
    passes_started  = 0;
    passes_finished = 0;
    for (int slot = 0; slot < ModelSlots; slot++) begin
      for (int unsigned i = 0; i < MaxN; i++) last_write[slot][i] = NoWrite;
    end
    rst_n <= 1'b1;
    pass  <= make_pass(PassLoad, LaneMul, 2, 0, 0, DomainCoef, 1'b0, 1'b0);
    armed <= 1'b1;
    @(posedge clk);
    check(start, {name, ": start taken in the first cycle after reset"});
    armed <= 1'b0;
    wait_idle();
    check_slot(2, coef, {name, " load after reset"});
    check_monitor(name);
  endtask

  // Abort in the middle of a transform with the stalls held, as in recovery,
  // then a load in the first cycle after the abort ends
  task automatic test_abort(input string config_name);
    string name;
    poly_t coef;
    name = {config_name, " abort"};
    clear_monitor();
    set_stalls(0, 100, 100);

    run_pass(make_pass(PassNtt, LaneCt, 1, 0, 0, DomainCoef, 1'b0, 1'b0), 1'b0);
    repeat (n / (4 * NumLanes) + 5) @(posedge clk);
    check(busy && issue.valid, {name, ": transform running before the abort"});
    set_stalls(100, 100, 100);
    abort <= 1'b1;
    @(posedge clk);
    #1;
    check(!busy && ready && !issue.valid, {name, ": idle and ready one cycle after the abort"});
    repeat (3) @(posedge clk);
    check(!busy && ready && !issue.valid, {name, ": idle while the abort is held"});

    random_poly(coef);
    for (int unsigned i = 0; i < n; i++) load_stream[i] = coef[i];
    passes_started  = 0;
    passes_finished = 0;
    for (int slot = 0; slot < ModelSlots; slot++) begin
      for (int unsigned i = 0; i < MaxN; i++) last_write[slot][i] = NoWrite;
    end
    set_stalls(0, 100, 100);
    abort <= 1'b0;
    pass  <= make_pass(PassLoad, LaneMul, 2, 0, 0, DomainCoef, 1'b0, 1'b0);
    armed <= 1'b1;
    @(posedge clk);
    check(start, {name, ": start taken in the first cycle after the abort"});
    armed <= 1'b0;
    wait_idle();
    check_slot(2, coef, {name, " load after abort"});
    check_monitor(name);
  endtask

  task automatic run_config(input longint p, input int unsigned log_size);
    string name;
    configure(p, log_size);
    name = $sformatf("p %0d n %0d", p, n);
    closest_read = longint'(WatchdogCycles);
    test_load_store(name);
    test_transforms(name, 1'b0, 0);
    test_transforms(name, 1'b1, 20);
    test_pointwise(name);
    test_multiply(name);
    test_reset(name);
    test_abort(name);
    $display("%s: closest read after a write of the same position %0d cycles", name, closest_read);
  endtask

  initial begin
    data_state = 32'h1234_5677;
    stall_state = 32'h0bad_cafe;
    passed = 0;
    failed = 0;
    cycle = 0;
    passes_started = 0;
    passes_finished = 0;
    armed = 1'b0;
    abort = 1'b0;
    pass = '0;
    tap_read = 1'b1;
    tap_write = 1'b1;
    set_stalls(0, 100, 100);
    clear_monitor();
    for (int slot = 0; slot < ModelSlots; slot++) begin
      for (int unsigned i = 0; i < MaxN; i++) begin
        slot_data[slot][i]  = 0;
        last_write[slot][i] = NoWrite;
      end
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_config(12289, 8);
    run_config(7681, 8);
    run_config(12289, 9);
    if (MaxLogN >= 10) run_config(12289, 10);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "agen unit test failed");
    $finish;
  end

endmodule
