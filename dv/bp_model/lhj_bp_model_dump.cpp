// Build-and-probe model dump tool

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "lhj_bp_image.h"
#include "lhj_dump.h"
#include "lhj_bp_model.h"

namespace {

using lhj_bp::Bytes;

constexpr uint64_t kBuildBase = 0x100000000;
constexpr uint64_t kProbeBase = 0x200000000;
constexpr uint64_t kOutBase = 0x300000000;
constexpr uint64_t kOverflowBase = 0x400000000;
constexpr uint64_t kSlotBytes = 0x10000;

enum class Dist { Uniform, Zipf, Hot };
enum class ChainFault { None, LastEarly, ZeroCount, Unaligned };

struct Side {
  uint64_t keys = 1000;
  Dist dist = Dist::Uniform;
  double zipf_s = 1.0;
  unsigned hot_percent = 0;
  unsigned page_code = 0;
  bool random_codes = false;
  bool random_fill = false;
  uint64_t offset = 0;
};

struct Options {
  lhj_bp::Job job;
  Side build, probe;
  uint64_t seed = 1;
  unsigned key_shift = 0;
  bool ample_capacity = true;
  bool ample_overflow = true;
  ChainFault fault = ChainFault::None;
  std::string folder;
};

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EB;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t limit) { return limit ? next() % limit : 0; }
  double unit() { return double(next() >> 11) * 0x1.0p-53; }

 private:
  uint64_t state_;
};

const char kUsage[] =
    "usage: lhj_bp_model_dump --dir FOLDER [--seed N] [--build-count N] [--probe-count M]\n"
    "         [--build-code 0..7] [--probe-code 0..7] [--key-bits 32|64] [--mode radix|hash]\n"
    "         [--bits N] [--shift N] [--hash-const N] [--key-shift N]\n"
    "         [--build-keys N] [--probe-keys N] [--dist uniform|zipf|hot] [--zipf-s S] [--hot-percent N]\n"
    "         [--build-chain] [--probe-chain] [--page-code 0..4|random] [--random-fill]\n"
    "         [--build-offset N] [--probe-offset N] [--capacity N] [--ovf-length N]\n"
    "         [--chain-fault none|last-early|zero-count|unaligned]\n";

// Take one flag and its value
bool take_flag(Options& options, const std::string& flag, const char* text) {
  lhj_bp::Job& job = options.job;

  // Take the switches
  if (flag == "--build-chain" || flag == "--probe-chain") {
    (flag == "--build-chain" ? job.build_chain : job.probe_chain) = true;
    return true;
  }
  if (flag == "--random-fill") {
    options.build.random_fill = options.probe.random_fill = true;
    return true;
  }
  const std::string word = text;

  // Take the flags with words or reals
  if (flag == "--mode") return lhj_dump::choose(word, {{"radix", false}, {"hash", true}}, &job.hash_mode);
  if (flag == "--dist") {
    if (!lhj_dump::choose(word, {{"uniform", Dist::Uniform}, {"zipf", Dist::Zipf}, {"hot", Dist::Hot}},
                          &options.build.dist))
      return false;
    options.probe.dist = options.build.dist;
    return true;
  }
  if (flag == "--zipf-s") {
    if (!lhj_dump::parse_real(text, &options.build.zipf_s)) return false;
    options.probe.zipf_s = options.build.zipf_s;
    return true;
  }
  if (flag == "--page-code" && word == "random") {
    options.build.random_codes = options.probe.random_codes = true;
    return true;
  }
  if (flag == "--chain-fault")
    return lhj_dump::choose(word,
                            {{"none", ChainFault::None},
                             {"last-early", ChainFault::LastEarly},
                             {"zero-count", ChainFault::ZeroCount},
                             {"unaligned", ChainFault::Unaligned}},
                            &options.fault);

  // Take the numeric flags
  uint64_t value = 0;
  if (!lhj_dump::parse_number(text, &value)) return false;
  bool ok = true;
  if (lhj_dump::take_function_flag(flag, value, job, &ok)) return ok;
  if (flag == "--seed") options.seed = value;
  else if (flag == "--build-count") job.build_count = uint32_t(value);
  else if (flag == "--probe-count") job.probe_count = uint32_t(value);
  else if (flag == "--build-code") job.build_code = unsigned(value);
  else if (flag == "--probe-code") job.probe_code = unsigned(value);
  else if (flag == "--key-shift") options.key_shift = unsigned(value);
  else if (flag == "--build-keys") options.build.keys = value;
  else if (flag == "--probe-keys") options.probe.keys = value;
  else if (flag == "--hot-percent") options.build.hot_percent = options.probe.hot_percent = unsigned(value);
  else if (flag == "--page-code") options.build.page_code = options.probe.page_code = unsigned(value);
  else if (flag == "--build-offset") options.build.offset = value;
  else if (flag == "--probe-offset") options.probe.offset = value;
  else if (flag == "--capacity") {
    job.out_capacity = value;
    options.ample_capacity = false;
  }
  else if (flag == "--ovf-length") {
    job.ovf_length = value;
    options.ample_overflow = false;
  }
  else return false;
  return true;
}

// Draw key values, then lay out key, side, index and random bytes
std::vector<Bytes> make_tuples(const Options& options, const Side& side, uint32_t count, unsigned size, uint8_t mark,
                               Random& random) {
  std::vector<double> cdf;
  if (side.dist == Dist::Zipf) {
    double sum = 0;
    for (uint64_t k = 1; k <= side.keys; ++k) cdf.push_back(sum += 1.0 / std::pow(double(k), side.zipf_s));
  }
  std::vector<Bytes> tuples(count, Bytes(size));
  for (uint32_t i = 0; i < count; ++i) {
    uint64_t value = 0;
    if (side.dist == Dist::Uniform) {
      value = random.below(side.keys);
    } else if (side.dist == Dist::Zipf) {
      const double target = random.unit() * cdf.back();
      value = uint64_t(std::lower_bound(cdf.begin(), cdf.end(), target) - cdf.begin());
      value = std::min<uint64_t>(value, side.keys - 1);
    } else {
      value = random.below(100) < side.hot_percent ? 0 : 1 + random.below(side.keys - 1);
    }
    uint64_t key = value << options.key_shift;
    if (!options.job.key64) key = (key & 0xFFFFFFFF) | random.next() << 32;

    Bytes& tuple = tuples[i];
    for (unsigned b = 0; b < 8; ++b) tuple[b] = uint8_t(key >> (8 * b));
    for (unsigned b = 8; b < size; b += 8) {
      const uint64_t word = random.next();
      for (unsigned k = 0; k < 8; ++k) tuple[b + k] = uint8_t(word >> (8 * k));
    }
    if (size >= 16) {
      tuple[8] = mark;
      for (unsigned b = 0; b < 4; ++b) tuple[12 + b] = uint8_t(i >> (8 * b));
    }
  }
  return tuples;
}

// Place the tuples on pages in shuffled 64 KB slots, fill unused tuple slots with noise, and return the head
uint64_t place_chain(lhj_bp::Image& image, uint64_t base, const Side& side, const std::vector<Bytes>& tuples,
                 unsigned size, ChainFault fault, Random& random) {
  struct Page {
    uint64_t addr;
    unsigned code;
    uint32_t count;
  };
  std::vector<Page> pages;
  size_t placed = 0;
  while (placed < tuples.size()) {
    const unsigned code = side.random_codes ? unsigned(random.below(5)) : side.page_code;
    const uint32_t capacity = uint32_t(((uint64_t(4096) << code) - 64) / size);
    uint32_t count = side.random_fill ? uint32_t(1 + random.below(capacity)) : capacity;
    placed += count;
    pages.push_back({0, code, count});
  }

  // Pick a 64 KB slot for each page, spread over twice as many slots
  std::vector<uint64_t> slots(2 * pages.size());
  for (size_t i = 0; i < slots.size(); ++i) slots[i] = base + i * kSlotBytes;
  for (size_t i = slots.size(); i > 1; --i) std::swap(slots[i - 1], slots[random.below(i)]);
  for (size_t i = 0; i < pages.size(); ++i) pages[i].addr = slots[i];

  size_t index = 0;
  for (size_t p = 0; p < pages.size(); ++p) {
    const Page& page = pages[p];
    const bool last = p + 1 == pages.size();
    uint64_t next = last ? random.next() : pages[p + 1].addr;
    uint32_t count = page.count;
    uint8_t flags = last ? 1 : 0;
    if (p == 0 && pages.size() > 1) {
      if (fault == ChainFault::LastEarly) flags = 1;
      if (fault == ChainFault::Unaligned) next += 0x40;
    }
    if (p + 1 == pages.size() / 2 + 1 && fault == ChainFault::ZeroCount) count = 0;

    // Write the header
    image.write_le(page.addr, next, 8);
    image.write_le(page.addr + 8, count, 4);
    image.write_le(page.addr + 12, random.next(), 2);
    image.write_le(page.addr + 14, flags, 1);
    image.write_le(page.addr + 15, page.code, 1);
    for (unsigned b = 16; b < 64; ++b) image.write_le(page.addr + b, random.next(), 1);

    // Write the tuples, then noise up to the page's capacity
    const uint32_t capacity = uint32_t(((uint64_t(4096) << page.code) - 64) / size);
    for (uint32_t j = 0; j < capacity; ++j) {
      const uint64_t addr = page.addr + 64 + uint64_t(j) * size;
      if (j < page.count && index < tuples.size()) {
        image.write(addr, tuples[index++]);
      } else if (j < page.count + 4) {
        for (unsigned b = 0; b < size; ++b) image.write_le(addr + b, random.next(), 1);
      }
    }
  }
  return pages.empty() ? base : pages[0].addr;
}

Bytes flatten(const std::vector<Bytes>& list) {
  Bytes bytes;
  for (const Bytes& item : list) bytes.insert(bytes.end(), item.begin(), item.end());
  return bytes;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  options.job.bits = 8;
  options.job.build_count = 1000;
  options.job.probe_count = 1000;
  const auto take = [&](const std::string& flag, const char* text) { return take_flag(options, flag, text); };
  if (!lhj_dump::parse_flags(argc, argv, {"--build-chain", "--probe-chain", "--random-fill"}, &options.folder, take))
    return lhj_dump::usage_exit(argc, argv, kUsage);
  lhj_bp::Job& job = options.job;
  Random random(options.seed);

  // Generate both sides
  const bool sizes_valid = job.build_code <= 3 && job.probe_code <= 3;
  std::vector<Bytes> build, probe;
  if (sizes_valid) {
    build = make_tuples(options, options.build, job.build_count, job.build_bytes(), 0xB1, random);
    probe = make_tuples(options, options.probe, job.probe_count, job.probe_bytes(), 0x5E, random);
  }

  // Place them in memory
  lhj_bp::Image image;
  job.build_addr = job.build_chain ? kBuildBase : kBuildBase + options.build.offset;
  job.probe_addr = job.probe_chain ? kProbeBase : kProbeBase + options.probe.offset;
  if (sizes_valid) {
    if (job.build_chain)
      job.build_addr = place_chain(image, job.build_addr, options.build, build, job.build_bytes(), options.fault, random);
    else
      for (uint32_t i = 0; i < job.build_count; ++i) image.write(job.build_addr + uint64_t(i) * job.build_bytes(), build[i]);
    if (job.probe_chain)
      job.probe_addr = place_chain(image, job.probe_addr, options.probe, probe, job.probe_bytes(), ChainFault::None, random);
    else
      for (uint32_t i = 0; i < job.probe_count; ++i) image.write(job.probe_addr + uint64_t(i) * job.probe_bytes(), probe[i]);
  }

  // Fill in the output and overflow areas
  job.out_addr = kOutBase;
  job.ovf_addr = kOverflowBase;
  job.tag = uint16_t(options.seed);
  if (options.ample_capacity) job.out_capacity = uint64_t(1) << 40;
  if (options.ample_overflow) job.ovf_length = sizes_valid ? 2 * job.region_bytes() : 0;

  // Run the model
  const auto begin = std::chrono::steady_clock::now();
  const lhj_bp::Outcome outcome = lhj_bp::run(job, image.reader());
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();

  // Encode the memory image as runs of 4 KB blocks
  Bytes runs;
  for (const auto& block : image.blocks())
    lhj_dump::append_run(runs, block.first, block.second->data(), block.second->size());

  // Write the files
  Bytes words;
  for (uint32_t word : job.descriptor()) lhj_dump::append_le(words, word, 4);
  std::string text = "status " + std::to_string(outcome.status) + "\nrounds " + std::to_string(outcome.rounds) +
                     "\ncount " + std::to_string(outcome.count) + "\nround_counts";
  for (uint64_t count : outcome.round_counts) text += " " + std::to_string(count);
  text += "\ndeferred";
  for (const auto& list : outcome.deferred) text += " " + std::to_string(list.size());
  text += "\n";
  std::vector<std::pair<std::string, Bytes>> files = {{"descriptor.bin", words},
                                                      {"build.bin", flatten(build)},
                                                      {"probe.bin", flatten(probe)},
                                                      {"image.bin", runs},
                                                      {"outcome.txt", lhj_dump::text_bytes(text)},
                                                      {"records.bin", flatten(outcome.records)}};
  for (size_t round = 0; round < outcome.deferred.size(); ++round)
    files.push_back({"deferred_" + std::to_string(round) + ".bin", flatten(outcome.deferred[round])});
  if (!lhj_dump::write_files(options.folder, files)) return 1;

  std::printf("%s model %.3f s\n", lhj_bp::summary(outcome).c_str(), seconds);
  return 0;
}
