// Unit test of the uniform source fed by the mask generator
module tb_uniform;
  import ond_smp_pkg::*;
  import ond_smp_unit_pkg::*;

  localparam int unsigned Depth = 16;
  localparam int unsigned NumSlots = NumLanes * CandidatesPerLane;
  localparam int unsigned CandidateLatency = 7;  // take edge to push edge
  localparam int unsigned FreshLatency = 1;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned TimeoutCycles = 2000000;
  localparam int unsigned ChiSquareSamples = 20000;

  // BENCH
  ond_smp_unit_if #(.TimeoutCycles(TimeoutCycles)) bench ();

  logic clk;
  logic rst_n;
  assign clk   = bench.clk;
  assign rst_n = bench.rst_n;

  // DEVICE UNDER TEST
  logic                        prng_clear;
  logic                        reseed;
  logic                        entropy_valid;
  logic                        entropy_ready;
  logic     [EntropyWidth-1:0] entropy_data;
  logic                        stream_valid;
  logic                        stream_ready;
  logic     [ StreamWidth-1:0] stream;
  logic                        flush;
  smp_cfg_t                    cfg;
  logic     [    NumLanes-1:0] r_valid;
  logic     [    NumLanes-1:0] r_pop;
  coef_t    [    NumLanes-1:0] r;
  logic                        fresh_valid;
  logic                        fresh_pop;
  logic     [   FreshBits-1:0] fresh;
  logic                        filled;

  ond_smp_prng u_prng (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (prng_clear),
      .reseed_i       (reseed),
      .entropy_valid_i(entropy_valid),
      .entropy_ready_o(entropy_ready),
      .entropy_data_i (entropy_data),
      .stream_valid_o (stream_valid),
      .stream_ready_i (stream_ready),
      .stream_o       (stream)
  );

  ond_smp_uniform #(
      .Depth(Depth)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .cfg_i         (cfg),
      .stream_valid_i(stream_valid),
      .stream_ready_o(stream_ready),
      .stream_i      (stream),
      .r_valid_o     (r_valid),
      .r_pop_i       (r_pop),
      .r_o           (r),
      .fresh_valid_o (fresh_valid),
      .fresh_pop_i   (fresh_pop),
      .fresh_o       (fresh),
      .filled_o      (filled)
  );

  // ENTROPY SOURCE
  bit entropy_gaps;

  always @(negedge clk) begin
    entropy_valid <= !entropy_gaps || ($urandom_range(3) == 0);
    entropy_data  <= $urandom;
  end

  // REFERENCE MODEL
  // Mirrors the FIFOs cycle by cycle: a candidate taken at one edge is
  // pushed CandidateLatency edges later if it is accepted and its FIFO is
  // not full, and a lane pops its first FIFO before its second.
  typedef struct {
    bit                      valid;
    bit [NumSlots-1:0]       accept;
    int unsigned             value[NumSlots];
    bit [1:0][FreshBits-1:0] fresh;
  } take_t;

  take_t       in_flight           [                $];
  int unsigned slot_model          [         NumSlots] [$];
  int unsigned fresh_model         [CandidatesPerLane] [$];
  int unsigned settle;
  bit          prefer_second       [         NumLanes];
  bit          fresh_prefer_second;
  u64_t        stalls;
  u64_t        demand_cycles;
  bit          measure_stalls;
  int unsigned histogram           [               ];
  bit          histogram_on;
  int unsigned histogram_count;
  u64_t        accepted;
  u64_t        offered;

  function automatic take_t sample_take();
    take_t item;
    u64_t  mask;
    u64_t  limit;
    item.valid = stream_valid && stream_ready && !flush && settle == 0;
    mask = (u64_t'(1) << (cfg.k + 2)) - 1;
    limit = u64_t'(cfg.m) * u64_t'(cfg.q);
    for (int slot = 0; slot < NumSlots; slot++) begin
      u64_t x;
      x = u64_t'(stream[slot*CandidateWidth+:CandidateWidth]) & mask;
      item.accept[slot] = item.valid && (x < limit);
      item.value[slot] = int'(x % u64_t'(cfg.q));
    end
    item.fresh[0] = stream[NumSlots*CandidateWidth+:FreshBits];
    item.fresh[1] = stream[NumSlots*CandidateWidth+FreshBits+:FreshBits];
    return item;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight.delete();
      foreach (slot_model[slot]) slot_model[slot].delete();
      foreach (fresh_model[part]) fresh_model[part].delete();
      foreach (prefer_second[lane]) prefer_second[lane] = 1'b0;
      fresh_prefer_second = 1'b0;
      settle = 0;
    end else begin
      take_t incoming;
      bit [NumSlots-1:0] slot_full;
      bit [CandidatesPerLane-1:0] fresh_full;

      foreach (slot_model[slot]) slot_full[slot] = slot_model[slot].size() == Depth;
      foreach (fresh_model[part]) fresh_full[part] = fresh_model[part].size() == Depth;

      // outputs against the model, before this edge
      for (int lane = 0; lane < NumLanes; lane++) begin
        int unsigned first;
        first = lane * CandidatesPerLane;
        check(
            r_valid[lane] == (!flush && slot_model[first].size() + slot_model[first+1].size() != 0),
            $sformatf("lane %0d valid", lane));
        if (measure_stalls) begin
          demand_cycles++;
          if (!r_valid[lane]) begin
            stalls++;
          end
        end
        if (r_pop[lane] && r_valid[lane]) begin
          int unsigned expected;
          bit second;
          second = slot_model[first].size() == 0 ||
              (prefer_second[lane] && slot_model[first+1].size() != 0);
          expected = second ? slot_model[first+1].pop_front() : slot_model[first].pop_front();
          prefer_second[lane] = !second;
          check(r[lane] == coef_t'(expected), $sformatf(
                "lane %0d value %0d expected %0d", lane, r[lane], expected));
          check(r[lane] < cfg.q, "value below q");
          if (histogram_on && lane == 0) begin
            histogram[r[lane]]++;
            histogram_count++;
          end
        end
      end
      check(fresh_valid == (!flush && fresh_model[0].size() + fresh_model[1].size() != 0),
            "fresh valid");
      if (measure_stalls && !fresh_valid) begin
        stalls++;
      end
      if (fresh_pop && fresh_valid) begin
        int unsigned expected;
        bit second;
        second = fresh_model[0].size() == 0 || (fresh_prefer_second && fresh_model[1].size() != 0);
        expected = second ? fresh_model[1].pop_front() : fresh_model[0].pop_front();
        fresh_prefer_second = !second;
        check(fresh == FreshBits'(expected), "fresh bits");
      end

      // pushes of earlier takes
      if (in_flight.size() >= FreshLatency) begin
        take_t item;
        item = in_flight[in_flight.size()-FreshLatency];
        for (int part = 0; part < CandidatesPerLane; part++) begin
          if (item.valid && !fresh_full[part]) begin
            fresh_model[part].push_back(item.fresh[part]);
          end
        end
      end
      if (in_flight.size() >= CandidateLatency) begin
        take_t item;
        item = in_flight[in_flight.size()-CandidateLatency];
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (item.valid) begin
            offered++;
          end
          if (item.accept[slot]) begin
            accepted++;
          end
          if (item.accept[slot] && !slot_full[slot]) begin
            slot_model[slot].push_back(item.value[slot]);
          end
        end
      end

      // this edge's take
      incoming = sample_take();
      in_flight.push_back(incoming);
      if (in_flight.size() > CandidateLatency) begin
        void'(in_flight.pop_front());
      end

      if (flush) begin
        foreach (slot_model[slot]) slot_model[slot].delete();
        foreach (fresh_model[part]) fresh_model[part].delete();
        foreach (in_flight[index]) in_flight[index].valid = 1'b0;
        foreach (in_flight[index]) in_flight[index].accept = '0;
        foreach (prefer_second[lane]) prefer_second[lane] = 1'b0;
        fresh_prefer_second = 1'b0;
        settle = SettleCycles;
      end else if (settle != 0) begin
        settle--;
      end
    end
  end

  // CONSUMER
  bit pop_gaps;
  bit consume;

  always @(negedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      r_pop[lane] <= consume && r_valid[lane] && (!pop_gaps || $urandom_range(3) != 0);
    end
    fresh_pop <= consume && fresh_valid && (!pop_gaps || $urandom_range(3) != 0);
  end

  // SEQUENCES
  // A start as the top does it: flush with the new configuration, release
  // the generator's clear and reseed it, then wait for the start level.
  task automatic start(int unsigned q);
    @(negedge clk);
    consume = 1'b0;
    cfg = make_cfg(q, 1'b0, 8);
    flush = 1'b1;
    prng_clear = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    prng_clear = 1'b0;
    reseed = 1'b1;
    @(negedge clk);
    reseed = 1'b0;
    while (!filled) begin
      @(negedge clk);
    end
    consume = 1'b1;
  endtask

  // Back-to-back polynomials of n cycles, one reseed at each polynomial
  // start, every lane and the fresh bits taken every cycle
  task automatic run_polynomials(int unsigned q, int unsigned n, int unsigned count);
    u64_t stalls_before;
    stalls_before = stalls;
    pop_gaps = 1'b0;
    measure_stalls = 1'b1;
    for (int poly = 0; poly < count; poly++) begin
      @(negedge clk);
      reseed = 1'b1;
      @(negedge clk);
      reseed = 1'b0;
      repeat (n - 1) @(negedge clk);
    end
    measure_stalls = 1'b0;
    check(stalls == stalls_before, $sformatf(
          "q %0d: %0d cycles without a value at full demand", q, stalls - stalls_before));
  endtask

  function automatic real chi_square(int unsigned q);
    real expected;
    real sum;
    expected = real'(histogram_count) / real'(q);
    sum = 0.0;
    for (int value = 0; value < q; value++) begin
      sum += (real'(histogram[value]) - expected) ** 2 / expected;
    end
    return sum;
  endfunction

  task automatic distribution(int unsigned q, real limit);
    real statistic;
    histogram = new[q];
    histogram_count = 0;
    start(q);
    histogram_on = 1'b1;
    pop_gaps = 1'b1;
    while (histogram_count < ChiSquareSamples) begin
      @(negedge clk);
      if ((cycle % 256) == 0) begin
        reseed = 1'b1;
      end else begin
        reseed = 1'b0;
      end
    end
    reseed = 1'b0;
    histogram_on = 1'b0;
    statistic = chi_square(q);
    $display("q %0d: chi-square %0.1f over %0d values, limit %0.1f", q, statistic, histogram_count,
             limit);
    check(statistic < limit, $sformatf("q %0d values uniform", q));
  endtask

  // Every FIFO entry, read through the hierarchy
  function automatic bit storage_zero();
    return dut.gen_slot[0].u_fifo.storage_q == '0 && dut.gen_slot[1].u_fifo.storage_q == '0 &&
        dut.gen_slot[2].u_fifo.storage_q == '0 && dut.gen_slot[3].u_fifo.storage_q == '0 &&
        dut.gen_slot[4].u_fifo.storage_q == '0 && dut.gen_slot[5].u_fifo.storage_q == '0 &&
        dut.gen_fresh[0].u_fifo.storage_q == '0 && dut.gen_fresh[1].u_fifo.storage_q == '0;
  endfunction

  // TESTS
  int unsigned moduli[] = '{17, 27, 97, 3329, 8380417, 1073741825, 1717986919, 2147483647};

  initial begin
    prng_clear = 1'b1;
    reseed = 1'b0;
    flush = 1'b0;
    entropy_gaps = 1'b0;
    pop_gaps = 1'b0;
    measure_stalls = 1'b0;
    histogram_on = 1'b0;
    consume = 1'b0;
    cfg = make_cfg(3329, 1'b0, 8);
    repeat (3) @(posedge clk);
    check(!stream_ready && r_valid == '0 && !fresh_valid && !filled, "outputs low in reset");
    bench.release_reset();
    @(posedge clk);
    check(r_valid == '0 && !fresh_valid && !filled, "nothing held after reset");

    // throughput at every reseed, with the worst acceptance at k = 31
    foreach (moduli[index]) begin
      start(moduli[index]);
      check(cfg.m >= 3'd4, $sformatf("q %0d gives m %0d", moduli[index], cfg.m));
      run_polynomials(moduli[index], 256, 6);
    end
    $display("acceptance %0d of %0d candidates", accepted, offered);

    // random consumer and entropy gaps against the model
    entropy_gaps = 1'b1;
    pop_gaps = 1'b1;
    start(3329);
    repeat (2000) begin
      @(negedge clk);
      reseed = ($urandom_range(300) == 0);
    end
    reseed = 1'b0;
    entropy_gaps = 1'b0;

    // a flush in mid-stream empties everything at once and zeroes the entries
    @(negedge clk);
    check(!storage_zero(), "entries held before the flush");
    flush = 1'b1;
    @(posedge clk);
    #1;
    check(r_valid == '0 && !fresh_valid && !filled, "flush hides every value");
    check(storage_zero(), "flush zeroes every FIFO entry");
    @(negedge clk);
    flush = 1'b0;
    @(posedge clk);
    #1;
    check(r_valid == '0 && !fresh_valid, "FIFOs empty after flush");
    repeat (50) @(negedge clk);

    // modulus change: every value afterwards lies below the new q
    start(17);
    run_polynomials(17, 256, 2);
    start(3329);
    run_polynomials(3329, 256, 2);
    start(17);
    run_polynomials(17, 256, 2);

    // distribution of one lane, chi-square at 0.1 % for q - 1 degrees
    distribution(17, 39.25);
    distribution(97, 140.0);

    // the clear while idle: generator cleared and the uniform source flushed
    consume = 1'b0;
    repeat (40) @(negedge clk);
    check(!storage_zero(), "entries held before the idle clear");
    prng_clear = 1'b1;
    flush = 1'b1;
    repeat (3) @(negedge clk);
    check(storage_zero(), "idle clear zeroes every FIFO entry");
    check(u_prng.seed_q == '0 && !stream_valid, "idle clear zeroes the held seed");
    check(dut.x1_q == '0 && dut.low_value_q == '0 && dut.result_q == '0,
          "idle clear zeroes the candidate pipeline");
    prng_clear = 1'b0;
    flush = 1'b0;

    // reset in mid-stream, then an access in the first cycle after it
    pop_gaps = 1'b0;
    repeat (19) @(negedge clk);
    bench.assert_reset();
    @(posedge clk);
    #1;
    check(r_valid == '0 && !fresh_valid && !filled && !stream_ready, "reset in mid-stream");
    bench.release_reset();
    start(3329);
    run_polynomials(3329, 256, 2);

    finish("uniform unit test");
  end

endmodule
