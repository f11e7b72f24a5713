// Plusargs, errors, probe lists and scope walks shared by the leakage checks
#pragma once

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

namespace leak {

[[noreturn]] inline void fail(const std::string &message) {
  std::fprintf(stderr, "ERROR: %s\n", message.c_str());
  std::exit(2);
}

inline std::string plusarg(int argc, char **argv, const char *key, const std::string &fallback) {
  const std::string prefix = std::string("+") + key + "=";
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], prefix.c_str(), prefix.size()) == 0) return argv[index] + prefix.size();
  }
  return fallback;
}

inline std::string plain_scope(std::string name) {
  const std::pair<const char *, const char *> escapes[] = {{"__BRA__", "["}, {"__KET__", "]"}, {"__DOT__", "."}};
  for (const auto &escape : escapes) {
    for (size_t at; (at = name.find(escape.first)) != std::string::npos;) name.replace(at, std::strlen(escape.first), escape.second);
  }
  name.erase(std::remove(name.begin(), name.end(), '\\'), name.end());
  return name;
}

// SCOPE WALK
// Calls visit(path, name, var) for every variable of top_scope and the
// scopes below it. The path is relative to top_scope, with / between levels,
// and empty for the top itself.
template <typename Visit>
void for_each_variable(const std::string &top_scope, Visit visit) {
  for (const auto &scope_entry : *Verilated::threadContextp()->scopeNameMap()) {
    const VerilatedScope *scope = scope_entry.second;
    if (!scope->varsp()) continue;
    std::string path = plain_scope(scope->name());
    if (path.compare(0, top_scope.size(), top_scope) != 0) continue;
    if (path.size() > top_scope.size() && path[top_scope.size()] != '.') continue;
    path = path.substr(top_scope.size());
    if (!path.empty() && path[0] == '.') path = path.substr(1);
    std::replace(path.begin(), path.end(), '.', '/');
    for (auto &var_entry : *scope->varsp()) visit(path, std::string(var_entry.first), var_entry.second);
  }
}

// PROBE LIST
// One probe a line: its name, then its members. Calls visit(name, members)
// for each probe in file order.
template <typename Visit>
void for_each_probe(const std::string &path, Visit visit) {
  std::ifstream file(path);
  if (!file) fail("cannot read the probe list " + path);
  long probes = 0;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string name;
    fields >> name;
    std::vector<std::string> members;
    for (std::string member; fields >> member;) members.push_back(member);
    if (members.empty()) fail("probe without members: " + line);
    visit(name, members);
    ++probes;
  }
  if (probes == 0) fail("the probe list " + path + " is empty");
}

}  // namespace leak
