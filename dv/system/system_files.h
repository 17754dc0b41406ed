// System join file exchange

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <map>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "lhj_dump.h"
#include "tb_common.h"

namespace system_join {

using Bytes = std::vector<uint8_t>;
using Settings = std::map<std::string, uint64_t>;

// Folder that the system join script gives each run
inline std::string folder() {
  const char* path = std::getenv("LHJ_SYSTEM_DIR");
  if (!path || !*path) throw tb::TestFailure("LHJ_SYSTEM_DIR does not name the folder of the system join");
  return path;
}

inline Bytes read_file(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw tb::TestFailure("cannot read " + path);
  return Bytes(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
}

inline void write_file(const std::string& path, const Bytes& bytes) {
  if (!lhj_dump::write_file(path, bytes)) throw tb::TestFailure("cannot write " + path);
}

// Lines of "name value", with values in any base that strtoull takes
inline Settings read_settings(const std::string& path) {
  const Bytes bytes = read_file(path);
  std::istringstream text(std::string(bytes.begin(), bytes.end()));
  Settings settings;
  std::string name, value;
  while (text >> name >> value) {
    uint64_t number = 0;
    if (!lhj_dump::parse_number(value.c_str(), &number)) throw tb::TestFailure("bad value " + value + " in " + path);
    settings[name] = number;
  }
  return settings;
}

inline uint64_t setting(const Settings& settings, const std::string& name) {
  auto found = settings.find(name);
  if (found == settings.end()) throw tb::TestFailure("setting " + name + " missing");
  return found->second;
}

inline void write_settings(const std::string& path, const std::vector<std::pair<std::string, uint64_t>>& settings) {
  std::string text;
  for (const auto& [name, value] : settings) text += name + " " + tb::hex(value) + "\n";
  write_file(path, lhj_dump::text_bytes(text));
}

// Runs of (uint64 address, uint64 size, data), as the model dumps write them
inline std::vector<std::pair<uint64_t, Bytes>> read_runs(const Bytes& bytes) {
  std::vector<std::pair<uint64_t, Bytes>> runs;
  auto word = [&](size_t at) {
    uint64_t value = 0;
    for (unsigned i = 0; i < 8; ++i) value |= uint64_t(bytes[at + i]) << (8 * i);
    return value;
  };
  for (size_t at = 0; at < bytes.size();) {
    if (at + 16 > bytes.size()) throw tb::TestFailure("truncated run header");
    const uint64_t addr = word(at), size = word(at + 8);
    if (at + 16 + size > bytes.size()) throw tb::TestFailure("truncated run data");
    runs.push_back({addr, Bytes(bytes.begin() + at + 16, bytes.begin() + at + 16 + size)});
    at += 16 + size;
  }
  return runs;
}

}  // namespace system_join
