// Unit testbench of the masked adder and of how it and the converter use their randomness
module tb_popcount;
  import ond_tb_pkg::ond_tb_rng;
  import ond_tb_pkg::seed_of;
  import ond_smp_pkg::*;
  import ond_smp_unit_pkg::*;

  localparam int unsigned AdderStages = 3;
  localparam int unsigned ConverterStages = 6;
  localparam int unsigned Stages = AdderStages + ConverterStages;
  localparam int unsigned TrialKinds = FreshBits + NumLanes;  // every fresh bit, then every lane
  localparam int unsigned MinTrials = 200;
  localparam int unsigned TrafficCycles = 20_000;
  localparam int unsigned TimeoutCycles = 400_000;
  localparam int unsigned CopyA = 0;
  localparam int unsigned CopyB = 1;

  // BENCH
  ond_smp_unit_if #(.TimeoutCycles(TimeoutCycles)) bench ();

  logic clk;
  assign clk = bench.clk;

  // Driven alike into both copies
  logic advance;
  logic flush;
  smp_cfg_t cfg;
  smp_ctrl_t ctrl_in;
  smp_group_t group0;
  smp_group_t group1;

  // Copy B takes the same fresh bits and masks as copy A except where a trial flips one
  logic [FreshBits-1:0] fresh[2];
  coef_t [NumLanes-1:0] r[2];
  smp_ctrl_t ctrl_mid[2];
  smp_ctrl_t ctrl_out[2];
  logic [SumBits-1:0] y0[2];
  logic [SumBits-1:0] y1[2];
  coef_t c0[2];
  coef_t c1[2];

  // DUT
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    ond_smp_popcount u_popcount (
        .clk_i    (clk),
        .rst_ni   (bench.rst_n),
        .advance_i(advance),
        .flush_i  (flush),
        .ctrl_i   (ctrl_in),
        .ctrl_o   (ctrl_mid[copy]),
        .group0_i (group0),
        .group1_i (group1),
        .fresh_i  (fresh[copy]),
        .y0_o     (y0[copy]),
        .y1_o     (y1[copy])
    );

    ond_smp_b2a u_b2a (
        .clk_i    (clk),
        .rst_ni   (bench.rst_n),
        .advance_i(advance),
        .flush_i  (flush),
        .cfg_i    (cfg),
        .ctrl_i   (ctrl_mid[copy]),
        .ctrl_o   (ctrl_out[copy]),
        .y0_i     (y0[copy]),
        .y1_i     (y1[copy]),
        .r_i      (r[copy]),
        .c0_o     (c0[copy]),
        .c1_o     (c1[copy])
    );
  end

  // PIPELINE MODEL
  // A stage is unknown from reset until it first loads. It must then show no
  // valid coefficient, but its shares are not checked.
  typedef enum int {
    StageUnknown,
    StageEmpty,
    StageFull
  } stage_state_e;

  typedef struct {
    stage_state_e state;
    smp_ctrl_t ctrl;
    int unsigned sum;  // HW(a) + 3 - HW(b)
    int fresh_flip;  // fresh bit flipped in copy B for this coefficient, else -1
    int mask_flip;  // lane whose mask differs in copy B for this coefficient, else -1
  } stage_t;

  stage_t stages[Stages];

  ond_tb_rng rng;
  u64_t q;
  bit in_reset;
  int unsigned zero_percent;
  int unsigned next_kind;

  // outputs of the cycle before
  logic [SumBits-1:0] last_y0[2];
  logic [SumBits-1:0] last_y1[2];
  coef_t last_c0[2];
  coef_t last_c1[2];
  bit last_held;

  // COUNTS
  int unsigned fresh_trials[FreshBits];
  int unsigned fresh_changed[FreshBits];
  int unsigned mask_trials[NumLanes];
  int unsigned mask_changed[NumLanes];
  int unsigned idle_fresh_flips;
  int unsigned idle_mask_flips;
  int unsigned seen_sum[7];
  int unsigned taken;
  int unsigned compared;
  int unsigned flushes;
  int unsigned zero_beats;
  int unsigned held_full;
  int unsigned resets;

  function automatic stage_t empty_stage(stage_state_e state);
    stage_t stage;
    stage.state = state;
    stage.ctrl = '0;
    stage.sum = 0;
    stage.fresh_flip = -1;
    stage.mask_flip = -1;
    return stage;
  endfunction

  function automatic bit trial_in_flight();
    foreach (stages[s]) begin
      if (stages[s].state == StageFull && (stages[s].fresh_flip >= 0 || stages[s].mask_flip >= 0))
        return 1;
    end
    return 0;
  endfunction

  function automatic smp_ctrl_t draw_ctrl(bit offer);
    smp_ctrl_t ctrl;
    ctrl = '0;
    ctrl.valid = offer;
    ctrl.tag = rng.chance(50);
    ctrl.last = rng.chance(10);
    ctrl.zero = rng.chance(zero_percent);
    if (ctrl.zero) ctrl.error = rng.chance(50) ? SmpErrShort : SmpErrAbort;
    else if (rng.chance(5)) ctrl.error = SmpErrLong;
    return ctrl;
  endfunction

  function automatic coef_t other_mask(coef_t mask);
    return coef_t'((u64_t'(mask) + 1 + rng.below(q - 1)) % q);
  endfunction

  // OUTPUT CHECKS
  task automatic check_adder();
    stage_t entry = stages[AdderStages-1];
    for (int copy = 0; copy < 2; copy++) begin
      string name = (copy == CopyA) ? "A" : "B";
      case (entry.state)
        StageUnknown: begin
          check(!ctrl_mid[copy].valid, $sformatf("adder %s: valid out of reset", name));
        end
        StageEmpty: begin
          check(!ctrl_mid[copy].valid, $sformatf("adder %s: valid with no coefficient taken", name
                ));
          check(y0[copy] == '0 && y1[copy] == '0, $sformatf(
                "adder %s: shares %0d, %0d left with no valid coefficient", name, y0[copy], y1[copy]
                ));
        end
        default: begin
          check(ctrl_mid[copy] == entry.ctrl, $sformatf(
                "adder %s: control %p, expected %p", name, ctrl_mid[copy], entry.ctrl));
          if (entry.ctrl.zero) begin
            check(y0[copy] == '0 && y1[copy] == '0, $sformatf(
                  "adder %s: zero beat with shares %0d, %0d", name, y0[copy], y1[copy]));
          end else begin
            check(int'(y0[copy] ^ y1[copy]) == entry.sum, $sformatf(
                  "adder %s: y0 %0d ^ y1 %0d, expected %0d", name, y0[copy], y1[copy], entry.sum));
          end
        end
      endcase
    end
    if (entry.state == StageUnknown) return;

    check((y0[CopyA] ^ y1[CopyA]) == (y0[CopyB] ^ y1[CopyB]), $sformatf(
          "adder: value %0d in copy A, %0d in copy B", y0[CopyA] ^ y1[CopyA], y0[CopyB] ^ y1[CopyB]
          ));
    if (entry.state != StageFull || entry.fresh_flip < 0) begin
      check(y0[CopyA] == y0[CopyB] && y1[CopyA] == y1[CopyB], $sformatf(
            "adder: sharing (%0d, %0d) in copy A, (%0d, %0d) in copy B, with none of its fresh bits flipped",
            y0[CopyA],
            y1[CopyA],
            y0[CopyB],
            y1[CopyB]
            ));
    end
  endtask

  task automatic check_converter();
    stage_t entry = stages[Stages-1];
    u64_t expected = (u64_t'(entry.sum) + q - 3) % q;
    u64_t value[2];
    for (int copy = 0; copy < 2; copy++) begin
      string name = (copy == CopyA) ? "A" : "B";
      value[copy] = (u64_t'(c0[copy]) + u64_t'(c1[copy])) % q;
      case (entry.state)
        StageUnknown: begin
          check(!ctrl_out[copy].valid, $sformatf("converter %s: valid out of reset", name));
        end
        StageEmpty: begin
          check(!ctrl_out[copy].valid, $sformatf(
                "converter %s: valid with no coefficient taken", name));
          check(c0[copy] == '0 && c1[copy] == '0, $sformatf(
                "converter %s: shares %0d, %0d left with no valid coefficient",
                name,
                c0[copy],
                c1[copy]
                ));
        end
        default: begin
          check(ctrl_out[copy] == entry.ctrl, $sformatf(
                "converter %s: control %p, expected %p", name, ctrl_out[copy], entry.ctrl));
          if (entry.ctrl.zero) begin
            check(c0[copy] == '0 && c1[copy] == '0, $sformatf(
                  "converter %s: zero beat with shares %0d, %0d", name, c0[copy], c1[copy]));
          end else begin
            check(u64_t'(c0[copy]) < q && u64_t'(c1[copy]) < q, $sformatf(
                  "converter %s: q %0d, share out of range (%0d, %0d)", name, q, c0[copy], c1[copy]
                  ));
            check(value[copy] == expected, $sformatf(
                  "converter %s: q %0d, %0d + %0d gives %0d, expected %0d",
                  name,
                  q,
                  c0[copy],
                  c1[copy],
                  value[copy],
                  expected
                  ));
          end
        end
      endcase
    end
    if (entry.state == StageUnknown) return;

    check(value[CopyA] == value[CopyB], $sformatf(
          "converter: q %0d, value %0d in copy A, %0d in copy B", q, value[CopyA], value[CopyB]));
    if (entry.state != StageFull || (entry.fresh_flip < 0 && entry.mask_flip < 0)) begin
      check(c0[CopyA] == c0[CopyB] && c1[CopyA] == c1[CopyB], $sformatf(
            "converter: sharing (%0d, %0d) in copy A, (%0d, %0d) in copy B, with no randomness of its own changed",
            c0[CopyA],
            c1[CopyA],
            c0[CopyB],
            c1[CopyB]
            ));
    end
  endtask

  // Stages hold while the pipeline does not advance
  task automatic check_held();
    for (int copy = 0; copy < 2; copy++) begin
      if (stages[AdderStages-1].state != StageUnknown) begin
        check(y0[copy] == last_y0[copy] && y1[copy] == last_y1[copy], $sformatf(
              "adder %s: shares changed while held", copy == CopyA ? "A" : "B"));
      end
      if (stages[Stages-1].state != StageUnknown) begin
        check(c0[copy] == last_c0[copy] && c1[copy] == last_c1[copy], $sformatf(
              "converter %s: shares changed while held", copy == CopyA ? "A" : "B"));
      end
    end
  endtask

  // ONE CYCLE
  // Runs just after a falling edge: check what the last rising edge left,
  // drive the next inputs, and move the model over the coming rising edge.
  task automatic step(bit offer, smp_group_t value, smp_group_t split, bit hold, bit do_flush);
    smp_ctrl_t ctrl;
    bit take_adder;
    bit take_converter;
    int fresh_flip;
    int mask_flip;
    bit adder_changed;
    bit converter_changed;

    check_adder();
    check_converter();
    if (last_held) check_held();
    adder_changed = (y0[CopyA] != y0[CopyB]) || (y1[CopyA] != y1[CopyB]);
    converter_changed = (c0[CopyA] != c0[CopyB]) || (c1[CopyA] != c1[CopyB]);
    last_y0 = y0;
    last_y1 = y1;
    last_c0 = c0;
    last_c1 = c1;

    // inputs
    ctrl = draw_ctrl(offer);
    ctrl_in = ctrl;
    group0 = split;
    group1 = split ^ value;
    fresh[CopyA] = FreshBits'(rng.next());
    fresh[CopyB] = fresh[CopyA];
    for (int lane = 0; lane < NumLanes; lane++) r[CopyA][lane] = coef_t'(rng.below(q));
    r[CopyB] = r[CopyA];
    advance = !hold;
    flush = do_flush;
    last_held = !in_reset && hold && !do_flush;
    take_adder = !in_reset && advance && !flush && ctrl.valid && !ctrl.zero;
    take_converter = !in_reset && advance && !flush &&
        stages[AdderStages-1].state == StageFull && !stages[AdderStages-1].ctrl.zero;
    fresh_flip = -1;
    mask_flip = -1;

    // One trial in flight at a time, so that every difference has one cause
    if (!in_reset && !trial_in_flight()) begin
      if (next_kind < FreshBits && take_adder) begin
        fresh_flip = int'(next_kind);
        fresh[CopyB][fresh_flip] = !fresh[CopyA][fresh_flip];
        next_kind = (next_kind + 1) % TrialKinds;
      end else if (next_kind >= FreshBits && take_converter) begin
        mask_flip = int'(next_kind - FreshBits);
        r[CopyB][mask_flip] = other_mask(r[CopyA][mask_flip]);
        next_kind = (next_kind + 1) % TrialKinds;
      end else begin
        // Bits and masks offered but not taken must reach nothing
        if (!take_adder && rng.chance(50)) begin
          int unsigned index = int'(rng.below(FreshBits));
          fresh[CopyB][index] = !fresh[CopyA][index];
          idle_fresh_flips++;
        end
        if (!take_converter && rng.chance(50)) begin
          int unsigned lane = int'(rng.below(NumLanes));
          r[CopyB][lane] = other_mask(r[CopyA][lane]);
          idle_mask_flips++;
        end
      end
    end

    // model
    if (!in_reset) begin
      if (flush) begin
        foreach (stages[s]) stages[s] = empty_stage(StageEmpty);
        flushes++;
      end else if (advance) begin
        stage_t leaving_adder = stages[AdderStages-1];
        stage_t leaving_converter = stages[Stages-1];
        if (leaving_adder.state == StageFull && leaving_adder.fresh_flip >= 0) begin
          fresh_trials[leaving_adder.fresh_flip]++;
          if (adder_changed) fresh_changed[leaving_adder.fresh_flip]++;
        end
        if (leaving_converter.state == StageFull) begin
          compared++;
          if (leaving_converter.ctrl.zero) zero_beats++;
          if (leaving_converter.mask_flip >= 0) begin
            mask_trials[leaving_converter.mask_flip]++;
            if (converter_changed) mask_changed[leaving_converter.mask_flip]++;
          end
        end
        for (int s = Stages - 1; s > 0; s--) begin
          stages[s] = (stages[s-1].state == StageUnknown) ? empty_stage(StageEmpty) : stages[s-1];
        end
        stages[AdderStages].mask_flip = mask_flip;
        stages[0] = empty_stage(StageEmpty);
        if (ctrl.valid) begin
          stages[0].state = StageFull;
          stages[0].ctrl = ctrl;
          stages[0].sum = ones(value.a) + 3 - ones(value.b);
          stages[0].fresh_flip = fresh_flip;
          if (!ctrl.zero) seen_sum[stages[0].sum]++;
          taken++;
        end
      end else begin
        foreach (stages[s]) if (stages[s].state == StageFull) held_full++;
      end
    end

    @(negedge clk);
    #1;
  endtask

  // SEQUENCES
  task automatic set_modulus(u64_t modulus);
    step(0, '0, '0, 0, 1);
    q   = modulus;
    cfg = make_cfg(modulus);
    repeat (16) step(0, '0, '0, 0, 0);
  endtask

  // Every a and b under every split into shares
  task automatic sweep();
    for (int unsigned bits = 0; bits < 64; bits++) begin
      for (int unsigned split = 0; split < 64; split++) begin
        while (rng.chance(
            20
        )) begin
          step(rng.chance(50), make_group(int'(rng.below(64)), 1), make_group(int'(rng.below(64)), 1
               ), 1, 0);
        end
        step(1, make_group(bits, 1), make_group(split, 1), 0, 0);
      end
    end
  endtask

  task automatic traffic(int unsigned cycles, int unsigned bubble_percent,
                         int unsigned hold_percent, int unsigned flush_percent);
    int unsigned held = 0;
    repeat (cycles) begin
      bit eta3 = rng.chance(50);
      if (held == 0 && rng.chance(1)) held = 2 + int'(rng.below(20));
      step(!rng.chance(bubble_percent), make_group(int'(rng.below(64)), eta3), make_group(
           int'(rng.below(64)), eta3), held != 0 || rng.chance(hold_percent), rng.chance(
           flush_percent));
      if (held != 0) held--;
    end
  endtask

  task automatic drain();
    repeat (2 * Stages) step(0, '0, '0, 0, 0);
    foreach (stages[s]) begin
      check(stages[s].state != StageFull, $sformatf("stage %0d still full after draining", s));
    end
  endtask

  // Reset with coefficients in flight, then traffic from the first cycle after it
  task automatic reset_in_traffic(int unsigned cycles);
    advance = 1'b0;
    flush   = 1'b0;
    bench.assert_reset();
    #1;
    in_reset = 1'b1;
    foreach (stages[s]) stages[s] = empty_stage(StageUnknown);
    last_held = 1'b0;
    resets++;
    repeat (cycles) begin
      step(rng.chance(80), make_group(int'(rng.below(64)), 1), make_group(int'(rng.below(64)), 1),
           rng.chance(30), rng.chance(10));
    end
    bench.release_reset();
    #1;
    in_reset = 1'b0;
  endtask

  initial begin
    u64_t seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed_of("popcount", seed));
    advance = 1'b0;
    flush = 1'b0;
    ctrl_in = '0;
    group0 = '0;
    group1 = '0;
    fresh[CopyA] = '0;
    fresh[CopyB] = '0;
    r[CopyA] = '0;
    r[CopyB] = '0;
    q = 17;
    cfg = make_cfg(q);
    zero_percent = 0;
    foreach (stages[s]) stages[s] = empty_stage(StageUnknown);
    repeat (5) @(posedge clk);
    bench.release_reset();
    #1;

    set_modulus(17);
    sweep();
    zero_percent = 5;
    traffic(TrafficCycles, 20, 20, 1);

    set_modulus(3329);
    traffic(TrafficCycles / 2, 20, 20, 1);
    reset_in_traffic(4);
    traffic(TrafficCycles / 2, 10, 40, 1);

    set_modulus(32'h7FFF_FFFF);
    traffic(TrafficCycles, 0, 0, 0);
    set_modulus(8380417);
    traffic(TrafficCycles, 30, 30, 2);
    set_modulus((u64_t'(1) << 20) + (rng.below(u64_t'(1) << 30) | 1));
    traffic(TrafficCycles, 20, 20, 1);
    drain();

    // RESULTS
    for (int index = 0; index < FreshBits; index++) begin
      $display("INFO: fresh bit %0d: %0d trials, sharing changed in %0d", index,
               fresh_trials[index], fresh_changed[index]);
      check(fresh_trials[index] >= MinTrials, $sformatf(
            "fresh bit %0d: %0d trials, fewer than %0d", index, fresh_trials[index], MinTrials));
      check(fresh_changed[index] != 0, $sformatf(
            "fresh bit %0d never reached the shares of y in %0d trials", index, fresh_trials[index]
            ));
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      $display("INFO: mask r[%0d]: %0d trials, sharing changed in %0d", lane, mask_trials[lane],
               mask_changed[lane]);
      check(mask_trials[lane] >= MinTrials, $sformatf(
            "mask r[%0d]: %0d trials, fewer than %0d", lane, mask_trials[lane], MinTrials));
      check(mask_changed[lane] != 0, $sformatf(
            "mask r[%0d] never reached the shares of c in %0d trials", lane, mask_trials[lane]));
    end
    foreach (seen_sum[y]) begin
      check(seen_sum[y] != 0, $sformatf("y = %0d never reached", y));
    end
    $display(
        "INFO: %0d coefficients taken, %0d compared, %0d flushes, %0d zero beats, %0d resets, %0d held stage cycles",
        taken, compared, flushes, zero_beats, resets, held_full);
    $display("INFO: %0d fresh bits and %0d masks changed while not taken, %0d cycles",
             idle_fresh_flips, idle_mask_flips, cycle);
    check(flushes != 0 && zero_beats != 0 && resets != 0 && held_full != 0,
          "no flush, zero beat, reset or held stage applied");
    check(idle_fresh_flips != 0 && idle_mask_flips != 0, "no randomness changed while not taken");
    finish("masked adder test");
  end

endmodule
