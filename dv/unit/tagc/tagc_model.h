// Tag cache reference model and tag-line memory model

#ifndef TAGC_MODEL_H
#define TAGC_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace tagc {

constexpr int kNibbles = 128;
constexpr int kChunks = 32;
constexpr int kGranules = 4;
constexpr int kLineWords = 16;
constexpr int kLineBytes = 64;
constexpr int kSets = 128;
constexpr int kWays = 8;
constexpr int kRangeLsb = 16;
constexpr int kTagLineSpanLog2 = 11;

enum RangeOp { kRopNone = 0, kRopFlush = 1, kRopInvalidate = 2, kRopFlushInvalidate = 3 };

using Line = std::array<uint8_t, kNibbles>;

struct Config {
  uint32_t prot_base = 0;
  uint32_t prot_limit = 0;
  uint32_t carve_base = 0;

  uint64_t carve_start() const { return static_cast<uint64_t>(carve_base) << kRangeLsb; }
  uint64_t carve_end() const {
    return carve_start() + ((static_cast<uint64_t>(prot_limit - prot_base) << kRangeLsb) >> 5);
  }
  uint64_t tlines() const { return (static_cast<uint64_t>(prot_limit - prot_base) << kRangeLsb) >> kTagLineSpanLog2; }
  uint64_t line_address(uint64_t tline) const { return carve_start() + tline * kLineBytes; }

  // Tag lines whose covered data lies in [base, limit), as tag line numbers [first, last)
  void range_lines(uint32_t base, uint32_t limit, uint64_t& first, uint64_t& last) const {
    uint64_t lo = base > prot_base ? base : prot_base;
    uint64_t hi = limit < prot_limit ? limit : prot_limit;
    if (hi <= lo) {
      first = last = 0;
      return;
    }
    constexpr int kLinesPerUnit = 1 << (kRangeLsb - kTagLineSpanLog2);
    first = (lo - prot_base) * kLinesPerUnit;
    last = (hi - prot_base) * kLinesPerUnit;
  }
};

inline uint64_t mix64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

// Contents of the carve-out before any write, a fixed function of the seed and the tag line
inline uint8_t initial_tag(uint64_t salt, uint64_t tline, int nibble) {
  return static_cast<uint8_t>(mix64(salt ^ (tline << 8) ^ static_cast<uint64_t>(nibble)) & 0xf);
}

inline int popcount16(uint16_t x) { return __builtin_popcount(x); }

// Tag-line memory behind the tl_* port
class TagMemory {
 public:
  using Fail = std::function<void(const std::string&)>;
  using WriteCheck = std::function<void(uint64_t, const Line&)>;

  TagMemory(const Config& cfg, uint64_t salt, uint64_t seed) : cfg_(cfg), salt_(salt), rng_(seed) {}

  // Latency and backpressure
  int read_latency_min = 4;
  int read_latency_max = 20;
  int write_latency_min = 4;
  int write_latency_max = 20;
  double ready_chance = 0.7;
  double response_chance = 0.9;
  long stall_every = 0;
  long stall_length = 0;
  bool hold_write_responses = false;
  bool hold_reads = false;

  // Hold read data until this many reads are outstanding, then return them back to back until none is left
  size_t gather_reads = 0;

  Fail fail;
  WriteCheck on_write;
  std::function<bool(uint64_t)> known_line;

  long reads = 0;
  long writes = 0;
  long responses = 0;
  long dropped = 0;
  long read_while_write = 0;
  size_t most_reads = 0;

  const Line& line(uint64_t tline) {
    auto it = mem_.find(tline);
    if (it == mem_.end()) {
      Line fresh;
      for (int n = 0; n < kNibbles; n++) fresh[n] = initial_tag(salt_, tline, n);
      it = mem_.emplace(tline, fresh).first;
    }
    return it->second;
  }
  uint8_t nibble(uint64_t tline, int n) { return line(tline)[n]; }
  bool written(uint64_t tline) const { return written_.count(tline) != 0; }
  int pending_writes(uint64_t tline) const {
    auto it = pending_.find(tline);
    return it == pending_.end() ? 0 : it->second;
  }
  size_t reads_outstanding() const { return read_queue_.size(); }
  size_t writes_outstanding() const { return write_queue_.size(); }
  bool idle() const { return read_queue_.empty() && write_queue_.empty(); }

  // Ready for this cycle, drawn once per cycle
  bool draw_ready(long cycle) {
    if (stall_every > 0 && (cycle % stall_every) < stall_length) return false;
    return chance(ready_chance);
  }

  // A request taken at the port
  void request(long cycle, bool write, uint64_t address, const uint32_t* data) {
    if (address % kLineBytes != 0) report("tag-line access at 0x%llx is not 64-byte aligned", address);
    if (address < cfg_.carve_start() || address >= cfg_.carve_end()) {
      report("tag-line access at 0x%llx lies outside the carve-out", address);
      return;
    }
    uint64_t tline = (address - cfg_.carve_start()) / kLineBytes;
    if (known_line && !known_line(tline)) report("tag-line access to line %llu, which no lookup named", tline);
    if (write) {
      for (const Pending& pending : read_queue_) {
        if (pending.tline == tline) {
          report("tag-line write of line %llu while a read of it is outstanding", tline);
          break;
        }
      }
      Line value;
      for (int n = 0; n < kNibbles; n++) value[n] = (data[n / 8] >> (4 * (n % 8))) & 0xf;
      if (on_write) on_write(tline, value);
      mem_[tline] = value;
      written_.insert(tline);
      pending_[tline]++;
      long due = cycle + draw(write_latency_min, write_latency_max);
      if (!write_queue_.empty() && due < write_queue_.back().due) due = write_queue_.back().due;
      write_queue_.push_back({due, tline});
      writes++;
      write_log.push_back(tline);
    } else {
      for (int w = 0; w < kLineWords; w++) {
        if (data[w] != 0) {
          report("tag-line read of line %llu carries non-zero data", tline);
          break;
        }
      }
      if (pending_writes(tline) > 0) {
        read_while_write++;
        report("tag-line read of line %llu while its write waits for a response", tline);
      }
      long due = cycle + draw(read_latency_min, read_latency_max);
      if (!read_queue_.empty() && due < read_queue_.back().due) due = read_queue_.back().due;
      read_queue_.push_back({due, tline, line(tline)});
      if (read_queue_.size() > most_reads) most_reads = read_queue_.size();
      reads++;
      read_log.push_back(tline);
    }
  }

  // Read data offered this cycle, or nullptr
  const Line* offer_read(long cycle) {
    if (read_queue_.empty()) gathered_ = false;
    else if (read_queue_.size() >= gather_reads) gathered_ = true;
    offer_read_ = !hold_reads && gathered_ && read_queue_.front().due <= cycle && chance(response_chance);
    return offer_read_ ? &read_queue_.front().data : nullptr;
  }
  bool offer_write_response(long cycle) {
    offer_wrsp_ = !hold_write_responses && !write_queue_.empty() && write_queue_.front().due <= cycle &&
                  chance(response_chance);
    return offer_wrsp_;
  }
  uint64_t offered_read_line() const { return read_queue_.front().tline; }
  uint64_t offered_write_line() const { return write_queue_.front().tline; }

  // Transfers completed at the clock edge
  void read_taken() { read_queue_.pop_front(); }
  void write_response_taken() {
    uint64_t tline = write_queue_.front().tline;
    if (--pending_[tline] == 0) pending_.erase(tline);
    write_queue_.pop_front();
    responses++;
  }

  // Drop every outstanding read and write response, as the integrator does at a reset of the adapter
  void reset() {
    dropped += static_cast<long>(read_queue_.size() + write_queue_.size());
    read_queue_.clear();
    write_queue_.clear();
    pending_.clear();
    gathered_ = false;
  }

  std::vector<uint64_t> read_log;
  std::vector<uint64_t> write_log;

 private:
  struct Pending {
    long due;
    uint64_t tline;
    Line data;
  };
  struct Response {
    long due;
    uint64_t tline;
  };

  Config cfg_;
  uint64_t salt_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, Line> mem_;
  std::set<uint64_t> written_;
  std::map<uint64_t, int> pending_;
  std::deque<Pending> read_queue_;
  std::deque<Response> write_queue_;
  bool offer_read_ = false;
  bool offer_wrsp_ = false;
  bool gathered_ = false;

  bool chance(double p) { return p >= 1.0 || (p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p); }
  int draw(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void report(const char* fmt, unsigned long long value) {
    char text[200];
    std::snprintf(text, sizeof text, fmt, value);
    if (fail) fail(text);
  }
};

// One granule's tag in lookup order. A known tag is exact. An uncertain tag follows an invalidate that may or may not
// have dropped stores, and any value in its candidate mask is allowed until a lookup settles it.
struct Granule {
  uint8_t value = 0;
  bool known = true;
  uint16_t candidates = 0;
  uint16_t history = 0;
  bool damaged = false;
};

// What a lookup must return, fixed at its handshake
struct Expect {
  bool store = false;
  uint8_t gmask = 0;
  uint8_t value[kGranules] = {};
  bool known[kGranules] = {};
  uint16_t candidates[kGranules] = {};
  uint8_t damaged = 0;
  bool settles = false;
};

// Transaction-level model of the tag cache contract
class TagModel {
 public:
  TagModel(TagMemory& memory) : memory_(memory) {}

  Granule& granule(uint64_t tline, int nibble) { return line(tline)[nibble]; }
  bool touched(uint64_t tline) const { return lines_.count(tline) != 0; }
  std::vector<uint64_t> lines() const {
    std::vector<uint64_t> out;
    for (auto& entry : lines_) out.push_back(entry.first);
    return out;
  }

  // A lookup at its handshake, in handshake order
  Expect lookup(uint64_t tline, int chunk, bool store, uint8_t gmask, uint16_t stag) {
    Expect expect;
    expect.store = store;
    expect.gmask = gmask;
    auto& tags = line(tline);
    for (int g = 0; g < kGranules; g++) {
      Granule& granule = tags[chunk * kGranules + g];
      if (granule.damaged) expect.damaged |= 1 << g;
    }
    expect.settles = !invalidate_open_ || !in_range(tline);
    for (int g = 0; g < kGranules; g++) {
      Granule& granule = tags[chunk * kGranules + g];
      expect.value[g] = granule.value;
      expect.known[g] = granule.known;
      expect.candidates[g] = granule.candidates;
    }
    if (!store) return expect;
    for (int g = 0; g < kGranules; g++) {
      if (!((gmask >> g) & 1)) continue;
      Granule& granule = tags[chunk * kGranules + g];
      uint8_t tag = (stag >> (4 * g)) & 0xf;
      if (invalidate_open_ && in_range(tline)) {
        // The invalidate may drop this store or keep it
        uint16_t before = granule.known ? static_cast<uint16_t>(1u << granule.value) : granule.candidates;
        granule.candidates = before | granule.history | static_cast<uint16_t>(1u << tag) |
                             static_cast<uint16_t>(1u << memory_.nibble(tline, chunk * kGranules + g));
        granule.known = false;
      } else {
        granule.known = true;
      }
      granule.value = tag;
      granule.history |= 1u << tag;
      granule.damaged = false;
    }
    return expect;
  }

  // Settle an uncertain granule from a lookup's result
  void settle(uint64_t tline, int nibble, uint8_t value) {
    Granule& granule = line(tline)[nibble];
    if (granule.known) return;
    granule.known = true;
    granule.value = value;
  }

  // A range operation at its handshake
  void range_start(int op, uint64_t first, uint64_t last) {
    range_first_ = first;
    range_last_ = last;
    invalidate_open_ = op == kRopInvalidate;
    if (!invalidate_open_) return;
    for (auto& entry : lines_) {
      if (!in_range(entry.first)) continue;
      for (int n = 0; n < kNibbles; n++) {
        Granule& granule = entry.second[n];
        uint8_t stored = memory_.nibble(entry.first, n);
        // An evicted copy still on its way to the memory may hold any older stored tag
        uint16_t only = static_cast<uint16_t>(1u << granule.value);
        if (granule.known && granule.value == stored && (granule.history | only) == only) continue;
        uint16_t before = granule.known ? static_cast<uint16_t>(1u << granule.value) : granule.candidates;
        granule.candidates = before | granule.history | static_cast<uint16_t>(1u << stored);
        granule.known = false;
      }
    }
  }
  void range_end() { invalidate_open_ = false; }

  // With no traffic and nothing in flight, an invalidate leaves exactly the memory's tags
  void drop_to_memory(uint64_t first, uint64_t last) {
    for (auto& entry : lines_) {
      if (entry.first < first || entry.first >= last) continue;
      for (int n = 0; n < kNibbles; n++) {
        Granule& granule = entry.second[n];
        if (granule.damaged) continue;
        granule.value = memory_.nibble(entry.first, n);
        granule.known = true;
      }
    }
  }

  // A double error in a dirty word damages its granules until a tag is stored to each
  void damage(uint64_t tline, int first, int count) {
    for (int n = first; n < first + count; n++) line(tline)[n].damaged = true;
  }

  // Granules whose cached tags were lost, which fall back to the memory's tags
  void lose(uint64_t tline, int first, int count) {
    for (int n = first; n < first + count; n++) {
      Granule& granule = line(tline)[n];
      granule.damaged = false;
      granule.known = true;
      granule.value = memory_.nibble(tline, n);
      granule.history |= 1u << granule.value;
    }
  }

  // A reset of the adapter loses every tag that the memory does not hold
  void reset_to_memory() {
    invalidate_open_ = false;
    for (auto& entry : lines_) {
      for (int n = 0; n < kNibbles; n++) {
        Granule& granule = entry.second[n];
        granule.value = memory_.nibble(entry.first, n);
        granule.known = true;
        granule.damaged = false;
        granule.history = 1u << granule.value;
      }
    }
  }

  // After an exact comparison with the memory, older values may no longer be written
  void synchronize() {
    for (auto& entry : lines_)
      for (auto& granule : entry.second)
        if (granule.known) granule.history = 1u << granule.value;
  }

  // Whether a written tag is one that the granule has held
  bool may_write(uint64_t tline, int nibble, uint8_t value) {
    Granule& granule = line(tline)[nibble];
    uint16_t allowed = granule.history | (1u << memory_.nibble(tline, nibble));
    if (granule.known) allowed |= 1u << granule.value;
    else allowed |= granule.candidates;
    return (allowed >> value) & 1;
  }

 private:
  TagMemory& memory_;
  std::map<uint64_t, std::array<Granule, kNibbles>> lines_;
  bool invalidate_open_ = false;
  uint64_t range_first_ = 0;
  uint64_t range_last_ = 0;

  bool in_range(uint64_t tline) const { return tline >= range_first_ && tline < range_last_; }

  std::array<Granule, kNibbles>& line(uint64_t tline) {
    auto it = lines_.find(tline);
    if (it == lines_.end()) {
      std::array<Granule, kNibbles> fresh;
      for (int n = 0; n < kNibbles; n++) {
        fresh[n].value = memory_.nibble(tline, n);
        fresh[n].history = 1u << fresh[n].value;
      }
      it = lines_.emplace(tline, fresh).first;
    }
    return it->second;
  }
};

}  // namespace tagc

#endif
