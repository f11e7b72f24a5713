// RANDOM NUMBERS
// Splitmix64, so every simulator draws the same sequence from a seed.
class ond_tb_rng;
  u64_t state;

  function new(u64_t seed = 1);
    state = seed;
  endfunction

  function u64_t next();
    u64_t z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function u64_t below(u64_t bound);
    return (bound == 0) ? 0 : next() % bound;
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// Seed from a readable name
function automatic u64_t seed_of(string name, u64_t base);
  u64_t hash = 64'hCBF2_9CE4_8422_2325 ^ base;
  for (int i = 0; i < name.len(); i++) begin
    hash = (hash ^ u64_t'(name[i])) * 64'h0000_0100_0000_01B3;
  end
  return hash;
endfunction

// MODULAR ARITHMETIC
function automatic u64_t mod_mul(u64_t a, u64_t b, u64_t p);
  return (a * b) % p;
endfunction

function automatic u64_t mod_add(u64_t a, u64_t b, u64_t p);
  return (a + b) % p;
endfunction

function automatic u64_t mod_sub(u64_t a, u64_t b, u64_t p);
  return (a + p - b) % p;
endfunction

function automatic u64_t mod_pow(u64_t base, u64_t exponent, u64_t p);
  u64_t result = 1 % p;
  u64_t square = base % p;
  while (exponent != 0) begin
    if (exponent[0]) result = mod_mul(result, square, p);
    square = mod_mul(square, square, p);
    exponent >>= 1;
  end
  return result;
endfunction

// p is prime, so the inverse is a^(p-2)
function automatic u64_t mod_inv(u64_t a, u64_t p);
  return mod_pow(a, p - 2, p);
endfunction

function automatic int unsigned bit_reverse(int unsigned value, int unsigned bits);
  int unsigned result = 0;
  for (int i = 0; i < bits; i++) begin
    result = (result << 1) | ((value >> i) & 1);
  end
  return result;
endfunction

function automatic int unsigned bit_length(u64_t value);
  int unsigned length = 0;
  while (value != 0) begin
    length++;
    value >>= 1;
  end
  return length;
endfunction

// PASS AND FAIL COUNTS
class ond_tb_report;
  static int unsigned passed = 0;
  static int unsigned failed = 0;
  static int unsigned protocol_failures = 0;  // manager port checks, counted apart as well
  static int unsigned max_messages = 40;

  static function void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= max_messages) $display("FAIL: %s", what);
    end
  endfunction

  static function void note(string what);
    $display("INFO: %s", what);
  endfunction

  static function void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass

// VECTOR CASE
// One file of dv/tests/cases: p, psi, log2 n, -p^-1 mod R, then a, b, c = a*b
// and the transform of a, n hex values each.
class ond_tb_case;
  string name;
  u64_t p;
  u64_t psi;
  int unsigned log_n;
  int unsigned n;
  u64_t p_inv_neg;
  u64_t a[];
  u64_t b[];
  u64_t c[];
  u64_t a_hat[];

  function bit read(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    name = path;
    p = read_value(fd);
    psi = read_value(fd);
    log_n = int'(read_value(fd));
    p_inv_neg = read_value(fd);
    n = 1 << log_n;
    a = new[n];
    b = new[n];
    c = new[n];
    a_hat = new[n];
    foreach (a[i]) a[i] = read_value(fd);
    foreach (b[i]) b[i] = read_value(fd);
    foreach (c[i]) c[i] = read_value(fd);
    foreach (a_hat[i]) a_hat[i] = read_value(fd);
    $fclose(fd);
    return 1;
  endfunction

  local function u64_t read_value(int fd);
    logic [31:0] value;
    int count;
    count = $fscanf(fd, "%h", value);
    if (count != 1) $fatal(1, "short vector file %s", name);
    return u64_t'(value);
  endfunction
endclass

// Vector cases of this build, listed in cases_<build>.txt
function automatic void read_case_list(string directory, ref ond_tb_case cases[$]);
  string build = (NumLanes == 1) ? "small" : "large";
  string list_path = {directory, "/cases_", build, ".txt"};
  string file_name;
  int fd;
  fd = $fopen(list_path, "r");
  if (fd == 0) $fatal(1, "no case list %s", list_path);
  while ($fscanf(
      fd, "%s", file_name
  ) == 1) begin
    ond_tb_case entry = new();
    if (!entry.read({directory, "/", file_name})) $fatal(1, "cannot read %s", file_name);
    cases.push_back(entry);
  end
  $fclose(fd);
endfunction

// SETTINGS SHARED WITH THE BUS MODELS
typedef enum int unsigned {
  ChannelNone,
  ChannelAw,
  ChannelW,
  ChannelB,
  ChannelAr,
  ChannelR
} channel_e;

class ond_tb_knobs;
  static u64_t seed = 1;
  static int unsigned read_latency = 10;
  static int unsigned write_latency = 2;
  static int unsigned ready_percent = 100;  // AR, AW and W ready
  static int unsigned valid_percent = 100;  // R and B valid once a beat is due
  static int unsigned entropy_gap_percent = 0;

  // One stall of one channel, after a count of its handshakes
  static channel_e stall_channel = ChannelNone;
  static int unsigned stall_after = 0;
  static int unsigned stall_handshakes = 0;
  static int unsigned stall_left = 0;
  static bit stall_done = 0;
  static bit stall_on_wait = 0;  // count only the stalled cycles in which the DUT waits
  static int unsigned stall_waiting_cycles = 0;  // stalled cycles with the DUT's side waiting

  static function void stall(channel_e channel, int unsigned after, int unsigned cycles);
    stall_channel = channel;
    stall_after = after;
    stall_handshakes = 0;
    stall_left = cycles;
    stall_done = 0;
    stall_on_wait = 0;
    stall_waiting_cycles = 0;
  endfunction

  // Holds READY low from the handshake count on until the DUT has waited
  // that many cycles on it
  static function void stall_waiting(channel_e channel, int unsigned after, int unsigned cycles);
    stall(channel, after, cycles);
    stall_on_wait = 1;
  endfunction

  static function void stall_clear();
    stall_channel = ChannelNone;
  endfunction

  static function bit stalling(channel_e channel);
    return stall_channel == channel && stall_handshakes >= stall_after && stall_left != 0;
  endfunction
endclass

// STAGING
localparam int unsigned StagingBeats = 263;
localparam int unsigned MaxBurstBeats = 16;

// Beats of the manager port that a STORE of count coefficients takes in staging
function automatic int unsigned store_beats(u64_t addr, int unsigned width, int unsigned count);
  u64_t bytes = u64_t'(count) * width / 8 + addr % AxiBytes;
  return int'((bytes + AxiBytes - 1) / AxiBytes);
endfunction

// PARAMETERS FOR A CHOSEN PRIME
// A psi of order 2n from the first generator that gives one, and -p^-1 mod R
function automatic u64_t find_psi(u64_t p, int unsigned log_n);
  u64_t n = u64_t'(1) << log_n;
  for (u64_t g = 2; g < p; g++) begin
    u64_t psi = mod_pow(g, (p - 1) / (2 * n), p);
    if (mod_pow(psi, n, p) == p - 1) return psi;
  end
  return 0;
endfunction

function automatic u64_t montgomery_constant(u64_t p);
  u64_t radix = u64_t'(1) << ModulusBits;
  u64_t inverse = 1;
  // Newton steps double the correct low bits of p^-1 each time
  repeat (6) inverse = (inverse * (2 - p * inverse)) & (radix - 1);
  return (radix - inverse) & (radix - 1);
endfunction
