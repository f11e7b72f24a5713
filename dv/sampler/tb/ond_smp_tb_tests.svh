// HELPERS
smp_params packet_params[$];

function smp_params make_params(int unsigned log_n, int unsigned eta, u64_t q);
  smp_params params = new(log_n, eta, q);
  return params;
endfunction

task send_random(smp_params params, int unsigned count, int signed extra_beats = 0);
  repeat (count) send(smp_packet::random(rng, params.beats() + extra_beats));
endtask

// Waits until the scoreboard holds count polynomials
task wait_polys(int unsigned count, string what);
  u64_t start = cycle;
  while (scoreboard.polys.size() < count) begin
    @(posedge vif.clk);
    if (cycle - start > IdleTimeout)
      give_up($sformatf("%s: %0d polynomials never in flight", what, count));
  end
endtask

// Waits until every started polynomial has ended, leaving the source alone
task wait_polys_done(string what);
  logic [31:0] status;
  u64_t start = cycle;
  while (scoreboard.polys.size() != 0 || scoreboard.input_state != InputIdle) begin
    @(posedge vif.clk);
    if (cycle - start > IdleTimeout) give_up($sformatf("%s: polynomials never ended", what));
  end
  do begin
    reg_read(RegStatus, status);
    if (cycle - start > IdleTimeout) give_up($sformatf("%s: STATUS.BUSY stays set", what));
  end while (status[0]);
endtask

task run_polys(smp_params params, int unsigned count, string what);
  enable(params);
  send_random(params, count);
  wait_idle(what);
  disable_block();
endtask

// MODEL SELF-TEST
// The model's CBD against every vector file
task test_model_selftest();
  smp_packet packets[$];
  read_vectors(packets);
  foreach (packets[k]) begin
    smp_params params = packet_params[k];
    smp_poly   poly = new(0, params, packets[k], 0);
    foreach (packets[k].beats[i]) poly.beats.push_back(packets[k].beats[i]);
    for (int unsigned i = 0; i < params.n; i++) begin
      ond_tb_report::check(poly.coefficient(i) == packets[k].golden[i], $sformatf(
                           "model gives %0d for coefficient %0d of %s, file %0d",
                           poly.coefficient(
                               i
                           ),
                           i,
                           packets[k].name,
                           packets[k].golden[i]
                           ));
    end
  end
  begin
    smp_regs_model model = new();
    bit abort;
    bit enabled;
    bit disabled;
    model.modulus = 32'd16;
    ond_tb_report::check(!model.config_valid(), "model takes an even q");
    model.modulus = 32'h8000_0001;
    ond_tb_report::check(!model.config_valid(), "model takes q above 2^31");
    model.modulus = 32'h7FFF_FFFF;
    ond_tb_report::check(model.config_valid(), "model refuses q = 2^31 - 1");
    ond_tb_report::check(model.write(RegCtrl, 32'h3, 4'hF, 0, abort, enabled, disabled
                         ) == RespOkay && abort && !enabled,
                         "model does not treat ABORT with ENABLE as ABORT");
  end
endtask

// VECTOR FILES

function u64_t read_hex(int fd, string name);
  logic [63:0] value;
  if ($fscanf(fd, "%h", value) != 1) $fatal(1, "short vector file %s", name);
  return u64_t'(value);
endfunction

task read_vectors(ref smp_packet packets[$]);
  string list_path = {cases_dir, "/cases_sampler.txt"};
  string line;
  int list;
  list = $fopen(list_path, "r");
  if (list == 0) $fatal(1, "no case list %s", list_path);
  while ($fgets(
      line, list
  ) != 0) begin
    string file_name;
    string path;
    int fd;
    smp_packet packet;
    smp_params params;
    int unsigned n;
    int unsigned eta;
    u64_t q;
    if (line.len() < 2 || line.substr(0, 1) == "//") continue;
    file_name = line.substr(0, line.len() - 2);
    path = {cases_dir, "/", file_name};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    void'($fgets(line, fd));  // banner
    n = int'(read_hex(fd, path));
    eta = int'(read_hex(fd, path));
    q = read_hex(fd, path);
    params = new($clog2(n), eta, q);
    packet = new(file_name);
    repeat (params.beats()) packet.beats.push_back(read_hex(fd, path));
    packet.golden = new[n];
    foreach (packet.golden[i]) packet.golden[i] = read_hex(fd, path);
    $fclose(fd);
    packets.push_back(packet);
    packet_params.push_back(params);
  end
  $fclose(list);
  ond_tb_report::check(packets.size() != 0, "no vector files listed");
endtask

// The sampler's recombined output against every vector file, under traffic
task test_vectors();
  smp_packet packets[$];
  int unsigned expected = 0;
  smp_params current = null;
  read_vectors(packets);
  set_traffic(20, 30, 20);
  foreach (packets[k]) begin
    smp_params params = packet_params[k];
    if (current == null || params.n != current.n || params.eta != current.eta
        || params.q != current.q) begin
      if (current != null) begin
        wait_idle(packets[k].name);
        disable_block();
      end
      enable(params);
      current = params;
    end
    send(packets[k]);
    expected += params.n;
  end
  wait_idle("vectors");
  ond_tb_report::check(
      scoreboard.vector_coefficients == expected, $sformatf(
      "%0d of %0d vector coefficients compared", scoreboard.vector_coefficients, expected));
  check_registers("vectors: ");
endtask

// REGISTERS
task test_registers();
  logic [ 7:0] unmapped [4] = '{8'h24, 8'h28, 8'h40, 8'hFC};
  logic [ 7:0] read_only[4] = '{RegId, RegStatus, RegPolyCount, RegErrorCount};
  logic [31:0] data;
  logic [ 1:0] resp;
  check_registers("after reset: ");

  // unmapped offsets and read-only registers
  foreach (unmapped[i]) begin
    logic [7:0] addr = unmapped[i];
    lite_write_raw(addr, 32'hFFFF_FFFF, 4'hF, resp);
    ond_tb_report::check(resp == RespOkay, $sformatf(
                         "write to unmapped %02h answered %0d", addr, resp));
    reg_read(addr, data);
    ond_tb_report::check(data == 0, $sformatf("unmapped %02h reads %08h", addr, data));
  end
  foreach (read_only[i]) lite_write_raw(read_only[i], 32'hFFFF_FFFF, 4'hF, resp);
  check_registers("after writes to read-only registers: ");

  // partial writes
  reg_write(RegConfig, 32'hFFFF_FF03, 4'b0001);
  reg_write(RegModulus, 32'h0012_3456, 4'b0110);
  reg_write(RegConfig, 32'h0000_0900, 4'b0010);
  check_registers("after partial writes: ");
  reg_write(RegConfig, 32'hFFFF_FFFF);
  check_registers("after CONFIG of all ones: ");

  // ABORT reads 0, interrupt enable and W1C status
  reg_write(RegConfig, 32'h0000_0802);
  reg_write(RegModulus, 32'd3329);
  reg_write(RegCtrl, CtrlAbort);
  reg_write(RegIrqEnable, 32'hFFFF_FFFF);
  check_registers("after ABORT and IRQ_ENABLE: ");
  enable(make_params(8, 2, 3329));
  send_random(regs.active, 1);
  wait_idle("registers");
  check_registers("after one polynomial: ");
  ond_tb_report::check(vif.irq === 1'b1, "irq_o low with DONE enabled and set");
  reg_write(RegIrqEnable, IrqError);
  check_registers("with DONE masked: ");
  reg_write(RegIrqStatus, IrqDone, 4'b0010);
  check_registers("after a W1C without its byte: ");
  reg_write(RegIrqStatus, IrqDone);
  check_registers("after DONE cleared: ");
  disable_block();
  reg_write(RegModulus, 32'd16);
  reg_write(RegCtrl, CtrlEnable);
  check_registers("after a refused configuration: ");
  ond_tb_report::check(vif.irq === 1'b1, "irq_o low with ERROR enabled and set");
  reg_write(RegIrqStatus, 32'hFFFF_FFFF);
  check_registers("after every bit cleared: ");
endtask

// BACK-TO-BACK POLYNOMIALS
// Bursts of output stalls keep two polynomials in the pipeline at once
task test_back_to_back();
  for (int round = 0; round < 6; round++) begin
    smp_params params = random_params();
    u64_t start;
    set_traffic(5, 20, 5);
    enable(params);
    send_random(params, 5);
    start = cycle;
    while (!source_idle() || scoreboard.polys.size() != 0) begin
      hold_output = rng.chance(10);
      wait_cycles(1 + int'(rng.below(40)));
      if (cycle - start > IdleTimeout) give_up("back_to_back: no progress");
    end
    hold_output = 0;
    wait_idle($sformatf("back_to_back round %0d", round));
    disable_block();
  end
  check_registers("back_to_back: ");
endtask

// TARGET S1
task test_target_s1();
  int unsigned sizes[3] = '{256, 512, 1024};
  int unsigned etas[2] = '{2, 3};
  u64_t moduli[3] = '{17, 3329, 2147483647};
  set_traffic(0, 0, 0);
  foreach (sizes[a]) begin
    foreach (etas[b]) begin
      foreach (moduli[c]) begin
        int unsigned n = sizes[a];
        smp_params   params = new($clog2(n), etas[b], moduli[c]);
        int unsigned first = scoreboard.first_beat_cycles.size();
        int unsigned worst = 0;
        int unsigned words = entropy_words;
        enable(params);
        send_random(params, 4);
        wait_idle(params.describe());
        // every polynomial takes a seed of its own
        ond_tb_report::check(entropy_words - words >= 5 * 4, $sformatf(
                             "S1 %s: %0d entropy words for four polynomials",
                             params.describe(),
                             entropy_words - words
                             ));
        for (int i = first + 1; i < scoreboard.first_beat_cycles.size(); i++) begin
          int unsigned gap = int'(scoreboard.first_beat_cycles[i] - scoreboard.first_beat_cycles[i-1]);
          if (gap > worst) worst = gap;
        end
        $display("RESULT: S1 %s: %0d cycles between first beats, bound %0d", params.describe(),
                 worst, n + 32);
        ond_tb_report::check(scoreboard.first_beat_cycles.size() == first + 4, $sformatf(
                             "S1 %s: not four polynomials", params.describe()));
        ond_tb_report::check(worst <= n + 32, $sformatf(
                             "S1 %s: %0d cycles, above %0d", params.describe(), worst, n + 32));
        disable_block();
      end
    end
  end
endtask

// REDUCED SIZE
// Runs only where the block is built with MinLogDim below 8, so n is 8, 16
// or 32: back-to-back polynomials at full rate within S1's bound of n + 32
// cycles, then with the output ready in 60 % of the cycles.
task test_reduced_n();
  smp_params full_rate[2];
  smp_params stalled  [2];
  if (smp_params::min_log_dim >= ond_smp_pkg::MinLogN) begin
    give_up("reduced_n needs a block built with MinLogDim below 8");
  end
  full_rate[0] = new(8, 3, 17);
  full_rate[1] = new(8, 2, 3329);
  stalled[0]   = new(9, 3, 2147483647);
  stalled[1]   = new(10, 2, 3329);

  set_traffic(0, 0, 0);
  foreach (full_rate[k]) begin
    smp_params   params = full_rate[k];
    int unsigned first = scoreboard.first_beat_cycles.size();
    int unsigned worst = 0;
    enable(params);
    send_random(params, 3);
    wait_idle(params.describe());
    for (int i = first + 1; i < scoreboard.first_beat_cycles.size(); i++) begin
      int unsigned gap = int'(scoreboard.first_beat_cycles[i] - scoreboard.first_beat_cycles[i-1]);
      if (gap > worst) worst = gap;
    end
    $display("RESULT: reduced %s: %0d cycles between first beats, bound %0d", params.describe(),
             worst, params.n + 32);
    ond_tb_report::check(scoreboard.first_beat_cycles.size() == first + 3, $sformatf(
                         "reduced_n %s: not three polynomials", params.describe()));
    ond_tb_report::check(
        worst <= params.n + 32, $sformatf(
        "reduced_n %s: %0d cycles, above %0d", params.describe(), worst, params.n + 32));
    disable_block();
  end

  set_traffic(0, 40, 0);
  foreach (stalled[k]) run_polys(stalled[k], 2, stalled[k].describe());
  check_registers("reduced_n: ");
endtask

// SHORT AND LONG PACKETS
task test_short_packet();
  set_traffic(15, 25, 10);
  for (int round = 0; round < 4; round++) begin
    smp_params   params = new(8 + round % 2, 2 + round / 2, round % 2 ? 17 : 3329);
    int unsigned beats = params.beats();
    enable(params);
    send_random(params, 1);
    send_random(params, 1, -1);
    send_random(params, 1, 1 - int'(beats));
    send_random(params, 1);
    send_random(params, 1, -int'(1 + rng.below(beats - 1)));
    // a short packet followed at once by another
    send_random(params, 1, -int'(beats / 2));
    send_random(params, 1);
    wait_idle("short_packet");
    check_registers($sformatf("short_packet round %0d: ", round));
    disable_block();
  end
endtask

task test_long_packet();
  set_traffic(15, 25, 10);
  for (int round = 0; round < 4; round++) begin
    smp_params params = new(8 + round % 2, 2 + round / 2, round % 2 ? 2147483647 : 3329);
    enable(params);
    send_random(params, 1);
    send_random(params, 1, 1);
    send_random(params, 1);
    send_random(params, 1, 1 + int'(rng.below(12)));
    send_random(params, 1, int'(params.beats()));
    send_random(params, 1);
    wait_idle("long_packet");
    check_registers($sformatf("long_packet round %0d: ", round));
    disable_block();
  end
endtask

// ABORT
// Each case leaves the block idle and disabled
task abort_case(string name, int unsigned in_flight, bit hold, bit during_input, logic [31:0] ctrl);
  smp_params   params = new(8, 2 + int'(rng.below(2)), rng.chance(50) ? 17 : 3329);
  int unsigned closing_before = scoreboard.closing_beats;
  int unsigned open;
  enable(params);
  if (in_flight != 0) send_random(params, 3);
  if (in_flight != 0) begin
    wait_polys(in_flight, name);
    // wait for the input to be where the case wants it
    if (during_input) begin
      while (scoreboard.input_state != InputPoly) @(posedge vif.clk);
    end else begin
      while (scoreboard.input_state == InputPoly) @(posedge vif.clk);
    end
  end
  hold_output = hold;
  wait_cycles(hold ? 8 : 0);
  open = scoreboard.polys.size();
  if (hold && open != 0) begin
    ond_tb_report::check(vif.out_valid === 1'b1, {name, ": no beat offered before ABORT"});
  end
  reg_write(RegCtrl, ctrl);
  wait_cycles(20);
  hold_output = 0;
  wait_polys_done(name);
  ond_tb_report::check(scoreboard.closing_beats - closing_before >= (open == 0 ? 0 : 1), $sformatf(
                       "%s: %0d closing beats for %0d polynomials open",
                       name,
                       scoreboard.closing_beats - closing_before,
                       open
                       ));
  // the packets not started stay with the source until ENABLE is set again
  wait_cycles(50);
  ond_tb_report::check(scoreboard.polys.size() == 0, $sformatf(
                       "%s: a packet started after ABORT", name));
  check_registers({name, ": "});
  enable(params);
  if (in_flight == 0) send_random(params, 1);
  wait_idle(name);
  disable_block();
endtask

task test_abort_in_flight();
  set_traffic(0, 0, 0);
  abort_case("abort with two polynomials, output held", 2, 1, 1, CtrlAbort);
  abort_case("abort with two polynomials, second input complete", 2, 1, 0, CtrlAbort);
  abort_case("abort and enable in one write", 2, 1, 1, CtrlAbort | CtrlEnable);
  abort_case("abort in mid-input", 1, 0, 1, CtrlAbort);
  abort_case("abort with output held", 1, 1, 0, CtrlAbort);
  abort_case("abort while idle", 0, 0, 0, CtrlAbort);
  set_traffic(20, 30, 20);
  abort_case("abort under traffic", 2, 0, 1, CtrlAbort);
  abort_case("abort under traffic, output held", 2, 1, 1, CtrlAbort);
endtask

// ABORT AT THE EDGES
task test_abort_edges();
  smp_params params = make_params(8, 2, 3329);
  logic [31:0] status;
  set_traffic(0, 0, 0);

  // the offered beat is the last of P, so only P+1 gets a closing beat
  for (int round = 0; round < 2; round++) begin
    int unsigned closing_before = scoreboard.closing_beats;
    int unsigned done_before = scoreboard.polys_done;
    enable(params);
    send_random(params, 1 + 2 * round);
    wait_polys(1, "abort_edges");
    while (scoreboard.polys[0].taken < params.n - 8) @(posedge vif.clk);
    hold_output = 1;
    wait_cycles(4);
    while (!(vif.out_valid && vif.out_last)) begin
      release_beats = 1;
      wait_cycles(4);
      if (scoreboard.polys.size() == 0) give_up("abort_edges: last beat never offered");
    end
    if (round == 1) wait_polys(2, "abort_edges");
    reg_write(RegCtrl, CtrlAbort);
    wait_cycles(10);
    hold_output = 0;
    wait_polys_done("abort_edges, last beat offered");
    ond_tb_report::check(scoreboard.closing_beats - closing_before == round, $sformatf(
                         "abort_edges: %0d closing beats with the last beat offered, expected %0d",
                         scoreboard.closing_beats - closing_before,
                         round
                         ));
    ond_tb_report::check(scoreboard.polys_done - done_before == 1 + round,
                         "abort_edges: polynomials ended");
    check_registers("abort_edges, last beat offered: ");
    enable(params);
    wait_idle("abort_edges");
    disable_block();
  end

  // a second ABORT while the closing beats of the first wait at the output
  begin
    int unsigned done_before = scoreboard.polys_done;
    int unsigned open;
    enable(params);
    send_random(params, 3);
    wait_polys(2, "abort_edges, second abort");
    hold_output = 1;
    wait_cycles(8);
    open = scoreboard.polys.size();
    ond_tb_report::check(vif.out_valid === 1'b1,
                         "abort_edges: no beat offered before the first ABORT");
    reg_write(RegCtrl, CtrlAbort);
    wait_cycles(5);
    reg_write(RegCtrl, CtrlAbort);
    wait_cycles(5);
    hold_output = 0;
    wait_polys_done("abort_edges, second abort");
    // a closing beat too many finds no polynomial and fails in the scoreboard
    ond_tb_report::check(scoreboard.polys_done - done_before == open, $sformatf(
                         "abort_edges: %0d polynomials ended after two ABORTs with %0d open",
                         scoreboard.polys_done - done_before,
                         open
                         ));
    check_registers("abort_edges, second abort: ");
    enable(params);
    wait_idle("abort_edges, second abort");
    disable_block();
  end

  // ABORT and ENABLE cleared while the generator is being seeded
  for (int round = 0; round < 2; round++) begin
    smp_params next = make_params(9, 3, 17);
    ond_tb_knobs::entropy_gap_percent = 100;
    reg_write(RegConfig, 32'h0000_0802);
    reg_write(RegModulus, 32'd3329);
    reg_write(RegCtrl, CtrlEnable);
    send_random(params, 1);
    wait_cycles(100);
    reg_write(RegCtrl, round == 0 ? CtrlAbort : 32'h0);
    ond_tb_knobs::entropy_gap_percent = 0;
    wait_cycles(200);
    reg_read(RegStatus, status);
    ond_tb_report::check(
        !status[1] && scoreboard.polys.size() == 0,
        "abort_edges: READY or a packet taken after ENABLE was withdrawn in seeding");
    check_registers("abort_edges, seeding: ");
    // the waiting packet has the old length, so it is long here
    enable(next);
    send_random(next, 2);
    wait_idle("abort_edges, after seeding");
    disable_block();
  end

  // ABORT while the tail of a long packet is dropped
  begin
    enable(params);
    send_random(params, 1, 40);
    send_random(params, 1);
    while (scoreboard.input_state != InputDrop) @(posedge vif.clk);
    hold_output = 1;
    wait_cycles(3);
    ond_tb_report::check(vif.out_valid === 1'b1,
                         "abort_edges: no beat offered before ABORT in a long tail");
    reg_write(RegCtrl, CtrlAbort);
    hold_output = 0;
    wait_polys_done("abort_edges, long tail");
    check_registers("abort_edges, long tail: ");
    enable(params);
    wait_idle("abort_edges, long tail");
    disable_block();
  end
  check_registers("abort_edges: ");
endtask

// ENABLE CLEARED IN FLIGHT
// Both started polynomials finish; the third packet waits for the next ENABLE
// and is decoded with the configuration then written.
task test_enable_clear_in_flight();
  set_traffic(0, 0, 0);
  for (int round = 0; round < 3; round++) begin
    smp_params   params = new(8, 2 + round % 2, 3329);
    smp_params   next = new(8 + round % 3, 3 - round % 2, 17);
    int unsigned started;
    enable(params);
    send_random(params, 2);
    wait_polys(2, "enable_clear");
    hold_output = 1;
    wait_cycles(10);
    reg_write(RegCtrl, 32'h0);
    started = scoreboard.first_beat_cycles.size();
    send_random(params, 1);
    wait_cycles(30);
    hold_output = 0;
    wait_polys_done("enable_clear");
    wait_cycles(100);
    ond_tb_report::check(scoreboard.first_beat_cycles.size() == started,
                         "enable_clear: a packet started after ENABLE was cleared");
    ond_tb_report::check(!source_idle(), "enable_clear: third packet taken while disabled");
    check_registers("enable_clear: ");
    // the waiting packet has the length of the old configuration
    enable(next);
    wait_idle("enable_clear, held packet");
    check_registers("enable_clear, held packet: ");
    disable_block();
  end
endtask

// CONFIGURATION ERRORS
task test_config_errors();
  logic [31:0] bad_config[$] = '{
      32'h0000_0800,
      32'h0000_0801,
      32'h0000_0702,
      32'h0000_0B03,
      32'h0000_0F02
  };
  logic [31:0] bad_modulus[$] = '{
      32'd3328,
      32'd15,
      32'd0,
      32'd1,
      32'h8000_0001,
      32'hFFFF_FFFF,
      32'h8000_0000
  };
  set_traffic(10, 10, 10);
  reg_write(RegIrqEnable, IrqError);
  // a packet waits at the input the whole time and must not be taken
  send_random(make_params(8, 2, 3329), 1);
  foreach (bad_config[i]) begin
    reg_write(RegConfig, bad_config[i]);
    reg_write(RegModulus, 32'd3329);
    reg_write(RegCtrl, CtrlEnable);
    wait_cycles(20);
    check_registers($sformatf("CONFIG %08h: ", bad_config[i]));
  end
  foreach (bad_modulus[i]) begin
    reg_write(RegConfig, 32'h0000_0802);
    reg_write(RegModulus, bad_modulus[i]);
    reg_write(RegCtrl, CtrlEnable);
    wait_cycles(20);
    check_registers($sformatf("MODULUS %08h: ", bad_modulus[i]));
  end
  ond_tb_report::check(scoreboard.polys.size() == 0, "config_errors: a packet started");
  // the waiting packet runs once a good configuration is accepted
  enable(make_params(8, 2, 3329));
  wait_idle("config_errors");
  check_registers("config_errors, after a good configuration: ");
endtask

// REFUSED WRITES
task test_config_refused();
  smp_params params = new(9, 3, 3329);
  set_traffic(0, 0, 0);
  enable(params);

  // enabled and idle
  reg_write(RegConfig, 32'h0000_0A02);
  reg_write(RegModulus, 32'd17);
  reg_write(RegCtrl, CtrlEnable);
  check_registers("refused while enabled: ");

  // enabled and busy, then disabled and still busy
  send_random(params, 2);
  wait_polys(2, "config_refused");
  hold_output = 1;
  wait_cycles(10);
  begin
    logic [31:0] status;
    reg_read(RegStatus, status);
    ond_tb_report::check(status[0] === 1'b1,
                         "config_refused: BUSY clear with two polynomials held");
  end
  reg_write(RegConfig, 32'h0000_0802);
  reg_write(RegModulus, 32'd17, 4'b0001);
  reg_write(RegCtrl, CtrlEnable);
  reg_write(RegCtrl, 32'h0);
  reg_write(RegConfig, 32'h0000_0802);
  reg_write(RegModulus, 32'd17);
  reg_write(RegCtrl, CtrlEnable);
  hold_output = 0;
  wait_idle("config_refused");
  check_registers("config_refused: ");

  // and accepted once idle
  reg_write(RegModulus, 32'd17);
  reg_write(RegConfig, 32'h0000_0802);
  enable(make_params(8, 2, 17));
  send_random(regs.active, 2);
  wait_idle("config_refused, after");
  check_registers("config_refused, after: ");
endtask

// MODULUS CHANGES
// After each change from 17 to 3,329 the first coefficients must not show
// converter values below 17: with all three lanes below 17, share 1 lies within
// 112 of 0 mod q, which a uniform share does with probability 225/3329.
localparam int unsigned ChangeRounds = 8;
localparam int unsigned ChangeProbe = 4;

function bit near_zero(u64_t share, u64_t q);
  return share <= 112 || share >= q - 112;
endfunction

task test_modulus_change();
  int unsigned first_near = 0;
  int unsigned probe_near = 0;
  set_traffic(10, 10, 10);
  scoreboard.keep_shares = 1;
  for (int round = 0; round < ChangeRounds; round++) begin
    smp_params   low = new(8, 2 + round % 2, 17);
    smp_params   high = new(8, 2 + round % 2, 3329);
    int unsigned mark;
    run_polys(low, 2, "modulus_change at 17");
    mark = scoreboard.share1_seen.size();
    run_polys(high, 1, "modulus_change at 3329");
    // every coefficient of a random stream carries real bits, so shares are kept in order
    for (int i = 0; i < ChangeProbe; i++) begin
      bit near = near_zero(scoreboard.share1_seen[mark+i], 3329);
      probe_near += near;
      if (i == 0) first_near += near;
    end
  end
  run_polys(make_params(8, 2, 17), 2, "modulus_change back at 17");
  $display(
      "RESULT: modulus change: first coefficient near 0 in %0d of %0d changes, %0d of %0d probed",
      first_near, ChangeRounds, probe_near, ChangeRounds * ChangeProbe);
  ond_tb_report::check(
      first_near < 4,
      "modulus_change: share 1 of the first coefficient stays near 0 after a change");
  ond_tb_report::check(probe_near < 10, "modulus_change: share 1 near 0 too often after a change");
  check_registers("modulus_change: ");
endtask

// ETA AND SIZE CHANGES
task test_eta_change();
  set_traffic(10, 20, 10);
  for (int round = 0; round < 8; round++) begin
    smp_params params = new(8 + round % 3, 2 + round % 2, round % 2 ? 3329 : 2147483647);
    run_polys(params, 2, params.describe());
  end
  check_registers("eta_change: ");
endtask

// ENTROPY STALLS
task test_entropy_stall();
  smp_params params = new(8, 3, 3329);
  logic [31:0] status;
  int unsigned started;

  // no seed, no READY and no first beat
  set_traffic(0, 0, 100);
  reg_write(RegConfig, 32'h0000_0803);
  reg_write(RegModulus, 32'd3329);
  reg_write(RegCtrl, CtrlEnable);
  send_random(params, 1);
  wait_cycles(500);
  reg_read(RegStatus, status);
  ond_tb_report::check(!status[1], "entropy_stall: READY with no entropy word given");
  ond_tb_report::check(scoreboard.first_beat_cycles.size() == 0,
                       "entropy_stall: first beat taken before the generator was seeded");
  set_traffic(0, 0, 0);
  wait_idle("entropy_stall, seeding");

  // a full stall in mid-stream lets at most the seeded polynomials start
  for (int round = 0; round < 4; round++) begin
    set_traffic(5, 10, 30);
    send_random(params, 6);
    wait_cycles(100 + int'(rng.below(300)));
    started = scoreboard.first_beat_cycles.size();
    ond_tb_knobs::entropy_gap_percent = 100;
    wait_cycles(3000);
    ond_tb_report::check(scoreboard.first_beat_cycles.size() <= started + 2, $sformatf(
                         "entropy_stall: %0d polynomials started without entropy",
                         scoreboard.first_beat_cycles.size() - started
                         ));
    ond_tb_knobs::entropy_gap_percent = 60;
    wait_idle("entropy_stall");
  end
  check_registers("entropy_stall: ");
endtask

// RESET IN MID-POLYNOMIAL
// Reset at a random point of the traffic. In the first cycle after it a
// register is read and the next packet is already offered, which must wait
// for ENABLE.
// A class member, so the watch forked below sees it change
bit reset_watching;

task test_reset_traffic();
  for (int round = 0; round < 5; round++) begin
    smp_params params = random_params();
    smp_params next = random_params();
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] status;
    int unsigned waited = 0;
    set_traffic(10, 20, 10);
    reg_write(RegIrqEnable, 32'h3);
    enable(params);
    send_random(params, 3, round == 2 ? 1 : 0);
    wait_cycles(50 + int'(rng.below(params.n * 2)));

    // in every other round a write response is owed when reset comes
    if (round % 2 == 0) begin
      vif.s_axil_awaddr  <= RegIrqEnable;
      vif.s_axil_awvalid <= 1'b1;
      vif.s_axil_wdata   <= 32'h0;
      vif.s_axil_wstrb   <= 4'hF;
      vif.s_axil_wvalid  <= 1'b1;
      vif.s_axil_bready  <= 1'b0;
      wait_cycles(4);
    end
    in_reset = 1;
    vif.rst_n <= 1'b0;
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wvalid <= 1'b0;
    vif.s_axil_bready <= 1'b0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_rready <= 1'b0;
    wait_cycles(3 + int'(rng.below(10)));
    source_queue.delete();
    sent_packets.delete();
    scoreboard.reset();
    regs.reset();
    in_reset = 0;
    send_random(next, 1);
    wait_cycles(2);

    // The entropy port stays silent after reset until the check after ENABLE
    // below, so the generator cannot be seeded and READY must not rise.
    ond_tb_knobs::entropy_gap_percent = 100;

    // first cycle after reset
    vif.rst_n <= 1'b1;
    vif.s_axil_araddr <= round % 2 ? RegId : RegCtrl;
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_rready <= 1'b1;
    do begin
      @(posedge vif.clk);
      ond_tb_report::check(!vif.s_axil_bvalid, "reset_traffic: write response after reset");
      ond_tb_report::check(!vif.in_ready, "reset_traffic: in_ready_o high with ENABLE clear");
      if (++waited > LiteTimeout) give_up("reset_traffic: read after reset not accepted");
    end while (!vif.s_axil_arready);
    vif.s_axil_arvalid <= 1'b0;
    while (!vif.s_axil_rvalid) begin
      @(posedge vif.clk);
      ond_tb_report::check(!vif.in_ready, "reset_traffic: in_ready_o high with ENABLE clear");
      if (++waited > LiteTimeout) give_up("reset_traffic: read after reset got no data");
    end
    data = vif.s_axil_rdata;
    resp = vif.s_axil_rresp;
    vif.s_axil_rready <= 1'b0;
    ond_tb_report::check(
        resp == RespOkay && data == (round % 2 ? SamplerId : 32'h0), $sformatf(
        "reset_traffic: first read after reset gives %08h, response %0d", data, resp));
    ond_tb_report::check(vif.in_valid === 1'b1 && scoreboard.polys.size() == 0,
                         "reset_traffic: the offered packet was taken with ENABLE clear");
    check_registers($sformatf("reset_traffic round %0d: ", round));

    // ENABLE accepted with no seed, watched from the first register write
    reset_watching = 1;
    fork
      forever begin
        @(posedge vif.clk);
        if (!reset_watching) break;
        ond_tb_report::check(!vif.in_ready,
                             "reset_traffic: in_ready_o high before the FIFOs were filled");
      end
    join_none
    request_enable(next);
    wait_cycles(SeedWaitCycles);
    reg_read(RegStatus, status);
    ond_tb_report::check(!status[1],
                         "reset_traffic: STATUS.READY set before the FIFOs were filled");
    ond_tb_report::check(scoreboard.polys.size() == 0,
                         "reset_traffic: first beat taken before the FIFOs were filled");
    reset_watching = 0;

    // the offered packet runs once seeded
    set_traffic(10, 20, 10);
    wait_ready();
    send_random(next, 1);
    wait_idle("reset_traffic, after reset");
    disable_block();
  end
endtask

// SHARE STATISTICS
// One fixed stream, sampled again and again: each share alone must be uniform
// mod q, and so must share 0 among the coefficients equal to 0.
localparam int unsigned StatsRepeats = 8;

function real chi_square(const ref u64_t values[$], u64_t q, output int unsigned count);
  int unsigned histogram[];
  real expected;
  real sum = 0.0;
  histogram = new[q];
  foreach (values[i]) histogram[values[i]]++;
  count = values.size();
  expected = real'(count) / real'(q);
  foreach (histogram[v]) sum += (real'(histogram[v]) - expected) ** 2 / expected;
  return sum;
endfunction

task stats_case(u64_t q, real critical);
  smp_params params = new(10, 2, q);
  ond_tb_rng stream_rng = new(seed_of("granite", 0));
  smp_packet stream = smp_packet::random(stream_rng, params.beats(), "granite");
  u64_t zero_share0[$];
  int unsigned count;
  real statistic;
  scoreboard.share0_seen.delete();
  scoreboard.share1_seen.delete();
  scoreboard.value_seen.delete();
  scoreboard.keep_shares = 1;
  enable(params);
  repeat (StatsRepeats) send(stream);
  wait_idle("share_stats");
  disable_block();
  scoreboard.keep_shares = 0;
  foreach (scoreboard.value_seen[i]) begin
    if (scoreboard.value_seen[i] == 0) zero_share0.push_back(scoreboard.share0_seen[i]);
  end
  statistic = chi_square(scoreboard.share0_seen, q, count);
  $display(
      "RESULT: chi-square of share 0 at q %0d: %.2f, %0d degrees of freedom, %0d samples, critical %.3f at 0.001",
      q, statistic, q - 1, count, critical);
  ond_tb_report::check(count == StatsRepeats * params.n && statistic < critical, $sformatf(
                       "share 0 not uniform at q %0d", q));
  statistic = chi_square(scoreboard.share1_seen, q, count);
  $display(
      "RESULT: chi-square of share 1 at q %0d: %.2f, %0d degrees of freedom, %0d samples, critical %.3f at 0.001",
      q, statistic, q - 1, count, critical);
  ond_tb_report::check(count == StatsRepeats * params.n && statistic < critical, $sformatf(
                       "share 1 not uniform at q %0d", q));
  statistic = chi_square(zero_share0, q, count);
  $display(
      "RESULT: chi-square of share 0 where c = 0 at q %0d: %.2f, %0d degrees of freedom, %0d samples, critical %.3f at 0.001",
      q, statistic, q - 1, count, critical);
  ond_tb_report::check(count > 10 * q && statistic < critical, $sformatf(
                       "share 0 of zero coefficients not uniform at q %0d", q));
endtask

task test_share_stats();
  set_traffic(5, 10, 5);
  stats_case(17, 39.252);
  stats_case(97, 144.567);
endtask

// RANDOM TRAFFIC
// Random configurations, packet lengths, stalls, aborts and ENABLE clears
task test_random_traffic();
  for (int round = 0; round < 12; round++) begin
    smp_params   params = random_params();
    int unsigned count = 2 + int'(rng.below(4));
    set_traffic(int'(rng.below(30)), int'(rng.below(50)), int'(rng.below(40)));
    enable(params);
    for (int i = 0; i < count; i++) begin
      int signed extra = 0;
      if (rng.chance(15)) extra = -int'(1 + rng.below(params.beats() - 1));
      else if (rng.chance(15)) extra = int'(1 + rng.below(8));
      send_random(params, 1, extra);
    end
    case (rng.below(
        4
    ))
      0: begin
        wait_cycles(int'(rng.below(params.n * 2)));
        if (scoreboard.input_state == InputPoly) begin
          reg_write(RegCtrl, CtrlAbort);
          wait_polys_done("random_traffic, abort");
          // the packets left wait for the next ENABLE
          enable(params);
        end
      end
      1: begin
        wait_cycles(int'(rng.below(params.n * 2)));
        reg_write(RegCtrl, 32'h0);
        wait_polys_done("random_traffic, disable");
        enable(params);
      end
      default: ;
    endcase
    wait_idle("random_traffic");
    check_registers($sformatf("random_traffic round %0d: ", round));
    disable_block();
  end
endtask
