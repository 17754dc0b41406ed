// Reference model dump tool

#include <cstdio>
#include <string>
#include <vector>

#include "lhj_dump.h"
#include "lhj_model.h"
#include "lhj_stim.h"

namespace {

using lhj_dump::Bytes;

struct Options {
  lhj::Job job;
  lhj::StimSpec spec;
  uint64_t seed = 1;
  unsigned bits_max = 12;
  std::string folder;
};

const char kUsage[] =
    "usage: lhj_model_dump --dir FOLDER [--seed N] [--length N] [--tuple-code 0..7]\n"
    "         [--key-bits 32|64] [--mode radix|hash] [--bits N] [--shift N] [--hash-const N]\n"
    "         [--in-addr A] [--out-addr A] [--meta-addr A] [--bits-max N] [--tag N]\n"
    "         [--dist uniform|zipf|single|sequential] [--zipf-s S] [--zipf-n N]\n"
    "         [--single-key K] [--shift-ranks]\n";

// Take one flag and its value
bool take_flag(Options& options, const std::string& flag, const char* text) {
  lhj::Job& job = options.job;
  if (flag == "--shift-ranks") {
    options.spec.shift_ranks = true;
    return true;
  }
  const std::string word = text;

  // Take the flags with words or reals
  if (flag == "--mode") return lhj_dump::choose(word, {{"radix", false}, {"hash", true}}, &job.hash_mode);
  if (flag == "--dist")
    return lhj_dump::choose(word,
                            {{"uniform", lhj::KeyDist::Uniform},
                             {"zipf", lhj::KeyDist::Zipf},
                             {"single", lhj::KeyDist::Single},
                             {"sequential", lhj::KeyDist::Sequential}},
                            &options.spec.dist);
  if (flag == "--zipf-s") return lhj_dump::parse_real(text, &options.spec.zipf_s);

  // Take the numeric flags
  uint64_t value = 0;
  if (!lhj_dump::parse_number(text, &value)) return false;
  bool ok = true;
  if (lhj_dump::take_function_flag(flag, value, job, &ok)) return ok;
  if (flag == "--seed") options.seed = value;
  else if (flag == "--length") job.length = uint32_t(value);
  else if (flag == "--tuple-code") job.tuple_code = unsigned(value);
  else if (flag == "--in-addr") job.in_addr = value;
  else if (flag == "--out-addr") job.out_addr = value;
  else if (flag == "--meta-addr") job.meta_addr = value;
  else if (flag == "--bits-max") options.bits_max = unsigned(value);
  else if (flag == "--tag") job.tag = uint16_t(value);
  else if (flag == "--zipf-n") options.spec.zipf_n = unsigned(value);
  else if (flag == "--single-key") options.spec.single_key = value;
  else return false;
  return true;
}

Bytes words_le(const std::vector<uint32_t>& words) {
  Bytes bytes;
  bytes.reserve(words.size() * 4);
  for (uint32_t word : words) lhj_dump::append_le(bytes, word, 4);
  return bytes;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  const auto take = [&](const std::string& flag, const char* text) { return take_flag(options, flag, text); };
  if (!lhj_dump::parse_flags(argc, argv, {"--shift-ranks"}, &options.folder, take))
    return lhj_dump::usage_exit(argc, argv, kUsage);
  const lhj::Job& job = options.job;

  // Generate the input and run the model
  lhj::SparseMemory mem;
  if (job.tuple_code <= 3) lhj::fill_input(mem, job, options.seed, options.spec);
  lhj::Expected expected = lhj::run_model(job, mem, options.bits_max);

  // Read back the input table
  Bytes input;
  if (job.tuple_code <= 3) {
    input.resize(size_t(job.in_bytes()));
    mem.read_block(job.in_addr, input.data(), input.size());
  }

  // Cut the output array out of the byte map
  Bytes output;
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
  Bytes runs;
  for (auto it = expected.bytes.begin(); it != expected.bytes.end();) {
    const uint64_t first = it->first;
    Bytes data;
    while (it != expected.bytes.end() && it->first == first + data.size()) {
      data.push_back(it->second);
      ++it;
    }
    lhj_dump::append_run(runs, first, data.data(), data.size());
  }

  // Write the files
  const std::string summary = "status " + std::to_string(expected.status) + "\ncount " +
                              std::to_string(expected.count) + "\npartitions " +
                              std::to_string(expected.counts.size()) + "\n";
  const bool ok = lhj_dump::write_files(options.folder, {{"summary.txt", lhj_dump::text_bytes(summary)},
                                                         {"input.bin", input},
                                                         {"partitions.bin", words_le(expected.partition_of_tuple)},
                                                         {"counts.bin", words_le(expected.counts)},
                                                         {"ends.bin", words_le(expected.ends)},
                                                         {"output.bin", output},
                                                         {"bytes.bin", runs}});
  if (!ok) return 1;

  std::printf("status 0x%02x count %u partitions %zu bytes %zu\n", expected.status, expected.count,
              expected.counts.size(), expected.bytes.size());
  return 0;
}
