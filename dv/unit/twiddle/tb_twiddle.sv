module tb_twiddle;
  import ond_pkg::*;

  localparam int unsigned Seed = 1;
  localparam int unsigned RandomCycles = 3000;
  localparam int unsigned TimeoutCycles = 40000;
  localparam int unsigned History = 8;
  localparam int unsigned CounterWindow = 5;
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned NumRows = (TwiddleBankDepth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned NumCoefConsts = 4;

  // DUT
  logic                           clk;
  logic                           rst_ni;
  tw_req_t                        rd_req;
  tw_req_t                        rd_check;
  operand_t     [   NumLanes-1:0] rd_data;
  logic                           chk_valid;
  logic                           chk_ready;
  logic                           chk_set;
  table_index_t                   chk_index;
  logic                           chk_data_valid;
  operand_t                       chk_data;
  tw_wr_t                         wr;
  logic                           const_wr_valid;
  logic                           const_wr_set;
  param_const_t                   const_wr;
  logic         [    NumSets-1:0] set_validate;
  logic         [    NumSets-1:0] set_invalidate;
  param_const_t [    NumSets-1:0] constants;
  logic         [    NumSets-1:0] set_valid;
  logic                           stop_reports;
  logic                           err_ecc;
  logic         [    NumSets-1:0] err_ecc_sets;
  logic                           err_counter;
  logic         [LogNumLanes+1:0] ecc_corrected;

  ond_twiddle u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_ni),
    .rd_i               (rd_req),
    .rd_check_i         (rd_check),
    .rd_data_o          (rd_data),
    .chk_rd_valid_i     (chk_valid),
    .chk_rd_ready_o     (chk_ready),
    .chk_rd_set_i       (chk_set),
    .chk_rd_index_i     (chk_index),
    .chk_rd_data_valid_o(chk_data_valid),
    .chk_rd_data_o      (chk_data),
    .wr_i               (wr),
    .const_wr_valid_i   (const_wr_valid),
    .const_wr_set_i     (const_wr_set),
    .const_wr_i         (const_wr),
    .set_validate_i     (set_validate),
    .set_invalidate_i   (set_invalidate),
    .const_o            (constants),
    .set_valid_o        (set_valid),
    .stop_reports_i     (stop_reports),
    .err_ecc_o          (err_ecc),
    .err_ecc_sets_o     (err_ecc_sets),
    .err_counter_o      (err_counter),
    .ecc_corrected_o    (ecc_corrected)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // WATCHDOG
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= TimeoutCycles) begin
      $fatal(1, "timeout after %0d cycles", TimeoutCycles);
    end
  end

  // RANDOM SOURCE
  int unsigned random_state;

  function automatic int unsigned random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_word() % limit;
  endfunction

  // TABLE MODEL
  int unsigned  table_model[NumSets] [TableEntries];
  int unsigned  flips      [NumSets] [TableEntries];
  param_const_t const_model[NumSets];
  int unsigned  passed;
  int unsigned  failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // EXPECTED DATA, KEYED BY THE CYCLE IT APPEARS
  bit                        exp_enabled           [History] [NumLanes];
  int unsigned               exp_value             [History] [NumLanes];
  bit                        exp_skip              [History] [NumLanes];
  bit                        exp_chk               [History];
  int unsigned               exp_chk_value         [History];
  bit                        exp_chk_skip          [History];
  bit                        exp_double            [History];
  bit          [NumSets-1:0] exp_sets              [History];
  int unsigned               exp_corrected         [History];
  int unsigned               mismatch_cycles       [      $];
  bit                        mismatch_seen         [      $];
  bit                        const_error_expected;
  bit          [NumSets-1:0] const_double_expected;
  int unsigned               lane_reads;
  int unsigned               broadcast_reads;
  int unsigned               checker_reads;
  int unsigned               reports_stopped;  // cycles whose ECC reports were held back

  task automatic clear_inputs();
    rd_req         = '0;
    rd_check       = '0;
    wr             = '0;
    const_wr_valid = 1'b0;
    const_wr_set   = 1'b0;
    const_wr       = '0;
    set_validate   = '0;
    set_invalidate = '0;
    stop_reports   = 1'b0;
  endtask

  // Record what this cycle's reads must return
  task automatic commit_cycle(bit mismatch);
    int unsigned entry;
    int unsigned counted[$];
    entry                = (cycle + ReadLatency) % History;
    exp_double[entry]    = 1'b0;
    exp_sets[entry]      = '0;
    exp_corrected[entry] = 0;
    exp_chk[entry]       = 1'b0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      bit enabled;
      enabled = rd_req.valid && rd_req.lane_en[lane];
      exp_enabled[entry][lane] = enabled;
      exp_skip[entry][lane] = mismatch && enabled;
      exp_value[entry][lane] = 0;
      if (enabled) begin
        int unsigned index;
        index = rd_req.index[lane];
        exp_value[entry][lane] = table_model[rd_req.set][index];
        lane_reads++;
        if (flips[rd_req.set][index] >= 2) begin
          exp_double[entry] = 1'b1;
          exp_sets[entry][rd_req.set] = 1'b1;
          exp_skip[entry][lane] = 1'b1;
        end else if (flips[rd_req.set][index] == 1) begin
          bit seen;
          seen = 1'b0;
          foreach (counted[item]) seen |= counted[item] == index;
          if (!seen) begin
            counted.push_back(index);
            exp_corrected[entry]++;
          end
        end
      end
    end
    #1;
    if (chk_valid && chk_ready) begin
      exp_chk[entry] = 1'b1;
      exp_chk_value[entry] = table_model[chk_set][chk_index];
      exp_chk_skip[entry] = flips[chk_set][chk_index] >= 2;
      if (flips[chk_set][chk_index] >= 2) begin
        exp_double[entry] = 1'b1;
        exp_sets[entry][chk_set] = 1'b1;
      end else if (flips[chk_set][chk_index] == 1) begin
        exp_corrected[entry]++;
      end
      checker_reads++;
    end
    if (mismatch) begin
      mismatch_cycles.push_back(cycle);
      mismatch_seen.push_back(1'b0);
    end
    if (wr.valid) begin
      table_model[wr.set][wr.index] = wr.value;
      flips[wr.set][wr.index] = 0;
    end
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    int unsigned entry;
    entry = cycle % History;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      operand_t actual;
      actual = rd_data[lane];
      if (exp_skip[entry][lane]) begin
        check(actual.poison === 1'b1, $sformatf("lane %0d not poisoned", lane));
      end else if (exp_enabled[entry][lane]) begin
        check(
            actual.value === coef_t'(exp_value[entry][lane])
              && actual.residue === residue_t'(exp_value[entry][lane] % ResidueModulus)
              && actual.poison === 1'b0,
            $sformatf(
            "lane %0d read %h/%0d/%0d, expected %h",
            lane,
            actual.value,
            actual.residue,
            actual.poison,
            exp_value[entry][lane]
            ));
      end else begin
        check(actual.value === '0 && actual.residue === '0, $sformatf("idle lane %0d not zero", lane
              ));
      end
    end
    check(chk_data_valid === exp_chk[entry], "checker read valid");
    if (exp_chk[entry] && exp_chk_skip[entry]) begin
      check(chk_data.poison === 1'b1, "checker read not poisoned");
    end else if (exp_chk[entry]) begin
      check(
          chk_data.value === coef_t'(exp_chk_value[entry])
            && chk_data.residue === residue_t'(exp_chk_value[entry] % ResidueModulus)
            && chk_data.poison === 1'b0,
          $sformatf("checker read %h, expected %h", chk_data.value, exp_chk_value[entry]));
    end
    // reports stop on request, the detector does not
    check(err_ecc === exp_double[entry], $sformatf("err_ecc %0d", err_ecc));
    begin
      logic [NumSets-1:0] sets_expected;
      int unsigned corrected_expected;
      sets_expected      = stop_reports ? '0 : (exp_sets[entry] | const_double_expected);
      corrected_expected = stop_reports ? 0 : exp_corrected[entry];
      if (stop_reports && (exp_sets[entry] != '0 || exp_corrected[entry] != 0)) begin
        reports_stopped++;
      end
      check(err_ecc_sets === sets_expected, $sformatf(
            "err_ecc_sets %b, expected %b", err_ecc_sets, sets_expected));
      if (!const_error_expected) begin
        check(ecc_corrected === (LogNumLanes + 2)'(corrected_expected), $sformatf(
              "ecc_corrected %0d, expected %0d", ecc_corrected, corrected_expected));
      end
    end

    check(!$isunknown(err_counter), "err_counter unknown");
    if (err_counter === 1'b1) begin
      bit explained;
      explained = 1'b0;
      foreach (mismatch_cycles[index]) begin
        if (cycle > mismatch_cycles[index] && cycle <= mismatch_cycles[index] + CounterWindow) begin
          explained = 1'b1;
          mismatch_seen[index] = 1'b1;
        end
      end
      check(explained, "err_counter without a check-copy mismatch");
    end
    while (mismatch_cycles.size() > 0 && cycle >= mismatch_cycles[0] + CounterWindow) begin
      check(mismatch_seen[0], $sformatf("mismatch of cycle %0d never reported", mismatch_cycles[0]
            ));
      void'(mismatch_cycles.pop_front());
      void'(mismatch_seen.pop_front());
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic idle_cycle();
    clear_inputs();
    commit_cycle(1'b0);
    next_cycle();
  endtask

  // REQUESTS
  // Each bank gets at most one entry and the lanes pick among them. This
  // gives broadcasts and any order of consecutive entries.
  function automatic tw_req_t random_request(int unsigned set, int unsigned log_n);
    tw_req_t     request;
    int unsigned limit;
    int unsigned chosen  [NumLanes];
    limit = (5 << log_n) / 2;
    request = '0;
    request.valid = 1'b1;
    request.set = set[0];
    case (random_below(
        3
    ))
      0: begin
        int unsigned first;
        first = random_below(limit / NumLanes) * NumLanes;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          request.index[lane] = table_index_t'(first + lane);
        end
      end
      1: begin
        int unsigned index;
        index = random_below(limit);
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          request.index[lane] = table_index_t'(index);
        end
        broadcast_reads++;
      end
      default: begin
        for (int unsigned bank = 0; bank < NumLanes; bank++) begin
          chosen[bank] = random_below(limit / NumLanes) * NumLanes + bank;
        end
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          request.index[lane] = table_index_t'(chosen[random_below(NumLanes)]);
        end
      end
    endcase
    request.lane_en = (random_below(4) == 0) ? NumLanes'(random_word()) : '1;
    return request;
  endfunction

  // ERROR INJECTION THROUGH THE MACRO MODELS
  int unsigned                     inject_bank;
  int unsigned                     inject_row;
  int unsigned                     inject_word;
  logic        [SlotWordWidth-1:0] inject_mask;
  event                            inject_event;

  for (genvar bank = 0; bank < NumLanes; bank++) begin : gen_inject_bank
    for (genvar row = 0; row < NumRows; row++) begin : gen_inject_row
      always @(inject_event) begin
        if (inject_bank == bank && inject_row == row) begin
          u_dut.gen_bank[bank].u_bank.gen_macro.gen_row[row].gen_column[0]
              .u_macro.memory[inject_word][SlotWordWidth-1:0] ^= inject_mask;
        end
      end
    end
  end

  function automatic logic [SlotWordWidth-1:0] random_mask(int unsigned count);
    logic        [SlotWordWidth-1:0] mask;
    int unsigned                     first_bit;
    first_bit = random_below(SlotWordWidth);
    mask = '0;
    mask[first_bit] = 1'b1;
    if (count == 2) begin
      mask[(first_bit+1+random_below(SlotWordWidth-1))%SlotWordWidth] = 1'b1;
    end
    return mask;
  endfunction

  // Corrupt one clean table word in a quiet cycle, then read it as a broadcast
  task automatic inject_table_error(int unsigned count);
    int unsigned set;
    int unsigned index;
    int unsigned word;
    idle_cycle();
    set   = random_below(NumSets);
    index = random_below(TableEntries);
    while (flips[set][index] != 0) begin
      index = (index + 1) % TableEntries;
    end
    word              = table_word_of(set[0], table_index_t'(index));
    inject_bank       = table_bank_of(table_index_t'(index));
    inject_row        = word / MacroDepth;
    inject_word       = word % MacroDepth;
    inject_mask       = random_mask(count);
    ->inject_event;
    flips[set][index] = count;
    idle_cycle();

    clear_inputs();
    rd_req = '0;
    rd_req.valid = 1'b1;
    rd_req.set = set[0];
    rd_req.lane_en = '1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      rd_req.index[lane] = table_index_t'(index);
    end
    rd_check = rd_req;
    commit_cycle(1'b0);
    next_cycle();
  endtask

  // Flip bits of a stored constant behind the design's back
  task automatic corrupt_constant(int unsigned set, int unsigned field, int unsigned count);
    u_dut.const_code_q[set][field] = u_dut.const_code_q[set][field] ^ random_mask(count);
  endtask

  function automatic param_const_t random_constants();
    param_const_t value;
    value.p = coef_t'(random_word());
    value.p_inv_neg = coef_t'(random_word());
    value.r2 = coef_t'(random_word());
    value.n_inv = coef_t'(random_word());
    value.log_n = log_n_t'(MinLogN + random_below(MaxLogN - MinLogN + 1));
    return value;
  endfunction

  task automatic write_constants(int unsigned set);
    clear_inputs();
    const_wr_valid = 1'b1;
    const_wr_set = set[0];
    const_wr = random_constants();
    const_model[set] = const_wr;
    commit_cycle(1'b0);
    next_cycle();
  endtask

  task automatic check_constants(string when);
    for (int unsigned set = 0; set < NumSets; set++) begin
      check(constants[set] === const_model[set], $sformatf(
            "constants of set %0d %s: %p, expected %p", set, when, constants[set], const_model[set]
            ));
    end
  endtask

  initial begin
    random_state = 32'h85ebca6b ^ Seed;
    passed = 0;
    failed = 0;
    lane_reads = 0;
    broadcast_reads = 0;
    checker_reads = 0;
    reports_stopped = 0;
    const_error_expected = 1'b0;
    const_double_expected = '0;
    chk_valid = 1'b0;
    chk_set = 1'b0;
    chk_index = '0;
    for (int unsigned entry = 0; entry < History; entry++) begin
      exp_chk[entry] = 1'b0;
      exp_double[entry] = 1'b0;
      exp_sets[entry] = '0;
      exp_corrected[entry] = 0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        exp_enabled[entry][lane] = 1'b0;
        exp_skip[entry][lane] = 1'b0;
        exp_value[entry][lane] = 0;
      end
    end

    // RESET
    clear_inputs();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    check(set_valid === '0, "sets valid after reset");
    for (int unsigned set = 0; set < NumSets; set++) begin
      const_model[set] = '0;
    end
    idle_cycle();

    // TABLE WRITES, WITH THE CHECKER PORT HELD OFF
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned index = 0; index < TableEntries; index++) begin
        clear_inputs();
        wr.valid = 1'b1;
        wr.set = set[0];
        wr.index = table_index_t'(index);
        wr.value = coef_t'(random_word());
        flips[set][index] = 0;
        if (set == NumSets - 1 && index == TableEntries - 16) begin
          chk_valid = 1'b1;
          chk_set   = 1'b0;
          chk_index = table_index_t'(random_below(TableEntries));
        end
        #1;
        check(!(chk_valid && chk_ready), "checker read accepted during a table write");
        commit_cycle(1'b0);
        next_cycle();
      end
    end
    // the held checker read goes through in the first cycle without a write
    clear_inputs();
    commit_cycle(1'b0);
    check(exp_chk[(cycle+ReadLatency)%History], "held checker read accepted");
    next_cycle();
    chk_valid = 1'b0;

    // CONSTANTS AND VALID BITS
    write_constants(0);
    write_constants(1);
    idle_cycle();
    check_constants("after writes");
    clear_inputs();
    set_validate = 2'b11;
    commit_cycle(1'b0);
    next_cycle();
    check(set_valid === 2'b11, "both sets valid");
    clear_inputs();
    set_validate   = 2'b10;
    set_invalidate = 2'b10;
    commit_cycle(1'b0);
    next_cycle();
    check(set_valid === 2'b01, "invalidate wins over validate");
    clear_inputs();
    set_validate = 2'b10;
    commit_cycle(1'b0);
    next_cycle();
    check(set_valid === 2'b11, "set 1 valid again");

    // RANDOM READS WITH CHECKER READS AND CHECK-COPY FAULTS
    for (int unsigned step = 0; step < RandomCycles; step++) begin
      if (!chk_valid && random_below(80) == 0) begin
        inject_table_error(1 + random_below(2));
      end else begin
        bit mismatch;
        clear_inputs();
        mismatch = 1'b0;
        if (!chk_valid && random_below(4) == 0) begin
          chk_valid = 1'b1;
          chk_set   = random_below(2) == 1;
          chk_index = table_index_t'(random_below(TableEntries));
        end
        if (random_below(3) != 0) begin
          rd_req =
              random_request(random_below(NumSets), MinLogN + random_below(MaxLogN - MinLogN + 1));
          rd_check = rd_req;
          if (random_below(30) == 0 && rd_req.lane_en != '0) begin
            int unsigned lane;
            int unsigned flipped_bit;
            lane = random_below(NumLanes);
            while (!rd_req.lane_en[lane]) lane = (lane + 1) % NumLanes;
            flipped_bit = random_below(TableIndexWidth - 1);
            rd_check.index[lane][flipped_bit] = !rd_check.index[lane][flipped_bit];
            mismatch = 1'b1;
          end
        end
        stop_reports = random_below(16) == 0;
        #1;
        check(chk_ready === !rd_req.valid, "checker port ready only while the lanes are idle");
        commit_cycle(mismatch);
        if (chk_valid && chk_ready) begin
          next_cycle();
          chk_valid = 1'b0;
        end else begin
          next_cycle();
        end
      end
      if (step % 500 == 0) check_constants("during reads");
    end
    if (chk_valid) begin
      idle_cycle();
      chk_valid = 1'b0;
    end

    // CONSTANT FAULTS
    // Two flips in a constant of set 1 hold its error flag until it is rewritten.
    idle_cycle();
    corrupt_constant(1, 2, 2);
    const_double_expected = 2'b10;
    repeat (ReadLatency) begin
      clear_inputs();
      commit_cycle(1'b0);
      @(negedge clk);
      check(err_ecc_sets === 2'b10, "constant double error flag of set 1");
      check(err_ecc === 1'b0, "constant double error is not a table error");
    end
    write_constants(1);
    const_double_expected = '0;
    idle_cycle();
    idle_cycle();
    check_constants("after rewrite");

    // One flip in a constant of set 0 is corrected and counted once.
    begin
      int unsigned corrected;
      corrupt_constant(0, 0, 1);
      const_error_expected = 1'b1;
      corrected = 0;
      repeat (ReadLatency) begin
        clear_inputs();
        commit_cycle(1'b0);
        next_cycle();
        corrected += ecc_corrected;
      end
      check(corrected == 1, $sformatf("constant single error counted %0d times", corrected));
      check_constants("with a corrected constant");
      write_constants(0);
      idle_cycle();
      idle_cycle();
      const_error_expected = 1'b0;
    end

    repeat (History) idle_cycle();
    $display("lane reads %0d, broadcast requests %0d, checker reads %0d", lane_reads,
             broadcast_reads, checker_reads);
    $display("ECC reports stopped %0d", reports_stopped);
    check(reports_stopped > 0, "no ECC report met a stop");
    if (failed != 0) begin
      $error("twiddle store checks failed");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
