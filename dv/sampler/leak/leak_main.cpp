// Fixed-versus-random Welch t-test on the registers and probes of the sampler
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vond_smp_top.h"
#include "leak_common.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

// SETTINGS
struct Settings {
  long traces = 4000;
  int window = 48;
  int eta = 3;
  int log_n = 8;
  uint32_t modulus = 3329;
  int tuple_max = 8;
  int calibration = 128;
  int ready_percent = 100;
  double threshold = 4.5;
  long max_cycles_per_poly = 4000;
  std::string seed = "leak-short";
  std::string probes;
  std::string report = "leak_report.txt";
};

using leak::fail;
using leak::plusarg;

// RANDOM SOURCE
// xoshiro256** seeded from the seed name, so every run is repeatable
class Random {
 public:
  explicit Random(const std::string &name) {
    uint64_t hash = 1469598103934665603ull;
    for (char character : name) hash = (hash ^ uint8_t(character)) * 1099511628211ull;
    for (auto &word : state_) {
      hash += 0x9e3779b97f4a7c15ull;
      uint64_t mixed = hash;
      mixed = (mixed ^ (mixed >> 30)) * 0xbf58476d1ce4e5b9ull;
      mixed = (mixed ^ (mixed >> 27)) * 0x94d049bb133111ebull;
      word = mixed ^ (mixed >> 31);
    }
  }
  uint64_t next() {
    const uint64_t result = rotate(state_[1] * 5, 7) * 9;
    const uint64_t shifted = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= shifted;
    state_[3] = rotate(state_[3], 45);
    return result;
  }

 private:
  static uint64_t rotate(uint64_t value, int amount) { return (value << amount) | (value >> (64 - amount)); }
  uint64_t state_[4];
};

// OBSERVED SIGNALS
// One register of the RTL as Verilator stores it: elements of entry_bytes, each
// holding entry_bits little-endian bits.
struct Register {
  std::string name;
  const uint8_t *data;
  int entry_bytes;
  int entry_bits;
  int entries;
  int first_slot;
  int low_bit;
  int low_entry;
};

class Observer {
 public:
  // Every variable named *_q in the design, and the top's data inputs
  void collect(const std::string &top_scope) {
    leak::for_each_variable(top_scope, [&](const std::string &path, const std::string &name, const VerilatedVar &var) {
      const bool is_register = name.size() > 2 && name.compare(name.size() - 2, 2, "_q") == 0;
      const bool is_input = path.empty() && (name == "in_share0_i" || name == "in_share1_i");
      if (!is_register && !is_input) return;
      add(path.empty() ? name : path + "/" + name, var, is_register);
    });
    if (registers_.empty()) fail("no register found under " + top_scope);
  }

  // A probe member named as in the register record: name[bit] or name[entry][bit]
  int slot_of(const std::string &member) const {
    std::string base = member;
    std::replace(base.begin(), base.end(), '.', '/');
    std::vector<int> indices;
    while (!base.empty() && base.back() == ']') {
      const size_t open = base.rfind('[');
      if (open == std::string::npos) break;
      indices.insert(indices.begin(), std::atoi(base.c_str() + open + 1));
      base = base.substr(0, open);
    }
    const auto found = by_name_.find(base);
    if (found == by_name_.end()) return -1;
    const Register &reg = registers_[found->second];
    int entry = 0;
    int bit = 0;
    if (indices.size() == 1 && reg.entries == 1) {
      bit = indices[0] - reg.low_bit;
    } else if (indices.size() == 2 && reg.entries > 1) {
      entry = indices[0] - reg.low_entry;
      bit = indices[1] - reg.low_bit;
    } else if (indices.empty() && reg.entry_bits == 1 && reg.entries == 1) {
      bit = 0;
    } else {
      return -1;
    }
    if (entry < 0 || entry >= reg.entries || bit < 0 || bit >= reg.entry_bits) return -1;
    return reg.first_slot + entry * reg.entry_bits + bit;
  }

  void sample(std::vector<uint8_t> &bits, std::vector<uint16_t> &distance) {
    for (size_t index = 0; index < registers_.size(); ++index) {
      const Register &reg = registers_[index];
      uint16_t changed = 0;
      for (int entry = 0; entry < reg.entries; ++entry) {
        const uint8_t *bytes = reg.data + size_t(entry) * reg.entry_bytes;
        uint8_t *out = &bits[reg.first_slot + entry * reg.entry_bits];
        for (int bit = 0; bit < reg.entry_bits; ++bit) {
          const uint8_t value = (bytes[bit >> 3] >> (bit & 7)) & 1;
          changed += value ^ out[bit];
          out[bit] = value;
        }
      }
      distance[index] = changed;
    }
  }

  int slots() const { return slots_; }
  const std::vector<Register> &registers() const { return registers_; }
  const std::string &slot_name(int slot) const { return slot_names_[slot]; }
  bool slot_is_register(int slot) const { return slot_register_[slot]; }
  const Register &owner(int slot) const { return registers_[slot_owner_[slot]]; }

 private:
  void add(const std::string &name, const VerilatedVar &var, bool is_register) {
    Register reg;
    reg.name = name;
    reg.data = static_cast<const uint8_t *>(var.datap());
    reg.entry_bits = 1;
    reg.low_bit = 0;
    for (const auto &range : var.packedRanges()) reg.entry_bits *= range.elements();
    if (!var.packedRanges().empty() && var.packedRanges().size() == 1) reg.low_bit = var.packedRanges()[0].low();
    reg.entries = 1;
    reg.low_entry = 0;
    for (const auto &range : var.unpackedRanges()) reg.entries *= range.elements();
    if (var.unpackedRanges().size() == 1) reg.low_entry = var.unpackedRanges()[0].low();
    switch (var.vltype()) {
      case VLVT_UINT8: reg.entry_bytes = 1; break;
      case VLVT_UINT16: reg.entry_bytes = 2; break;
      case VLVT_UINT32: reg.entry_bytes = 4; break;
      case VLVT_UINT64: reg.entry_bytes = 8; break;
      case VLVT_WDATA: reg.entry_bytes = 4 * ((reg.entry_bits + 31) / 32); break;
      default: fail("register of an unknown storage type: " + name);
    }
    reg.first_slot = slots_;
    slots_ += reg.entries * reg.entry_bits;
    for (int entry = 0; entry < reg.entries; ++entry) {
      for (int bit = 0; bit < reg.entry_bits; ++bit) {
        std::ostringstream slot_name;
        slot_name << name;
        if (reg.entries > 1) slot_name << "[" << entry + reg.low_entry << "]";
        slot_name << "[" << bit + reg.low_bit << "]";
        slot_names_.push_back(slot_name.str());
        slot_register_.push_back(is_register);
        slot_owner_.push_back(int(registers_.size()));
      }
    }
    by_name_[name] = registers_.size();
    registers_.push_back(reg);
  }

  std::vector<Register> registers_;
  std::map<std::string, size_t> by_name_;
  std::vector<std::string> slot_names_;
  std::vector<bool> slot_register_;
  std::vector<int> slot_owner_;
  int slots_ = 0;
};

// PROBES
struct Probe {
  std::string name;
  std::vector<int> members;      // slots that vary
  std::vector<int> all_members;  // every slot of the fan-in
};

// A set of probe bits tested jointly, one test per value of the set
struct Tuple {
  std::string name;
  std::vector<int> members;
  long offset;  // into the tuple counts
};

// Share registers end in _s0_q or _s1_q, and fresh randomness has fresh or mask in its name
bool carries_shares(const std::string &name) {
  return name.find("_s0_q") != std::string::npos || name.find("_s1_q") != std::string::npos ||
         name.find("fresh") != std::string::npos || name.find("mask") != std::string::npos ||
         name.find("in_share") != std::string::npos;
}

std::vector<Probe> read_probes(const std::string &path, const Observer &observer) {
  std::vector<Probe> probes;
  leak::for_each_probe(path, [&](const std::string &name, const std::vector<std::string> &members) {
    Probe probe;
    probe.name = name;
    for (const std::string &member : members) {
      const int slot = observer.slot_of(member);
      if (slot < 0) fail("probe " + probe.name + ": no simulated register for " + member);
      probe.all_members.push_back(slot);
    }
    std::sort(probe.all_members.begin(), probe.all_members.end());
    probe.all_members.erase(std::unique(probe.all_members.begin(), probe.all_members.end()), probe.all_members.end());
    probes.push_back(probe);
  });
  return probes;
}

// STATISTICS
// Groups are class (fixed, random) by half (even and odd trace numbers). The two
// halves are independent sets, so a point is confirmed only when both show it.
constexpr int NumGroups = 4;
inline int group_of(int klass, int half) { return klass * 2 + half; }

double welch(double mean0, double var0, double n0, double mean1, double var1, double n1) {
  const double spread = var0 / n0 + var1 / n1;
  if (spread <= 0.0) return mean0 == mean1 ? 0.0 : (mean0 > mean1 ? INFINITY : -INFINITY);
  return (mean0 - mean1) / std::sqrt(spread);
}

double bit_t(double count0, double n0, double count1, double n1) {
  const double p0 = count0 / n0;
  const double p1 = count1 / n1;
  return welch(p0, p0 * (1 - p0) * n0 / (n0 - 1), n0, p1, p1 * (1 - p1) * n1 / (n1 - 1), n1);
}

// Mean and variance of (x_a - p_a)(x_b - p_b) for two bits from their counts
void centred_product(double n, double count_a, double count_b, double count_ab, double &mean, double &variance) {
  const double pa = count_a / n, pb = count_b / n, pab = count_ab / n;
  const double p11 = pab, p10 = pa - pab, p01 = pb - pab, p00 = 1 - pa - pb + pab;
  const double z11 = (1 - pa) * (1 - pb), z10 = -(1 - pa) * pb, z01 = -pa * (1 - pb), z00 = pa * pb;
  mean = pab - pa * pb;
  const double square = p11 * z11 * z11 + p10 * z10 * z10 + p01 * z01 * z01 + p00 * z00 * z00;
  variance = std::max(0.0, square - mean * mean) * n / (n - 1);
}

struct Extreme {
  double value = 0.0;
  std::string where;
};

struct Part {
  std::string title;
  long tests = 0;
  Extreme largest;    // largest |t| over all traces
  Extreme confirmed;  // largest of min(|t| half 0, |t| half 1) with one sign
  long crossings = 0; // points over the threshold in both halves
  std::vector<std::string> failures;

  void add(double whole, double half0, double half1, double threshold, const std::string &where) {
    ++tests;
    if (std::fabs(whole) > largest.value) largest = {std::fabs(whole), where};
    const double both = (half0 > 0) == (half1 > 0) ? std::min(std::fabs(half0), std::fabs(half1)) : 0.0;
    if (both > confirmed.value) confirmed = {both, where};
    if (both > threshold) {
      ++crossings;
      if (failures.size() < 20) {
        std::ostringstream text;
        text << where << " t=" << whole << " halves " << half0 << " " << half1;
        failures.push_back(text.str());
      }
    }
  }
};

// DESIGN UNDER TEST
class Bench {
 public:
  Bench(VerilatedContext *context, const Settings &settings)
      : settings_(settings), random_(settings.seed), dut_(new Vond_smp_top{context, "dut"}) {}

  Vond_smp_top &dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }

  void reset() {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    idle_inputs();
    for (int index = 0; index < 4; ++index) {
      dut_->eval();
      tick();
    }
    dut_->rst_ni = 1;
    for (int index = 0; index < 4; ++index) {
      dut_->eval();
      tick();
    }
  }

  void write_register(uint32_t address, uint32_t value) {
    bool address_done = false, data_done = false;
    dut_->s_axil_awaddr_i = address;
    dut_->s_axil_wdata_i = value;
    dut_->s_axil_wstrb_i = 0xF;
    dut_->s_axil_bready_i = 1;
    for (int guard = 0; guard < 100; ++guard) {
      dut_->s_axil_awvalid_i = !address_done;
      dut_->s_axil_wvalid_i = !data_done;
      dut_->eval();
      const bool address_taken = dut_->s_axil_awvalid_i && dut_->s_axil_awready_o;
      const bool data_taken = dut_->s_axil_wvalid_i && dut_->s_axil_wready_o;
      const bool response = dut_->s_axil_bvalid_o;
      const uint32_t code = dut_->s_axil_bresp_o;
      tick();
      address_done |= address_taken;
      data_done |= data_taken;
      if (response) {
        if (code != 0) fail("register write refused");
        dut_->s_axil_awvalid_i = 0;
        dut_->s_axil_wvalid_i = 0;
        dut_->s_axil_bready_i = 0;
        return;
      }
    }
    fail("register write not answered");
  }

  void idle_inputs() {
    dut_->s_axil_awvalid_i = 0;
    dut_->s_axil_wvalid_i = 0;
    dut_->s_axil_bready_i = 0;
    dut_->s_axil_arvalid_i = 0;
    dut_->s_axil_rready_i = 0;
    dut_->in_valid_i = 0;
    dut_->in_last_i = 0;
    dut_->out_ready_i = 0;
    dut_->entropy_valid_i = 0;
  }

  // The falling edge is evaluated together with the next inputs, so every
  // caller must evaluate the model before its next tick. Nothing in the
  // sampler uses that edge, and this saves a third of the evaluations.
  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    ++cycle_;
  }

  Random &random() { return random_; }

 private:
  const Settings &settings_;
  Random random_;
  std::unique_ptr<Vond_smp_top> dut_;
  uint64_t cycle_ = 0;
};

// Coefficients of one stream by the centered binomial distribution
std::vector<uint32_t> reference(const std::vector<uint64_t> &stream, int eta, int count, uint32_t modulus) {
  std::vector<uint32_t> coefficients(count);
  auto bit = [&](long index) { return int((stream[index >> 6] >> (index & 63)) & 1); };
  for (int index = 0; index < count; ++index) {
    int sum = 0;
    for (int part = 0; part < eta; ++part) {
      sum += bit(2L * index * eta + part);
      sum -= bit(2L * index * eta + eta + part);
    }
    coefficients[index] = uint32_t((int64_t(sum) + modulus) % modulus);
  }
  return coefficients;
}

struct Trace {
  int klass;
  int half;
  uint64_t start;
  std::vector<uint8_t> bits;       // window rows of slot values
  std::vector<uint16_t> distance;  // window rows of register Hamming distances
  int rows = 0;
};

struct Accumulator {
  long traces = 0;
  int lanes = 0;
  std::vector<uint64_t> words;  // window by varying slot, one trace a bit
  std::vector<uint64_t> ones;   // window by slot
  std::vector<uint32_t> both;   // window by pair
  std::vector<double> distance_sum, distance_square;  // window by register
  std::vector<uint32_t> tuples;  // window by tuple cell
};

}  // namespace

int main(int argc, char **argv) {
  Settings settings;
  settings.traces = std::atol(plusarg(argc, argv, "traces", "4000").c_str());
  settings.window = std::atoi(plusarg(argc, argv, "window", "48").c_str());
  settings.eta = std::atoi(plusarg(argc, argv, "eta", "3").c_str());
  settings.log_n = std::atoi(plusarg(argc, argv, "log_n", "8").c_str());
  settings.modulus = uint32_t(std::atol(plusarg(argc, argv, "q", "3329").c_str()));
  settings.tuple_max = std::atoi(plusarg(argc, argv, "tuple_max", "8").c_str());
  settings.calibration = std::atoi(plusarg(argc, argv, "calibration", "128").c_str());
  settings.seed = plusarg(argc, argv, "seed", settings.seed);
  settings.ready_percent = std::atoi(plusarg(argc, argv, "ready", "100").c_str());
  settings.probes = plusarg(argc, argv, "probes", "");
  settings.report = plusarg(argc, argv, "report", settings.report);
  if (settings.probes.empty()) fail("no probe list given (+probes=FILE)");
  if (settings.traces < 100 || settings.window < 1) fail("too few traces or an empty window");

  const auto context = std::make_unique<VerilatedContext>();
  context->threads(1);
  context->commandArgs(argc, argv);
  Bench bench(context.get(), settings);
  Vond_smp_top &dut = bench.dut();
  Random &random = bench.random();

  Observer observer;
  observer.collect("dut.ond_smp_top");
  std::vector<Probe> probes = read_probes(settings.probes, observer);
  const int slots = observer.slots();
  const int registers = int(observer.registers().size());
  const int window = settings.window;

  // CONFIGURATION
  bench.reset();
  bench.write_register(0x08, uint32_t(settings.eta) | (uint32_t(settings.log_n) << 8));
  bench.write_register(0x0C, settings.modulus);
  bench.write_register(0x04, 1);

  const int n = 1 << settings.log_n;
  const int beats = 2 * settings.eta * n / 64;
  std::vector<uint64_t> fixed_stream(beats);
  for (auto &word : fixed_stream) word = random.next();

  // STIMULUS AND CHECKS
  struct Expected {
    std::vector<uint32_t> coefficients;
    uint64_t start;
  };
  uint64_t latency_low = ~uint64_t(0), latency_high = 0;
  std::vector<Expected> expected_queue;
  size_t expected_head = 0;
  int expected_index = 0;
  long mismatches = 0;

  std::vector<uint64_t> stream;
  int beat = 0;
  int klass = 0;
  long started = 0;
  long committed = 0;
  const long calibration = settings.calibration;
  const long total = calibration + settings.traces;

  std::vector<uint8_t> bits(slots, 0);
  std::vector<uint16_t> distance(registers, 0);
  std::vector<Trace> active;
  std::vector<uint8_t> varies(slots, 0), first_value(slots, 0);
  bool have_first = false;

  // Laid out once calibration has shown which slots vary
  std::vector<int> varying;
  std::vector<int> varying_index(slots, -1);
  std::vector<std::pair<int, int>> pairs;
  long tuple_cells = 0;
  std::vector<Tuple> tuple_list;
  long whole_tuples = 0, share_tuples = 0;
  Accumulator groups[NumGroups];
  long constant_breaks = 0;
  std::vector<uint8_t> probe_member(slots, 0), changed_later(slots, 0);
  for (const auto &probe : probes) {
    for (int slot : probe.all_members) probe_member[slot] = 1;
  }

  auto lay_out = [&]() {
    for (int slot = 0; slot < slots; ++slot) {
      if (varies[slot]) {
        varying_index[slot] = int(varying.size());
        varying.push_back(slot);
      }
    }
    std::map<std::pair<int, int>, int> seen;
    for (auto &probe : probes) {
      for (int slot : probe.all_members) {
        if (varies[slot]) probe.members.push_back(slot);
      }
      for (size_t first = 0; first < probe.members.size(); ++first) {
        for (size_t second = first + 1; second < probe.members.size(); ++second) {
          const auto key = std::make_pair(varying_index[probe.members[first]], varying_index[probe.members[second]]);
          if (seen.emplace(key, int(pairs.size())).second) pairs.push_back(key);
        }
      }
    }

    // Narrow probes are tested whole. A wider probe is also tested on the lowest
    // varying bit of each share or mask register in it, because a relation
    // between arithmetic shares mod an odd q shows in their low bits and would
    // take more than two bits to see.
    std::map<std::vector<int>, int> tuple_seen;
    auto add_tuple = [&](const std::string &name, const std::vector<int> &members) {
      if (members.empty() || int(members.size()) > settings.tuple_max) return false;
      if (!tuple_seen.emplace(members, 0).second) return false;
      tuple_list.push_back({name, members, tuple_cells});
      tuple_cells += 1L << members.size();
      return true;
    };
    for (const auto &probe : probes) whole_tuples += add_tuple(probe.name, probe.members);
    for (const auto &probe : probes) {
      std::map<std::string, int> lowest;
      for (int slot : probe.members) {
        const Register &owner = observer.owner(slot);
        if (!carries_shares(owner.name)) continue;
        const auto found = lowest.find(owner.name);
        if (found == lowest.end() || slot < found->second) lowest[owner.name] = slot;
      }
      std::vector<int> members;
      for (const auto &entry : lowest) members.push_back(entry.second);
      std::sort(members.begin(), members.end());
      if (members.size() >= 2) share_tuples += add_tuple(probe.name + " low bits", members);
    }
    const double bytes = double(NumGroups) * window *
                         (8.0 * varying.size() + 8.0 * slots + 4.0 * pairs.size() + 16.0 * registers + 4.0 * tuple_cells);
    std::printf("layout: %d slots, %zu varying, %zu probes, %zu pairs, %ld tuple cells, %.0f MB\n", slots,
                varying.size(), probes.size(), pairs.size(), tuple_cells, bytes / 1e6);
    if (bytes > 6e9) fail("statistics would not fit in memory; shorten the window");
    for (auto &group : groups) {
      group.words.assign(size_t(window) * varying.size(), 0);
      group.ones.assign(size_t(window) * slots, 0);
      group.both.assign(size_t(window) * pairs.size(), 0);
      group.distance_sum.assign(size_t(window) * registers, 0.0);
      group.distance_square.assign(size_t(window) * registers, 0.0);
      group.tuples.assign(size_t(window) * tuple_cells, 0);
    }
  };

  auto flush = [&](Accumulator &group) {
    if (group.lanes == 0) return;
    const size_t width = varying.size();
    for (int row = 0; row < window; ++row) {
      const uint64_t *words = &group.words[size_t(row) * width];
      uint64_t *ones = &group.ones[size_t(row) * slots];
      for (size_t index = 0; index < width; ++index) ones[varying[index]] += __builtin_popcountll(words[index]);
      uint32_t *both = &group.both[size_t(row) * pairs.size()];
      for (size_t index = 0; index < pairs.size(); ++index) {
        both[index] += __builtin_popcountll(words[pairs[index].first] & words[pairs[index].second]);
      }
    }
    std::fill(group.words.begin(), group.words.end(), 0);
    group.lanes = 0;
  };

  auto commit = [&](const Trace &trace) {
    Accumulator &group = groups[group_of(trace.klass, trace.half)];
    const size_t width = varying.size();
    const uint64_t lane = 1ull << group.lanes;
    for (int row = 0; row < window; ++row) {
      const uint8_t *values = &trace.bits[size_t(row) * slots];
      uint64_t *words = &group.words[size_t(row) * width];
      for (size_t index = 0; index < width; ++index) {
        if (values[varying[index]]) words[index] |= lane;
      }
      uint64_t *ones = &group.ones[size_t(row) * slots];
      for (int slot = 0; slot < slots; ++slot) {
        if (varying_index[slot] < 0) {
          ones[slot] += values[slot];
          if (probe_member[slot] && values[slot] != first_value[slot] && !changed_later[slot]) {
            changed_later[slot] = 1;
            ++constant_breaks;
          }
        }
      }
      const uint16_t *changed = &trace.distance[size_t(row) * registers];
      for (int index = 0; index < registers; ++index) {
        group.distance_sum[size_t(row) * registers + index] += changed[index];
        group.distance_square[size_t(row) * registers + index] += double(changed[index]) * changed[index];
      }
      for (const auto &tuple : tuple_list) {
        long value = 0;
        for (size_t member = 0; member < tuple.members.size(); ++member) value |= long(values[tuple.members[member]]) << member;
        ++group.tuples[size_t(row) * tuple_cells + tuple.offset + value];
      }
    }
    ++group.traces;
    if (++group.lanes == 64) flush(group);
  };

  // RUN
  dut.out_ready_i = 1;
  dut.entropy_valid_i = 1;
  uint64_t poly_cycles = 0;
  while (committed < total || !active.empty() || beat != 0) {
    if (beat == 0) {
      klass = int(random.next() & 1);
      if (klass == 0) {
        stream = fixed_stream;
      } else {
        stream.resize(beats);
        for (auto &word : stream) word = random.next();
      }
    }
    const bool offering = started < total || beat != 0;
    const uint64_t mask = random.next();
    dut.in_valid_i = offering;
    dut.in_share0_i = mask;
    dut.in_share1_i = stream[beat] ^ mask;
    dut.in_last_i = beat == beats - 1;
    dut.entropy_data_i = uint32_t(random.next());
    dut.out_ready_i = int(random.next() % 100) < settings.ready_percent;
    dut.eval();

    const bool taken = dut.in_valid_i && dut.in_ready_o;
    const bool output = dut.out_valid_o && dut.out_ready_i;
    const uint32_t share0 = dut.out_share0_o, share1 = dut.out_share1_o;
    const bool last = dut.out_last_o, error = dut.out_error_o;
    bench.tick();
    ++poly_cycles;
    if (poly_cycles > uint64_t(settings.max_cycles_per_poly)) fail("no progress: a polynomial took too long");

    if (output) {
      if (expected_head >= expected_queue.size()) fail("output beat with no polynomial started");
      const auto &coefficients = expected_queue[expected_head].coefficients;
      if (expected_index == 0) {
        const uint64_t latency = bench.cycle() - expected_queue[expected_head].start;
        latency_low = std::min(latency_low, latency);
        latency_high = std::max(latency_high, latency);
      }
      const uint32_t want = coefficients[expected_index];
      const bool in_range = share0 < settings.modulus && share1 < settings.modulus;
      const uint32_t got = uint32_t((uint64_t(share0) + share1) % settings.modulus);
      if (!in_range || got != want || error || last != (expected_index == n - 1)) {
        if (mismatches < 5) {
          std::printf("mismatch: polynomial %zu coefficient %d shares %u %u last %d error %d, expected %u\n",
                      expected_head, expected_index, share0, share1, last, error, want);
        }
        ++mismatches;
      }
      if (++expected_index == n) {
        expected_index = 0;
        expected_queue[expected_head].coefficients.clear();
        ++expected_head;
        poly_cycles = 0;
      }
    }

    if (taken) {
      if (beat == 0) {
        expected_queue.push_back({reference(stream, settings.eta, n, settings.modulus), bench.cycle()});
        Trace trace;
        trace.klass = klass;
        trace.half = int(started & 1);
        trace.start = bench.cycle();
        trace.bits.assign(size_t(window) * slots, 0);
        trace.distance.assign(size_t(window) * registers, 0);
        active.push_back(std::move(trace));
        ++started;
      }
      beat = beat + 1 == beats ? 0 : beat + 1;
    }

    // Sampled ahead of a window too, for the distances of its first row
    if (!active.empty() || beat == 0) observer.sample(bits, distance);
    for (auto &trace : active) {
      std::memcpy(&trace.bits[size_t(trace.rows) * slots], bits.data(), slots);
      std::memcpy(&trace.distance[size_t(trace.rows) * registers], distance.data(), registers * sizeof(uint16_t));
      ++trace.rows;
    }
    while (!active.empty() && active.front().rows == window) {
      const Trace &trace = active.front();
      const long number = committed++;
      if (number < calibration) {
        for (int row = 0; row < window; ++row) {
          const uint8_t *values = &trace.bits[size_t(row) * slots];
          if (!have_first) {
            std::memcpy(first_value.data(), values, slots);
            have_first = true;
          }
          for (int slot = 0; slot < slots; ++slot) varies[slot] |= values[slot] != first_value[slot];
        }
        if (number + 1 == calibration) lay_out();
      } else {
        commit(trace);
      }
      active.erase(active.begin());
    }
  }
  for (auto &group : groups) flush(group);
  while (expected_head < expected_queue.size() && bench.cycle() < uint64_t(1) << 62) {
    dut.in_valid_i = 0;
    dut.eval();
    const bool output = dut.out_valid_o;
    bench.tick();
    if (output && ++expected_index == n) {
      expected_index = 0;
      ++expected_head;
      poly_cycles = 0;
    }
    if (++poly_cycles > uint64_t(settings.max_cycles_per_poly)) fail("the last polynomials did not leave");
  }

  // TESTS
  Part values{"register bits"}, distances{"register Hamming distances"}, products{"probe bit pairs"},
      tuples{"probe tuples"};
  const double threshold = settings.threshold;
  auto where = [&](const std::string &name, int row) {
    return name + " @" + std::to_string(row);
  };
  auto count = [&](int group) { return double(groups[group].traces); };
  for (int row = 0; row < window; ++row) {
    for (int slot = 0; slot < slots; ++slot) {
      if (!observer.slot_is_register(slot)) continue;
      double t[3];
      for (int half = 0; half < 3; ++half) {
        double f = 0, r = 0, nf = 0, nr = 0;
        for (int part = 0; part < 2; ++part) {
          if (half < 2 && part != half) continue;
          f += groups[group_of(0, part)].ones[size_t(row) * slots + slot];
          r += groups[group_of(1, part)].ones[size_t(row) * slots + slot];
          nf += count(group_of(0, part));
          nr += count(group_of(1, part));
        }
        t[half] = bit_t(f, nf, r, nr);
      }
      values.add(t[2], t[0], t[1], threshold, where(observer.slot_name(slot), row));
    }
    for (int index = 0; index < registers; ++index) {
      double t[3];
      for (int half = 0; half < 3; ++half) {
        double moments[2][3] = {};
        for (int klass_index = 0; klass_index < 2; ++klass_index) {
          for (int part = 0; part < 2; ++part) {
            if (half < 2 && part != half) continue;
            const Accumulator &group = groups[group_of(klass_index, part)];
            moments[klass_index][0] += group.traces;
            moments[klass_index][1] += group.distance_sum[size_t(row) * registers + index];
            moments[klass_index][2] += group.distance_square[size_t(row) * registers + index];
          }
        }
        double mean[2], variance[2];
        for (int klass_index = 0; klass_index < 2; ++klass_index) {
          const double number = moments[klass_index][0];
          mean[klass_index] = moments[klass_index][1] / number;
          variance[klass_index] =
              std::max(0.0, moments[klass_index][2] / number - mean[klass_index] * mean[klass_index]) * number / (number - 1);
        }
        t[half] = welch(mean[0], variance[0], moments[0][0], mean[1], variance[1], moments[1][0]);
      }
      distances.add(t[2], t[0], t[1], threshold, where(observer.registers()[index].name + " HD", row));
    }
    for (size_t index = 0; index < pairs.size(); ++index) {
      const int a = varying[pairs[index].first], b = varying[pairs[index].second];
      double t[3];
      for (int half = 0; half < 3; ++half) {
        double mean[2], variance[2], number[2];
        for (int klass_index = 0; klass_index < 2; ++klass_index) {
          double n_sum = 0, a_sum = 0, b_sum = 0, ab_sum = 0;
          for (int part = 0; part < 2; ++part) {
            if (half < 2 && part != half) continue;
            const Accumulator &group = groups[group_of(klass_index, part)];
            n_sum += group.traces;
            a_sum += group.ones[size_t(row) * slots + a];
            b_sum += group.ones[size_t(row) * slots + b];
            ab_sum += group.both[size_t(row) * pairs.size() + index];
          }
          number[klass_index] = n_sum;
          centred_product(n_sum, a_sum, b_sum, ab_sum, mean[klass_index], variance[klass_index]);
        }
        t[half] = welch(mean[0], variance[0], number[0], mean[1], variance[1], number[1]);
      }
      products.add(t[2], t[0], t[1], threshold,
                   where(observer.slot_name(a) + " x " + observer.slot_name(b), row));
    }
    for (const auto &tuple : tuple_list) {
      for (long value = 0; value < (1L << tuple.members.size()); ++value) {
        double t[3];
        for (int half = 0; half < 3; ++half) {
          double f = 0, r = 0, nf = 0, nr = 0;
          for (int part = 0; part < 2; ++part) {
            if (half < 2 && part != half) continue;
            f += groups[group_of(0, part)].tuples[size_t(row) * tuple_cells + tuple.offset + value];
            r += groups[group_of(1, part)].tuples[size_t(row) * tuple_cells + tuple.offset + value];
            nf += count(group_of(0, part));
            nr += count(group_of(1, part));
          }
          t[half] = bit_t(f, nf, r, nr);
        }
        tuples.add(t[2], t[0], t[1], threshold, where(tuple.name + " = " + std::to_string(value), row));
      }
    }
  }

  // REPORT
  size_t widest = 0;
  for (const auto &probe : probes) widest = std::max(widest, probe.members.size());
  std::ostringstream report;
  report << "traces " << settings.traces << " (fixed " << long(count(0) + count(1)) << ", random "
         << long(count(2) + count(3)) << "), window " << window << " cycles, eta " << settings.eta << ", n " << n
         << ", q " << settings.modulus << ", output ready " << settings.ready_percent << "% of cycles, seed "
         << settings.seed << "\n";
  report << "first input beat to first coefficient out: " << latency_low << " to " << latency_high
         << " cycles, so the window follows coefficients 0 to " << long(window) - long(latency_high) - 1
         << " through the whole pipeline\n";
  report << "probes " << probes.size() << ", widest " << widest << " varying bits; tuples of up to "
         << settings.tuple_max << " bits: " << whole_tuples << " whole probes, " << share_tuples
         << " of the low bits of the share and mask registers in a probe\n";
  for (const Part *part : {&values, &distances, &products, &tuples}) {
    report << part->title << ": " << part->tests << " tests, largest |t| " << part->largest.value << " at "
           << part->largest.where << "; largest in both halves " << part->confirmed.value << " at "
           << part->confirmed.where << "; " << part->crossings << " points over " << threshold << " in both halves\n";
    for (const auto &failure : part->failures) report << "  over: " << failure << "\n";
  }
  report << "output mismatches " << mismatches << ", probe bits constant in calibration that changed later "
         << constant_breaks << "\n";
  for (int slot = 0, listed = 0; slot < slots && listed < 10; ++slot) {
    if (changed_later[slot]) {
      report << "  changed: " << observer.slot_name(slot) << "\n";
      ++listed;
    }
  }
  const bool leak = values.crossings + distances.crossings + products.crossings + tuples.crossings > 0;
  const bool broken = mismatches > 0 || constant_breaks > 0;
  report << "RESULT: " << (leak ? "leakage found" : "no leakage found") << ", "
         << (broken ? "checks failed" : "checks passed") << "\n";
  std::fputs(report.str().c_str(), stdout);
  std::ofstream(settings.report) << report.str();
  dut.final();
  if (broken) return 2;
  return leak ? 1 : 0;
}
