// Model dump helpers

#ifndef LHJ_DUMP_H
#define LHJ_DUMP_H

#include <cerrno>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <initializer_list>
#include <string>
#include <utility>
#include <vector>

namespace lhj_dump {

using Bytes = std::vector<uint8_t>;

inline bool parse_number(const char* text, uint64_t* value) {
  char* end = nullptr;
  errno = 0;
  *value = std::strtoull(text, &end, 0);
  return errno == 0 && end != text && *end == '\0';
}

inline bool parse_real(const char* text, double* value) {
  char* end = nullptr;
  *value = std::strtod(text, &end);
  return end != text && *end == '\0';
}

// Set value to the one paired with word, so that a word flag picks from a list
template <typename Value>
bool choose(const std::string& word, std::initializer_list<std::pair<const char*, Value>> names, Value* value) {
  for (const auto& name : names)
    if (word == name.first) {
      *value = name.second;
      return true;
    }
  return false;
}

// Take one of the key and function flags that the jobs of both models share.
// Returns false for any other flag, and clears ok for a value out of range.
template <typename Job>
bool take_function_flag(const std::string& flag, uint64_t value, Job& job, bool* ok) {
  if (flag == "--key-bits") {
    *ok = value == 32 || value == 64;
    job.key64 = value == 64;
  } else if (flag == "--bits") {
    job.bits = unsigned(value);
  } else if (flag == "--shift") {
    job.shift = unsigned(value);
  } else if (flag == "--hash-const") {
    job.hash_const = value;
  } else {
    return false;
  }
  return true;
}

inline void append_le(Bytes& bytes, uint64_t value, unsigned width) {
  for (unsigned i = 0; i < width; ++i) bytes.push_back(uint8_t(value >> (8 * i)));
}

// One run of the runs format: uint64 address, uint64 size, then the data
inline void append_run(Bytes& bytes, uint64_t addr, const uint8_t* data, size_t size) {
  append_le(bytes, addr, 8);
  append_le(bytes, size, 8);
  bytes.insert(bytes.end(), data, data + size);
}

inline Bytes text_bytes(const std::string& text) { return Bytes(text.begin(), text.end()); }

inline bool write_file(const std::string& path, const Bytes& bytes) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) {
    std::fprintf(stderr, "cannot open %s: %s\n", path.c_str(), std::strerror(errno));
    return false;
  }
  bool ok = bytes.empty() || std::fwrite(bytes.data(), 1, bytes.size(), file) == bytes.size();
  ok = std::fclose(file) == 0 && ok;
  if (!ok) std::fprintf(stderr, "cannot write %s\n", path.c_str());
  return ok;
}

// Write every named file into folder, stopping at the first that fails
inline bool write_files(const std::string& folder, const std::vector<std::pair<std::string, Bytes>>& files) {
  for (const auto& file : files)
    if (!write_file(folder + "/" + file.first, file.second)) return false;
  return true;
}

// Walk the command line, handing each flag with its value to take. Switches
// named in switches take no value. Returns false on --help, a missing value,
// a flag that take refuses or a missing --dir.
template <typename Take>
bool parse_flags(int argc, char** argv, const std::vector<std::string>& switches, std::string* folder, Take take) {
  for (int i = 1; i < argc; ++i) {
    const std::string flag = argv[i];
    if (flag == "--help") return false;
    bool is_switch = false;
    for (const std::string& name : switches) is_switch |= flag == name;
    if (is_switch) {
      if (!take(flag, nullptr)) return false;
      continue;
    }
    if (i + 1 >= argc) {
      std::fprintf(stderr, "missing value for %s\n", flag.c_str());
      return false;
    }
    const char* text = argv[++i];
    if (flag == "--dir") {
      *folder = text;
      continue;
    }
    if (!take(flag, text)) {
      std::fprintf(stderr, "bad value for %s: %s\n", flag.c_str(), text);
      return false;
    }
  }
  return !folder->empty();
}

// Exit code after a refused command line, zero for --help alone
inline int usage_exit(int argc, char** argv, const char* text) {
  std::fputs(text, stderr);
  return argc == 2 && std::string(argv[1]) == "--help" ? 0 : 2;
}

}  // namespace lhj_dump

#endif
