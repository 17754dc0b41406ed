// Engine stimulus

#include "bp_stim.h"

#include <algorithm>
#include <cmath>

namespace bp {

namespace {

// Both halves of the mix are invertible, so distinct indices give distinct keys
uint64_t mix64(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7FB5D329728EA185ull;
  x ^= x >> 27;
  x *= 0x81DADEF4BC2DD44Dull;
  x ^= x >> 33;
  return x;
}

uint32_t mix32(uint32_t x) {
  x ^= x >> 16;
  x *= 0x7FEB352Du;
  x ^= x >> 15;
  x *= 0x846CA68Bu;
  x ^= x >> 16;
  return x;
}

void fill_random(lhj::Rng& rng, uint8_t* data, size_t size) {
  for (size_t i = 0; i < size; ++i) data[i] = uint8_t(rng.next());
}

}  // namespace

uint64_t key_at(uint64_t index, uint64_t salt, bool key64) {
  if (key64) return mix64(index + (salt << 40));
  return mix32(uint32_t(index + (salt << 24)));
}

void set_key(Bytes& tuple, uint64_t key, bool key64) {
  const unsigned bytes = key64 ? 8 : 4;
  for (unsigned i = 0; i < bytes; ++i) tuple[i] = uint8_t(key >> (8 * i));
}

std::vector<Bytes> make_tuples(lhj::Rng& rng, uint32_t count, unsigned code, bool key64, const KeySpec& keys) {
  const unsigned size = 8u << code;
  std::vector<double> cdf;
  if (keys.kind == Keys::Zipf) cdf = lhj::zipf_cdf(keys.distinct, keys.zipf_s);
  std::vector<Bytes> tuples(count, Bytes(size));
  for (uint32_t i = 0; i < count; ++i) {
    Bytes& tuple = tuples[i];
    fill_random(rng, tuple.data(), size);

    // Pick the key index
    uint64_t index = i;
    switch (keys.kind) {
      case Keys::Unique:
        break;
      case Keys::Disjoint:
        index = i + (1ull << 22);
        break;
      case Keys::Duplicates:
        index = rng.below(keys.distinct);
        break;
      case Keys::Zipf:
        index = lhj::zipf_rank(cdf, rng.unit());
        break;
      case Keys::Hot:
        index = keys.hot_index;
        break;
    }
    set_key(tuple, key_at(index, keys.salt, key64), key64);

    // Number the tuple after its key, where it has room, so every tuple is distinct
    const unsigned key_bytes = key64 ? 8 : 4;
    if (size >= key_bytes + 4)
      for (unsigned b = 0; b < 4; ++b) tuple[key_bytes + b] = uint8_t(i >> (8 * b));
  }
  return tuples;
}

std::vector<Bytes> probe_from(lhj::Rng& rng, const std::vector<Bytes>& build, uint32_t count, unsigned code,
                              bool key64) {
  const unsigned size = 8u << code;
  const unsigned key_bytes = key64 ? 8 : 4;
  std::vector<Bytes> tuples(count, Bytes(size));
  for (uint32_t i = 0; i < count; ++i) {
    fill_random(rng, tuples[i].data(), size);
    if (!build.empty()) {
      const Bytes& source = build[rng.below(build.size())];
      std::copy(source.begin(), source.begin() + key_bytes, tuples[i].begin());
    }
  }
  return tuples;
}

uint64_t Arena::take(uint64_t bytes, uint64_t align) {
  next_ += 4096 * rng_.below(4);
  next_ = (next_ + align - 1) / align * align;
  const uint64_t addr = next_;
  next_ += (bytes + 4095) / 4096 * 4096 + 4096;
  return addr;
}

void place_side(lhj::SparseMemory& memory, lhj::Rng& rng, Arena& arena, Side& side, unsigned tuple_bytes) {
  const uint32_t count = uint32_t(side.tuples.size());

  // Store a dense array at any byte offset
  if (!side.chain) {
    const uint64_t base = arena.take(uint64_t(count) * tuple_bytes + 4096);
    side.addr = base + side.offset;
    for (uint32_t i = 0; i < count; ++i)
      memory.write_block(side.addr + uint64_t(i) * tuple_bytes, side.tuples[i].data(), tuple_bytes);
    return;
  }

  // Cut the tuples into pages
  const ChainSpec& spec = side.chain_spec;
  const uint64_t page_bytes = 4096ull << spec.size_code;
  const uint32_t capacity = uint32_t((page_bytes - 64) / tuple_bytes);
  side.pages.clear();
  for (uint32_t first = 0; first < count || side.pages.empty();) {
    uint32_t fill = std::min(capacity, count - first);
    if (spec.partial && fill > 1) fill = 1 + uint32_t(rng.below(fill));
    side.pages.push_back({0, spec.size_code, fill, first});
    first += fill;
    if (count == 0) break;
  }

  // Place the pages out of address order
  for (auto& page : side.pages) page.addr = arena.take(page_bytes);
  std::vector<uint64_t> addresses;
  for (const auto& page : side.pages) addresses.push_back(page.addr);
  for (size_t i = addresses.size(); i > 1; --i) std::swap(addresses[i - 1], addresses[rng.below(i)]);
  for (size_t i = 0; i < side.pages.size(); ++i) side.pages[i].addr = addresses[i];
  side.addr = side.pages.front().addr;

  // Write headers and bodies
  side.bad_header = 0;
  for (size_t p = 0; p < side.pages.size(); ++p) {
    const Page& page = side.pages[p];
    const bool last = p + 1 == side.pages.size();
    uint64_t next = last ? 0x00DE'AD00'0000ull : side.pages[p + 1].addr;
    uint32_t header_count = page.count;
    unsigned flags = last ? 1 : 0;
    unsigned code = page.size_code;
    if (spec.fault != ChainFault::None && p == spec.fault_page) {
      side.bad_header = page.addr;
      switch (spec.fault) {
        case ChainFault::ZeroCount: header_count = 0; break;
        case ChainFault::OverCount: header_count = capacity + 1; break;
        case ChainFault::SizeCode: code = 5 + unsigned(rng.below(3)); break;
        case ChainFault::EarlyLast: flags = 1; break;
        case ChainFault::NextUnaligned: next += 64 << rng.below(6); break;
        case ChainFault::NextPastEnd: next = 1ull << 48; break;
        case ChainFault::None: break;
      }
    }
    uint8_t header[64];
    fill_random(rng, header, sizeof header);
    for (unsigned b = 0; b < 8; ++b) header[b] = uint8_t(next >> (8 * b));
    for (unsigned b = 0; b < 4; ++b) header[8 + b] = uint8_t(header_count >> (8 * b));
    header[14] = uint8_t(flags);
    header[15] = uint8_t(code);
    memory.write_block(page.addr, header, sizeof header);
    for (uint32_t j = 0; j < page.count; ++j)
      memory.write_block(page.addr + 64 + uint64_t(j) * tuple_bytes, side.tuples[page.first + j].data(), tuple_bytes);
  }
}

}  // namespace bp
