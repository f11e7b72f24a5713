// COVER POINTS OF THE TEST PLAN
typedef enum int unsigned {
  AbortIdle        = 0,  // nothing started
  AbortMidInput    = 1,  // the current packet has not ended
  AbortDraining    = 2,  // one polynomial, input complete, output pending
  AbortTwoPolys    = 3,  // two polynomials in flight
  AbortBeatOffered = 4   // a beat offered and not taken
} abort_point_e;

typedef enum int unsigned {
  StallNone    = 0,
  StallInput   = 1,
  StallOutput  = 2,
  StallEntropy = 3
} stall_kind_e;

class smp_cover;
  int unsigned eta;
  int unsigned q_class;
  int unsigned error;
  int unsigned abort_point;
  int unsigned stall;

  // Sampled at every polynomial end and every refused configuration
  covergroup smp_poly_cg;
    coverpoint eta {bins eta2 = {2}; bins eta3 = {3};}
    // 17 to 255, 256 to 2^24 - 1, from 2^24
    coverpoint q_class {
      bins small_q = {0}; bins mid_q = {1}; bins large_q = {2};
    }
    coverpoint error {
      bins none = {ErrNone};
      bins config_error = {ErrConfig};
      bins short_packet = {ErrShort};
      bins long_packet = {ErrLong};
      bins abort = {ErrAbort};
    }
  endgroup

  covergroup smp_abort_cg;
    coverpoint abort_point {
      bins idle = {AbortIdle};
      bins mid_input = {AbortMidInput};
      bins draining = {AbortDraining};
      bins two_polys = {AbortTwoPolys};
      bins beat_offered = {AbortBeatOffered};
    }
  endgroup

  // Sampled at every polynomial end, once for each kind of stall it met
  covergroup smp_stall_cg;
    coverpoint stall {
      bins none = {StallNone};
      bins input_gap = {StallInput};
      bins output_held = {StallOutput};
      bins entropy_gap = {StallEntropy};
    }
  endgroup

  function new();
    smp_poly_cg  = new();
    smp_abort_cg = new();
    smp_stall_cg = new();
  endfunction

  static function int unsigned classify_q(u64_t q);
    if (q < 256) return 0;
    if (q < (1 << 24)) return 1;
    return 2;
  endfunction

  function void poly_end(smp_poly poly, smp_error_e kind);
    eta = poly.params.eta;
    q_class = classify_q(poly.params.q);
    error = kind;
    smp_poly_cg.sample();
    if (!poly.stalled_input && !poly.stalled_output && !poly.stalled_entropy) begin
      stall = StallNone;
      smp_stall_cg.sample();
    end
    if (poly.stalled_input) begin
      stall = StallInput;
      smp_stall_cg.sample();
    end
    if (poly.stalled_output) begin
      stall = StallOutput;
      smp_stall_cg.sample();
    end
    if (poly.stalled_entropy) begin
      stall = StallEntropy;
      smp_stall_cg.sample();
    end
  endfunction

  function void config_refused(smp_params params);
    eta = params.eta;
    q_class = classify_q(params.q);
    error = ErrConfig;
    smp_poly_cg.sample();
  endfunction

  function void abort(abort_point_e point);
    abort_point = point;
    smp_abort_cg.sample();
  endfunction
endclass

// SCOREBOARD
// Takes every handshake of the stream ports in order and compares each output
// beat with the polynomial it belongs to.
typedef enum int unsigned {
  InputIdle,
  InputPoly,
  InputDrop
} input_state_e;

class smp_scoreboard;
  smp_regs_model regs;
  smp_cover coverage;
  smp_poly polys[$];  // started, beat n not yet taken
  smp_poly current;  // the polynomial the input is feeding
  input_state_e input_state = InputIdle;
  int unsigned next_id;
  bit first_beat_allowed_late;  // ENABLE cleared, write not yet answered
  int unsigned beats_after_abort;
  bit counting_after_abort;
  bit verbose;

  // Results
  int unsigned polys_done;
  int unsigned beats_checked;
  int unsigned vector_coefficients;
  int unsigned closing_beats;
  u64_t first_beat_cycles[$];

  // Shares of finished beats, for the statistics tests
  u64_t share0_seen[$];
  u64_t share1_seen[$];
  u64_t value_seen[$];
  bit keep_shares;

  function new(smp_regs_model regs);
    this.regs = regs;
    coverage  = new();
  endfunction

  function void reset();
    polys.delete();
    current = null;
    input_state = InputIdle;
    first_beat_allowed_late = 0;
    counting_after_abort = 0;
    beats_after_abort = 0;
  endfunction

  function bit busy();
    return polys.size() != 0 || input_state != InputIdle;
  endfunction

  // INPUT
  function void input_beat(u64_t share0, u64_t share1, bit last, smp_packet packet, u64_t cycle);
    u64_t data = share0 ^ share1;
    if (input_state == InputIdle) begin
      ond_tb_report::check(regs.enable || first_beat_allowed_late, $sformatf(
                           "first beat of a packet taken at cycle %0d while ENABLE is clear", cycle
                           ));
      current = new(next_id++, regs.active, packet, cycle);
      polys.push_back(current);
      first_beat_cycles.push_back(cycle);
      input_state = InputPoly;
    end
    if (input_state == InputDrop) begin
      if (last) input_state = InputIdle;
      return;
    end
    current.beats.push_back(data);
    if (last) begin
      if (current.beats.size() < current.params.beats()) current.error = ErrShort;
      current.input_done = 1;
      input_state = InputIdle;
    end else if (current.beats.size() == current.params.beats()) begin
      current.error = ErrLong;
      current.input_done = 1;
      input_state = InputDrop;
    end
  endfunction

  // OUTPUT
  function void output_beat(u64_t share0, u64_t share1, bit last, bit error, u64_t cycle);
    smp_poly poly;
    int unsigned index;
    u64_t q;
    bit zero_shares = share0 == 0 && share1 == 0;
    string where;
    if (polys.size() == 0) begin
      ond_tb_report::check(0, $sformatf("output beat at cycle %0d with no polynomial started", cycle
                           ));
      return;
    end
    poly = polys[0];
    index = poly.taken;
    q = poly.params.q;
    where = $sformatf("%s beat %0d at cycle %0d", poly.describe(), index, cycle);
    beats_checked++;

    ond_tb_report::check(share0 < q && share1 < q, $sformatf(
                         "%s: share out of range (%0d, %0d)", where, share0, share1));

    // Closing beat of an aborted polynomial
    if (poly.aborted && last && error && zero_shares) begin
      bit normal_end = index == poly.params.n - 1 && poly.error == ErrShort
          && index >= poly.complete();
      closing_beats++;
      end_poly(poly, ErrAbort, !normal_end);
      return;
    end

    if (poly.aborted && counting_after_abort) begin
      beats_after_abort++;
      ond_tb_report::check(beats_after_abort <= 1, $sformatf(
                           "%s: more than the offered beat after ABORT", where));
    end

    if (index >= poly.complete() && !(poly.input_done && poly.error == ErrShort)) begin
      ond_tb_report::check(0, $sformatf("%s: output ahead of its input", where));
      poly.taken++;
      return;
    end

    if (index < poly.complete()) begin
      u64_t expected = poly.coefficient(index);
      ond_tb_report::check((share0 + share1) % q == expected, $sformatf(
                           "%s: shares %0d + %0d give %0d, expected %0d",
                           where,
                           share0,
                           share1,
                           (share0 + share1) % q,
                           expected
                           ));
      ond_tb_report::check(error == (poly.error == ErrLong && index == poly.params.n - 1),
                           $sformatf("%s: error flag %0d", where, error));
      if (poly.packet != null && poly.packet.golden.size() > index) begin
        ond_tb_report::check((share0 + share1) % q == poly.packet.golden[index], $sformatf(
                             "%s: %0d against vector %s value %0d",
                             where,
                             (share0 + share1) % q,
                             poly.packet.name,
                             poly.packet.golden[index]
                             ));
        vector_coefficients++;
      end
      if (keep_shares) begin
        share0_seen.push_back(share0);
        share1_seen.push_back(share1);
        value_seen.push_back(expected);
      end
    end else begin
      ond_tb_report::check(zero_shares && error, $sformatf(
                           "%s: after a short packet, expected zero shares with error, got %0d, %0d, error %0d",
                           where,
                           share0,
                           share1,
                           error
                           ));
    end
    ond_tb_report::check(last == (index == poly.params.n - 1), $sformatf(
                         "%s: last flag %0d", where, last));
    poly.taken++;
    if (last) end_poly(poly, poly.error, 1);
  endfunction

  function void end_poly(smp_poly poly, smp_error_e kind, bit kind_known);
    void'(polys.pop_front());
    regs.poly_end(kind, kind_known);
    coverage.poly_end(poly, kind);
    polys_done++;
    if (verbose) $display("INFO: %s ended, error %s", poly.describe(), kind.name());
  endfunction

  // CONTROL
  // ABORT, once its write is answered
  function abort_point_e abort(bit beat_offered);
    abort_point_e point;
    if (polys.size() >= 2) point = AbortTwoPolys;
    else if (input_state == InputPoly) point = AbortMidInput;
    else if (polys.size() == 1) point = AbortDraining;
    else point = AbortIdle;
    coverage.abort(point);
    if (beat_offered && polys.size() != 0) coverage.abort(AbortBeatOffered);
    foreach (polys[i]) polys[i].aborted = 1;
    if (input_state == InputPoly) input_state = InputDrop;
    if (polys.size() == 0) begin
      // whether LAST_ERROR changes with nothing to end is left open
      regs.last_error_known = 0;
    end
    counting_after_abort = 1;
    beats_after_abort = 0;
    return point;
  endfunction

  // STALLS
  // Marks the polynomials in flight with the kinds of stall they met this cycle
  function void stalls(bit input_gap, bit output_held, bit entropy_gap);
    foreach (polys[i]) begin
      polys[i].stalled_input |= input_gap && polys[i] == current && input_state == InputPoly;
      polys[i].stalled_output |= output_held;
      polys[i].stalled_entropy |= entropy_gap;
    end
  endfunction

  function void final_checks();
    ond_tb_report::check(
        polys.size() == 0, $sformatf(
        "%0d polynomials started and not ended at the end of the test", polys.size()));
  endfunction
endclass
