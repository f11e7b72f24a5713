// Unit testbench of the masked adder followed by the converter
module tb_smp_adder_b2a;
  import ond_tb_pkg::ond_tb_rng;
  import ond_tb_pkg::seed_of;
  import ond_smp_pkg::*;
  import ond_smp_unit_pkg::*;

  localparam int unsigned FlushCycles = 64;
  localparam int unsigned TimeoutCycles = 400_000;

  // BENCH
  ond_smp_unit_if #(.TimeoutCycles(TimeoutCycles)) bench ();

  logic clk;
  assign clk = bench.clk;

  logic advance;
  logic flush;
  smp_cfg_t cfg;
  smp_ctrl_t ctrl_in;
  smp_ctrl_t ctrl_mid;
  smp_ctrl_t ctrl_out;
  smp_group_t group0;
  smp_group_t group1;
  logic [FreshBits-1:0] fresh;
  logic [SumBits-1:0] y0;
  logic [SumBits-1:0] y1;
  coef_t [ond_smp_pkg::NumLanes-1:0] r;
  coef_t c0;
  coef_t c1;

  // DUT
  ond_smp_popcount u_popcount (
      .clk_i    (clk),
      .rst_ni   (bench.rst_n),
      .advance_i(advance),
      .flush_i  (flush),
      .ctrl_i   (ctrl_in),
      .ctrl_o   (ctrl_mid),
      .group0_i (group0),
      .group1_i (group1),
      .fresh_i  (fresh),
      .y0_o     (y0),
      .y1_o     (y1)
  );

  ond_smp_b2a u_b2a (
      .clk_i    (clk),
      .rst_ni   (bench.rst_n),
      .advance_i(advance),
      .flush_i  (flush),
      .cfg_i    (cfg),
      .ctrl_i   (ctrl_mid),
      .ctrl_o   (ctrl_out),
      .y0_i     (y0),
      .y1_i     (y1),
      .r_i      (r),
      .c0_o     (c0),
      .c1_o     (c1)
  );

  // EXPECTED VALUES
  typedef struct {
    u64_t value;
    smp_ctrl_t ctrl;
  } expect_t;

  expect_t expected[$];
  ond_tb_rng rng;
  u64_t q;
  int unsigned taken;
  int unsigned compared;
  int unsigned seen_sum[7];
  int unsigned flushes;
  int unsigned zero_beats;
  int unsigned zero_percent;  // zero beats among the random ones

  // One cycle: offer a group or a bubble, advance or hold, and check what leaves
  task automatic step(bit offer, smp_group_t value_a_b, smp_group_t mask, bit hold);
    smp_ctrl_t ctrl;
    ctrl = '0;
    ctrl.valid = offer;
    ctrl.tag = rng.chance(50);
    ctrl.last = rng.chance(10);
    ctrl.zero = rng.chance(zero_percent);
    if (ctrl.zero) ctrl.error = SmpErrShort;
    ctrl_in <= ctrl;
    group0  <= mask;
    group1  <= mask ^ value_a_b;
    fresh   <= FreshBits'(rng.next());
    for (int lane = 0; lane < ond_smp_pkg::NumLanes; lane++) r[lane] <= coef_t'(rng.below(q));
    advance <= !hold;
    @(posedge clk);
    if (advance && ctrl_in.valid) begin
      expect_t entry;
      entry.value = (u64_t'(ones(value_a_b.a)) + q - u64_t'(ones(value_a_b.b))) % q;
      if (ctrl_in.zero) entry.value = 0;
      entry.ctrl = ctrl_in;
      expected.push_back(entry);
      seen_sum[ones(value_a_b.a)+3-ones(value_a_b.b)]++;
      taken++;
    end
    if (advance && ctrl_out.valid) begin
      if (expected.size() == 0) begin
        check(0, "coefficient out with none taken");
      end else begin
        expect_t entry = expected.pop_front();
        check(u64_t'(c0) < q && u64_t'(c1) < q, $sformatf(
              "q %0d: share out of range (%0d, %0d)", q, c0, c1));
        check((u64_t'(c0) + u64_t'(c1)) % q == entry.value, $sformatf(
              "q %0d: %0d + %0d gives %0d, expected %0d",
              q,
              c0,
              c1,
              (u64_t'(c0) + u64_t'(c1)) % q,
              entry.value
              ));
        if (entry.ctrl.zero) begin
          check(c0 == '0 && c1 == '0, $sformatf("q %0d: zero beat with shares %0d, %0d", q, c0, c1
                ));
          zero_beats++;
        end
        check(ctrl_out == entry.ctrl, $sformatf(
              "q %0d: control %p, expected %p", q, ctrl_out, entry.ctrl));
        compared++;
      end
    end
    // an empty stage holds zero shares
    if (!ctrl_out.valid) begin
      check(c0 == '0 && c1 == '0, $sformatf(
            "q %0d: shares %0d, %0d left with no valid coefficient", q, c0, c1));
    end
  endtask

  task automatic drain();
    repeat (FlushCycles) step(0, '0, '0, 0);
    check(expected.size() == 0, $sformatf("q %0d: %0d coefficients never left", q, expected.size()
          ));
    expected.delete();
  endtask

  // Every a and b and every split into shares, with random stalls, then random groups
  task automatic run_modulus(u64_t modulus, int unsigned stall_percent);
    q = modulus;
    cfg <= make_cfg(modulus);
    @(posedge clk);
    // the eta 2 cases are those with both third bits zero in both shares
    for (int unsigned bits = 0; bits < 64; bits++) begin
      for (int unsigned split = 0; split < 64; split++) begin
        while (rng.chance(
            stall_percent
        )) begin
          step(rng.chance(50), make_group(int'(rng.below(64)), 1), make_group(int'(rng.below(64)), 1
               ), 1);
        end
        step(1, make_group(bits, 1), make_group(split, 1), 0);
      end
    end
    zero_percent = 10;
    repeat (2000) begin
      step(rng.chance(80), make_group(int'(rng.below(64)), rng.chance(50)), make_group(
           int'(rng.below(64)), 1), rng.chance(stall_percent));
    end
    drain();

    // a flush drops every coefficient in the stages
    repeat (200) begin
      step(rng.chance(80), make_group(int'(rng.below(64)), 1), make_group(int'(rng.below(64)), 1),
           rng.chance(stall_percent));
      if (rng.chance(5)) begin
        ctrl_in <= '0;
        flush   <= 1'b1;
        advance <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        expected.delete();
        flushes++;
      end
    end
    drain();
    zero_percent = 0;
    $display("INFO: q %0d, %0d coefficients compared", q, compared);
  endtask

  initial begin
    u64_t seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed_of("adder_b2a", seed));
    advance = 1'b0;
    flush = 1'b0;
    ctrl_in = '0;
    group0 = '0;
    group1 = '0;
    fresh = '0;
    r = '0;
    cfg = make_cfg(17);
    q = 17;
    repeat (5) @(posedge clk);
    bench.release_reset();
    @(posedge clk);

    run_modulus(17, 0);
    run_modulus(19, 20);
    run_modulus(3329, 20);
    run_modulus(8380417, 30);
    run_modulus(32'h7FFF_FFFF, 20);
    run_modulus(32'h4000_0001, 10);
    repeat (4) run_modulus((u64_t'(1) << 20) + (rng.below(u64_t'(1) << 30) | 1), 25);

    foreach (seen_sum[y]) begin
      check(seen_sum[y] != 0, $sformatf("y = %0d never reached", y));
    end
    $display("INFO: %0d coefficients taken, %0d compared, %0d flushes, %0d zero beats", taken,
             compared, flushes, zero_beats);
    check(flushes != 0 && zero_beats != 0, "no flush or no zero beat applied");
    finish("adder and converter test");
  end

endmodule
