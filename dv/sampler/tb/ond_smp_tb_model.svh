// PARAMETERS
// log_n is the CONFIG field. A block built with MinLogDim below 8, as the
// formal proofs build it, has n = 2^(log_n - 8 + min_log_dim).
class smp_params;
  static int unsigned min_log_dim = ond_smp_pkg::MinLogN;

  int unsigned log_n;
  int unsigned n;
  int unsigned eta;
  u64_t q;

  function new(int unsigned log_n = 8, int unsigned eta = 2, u64_t q = 3329);
    this.log_n = log_n;
    this.n = 1 << (log_n - ond_smp_pkg::MinLogN + min_log_dim);
    this.eta = eta;
    this.q = q;
  endfunction

  // The last beat is only partly used below n = 32
  function int unsigned beats();
    return (2 * eta * n + BeatBits - 1) / BeatBits;
  endfunction

  function string describe();
    return $sformatf("n %0d, eta %0d, q %0d", n, eta, q);
  endfunction
endclass

// Coefficient i of the centered binomial distribution over unmasked beats
function automatic u64_t cbd_coefficient(const ref u64_t beats[$], int unsigned i, int unsigned eta,
                                         u64_t q);
  int unsigned plus = 0;
  int unsigned minus = 0;
  for (int unsigned j = 0; j < 2 * eta; j++) begin
    int unsigned position = 2 * i * eta + j;
    bit value = beats[position/BeatBits][position%BeatBits];
    if (j < eta) plus += value;
    else minus += value;
  end
  return (u64_t'(plus) + q - u64_t'(minus)) % q;
endfunction

// INPUT PACKET
// One packet of the source. The number of beats decides whether it is short,
// exact or long for the configuration it meets.
class smp_packet;
  string name;
  u64_t beats[$];
  u64_t golden[];  // expected coefficients of a vector file, if any

  function new(string name = "");
    this.name = name;
  endfunction

  static function smp_packet random(ond_tb_rng rng, int unsigned count, string name = "");
    smp_packet packet = new(name);
    repeat (count) packet.beats.push_back(rng.next());
    return packet;
  endfunction

  // Every coefficient has the same value: all-zero or all-one beats
  static function smp_packet constant(u64_t word, int unsigned count, string name = "");
    smp_packet packet = new(name);
    repeat (count) packet.beats.push_back(word);
    return packet;
  endfunction
endclass

// POLYNOMIAL IN FLIGHT
class smp_poly;
  int unsigned id;
  smp_params params;
  smp_packet packet;
  u64_t beats[$];
  bit input_done;
  smp_error_e error = ErrNone;
  int unsigned taken;  // output beats taken
  bit aborted;
  u64_t first_beat_cycle;
  bit stalled_input;
  bit stalled_output;
  bit stalled_entropy;

  function new(int unsigned id, smp_params params, smp_packet packet, u64_t cycle);
    this.id = id;
    this.params = params;
    this.packet = packet;
    this.first_beat_cycle = cycle;
  endfunction

  // Coefficients whose bits have all arrived
  function int unsigned complete();
    int unsigned count = beats.size() * BeatBits / (2 * params.eta);
    return count > params.n ? params.n : count;
  endfunction

  function u64_t coefficient(int unsigned i);
    return cbd_coefficient(beats, i, params.eta, params.q);
  endfunction

  function string describe();
    return $sformatf("polynomial %0d (%s)", id, params.describe());
  endfunction
endclass

// REGISTERS
// The programmer's view: what every write answers and every read returns
class smp_regs_model;
  bit enable;
  logic [31:0] config_reg = ConfigReset;
  logic [31:0] modulus = ModulusReset;
  smp_error_e last_error = ErrNone;
  bit last_error_known = 1;  // cleared where the ordering of two errors is free
  int unsigned poly_count;
  int unsigned error_count;
  logic [1:0] irq_status;
  logic [1:0] irq_enable;
  smp_params active;  // configuration of the last accepted ENABLE

  function new();
    reset();
  endfunction

  function void reset();
    enable = 0;
    config_reg = ConfigReset;
    modulus = ModulusReset;
    last_error = ErrNone;
    last_error_known = 1;
    poly_count = 0;
    error_count = 0;
    irq_status = '0;
    irq_enable = '0;
    active = new(8, 2, 3329);
  endfunction

  function bit config_valid();
    int unsigned eta = config_reg[1:0];
    int unsigned log_n = config_reg[11:8];
    u64_t q = u64_t'(modulus);
    return (eta == 2 || eta == 3) && log_n >= 8 && log_n <= MaxLogN && q[0] && q >= 17
        && q < ModulusLimit;
  endfunction

  function void error(smp_error_e kind);
    last_error = kind;
    last_error_known = 1;
    error_count++;
    irq_status[1] = 1'b1;
  endfunction

  function void poly_end(smp_error_e kind, bit kind_known = 1);
    poly_count++;
    irq_status[0] = 1'b1;
    if (kind != ErrNone) begin
      error(kind);
      last_error_known = kind_known;
    end
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  // Response of a write; busy is the block's state as the testbench sees it.
  // Control side effects (ABORT, ENABLE) are returned for the scoreboard.
  function logic [1:0] write(logic [7:0] addr, logic [31:0] data, logic [3:0] strobe, bit busy,
                             output bit abort, output bit enabled, output bit disabled);
    abort = 0;
    enabled = 0;
    disabled = 0;
    case (addr)
      RegCtrl: begin
        if (!strobe[0]) return RespOkay;
        if (data[1]) begin
          abort  = 1;
          enable = 0;
          return RespOkay;
        end
        if (data[0] && !enable) begin
          if (busy) return RespSlverr;
          if (!config_valid()) begin
            error(ErrConfig);
            return RespOkay;
          end
          enable = 1;
          enabled = 1;
          last_error = ErrNone;
          last_error_known = 1;
          active = new(config_reg[11:8], config_reg[1:0], u64_t'(modulus));
        end else if (!data[0] && enable) begin
          enable   = 0;
          disabled = 1;
        end
        return RespOkay;
      end
      RegConfig: begin
        if (enable || busy) return RespSlverr;
        config_reg = merge(config_reg, data, strobe) & 32'h0000_0F03;
      end
      RegModulus: begin
        if (enable || busy) return RespSlverr;
        modulus = merge(modulus, data, strobe);
      end
      RegIrqStatus: irq_status &= ~(data[1:0] &{2{strobe[0]}});
      RegIrqEnable: if (strobe[0]) irq_enable = data[1:0];
      default: ;
    endcase
    return RespOkay;
  endfunction

  // Expected read data and the bits of it that are checked
  function void read(logic [7:0] addr, output logic [31:0] data, output logic [31:0] mask);
    mask = '1;
    case (addr)
      RegId: data = SamplerId;
      RegCtrl: data = {31'b0, enable};
      RegConfig: data = config_reg;
      RegModulus: data = modulus;
      RegStatus: begin
        // BUSY and READY follow the pipeline and are checked by the tests
        data = {25'b0, 3'(last_error), 4'b0};
        mask = last_error_known ? 32'hFFFF_FFFC : 32'hFFFF_FF8C;
      end
      RegPolyCount: data = poly_count;
      RegErrorCount: data = error_count;
      RegIrqStatus: data = {30'b0, irq_status};
      RegIrqEnable: data = {30'b0, irq_enable};
      default: data = '0;
    endcase
  endfunction

  function bit irq();
    return |(irq_status & irq_enable);
  endfunction
endclass
