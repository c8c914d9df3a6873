// Tag carve-out memory on the tag-line port

#pragma once

#include <array>
#include <deque>
#include <map>

#include "qd_agents.h"

namespace qd {

using TagLine = std::array<uint8_t, 64>;

inline uint8_t nibble_of(const TagLine& line, int n) { return uint8_t((line[n >> 1] >> (4 * (n & 1))) & 0xf); }

inline void set_nibble(TagLine& line, int n, uint8_t value) {
  int shift = 4 * (n & 1);
  line[n >> 1] = uint8_t((line[n >> 1] & ~(0xf << shift)) | ((value & 0xf) << shift));
}

// Initial carve-out content, a hash of the tag-line address
inline TagLine initial_tag_line(uint64_t addr) {
  TagLine line{};
  for (int i = 0; i < 8; ++i) {
    uint64_t word = mix64((addr >> 6) * 8 + i + 0x7a9ull);
    for (int b = 0; b < 8; ++b) line[8 * i + b] = uint8_t(word >> (8 * b));
  }
  return line;
}

inline void words_to_line(const uint32_t* words, TagLine& line) { memcpy(line.data(), words, 64); }
inline void line_to_words(const TagLine& line, uint32_t* words) { memcpy(words, line.data(), 64); }

class TagMem {
 public:
  struct Read {
    uint64_t due, addr;
    TagLine data;
  };
  struct Write {
    uint64_t due, addr;
  };

  uint64_t carve_base = 0, carve_size = 0;
  int lat_min = 40, lat_max = 40;
  double req_ready = 1.0;
  bool stall = false;
  std::map<uint64_t, TagLine> lines;
  std::deque<Read> reads_out;
  std::deque<Write> writes_out;
  std::map<uint64_t, int> unanswered;
  uint64_t reads = 0, writes = 0, dropped = 0, max_reads_out = 0;
  Report error;
  std::function<void(uint64_t addr, bool write, uint64_t now)> on_request;
  std::function<TagLine(uint64_t)> initial = initial_tag_line;

  TagLine& at(uint64_t addr) {
    auto found = lines.find(addr);
    if (found != lines.end()) return found->second;
    return lines[addr] = initial(addr);
  }

  TagLine peek(uint64_t addr) const {
    auto found = lines.find(addr);
    return found != lines.end() ? found->second : initial(addr);
  }

  void drive(TagLinePort& p, uint64_t now, Rng& rng) {
    p.req_ready = !stall && rng.chance(req_ready);
    p.rdata_valid = !reads_out.empty() && reads_out.front().due <= now;
    if (p.rdata_valid) line_to_words(reads_out.front().data, p.rdata);
    p.wrsp_valid = !writes_out.empty() && writes_out.front().due <= now;
  }

  void sample(const TagLinePort& p, uint64_t now, Rng& rng) {
    // Hold checks of a waiting request
    if (waiting_ && (!p.req_valid || p.req_write != held_.req_write || p.req_addr != held_.req_addr ||
                     (p.req_write && memcmp(p.req_data, held_.req_data, 64) != 0)))
      fail("tl_req changed or dropped before it was taken");
    waiting_ = p.req_valid && !p.req_ready;
    if (waiting_) held_ = p;

    if (p.req_valid && p.req_ready) accept(p, now, rng);

    if (p.rdata_valid) {
      if (!p.rdata_ready) fail("tl_rdata_ready low while the adapter is out of reset");
      else reads_out.pop_front();
    }
    if (p.wrsp_valid) {
      if (!p.wrsp_ready) {
        fail("tl_wrsp_ready low while the adapter is out of reset");
      } else {
        if (--unanswered[writes_out.front().addr] == 0) unanswered.erase(writes_out.front().addr);
        writes_out.pop_front();
      }
    }
  }

  // Drop what is outstanding, as the home's reset requires of the memory
  void reset() {
    dropped += reads_out.size() + writes_out.size();
    reads_out.clear();
    writes_out.clear();
    unanswered.clear();
    waiting_ = false;
  }

  bool idle() const { return reads_out.empty() && writes_out.empty(); }

 private:
  bool waiting_ = false;
  TagLinePort held_;

  void fail(const std::string& text) {
    if (error) error("tag-line memory: " + text);
  }

  uint64_t due(uint64_t now, Rng& rng, uint64_t last) {
    uint64_t at = now + uint64_t(lat_min) + rng.below(uint64_t(lat_max - lat_min + 1));
    return std::max(at, last);
  }

  void accept(const TagLinePort& p, uint64_t now, Rng& rng) {
    uint64_t addr = p.req_addr;
    char text[160];
    if (addr & 63) {
      snprintf(text, sizeof text, "%s of 0x%llx is not 64-byte aligned", p.req_write ? "write" : "read",
               (unsigned long long)addr);
      fail(text);
    }
    if (addr < carve_base || addr >= carve_base + carve_size) {
      snprintf(text, sizeof text, "%s of 0x%llx outside the carve-out 0x%llx to 0x%llx", p.req_write ? "write" : "read",
               (unsigned long long)addr, (unsigned long long)carve_base, (unsigned long long)(carve_base + carve_size));
      fail(text);
    }
    addr &= ~uint64_t(63);
    if (on_request) on_request(addr, p.req_write, now);
    if (p.req_write) {
      ++writes;
      words_to_line(p.req_data, at(addr));
      ++unanswered[addr];
      writes_out.push_back({due(now, rng, writes_out.empty() ? 0 : writes_out.back().due), addr});
    } else {
      ++reads;
      static const uint32_t zero[16] = {};
      if (memcmp(p.req_data, zero, sizeof zero) != 0) {
        snprintf(text, sizeof text, "read of 0x%llx carries non-zero tl_req_data", (unsigned long long)addr);
        fail(text);
      }
      if (unanswered.count(addr)) {
        snprintf(text, sizeof text, "read of 0x%llx while its write waits for its response", (unsigned long long)addr);
        fail(text);
      }
      reads_out.push_back({due(now, rng, reads_out.empty() ? 0 : reads_out.back().due), addr, at(addr)});
      max_reads_out = std::max<uint64_t>(max_reads_out, reads_out.size());
    }
  }
};

}  // namespace qd
