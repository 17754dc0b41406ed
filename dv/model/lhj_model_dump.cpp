// Reference model dump tool

#include <cerrno>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "lhj_model.h"
#include "lhj_stim.h"

namespace {

struct Options {
  lhj::Job job;
  lhj::StimSpec spec;
  uint64_t seed = 1;
  unsigned bits_max = 12;
  std::string folder;
};

void usage() {
  std::fprintf(stderr,
               "usage: lhj_model_dump --dir FOLDER [--seed N] [--length N] [--tuple-code 0..7]\n"
               "         [--key-bits 32|64] [--mode radix|hash] [--bits N] [--shift N] [--hash-const N]\n"
               "         [--in-addr A] [--out-addr A] [--meta-addr A] [--bits-max N] [--tag N]\n"
               "         [--dist uniform|zipf|single|sequential] [--zipf-s S] [--zipf-n N]\n"
               "         [--single-key K] [--shift-ranks]\n");
}

bool parse_number(const char* text, uint64_t* value) {
  char* end = nullptr;
  errno = 0;
  *value = std::strtoull(text, &end, 0);
  return errno == 0 && end != text && *end == '\0';
}

bool parse_options(int argc, char** argv, Options* options) {
  lhj::Job& job = options->job;
  for (int i = 1; i < argc; ++i) {
    std::string flag = argv[i];
    if (flag == "--help") return false;
    if (flag == "--shift-ranks") {
      options->spec.shift_ranks = true;
      continue;
    }
    if (i + 1 >= argc) {
      std::fprintf(stderr, "missing value for %s\n", flag.c_str());
      return false;
    }
    const char* text = argv[++i];
    std::string word = text;
    uint64_t value = 0;

    // Take the flags with words or reals
    if (flag == "--dir") {
      options->folder = word;
      continue;
    }
    if (flag == "--mode") {
      if (word != "radix" && word != "hash") return false;
      job.hash_mode = word == "hash";
      continue;
    }
    if (flag == "--dist") {
      if (word == "uniform") options->spec.dist = lhj::KeyDist::Uniform;
      else if (word == "zipf") options->spec.dist = lhj::KeyDist::Zipf;
      else if (word == "single") options->spec.dist = lhj::KeyDist::Single;
      else if (word == "sequential") options->spec.dist = lhj::KeyDist::Sequential;
      else return false;
      continue;
    }
    if (flag == "--zipf-s") {
      char* end = nullptr;
      options->spec.zipf_s = std::strtod(text, &end);
      if (end == text || *end != '\0') return false;
      continue;
    }

    // Take the numeric flags
    if (!parse_number(text, &value)) {
      std::fprintf(stderr, "bad number for %s: %s\n", flag.c_str(), text);
      return false;
    }
    if (flag == "--seed") options->seed = value;
    else if (flag == "--length") job.length = uint32_t(value);
    else if (flag == "--tuple-code") job.tuple_code = unsigned(value);
    else if (flag == "--key-bits") {
      if (value != 32 && value != 64) return false;
      job.key64 = value == 64;
    }
    else if (flag == "--bits") job.bits = unsigned(value);
    else if (flag == "--shift") job.shift = unsigned(value);
    else if (flag == "--hash-const") job.hash_const = value;
    else if (flag == "--in-addr") job.in_addr = value;
    else if (flag == "--out-addr") job.out_addr = value;
    else if (flag == "--meta-addr") job.meta_addr = value;
    else if (flag == "--bits-max") options->bits_max = unsigned(value);
    else if (flag == "--tag") job.tag = uint16_t(value);
    else if (flag == "--zipf-n") options->spec.zipf_n = unsigned(value);
    else if (flag == "--single-key") options->spec.single_key = value;
    else {
      std::fprintf(stderr, "unknown flag %s\n", flag.c_str());
      return false;
    }
  }
  return !options->folder.empty();
}

bool write_file(const std::string& path, const std::vector<uint8_t>& bytes) {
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

void append_le(std::vector<uint8_t>& bytes, uint64_t value, unsigned width) {
  for (unsigned i = 0; i < width; ++i) bytes.push_back(uint8_t(value >> (8 * i)));
}

std::vector<uint8_t> words_le(const std::vector<uint32_t>& words) {
  std::vector<uint8_t> bytes;
  bytes.reserve(words.size() * 4);
  for (uint32_t word : words) append_le(bytes, word, 4);
  return bytes;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse_options(argc, argv, &options)) {
    usage();
    return argc == 2 && std::string(argv[1]) == "--help" ? 0 : 2;
  }
  const lhj::Job& job = options.job;

  // Generate the input and run the model
  lhj::SparseMemory mem;
  if (job.tuple_code <= 3) lhj::fill_input(mem, job, options.seed, options.spec);
  lhj::Expected expected = lhj::run_model(job, mem, options.bits_max);

  // Read back the input table
  std::vector<uint8_t> input;
  if (job.tuple_code <= 3) {
    input.resize(size_t(job.in_bytes()));
    mem.read_block(job.in_addr, input.data(), input.size());
  }

  // Cut the output array out of the byte map
  std::vector<uint8_t> output;
  if (expected.status == lhj::kStatusOk) {
    const uint64_t out_addr = job.out_addr & lhj::kAddressMask;
    output.resize(size_t(job.in_bytes()));
    for (size_t i = 0; i < output.size(); ++i) {
      auto found = expected.bytes.find(out_addr + i);
      if (found == expected.bytes.end()) {
        std::fprintf(stderr, "byte map lacks output byte %zu\n", i);
        return 1;
      }
      output[i] = found->second;
    }
  }

  // Encode the byte map as runs
  std::vector<uint8_t> runs;
  for (auto it = expected.bytes.begin(); it != expected.bytes.end();) {
    uint64_t first = it->first;
    std::vector<uint8_t> data;
    while (it != expected.bytes.end() && it->first == first + data.size()) {
      data.push_back(it->second);
      ++it;
    }
    append_le(runs, first, 8);
    append_le(runs, data.size(), 8);
    runs.insert(runs.end(), data.begin(), data.end());
  }

  // Write the files
  const std::string& dir = options.folder;
  std::string summary = "status " + std::to_string(expected.status) + "\ncount " + std::to_string(expected.count) +
                        "\npartitions " + std::to_string(expected.counts.size()) + "\n";
  bool ok = write_file(dir + "/summary.txt", std::vector<uint8_t>(summary.begin(), summary.end())) &&
            write_file(dir + "/input.bin", input) &&
            write_file(dir + "/partitions.bin", words_le(expected.partition_of_tuple)) &&
            write_file(dir + "/counts.bin", words_le(expected.counts)) &&
            write_file(dir + "/ends.bin", words_le(expected.ends)) &&
            write_file(dir + "/output.bin", output) && write_file(dir + "/bytes.bin", runs);
  if (!ok) return 1;

  std::printf("status 0x%02x count %u partitions %zu bytes %zu\n", expected.status, expected.count,
              expected.counts.size(), expected.bytes.size());
  return 0;
}
