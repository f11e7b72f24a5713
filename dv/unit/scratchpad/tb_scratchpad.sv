module tb_scratchpad;
  import ond_pkg::*;

  localparam int unsigned Seed = 1;
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned TimeoutCycles = 40000;
  localparam int unsigned NumReadGroups = 3;
  localparam int unsigned NumWriteGroups = 2;
  localparam int unsigned History = 8;
  localparam int unsigned CounterWindow = 5;
  localparam int unsigned ScrubCycles = BankDepth;

  // DUT
  logic                       clk;
  logic                       rst_ni;
  sp_req_t                    rd_req        [ NumReadGroups];
  sp_req_t                    rd_check      [ NumReadGroups];
  operand_t [   NumLanes-1:0] rd_data       [ NumReadGroups];
  sp_req_t                    wr_req        [NumWriteGroups];
  sp_req_t                    wr_check      [NumWriteGroups];
  operand_t [   NumLanes-1:0] wr_data       [NumWriteGroups];
  logic                       block_writes;
  logic                       scrub_valid;
  logic     [            7:0] scrub_slots;
  logic                       scrub_busy;
  logic                       err_ecc;
  logic     [            7:0] err_ecc_slots;
  logic                       err_counter;
  logic     [LogNumLanes+2:0] ecc_corrected;

  ond_scratchpad u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .rd_x_i         (rd_req[0]),
    .rd_y_i         (rd_req[1]),
    .rd_w_i         (rd_req[2]),
    .rd_x_check_i   (rd_check[0]),
    .rd_y_check_i   (rd_check[1]),
    .rd_w_check_i   (rd_check[2]),
    .rd_x_data_o    (rd_data[0]),
    .rd_y_data_o    (rd_data[1]),
    .rd_w_data_o    (rd_data[2]),
    .wr0_i          (wr_req[0]),
    .wr1_i          (wr_req[1]),
    .wr0_check_i    (wr_check[0]),
    .wr1_check_i    (wr_check[1]),
    .wr0_data_i     (wr_data[0]),
    .wr1_data_i     (wr_data[1]),
    .block_writes_i (block_writes),
    .scrub_valid_i  (scrub_valid),
    .scrub_slots_i  (scrub_slots),
    .scrub_busy_o   (scrub_busy),
    .err_ecc_o      (err_ecc),
    .err_ecc_slots_o(err_ecc_slots),
    .err_counter_o  (err_counter),
    .ecc_corrected_o(ecc_corrected)
  );

  // RAM WRAPPERS ALONE
  logic        ram_run;
  int unsigned ram_passed;
  int unsigned ram_failed;

  tb_ram_wrappers #(
    .Seed(Seed)
  ) u_ram_wrappers (
    .clk_i   (clk),
    .run_i   (ram_run),
    .passed_o(ram_passed),
    .failed_o(ram_failed)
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

  // SLOT MODEL
  // Indexed by the position after bit reversal. flips counts bits corrupted
  // behind the design's back in the stored word.
  int unsigned model  [NumSlots][MaxN];
  int unsigned flips  [NumSlots][MaxN];
  int unsigned passed;
  int unsigned failed;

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

  function automatic int unsigned reverse_bits(int unsigned value, int unsigned width);
    int unsigned result;
    result = 0;
    for (int unsigned index = 0; index < width; index++) begin
      result = (result << 1) | ((value >> index) & 1);
    end
    return result;
  endfunction

  function automatic int unsigned physical(sp_req_t request, int unsigned lane);
    return request.reverse ? reverse_bits(request.pos[lane], request.log_n) : request.pos[lane];
  endfunction

  // EXPECTED READ DATA, KEYED BY THE CYCLE IT APPEARS
  bit                exp_enabled    [History] [NumReadGroups][NumLanes];
  int unsigned       exp_value      [History] [NumReadGroups][NumLanes];
  bit                exp_skip       [History] [NumReadGroups][NumLanes];
  bit                exp_double     [History];
  bit          [7:0] exp_slots      [History];
  int unsigned       exp_corrected  [History];
  int unsigned       mismatch_cycles[      $];
  int unsigned       read_lanes;
  int unsigned       reports_stopped;  // cycles whose ECC reports were held back
  int unsigned       written_lanes;
  int unsigned       single_reads;
  int unsigned       double_reads;
  int unsigned       read_faults;
  int unsigned       write_faults;
  int unsigned       resets;
  int unsigned       slot_flips;
  bit                mismatch_seen  [      $];

  // REQUEST BUILDERS
  function automatic sp_req_t idle_request();
    sp_req_t request;
    request = '0;
    return request;
  endfunction

  function automatic logic [NumLanes-1:0] random_lanes();
    logic [NumLanes-1:0] lanes;
    lanes = (random_below(4) == 0) ? NumLanes'(random_word()) : '1;
    return lanes;
  endfunction

  // Half of a layer group: B butterflies at distance d, top or bottom ends
  function automatic sp_req_t layer_request(int unsigned slot, int unsigned log_n,
                                            int unsigned distance, int unsigned first, bit bottom);
    sp_req_t request;
    request         = '0;
    request.valid   = 1'b1;
    request.slot    = slot_id_t'(slot);
    request.log_n   = log_n_t'(log_n);
    request.reverse = 1'b0;
    request.lane_en = '1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      int unsigned butterfly;
      int unsigned top;
      butterfly = first + lane;
      top = (butterfly / distance) * 2 * distance + butterfly % distance;
      request.pos[lane] = pos_t'(bottom ? top + distance : top);
    end
    return request;
  endfunction

  function automatic sp_req_t run_request(int unsigned slot, int unsigned log_n, int unsigned first,
                                          bit reverse);
    sp_req_t request;
    request         = '0;
    request.valid   = 1'b1;
    request.slot    = slot_id_t'(slot);
    request.log_n   = log_n_t'(log_n);
    request.reverse = reverse;
    request.lane_en = '1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      request.pos[lane] = pos_t'(first + lane);
    end
    return request;
  endfunction

  function automatic int unsigned random_log_n();
    return MinLogN + random_below(MaxLogN - MinLogN + 1);
  endfunction

  // A layer pair (top, bottom) of one slot, or two unrelated runs
  function automatic void random_pair(int unsigned slot_a, int unsigned slot_b, bit same_slot,
                                      output sp_req_t first_request,
                                      output sp_req_t second_request);
    int unsigned log_n;
    int unsigned distance;
    int unsigned first;
    log_n = random_log_n();
    if (same_slot) begin
      distance = 1 << random_below(log_n);
      first = random_below((1 << (log_n - 1)) / NumLanes) * NumLanes;
      first_request = layer_request(slot_a, log_n, distance, first, 1'b0);
      second_request = layer_request(slot_a, log_n, distance, first, 1'b1);
    end else begin
      first_request  = random_single(slot_a);
      second_request = random_single(slot_b);
    end
    first_request.lane_en  = random_lanes();
    second_request.lane_en = random_lanes();
  endfunction

  function automatic sp_req_t random_single(int unsigned slot);
    int unsigned log_n;
    sp_req_t     request;
    log_n = random_log_n();
    if (random_below(2) == 0) begin
      request = layer_request(
          slot,
          log_n,
          1 << random_below(
              log_n
          ),
          random_below(
              (1 << (log_n - 1)) / NumLanes
          ) * NumLanes,
          random_below(
              2) == 1
      );
    end else begin
      request = run_request(slot, log_n, random_below((1 << log_n) / NumLanes) * NumLanes,
                            random_below(2) == 1);
    end
    request.lane_en = random_lanes();
    return request;
  endfunction

  // Slots in a random order, so every cycle uses distinct slots where it must
  function automatic void shuffled_slots(output int unsigned order[NumSlots]);
    for (int unsigned index = 0; index < NumSlots; index++) begin
      order[index] = index;
    end
    for (int unsigned index = NumSlots - 1; index > 0; index--) begin
      int unsigned other;
      int unsigned held;
      other = random_below(index + 1);
      held = order[index];
      order[index] = order[other];
      order[other] = held;
    end
  endfunction

  // Flip one control bit of a check copy so that it no longer agrees
  function automatic sp_req_t corrupt_copy(sp_req_t request, int unsigned spare_slot);
    sp_req_t     copy;
    int unsigned lane;
    int unsigned flipped_bit;
    copy = request;
    lane = random_below(NumLanes);
    for (int unsigned step = 0; step < NumLanes; step++) begin
      if (request.lane_en[lane]) break;
      lane = (lane + 1) % NumLanes;
    end
    case (random_below(
        3
    ))
      0: copy.slot = slot_id_t'(spare_slot);
      1: copy.lane_en[lane] = !copy.lane_en[lane];
      default: begin
        flipped_bit = random_below(request.log_n);
        copy.pos[lane][flipped_bit] = !copy.pos[lane][flipped_bit];
      end
    endcase
    return copy;
  endfunction

  // CYCLE STIMULUS
  bit inject_event_flag;
  int unsigned inject_slot;
  int unsigned inject_bank;
  int unsigned inject_word;
  logic [SlotWordWidth-1:0] inject_mask;
  event inject_event;

  task automatic clear_inputs();
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      rd_req[group]   = idle_request();
      rd_check[group] = idle_request();
    end
    for (int unsigned group = 0; group < NumWriteGroups; group++) begin
      wr_req[group]   = idle_request();
      wr_check[group] = idle_request();
      wr_data[group]  = '0;
    end
    block_writes = 1'b0;
    scrub_valid  = 1'b0;
    scrub_slots  = '0;
  endtask

  // Record what the reads presented now must return, then apply the writes
  task automatic commit_cycle(bit [NumReadGroups-1:0] read_mismatch, bit write_mismatch);
    int unsigned slot_index;
    int unsigned entry;
    entry                = (cycle + ReadLatency) % History;
    exp_double[entry]    = 1'b0;
    exp_slots[entry]     = '0;
    exp_corrected[entry] = 0;
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        bit enabled;
        enabled = rd_req[group].valid && rd_req[group].lane_en[lane];
        exp_enabled[entry][group][lane] = enabled;
        exp_value[entry][group][lane]   = 0;
        exp_skip[entry][group][lane]    = read_mismatch[group] && enabled;
        if (enabled) begin
          int unsigned position;
          slot_index = rd_req[group].slot;
          position = physical(rd_req[group], lane);
          exp_value[entry][group][lane] = model[slot_index][position];
          read_lanes++;
          if (flips[slot_index][position] == 1) begin
            exp_corrected[entry]++;
            single_reads++;
          end else if (flips[slot_index][position] >= 2) begin
            double_reads++;
            exp_double[entry] = 1'b1;
            exp_slots[entry][slot_index] = 1'b1;
            exp_skip[entry][group][lane] = 1'b1;
          end
        end
      end
    end
    read_faults += $countones(read_mismatch);
    write_faults += write_mismatch;
    if (read_mismatch != '0 || write_mismatch) begin
      mismatch_cycles.push_back(cycle);
      mismatch_seen.push_back(1'b0);
    end
    if (!block_writes && !write_mismatch) begin
      for (int unsigned group = 0; group < NumWriteGroups; group++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (wr_req[group].valid && wr_req[group].lane_en[lane] && !wr_data[group][lane].poison) begin
            int unsigned position;
            slot_index = wr_req[group].slot;
            position = physical(wr_req[group], lane);
            model[slot_index][position] = wr_data[group][lane].value;
            written_lanes++;
            flips[slot_index][position] = 0;
          end
        end
      end
    end
  endtask

  task automatic random_cycle(bit allow_mismatch, bit [7:0] avoid_slots, bit reads_only = 1'b0,
                              bit apply = 1'b1);
    int unsigned                     order          [NumSlots];
    int unsigned                     next;
    int unsigned                     usable         [       $];
    bit          [NumReadGroups-1:0] read_mismatch;
    bit                              write_mismatch;
    sp_req_t                         first_request;
    sp_req_t                         second_request;

    clear_inputs();
    shuffled_slots(order);
    foreach (order[index]) begin
      if (!avoid_slots[order[index]]) usable.push_back(order[index]);
    end
    next = 0;

    // X and Y read a layer pair of one slot or two slots, and W reads alone or
    // shares X. Writes go to slots that no read of this cycle touches.
    if (usable.size() >= 4) begin
      bit same_slot;
      same_slot = random_below(3) == 0;
      random_pair(usable[0], usable[1], same_slot, first_request, second_request);
      rd_req[0] = first_request;
      rd_req[1] = second_request;
      next = same_slot ? 1 : 2;
      if (random_below(4) == 0 || usable.size() < next + 3) begin
        rd_req[2] = rd_req[0];
      end else begin
        rd_req[2] = random_single(usable[next]);
        next++;
      end
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        if (random_below(5) == 0) rd_req[group] = idle_request();
      end

      same_slot = random_below(2) == 0;
      random_pair(usable[next], usable[next+1], same_slot, first_request, second_request);
      wr_req[0] = first_request;
      wr_req[1] = second_request;
      for (int unsigned group = 0; group < NumWriteGroups; group++) begin
        if (random_below(4) == 0) wr_req[group] = idle_request();
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          wr_data[group][lane].value   = coef_t'(random_word());
          wr_data[group][lane].residue = residue_t'(random_word());
          wr_data[group][lane].poison  = random_below(8) == 0;
        end
      end
      block_writes = random_below(16) == 0;
    end

    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      rd_check[group] = rd_req[group];
    end
    for (int unsigned group = 0; group < NumWriteGroups; group++) begin
      wr_check[group] = wr_req[group];
    end

    // Check-copy faults. A corrupted slot names a slot nobody uses this cycle.
    read_mismatch  = '0;
    write_mismatch = 1'b0;
    if (allow_mismatch && random_below(40) == 0 && usable.size() == NumSlots) begin
      int unsigned spare;
      spare = usable[usable.size()-1];
      if (random_below(2) == 0) begin
        int unsigned group;
        bit shared;
        group  = random_below(NumReadGroups);
        shared = 1'b0;
        for (int unsigned other = 0; other < NumReadGroups; other++) begin
          if (other != group && rd_req[other].valid && rd_req[other].slot == rd_req[group].slot) begin
            shared = 1'b1;
          end
        end
        // a fault on a port that two groups share poisons both, so keep to lone slots
        if (rd_req[group].valid && rd_req[group].lane_en != '0 && !shared) begin
          rd_check[group] = corrupt_copy(rd_req[group], spare);
          read_mismatch[group] = 1'b1;
        end
      end else begin
        int unsigned group;
        group = random_below(NumWriteGroups);
        if (wr_req[group].valid && wr_req[group].lane_en != '0) begin
          // a poisoned lane is dropped by both copies, so clear its poison
          for (int unsigned lane = 0; lane < NumLanes; lane++) begin
            wr_data[group][lane].poison = 1'b0;
          end
          wr_check[group] = corrupt_copy(wr_req[group], spare);
          write_mismatch  = 1'b1;
        end
      end
    end
    if (reads_only) begin
      for (int unsigned group = 0; group < NumWriteGroups; group++) begin
        wr_req[group]   = idle_request();
        wr_check[group] = idle_request();
      end
      write_mismatch = 1'b0;
    end
    if (apply) begin
      commit_cycle(read_mismatch, write_mismatch);
    end
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    int unsigned entry;
    entry = cycle % History;
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        operand_t actual;
        actual = rd_data[group][lane];
        if (exp_skip[entry][group][lane]) begin
          check(actual.poison === 1'b1, $sformatf("group %0d lane %0d not poisoned", group, lane));
        end else if (exp_enabled[entry][group][lane]) begin
          check(
              actual.value === coef_t'(exp_value[entry][group][lane])
                && actual.residue === residue_t'(exp_value[entry][group][lane] % ResidueModulus)
                && actual.poison === 1'b0,
              $sformatf(
              "group %0d lane %0d read %h/%0d/%0d, expected %h",
              group,
              lane,
              actual.value,
              actual.residue,
              actual.poison,
              exp_value[entry][group][lane]
              ));
        end else begin
          check(actual.value === '0 && actual.residue === '0, $sformatf(
                "group %0d idle lane %0d not zero", group, lane));
        end
      end
    end
    // reports stop while writes are blocked, the detector does not
    begin
      logic [7:0] slots_expected;
      int unsigned corrected_expected;
      slots_expected     = block_writes ? '0 : exp_slots[entry];
      corrected_expected = block_writes ? 0 : exp_corrected[entry];
      if (block_writes && (exp_slots[entry] != '0 || exp_corrected[entry] != 0)) begin
        reports_stopped++;
      end
      check(err_ecc === exp_double[entry] && err_ecc_slots === slots_expected, $sformatf(
            "err_ecc %0d slots %b, expected %0d %b",
            err_ecc,
            err_ecc_slots,
            exp_double[entry],
            slots_expected
            ));
      check(ecc_corrected === (LogNumLanes + 3)'(corrected_expected), $sformatf(
            "ecc_corrected %0d, expected %0d", ecc_corrected, corrected_expected));
    end

    // counter detector: every pulse falls in the window of an injected
    // mismatch and every mismatch gets at least one pulse in its window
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

  // Checks run before this cycle's inputs change, at the falling edge
  task automatic next_cycle();
    @(negedge clk);
    check_outputs();
  endtask

  // ERROR INJECTION THROUGH THE MACRO MODELS
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_inject_slot
    for (genvar bank = 0; bank < BanksPerSlot; bank++) begin : gen_inject_bank
      always @(inject_event) begin
        if (inject_slot == slot && inject_bank == bank) begin
          u_dut.gen_slot[slot].gen_bank[bank].u_bank.gen_macro.gen_row[0].gen_column[0]
              .u_macro.memory[inject_word][SlotWordWidth-1:0] ^= inject_mask;
        end
      end
    end
  end

  // Two idle cycles, flip bits of one stored word, then read it back
  task automatic inject_error(int unsigned count);
    int unsigned slot;
    int unsigned position;
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned log_n;
    clear_inputs();
    commit_cycle('0, 1'b0);
    next_cycle();
    clear_inputs();
    slot     = random_below(NumSlots);
    position = random_below(MaxN);
    while (flips[slot][position] != 0) begin
      position = (position + 1) % MaxN;
    end
    first_bit = random_below(SlotWordWidth);
    second_bit = (first_bit + 1 + random_below(SlotWordWidth - 1)) % SlotWordWidth;
    inject_slot = slot;
    inject_bank = bank_of(pos_t'(position));
    inject_word = word_of(pos_t'(position));
    inject_mask = '0;
    inject_mask[first_bit] = 1'b1;
    if (count == 2) inject_mask[second_bit] = 1'b1;
    ->inject_event;
    #1;
    flips[slot][position] = count;
    commit_cycle('0, 1'b0);
    next_cycle();

    clear_inputs();
    log_n = MaxLogN;
    rd_req[0] = run_request(slot, log_n, (position / NumLanes) * NumLanes, 1'b0);
    rd_check[0] = rd_req[0];
    commit_cycle('0, 1'b0);
    next_cycle();
  endtask

  // Read every position of every slot, three slots a cycle
  task automatic sweep();
    for (int unsigned first = 0; first < MaxN; first += NumLanes) begin
      for (int unsigned base = 0; base < NumSlots; base += NumReadGroups) begin
        clear_inputs();
        for (int unsigned group = 0; group < NumReadGroups; group++) begin
          if (base + group < NumSlots) begin
            rd_req[group]   = run_request(base + group, MaxLogN, first, 1'b0);
            rd_check[group] = rd_req[group];
          end
        end
        commit_cycle('0, 1'b0);
        next_cycle();
      end
    end
  endtask

  task automatic scrub(bit [7:0] slots, bit traffic);
    int unsigned busy_cycles;
    clear_inputs();
    scrub_valid = 1'b1;
    scrub_slots = slots;
    commit_cycle('0, 1'b0);
    next_cycle();
    busy_cycles = 0;
    while (scrub_busy === 1'b1 && busy_cycles < 2 * ScrubCycles) begin
      busy_cycles++;
      if (traffic) begin
        random_cycle(1'b0, slots);
      end else begin
        clear_inputs();
        commit_cycle('0, 1'b0);
      end
      next_cycle();
    end
    check(busy_cycles == ScrubCycles, $sformatf(
          "scrub busy for %0d cycles, expected %0d", busy_cycles, ScrubCycles));
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slots[slot]) begin
        for (int unsigned position = 0; position < MaxN; position++) begin
          model[slot][position] = 0;
          flips[slot][position] = 0;
        end
      end
    end
  endtask

  // A write is seen by a read presented in the very next cycle
  task automatic write_then_read();
    int unsigned slot;
    int unsigned log_n;
    int unsigned first;
    bit          reverse;
    slot    = random_below(NumSlots);
    log_n   = random_log_n();
    first   = random_below((1 << log_n) / NumLanes) * NumLanes;
    reverse = random_below(2) == 1;
    clear_inputs();
    wr_req[0]   = run_request(slot, log_n, first, reverse);
    wr_check[0] = wr_req[0];
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      wr_data[0][lane].value  = coef_t'(random_word());
      wr_data[0][lane].poison = 1'b0;
    end
    commit_cycle('0, 1'b0);
    next_cycle();
    clear_inputs();
    rd_req[random_below(NumReadGroups)] = run_request(slot, log_n, first, reverse);
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      rd_check[group] = rd_req[group];
    end
    commit_cycle('0, 1'b0);
    next_cycle();
  endtask

  // A read of one group, then one bit of its decoded slot select cleared in
  // stage 2 for a cycle. The bank then returns an all-zero word, which decodes
  // clean, so only the slot compare can report it and poison the group.
  task automatic flip_slot_select();
    int unsigned group;
    int unsigned bank;
    int unsigned slot;
    int unsigned log_n;
    group = random_below(NumReadGroups);
    bank  = random_below(BanksPerSlot);
    slot  = random_below(NumSlots);
    log_n = random_log_n();
    clear_inputs();
    rd_req[group] = run_request(slot, log_n, random_below((1 << log_n) / NumLanes) * NumLanes,
                                random_below(2) == 1);
    rd_check[group] = rd_req[group];
    commit_cycle(NumReadGroups'(1) << group, 1'b0);
    next_cycle();

    clear_inputs();
    commit_cycle('0, 1'b0);
    next_cycle();
    check(u_dut.rd_slot_hot_2_q[group][bank] === NumSlots'(1) << slot, $sformatf(
          "group %0d bank %0d slot select %b, expected slot %0d",
          group,
          bank,
          u_dut.rd_slot_hot_2_q[group][bank],
          slot
          ));
    u_dut.rd_slot_hot_2_q[group][bank][slot] = 1'b0;
    slot_flips++;
  endtask

  // Reset in mid-traffic: requests presented during reset are dropped, the
  // outputs stay zero, and a read in the first cycle after reset is served.
  task automatic reset_under_traffic();
    random_cycle(1'b0, '0, 1'b1);
    next_cycle();
    rst_ni = 1'b0;
    for (int unsigned entry = 0; entry < History; entry++) begin
      exp_double[entry]    = 1'b0;
      exp_slots[entry]     = '0;
      exp_corrected[entry] = 0;
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          exp_enabled[entry][group][lane] = 1'b0;
          exp_skip[entry][group][lane]    = 1'b0;
        end
      end
    end
    mismatch_cycles.delete();
    mismatch_seen.delete();
    repeat (2) begin
      random_cycle(1'b0, '0, 1'b0, 1'b0);
      scrub_valid = 1'b1;
      scrub_slots = '1;
      next_cycle();
      check(scrub_busy === 1'b0, "scrub started in reset");
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        check(rd_data[group] === '0, "read data not zero in reset");
      end
    end
    rst_ni = 1'b1;
    random_cycle(1'b0, '0, 1'b1);
    next_cycle();
    resets++;
  endtask

  initial begin
    random_state = 32'h9e3779b9 ^ Seed;
    ram_run = 1'b0;
    passed = 0;
    failed = 0;
    read_lanes = 0;
    reports_stopped = 0;
    written_lanes = 0;
    single_reads = 0;
    double_reads = 0;
    read_faults = 0;
    write_faults = 0;
    resets = 0;
    slot_flips = 0;
    for (int unsigned entry = 0; entry < History; entry++) begin
      exp_double[entry] = 1'b0;
      exp_slots[entry] = '0;
      exp_corrected[entry] = 0;
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          exp_enabled[entry][group][lane] = 1'b0;
          exp_skip[entry][group][lane] = 1'b0;
          exp_value[entry][group][lane] = 0;
        end
      end
    end

    // RESET
    clear_inputs();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    @(negedge clk);

    // zero everything, then check a quiet sweep
    scrub(8'((1 << NumSlots) - 1), 1'b0);
    sweep();

    // RANDOM TRAFFIC WITH ERRORS
    ram_run = 1'b1;
    for (int unsigned step = 0; step < RandomCycles; step++) begin
      if (random_below(64) == 0) begin
        inject_error(1 + random_below(2));
      end else if (random_below(32) == 0) begin
        write_then_read();
      end else if (random_below(1000) == 0) begin
        reset_under_traffic();
      end else begin
        random_cycle(1'b1, '0);
        next_cycle();
      end
    end
    ram_run = 1'b0;
    sweep();

    // SLOT SELECT FLIPS
    repeat (24) begin
      flip_slot_select();
      random_cycle(1'b0, '0, 1'b1);
      next_cycle();
    end
    sweep();

    // SCRUB OF SOME SLOTS UNDER TRAFFIC ON THE OTHERS
    scrub(8'b0000_0101, 1'b1);
    sweep();
    scrub(8'b0010_0010, 1'b1);
    sweep();

    // drain the pipeline
    repeat (History) begin
      clear_inputs();
      commit_cycle('0, 1'b0);
      next_cycle();
    end

    $display("lanes read %0d, written %0d, single errors read %0d, double %0d", read_lanes,
             written_lanes, single_reads, double_reads);
    $display("check-copy faults on reads %0d (slot select flips %0d), on writes %0d, resets %0d",
             read_faults, slot_flips, write_faults, resets);
    $display("RAM wrapper reads %0d, failed %0d", ram_passed, ram_failed);
    $display("ECC reports stopped by blocked writes %0d", reports_stopped);
    check(reports_stopped > 0, "no ECC report met blocked writes");
    passed += ram_passed;
    failed += ram_failed;
    if (failed != 0) begin
      $error("scratchpad checks failed");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
