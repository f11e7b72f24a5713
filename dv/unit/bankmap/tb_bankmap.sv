module tb_bankmap;
  import ond_pkg::*;

  localparam int unsigned SlotWords = BanksPerSlot * BankDepth;
  localparam int unsigned TimeoutCycles = 100000;

  logic clk;
  int   passed;
  int   failed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // WATCHDOG
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "timeout after %0d cycles", TimeoutCycles);
  end

  function automatic int unsigned reverse_bits(int unsigned value, int unsigned width);
    int unsigned result;
    result = 0;
    for (int unsigned index = 0; index < width; index++) begin
      result = (result << 1) | ((value >> index) & 1);
    end
    return result;
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s", what);
      end
    end
  endfunction

  // True when no two positions of the group share a bank
  function automatic bit banks_distinct(int unsigned positions[$]);
    bit          [BanksPerSlot-1:0] used;
    int unsigned                    bank;
    used = '0;
    foreach (positions[index]) begin
      bank = bank_of(pos_t'(positions[index]));
      if (used[bank]) begin
        return 1'b0;
      end
      used[bank] = 1'b1;
    end
    return 1'b1;
  endfunction

  // BIT REVERSAL
  task automatic check_reversal(int unsigned log_n);
    int unsigned n;
    n = 1 << log_n;
    for (int unsigned position = 0; position < n; position++) begin
      check(bit_reverse(pos_t'(position), log_n_t'(log_n)) == pos_t'(reverse_bits(position, log_n)),
            $sformatf("bit_reverse(%0d) over %0d bits", position, log_n));
    end
  endtask

  // MAP IS ONE TO ONE
  task automatic check_bijection(int unsigned log_n);
    int unsigned n;
    bit          seen      [SlotWords];
    int unsigned hits;
    int unsigned slot_word;
    bit          ok;
    n    = 1 << log_n;
    hits = 0;
    ok   = 1'b1;
    foreach (seen[index]) seen[index] = 1'b0;
    for (int unsigned position = 0; position < n; position++) begin
      int unsigned bank;
      int unsigned word;
      bank = bank_of(pos_t'(position));
      word = word_of(pos_t'(position));
      if (bank >= BanksPerSlot || word >= BankDepth) begin
        ok = 1'b0;
        continue;
      end
      slot_word = bank * BankDepth + word;
      if (seen[slot_word]) begin
        ok = 1'b0;
      end
      seen[slot_word] = 1'b1;
      hits++;
    end
    check(ok && hits == n, $sformatf("one-to-one map at n = %0d", n));
    if (n == MaxN) begin
      check(hits == SlotWords, $sformatf("map covers every slot word at n = %0d", n));
    end
  endtask

  // LAYER GROUPS
  // Butterfly j at distance d joins positions (j / d) * 2d + j % d and d above it.
  task automatic check_layers(int unsigned log_n);
    int unsigned n;
    n = 1 << log_n;
    for (int unsigned distance = 1; distance < n; distance *= 2) begin
      for (int unsigned first = 0; first < n / 2; first += NumLanes) begin
        int unsigned positions[$];
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          int unsigned butterfly;
          int unsigned top;
          butterfly = first + lane;
          top = (butterfly / distance) * 2 * distance + butterfly % distance;
          positions.push_back(top);
          positions.push_back(top + distance);
        end
        check(banks_distinct(positions), $sformatf(
              "layer group n = %0d d = %0d butterflies %0d..%0d",
              n,
              distance,
              first,
              first + NumLanes - 1
              ));
      end
    end
  endtask

  // CONSECUTIVE GROUPS, NATURAL AND REVERSED
  task automatic check_runs(int unsigned log_n);
    int unsigned n;
    n = 1 << log_n;
    for (int unsigned first = 0; first < n; first += NumLanes) begin
      int unsigned natural_positions [$];
      int unsigned reversed_positions[$];
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        natural_positions.push_back(first + lane);
        reversed_positions.push_back(reverse_bits(first + lane, log_n));
      end
      check(banks_distinct(natural_positions), $sformatf("natural run n = %0d from %0d", n, first));
      check(banks_distinct(reversed_positions), $sformatf("reversed run n = %0d from %0d", n, first
            ));
    end
  endtask

  // TWIDDLE TABLE
  // Entry k of either set must sit in bank k mod B, and no two entries of the
  // two sets may share a word.
  task automatic check_table();
    bit seen[NumLanes * TwiddleBankDepth];
    bit ok;
    ok = 1'b1;
    foreach (seen[index]) seen[index] = 1'b0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned index = 0; index < TableEntries; index++) begin
        int unsigned bank;
        int unsigned word;
        bank = table_bank_of(table_index_t'(index));
        word = table_word_of(1'(set), table_index_t'(index));
        if (bank != index % NumLanes || word >= TwiddleBankDepth) begin
          ok = 1'b0;
          continue;
        end
        if (seen[bank*TwiddleBankDepth+word]) begin
          ok = 1'b0;
        end
        seen[bank*TwiddleBankDepth+word] = 1'b1;
      end
    end
    check(ok, "twiddle table map one-to-one with entry k in bank k mod B");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    @(posedge clk);
    for (int unsigned log_n = MinLogN; log_n <= MaxLogN; log_n++) begin
      check_reversal(log_n);
      check_bijection(log_n);
      check_layers(log_n);
      check_runs(log_n);
      @(posedge clk);
    end
    check_table();
    if (failed != 0) begin
      $error("bank map checks failed");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
