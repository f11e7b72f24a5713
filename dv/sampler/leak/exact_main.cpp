// Exact first-order probe check of the masked adder over every sharing and fresh bit
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vond_smp_popcount.h"
#include "leak_common.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

constexpr int GroupBits = 6;  // a[2:0] in bits 5:3, b[2:0] in bits 2:0
constexpr int FreshBits = 8;
constexpr int NumStages = 3;
constexpr int Spacing = NumStages + 1;  // cycles between two coefficients
constexpr uint32_t CtrlValid = 1u << 6;
constexpr int MaxTupleBits = 24;

using leak::fail;
using leak::plusarg;

// REGISTER BITS
// Every variable named *_q under the top, one slot a bit.
struct Slot {
  std::string name;
  const uint8_t *data;
  int bit;
};

std::vector<Slot> collect(const std::string &top_scope) {
  std::vector<Slot> slots;
  leak::for_each_variable(top_scope, [&](const std::string &path, const std::string &name, const VerilatedVar &var) {
    if (name.size() < 3 || name.compare(name.size() - 2, 2, "_q") != 0) return;
    if (!var.unpackedRanges().empty()) fail("register with an unpacked range: " + name);
    const std::string full = path.empty() ? name : path + "/" + name;
    if (var.packedRanges().empty()) {
      slots.push_back({full, static_cast<const uint8_t *>(var.datap()), 0});
      return;
    }
    // A nested packed range is named by its flat bit index, as in the register record.
    int width = 1;
    for (const auto &range : var.packedRanges()) width *= range.elements();
    const int low = var.packedRanges().size() == 1 ? var.packedRanges()[0].low() : 0;
    for (int bit = 0; bit < width; ++bit) {
      slots.push_back({full + "[" + std::to_string(bit + low) + "]", static_cast<const uint8_t *>(var.datap()), bit});
    }
  });
  if (slots.empty()) fail("no register found under " + top_scope);
  return slots;
}

inline int read_bit(const Slot &slot) { return (slot.data[slot.bit >> 3] >> (slot.bit & 7)) & 1; }

// INPUT VECTORS
// One coefficient: its secret bits, the share-0 mask of those bits and its
// fresh bits. Share 1 is the secret XOR the mask. At eta 2 the third a and b
// bits are zero in both shares.
struct Space {
  std::vector<uint32_t> secrets;
  std::vector<uint32_t> masks;
  long vectors() const { return long(secrets.size()) * long(masks.size()) << FreshBits; }
};

Space make_space(int eta) {
  Space space;
  const uint32_t allowed = eta == 3 ? 0x3F : 0x1B;
  for (uint32_t value = 0; value < (1u << GroupBits); ++value) {
    if ((value & ~allowed) == 0) {
      space.secrets.push_back(value);
      space.masks.push_back(value);
    }
  }
  return space;
}

struct Vector {
  uint32_t secret;
  uint32_t share0;
  uint32_t share1;
  uint32_t fresh;
};

Vector vector_of(const Space &space, long index) {
  const long fresh_count = 1L << FreshBits;
  const uint32_t fresh = uint32_t(index % fresh_count);
  const uint32_t mask = space.masks[(index / fresh_count) % long(space.masks.size())];
  const uint32_t secret = space.secrets[index / fresh_count / long(space.masks.size())];
  return {secret, mask, secret ^ mask, fresh};
}

// PROBES
// A member is a register bit, or a bit of the share or fresh inputs, which
// belong to the coefficient that enters the adder when the probe is read.
struct Member {
  std::string name;
  int slot = -1;      // register bit, or -1 for an input bit
  int port = 0;       // 0 share 0, 1 share 1, 2 fresh
  int port_bit = 0;
};

struct Probe {
  std::string name;
  std::vector<Member> members;
};

std::vector<Probe> read_probes(const std::string &path, const std::map<std::string, int> &by_name) {
  std::vector<Probe> probes;
  leak::for_each_probe(path, [&](const std::string &name, const std::vector<std::string> &texts) {
    Probe probe;
    probe.name = name;
    for (const std::string &text : texts) {
      Member member;
      member.name = text;
      const auto found = by_name.find(text);
      int bit = -1;
      if (found != by_name.end()) {
        member.slot = found->second;
      } else if (std::sscanf(text.c_str(), "group0_i[%d]", &bit) == 1) {
        member.port = 0;
        member.port_bit = bit;
      } else if (std::sscanf(text.c_str(), "group1_i[%d]", &bit) == 1) {
        member.port = 1;
        member.port_bit = bit;
      } else if (std::sscanf(text.c_str(), "fresh_i[%d]", &bit) == 1) {
        member.port = 2;
        member.port_bit = bit;
      } else {
        fail("probe " + probe.name + ": no simulated register or input for " + text);
      }
      probe.members.push_back(member);
    }
    probes.push_back(probe);
  });
  return probes;
}

}  // namespace

int main(int argc, char **argv) {
  const int eta = std::atoi(plusarg(argc, argv, "eta", "3").c_str());
  const std::string probe_path = plusarg(argc, argv, "probes", "");
  const std::string report_path = plusarg(argc, argv, "report", "exact_report.txt");
  if (probe_path.empty()) fail("no probe list given (+probes=FILE)");
  if (eta != 2 && eta != 3) fail("eta must be 2 or 3");

  const auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const auto dut = std::make_unique<Vond_smp_popcount>(context.get(), "dut");
  const std::vector<Slot> slots = collect("dut.ond_smp_popcount");
  std::map<std::string, int> by_name;
  for (size_t index = 0; index < slots.size(); ++index) by_name[slots[index].name] = int(index);
  const std::vector<Probe> probes = read_probes(probe_path, by_name);

  // RESET
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->advance_i = 0;
  dut->flush_i = 0;
  dut->ctrl_i = 0;
  dut->group0_i = 0;
  dut->group1_i = 0;
  dut->fresh_i = 0;
  auto tick = [&]() {
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
  };
  for (int index = 0; index < 2; ++index) tick();
  dut->rst_ni = 1;
  tick();
  dut->advance_i = 1;

  // ENUMERATION
  // One coefficient every Spacing cycles, so every other stage is empty and
  // its registers are zero. The value of each register bit is kept at each
  // stage the coefficient passes, and a bit must be non-zero at one stage at
  // most.
  const Space space = make_space(eta);
  const long vectors = space.vectors();
  const size_t words = size_t(vectors + 63) / 64;
  auto is_control = [&](size_t slot) { return slots[slot].name.rfind("ctrl_q", 0) == 0; };
  // stage by register bit by vector, one bit each
  std::vector<std::vector<uint64_t>> values(size_t(NumStages + 1) * slots.size(), std::vector<uint64_t>(words, 0));
  auto value_of = [&](int stage, size_t slot, long index) {
    return int((values[size_t(stage) * slots.size() + slot][size_t(index) >> 6] >> (index & 63)) & 1);
  };
  long leftovers = 0;
  for (long index = 0; index < vectors; ++index) {
    const Vector vector = vector_of(space, index);
    for (int cycle = 0; cycle < Spacing; ++cycle) {
      const bool enter = cycle == 0;
      dut->ctrl_i = enter ? CtrlValid : 0;
      dut->group0_i = enter ? vector.share0 : 0;
      dut->group1_i = enter ? vector.share1 : 0;
      dut->fresh_i = enter ? vector.fresh : 0;
      tick();
      const int stage = cycle + 1 < Spacing ? cycle + 1 : 0;
      for (size_t slot = 0; slot < slots.size(); ++slot) {
        if (!read_bit(slots[slot])) continue;
        if (stage == 0 && !is_control(slot)) ++leftovers;
        values[size_t(stage) * slots.size() + slot][size_t(index) >> 6] |= uint64_t(1) << (index & 63);
      }
    }
  }

  // After the last stage the adder must hold nothing of the coefficient.
  if (leftovers) fail("share registers not cleared after a coefficient left the adder");
  std::vector<int> stage_of(slots.size(), 0);
  for (size_t slot = 0; slot < slots.size(); ++slot) {
    if (is_control(slot)) continue;
    for (int stage = 1; stage <= NumStages; ++stage) {
      const auto &bits = values[size_t(stage) * slots.size() + slot];
      if (std::none_of(bits.begin(), bits.end(), [](uint64_t word) { return word != 0; })) continue;
      if (stage_of[slot] != 0) fail("register bit at two stages: " + slots[slot].name);
      stage_of[slot] = stage;
    }
  }

  // CHECK
  // Members of one probe at different stages belong to different
  // coefficients, whose masks and fresh bits are independent, so each stage
  // group of a probe is checked on its own. A group is secure when the
  // distribution of its values over every mask and fresh bit is the same
  // for every secret.
  long groups = 0, dependent = 0, widest = 0;
  std::ostringstream findings;
  for (const auto &probe : probes) {
    std::map<int, std::vector<Member>> by_stage;
    for (const auto &member : probe.members) {
      // Control is public, and a bit that is zero at every stage carries nothing.
      if (member.slot >= 0 && (is_control(member.slot) || stage_of[member.slot] == 0)) continue;
      by_stage[member.slot < 0 ? 0 : stage_of[member.slot]].push_back(member);
    }
    for (const auto &entry : by_stage) {
      const int stage = entry.first;
      const auto &members = entry.second;
      if (int(members.size()) > MaxTupleBits) fail("probe " + probe.name + " has a group too wide to enumerate");
      ++groups;
      widest = std::max(widest, long(members.size()));
      const size_t cells = size_t(1) << members.size();
      const long per_secret = vectors / long(space.secrets.size());
      std::vector<uint32_t> reference(cells, 0), histogram(cells, 0);
      long largest = 0;
      for (size_t secret = 0; secret < space.secrets.size(); ++secret) {
        std::fill(histogram.begin(), histogram.end(), 0);
        for (long offset = 0; offset < per_secret; ++offset) {
          const long index = long(secret) * per_secret + offset;
          const Vector vector = vector_of(space, index);
          size_t tuple = 0;
          for (size_t position = 0; position < members.size(); ++position) {
            const Member &member = members[position];
            int value;
            if (member.slot >= 0) {
              value = value_of(stage, size_t(member.slot), index);
            } else {
              const uint32_t word = member.port == 0 ? vector.share0 : member.port == 1 ? vector.share1 : vector.fresh;
              value = int((word >> member.port_bit) & 1);
            }
            tuple |= size_t(value) << position;
          }
          ++histogram[tuple];
        }
        if (secret == 0) {
          reference = histogram;
          continue;
        }
        long distance = 0;
        for (size_t cell = 0; cell < cells; ++cell) distance += std::labs(long(histogram[cell]) - long(reference[cell]));
        largest = std::max(largest, distance);
      }
      if (largest > 0) {
        ++dependent;
        if (dependent <= 20) {
          findings << "  depends on the secret: " << probe.name << " stage " << stage << " (";
          for (size_t position = 0; position < members.size(); ++position) {
            findings << (position ? " " : "") << members[position].name;
          }
          findings << "), its value counts differ from those of the first secret by " << largest
                   << " in all, of " << per_secret << " sharings a secret\n";
        }
      }
    }
  }

  std::ostringstream report;
  report << "eta " << eta << ": " << space.secrets.size() << " secrets, " << vectors << " sharings and fresh bits in all, "
         << probes.size() << " probes, " << groups << " stage groups checked, widest " << widest << " bits\n";
  report << findings.str();
  report << "RESULT: " << (dependent ? "leakage found" : "no leakage found") << ", " << dependent
         << " groups depend on the secret\n";
  std::fputs(report.str().c_str(), stdout);
  std::ofstream(report_path) << report.str();
  dut->final();
  return dependent ? 1 : 0;
}
