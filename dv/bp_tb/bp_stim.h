// Engine stimulus

#pragma once

#include <cstdint>
#include <vector>

#include "lhj_bp_model.h"
#include "lhj_model.h"
#include "lhj_stim.h"

namespace bp {

using lhj_bp::Bytes;

enum class Keys { Unique, Duplicates, Zipf, Hot, Disjoint };

// Key sets are drawn from a bijective mix of an index, so that two sides that
// use the same salt share keys and a side with another salt shares none
struct KeySpec {
  Keys kind = Keys::Unique;
  uint64_t salt = 0;
  // Distinct keys that Duplicates draws from, and Zipf ranks
  uint32_t distinct = 64;
  double zipf_s = 1.0;
  uint64_t hot_index = 0;
};

uint64_t key_at(uint64_t index, uint64_t salt, bool key64);

// Tuples of one side, each code-sized, with the key in its first bytes
std::vector<Bytes> make_tuples(lhj::Rng& rng, uint32_t count, unsigned code, bool key64, const KeySpec& keys);

// Probe tuples whose keys are drawn from the keys of another table
std::vector<Bytes> probe_from(lhj::Rng& rng, const std::vector<Bytes>& build, uint32_t count, unsigned code,
                              bool key64);

void set_key(Bytes& tuple, uint64_t key, bool key64);

struct Page {
  uint64_t addr = 0;
  unsigned size_code = 0;
  uint32_t count = 0;
  uint32_t first = 0;
};

// Fault placed in one header of a chain
enum class ChainFault { None, ZeroCount, OverCount, SizeCode, EarlyLast, NextUnaligned, NextPastEnd };

struct ChainSpec {
  unsigned size_code = 0;
  // Fill each page to a random count instead of to its capacity
  bool partial = false;
  ChainFault fault = ChainFault::None;
  // Page of the chain whose header carries the fault
  unsigned fault_page = 0;
};

// Address allocator over a sparse memory, 4 KB granules with random gaps
class Arena {
 public:
  Arena(lhj::Rng& rng, uint64_t base) : rng_(rng), next_(base) {}
  uint64_t take(uint64_t bytes, uint64_t align = 4096);
  uint64_t next() const { return next_; }

 private:
  lhj::Rng& rng_;
  uint64_t next_;
};

struct Side {
  std::vector<Bytes> tuples;
  bool chain = false;
  ChainSpec chain_spec;
  uint64_t addr = 0;
  // Offset of a dense array from its 4 KB granule
  uint64_t offset = 0;
  std::vector<Page> pages;
  // Header whose last beat ends the job with CHAIN_ERROR, or zero
  uint64_t bad_header = 0;
};

// Store a side in memory as a dense array or a page chain and fill in its address
void place_side(lhj::SparseMemory& memory, lhj::Rng& rng, Arena& arena, Side& side, unsigned tuple_bytes);

}  // namespace bp
