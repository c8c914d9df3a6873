// AXI4 and stream port images

#pragma once

#include <array>
#include <cstdint>

namespace qd {

constexpr int AXI_BYTES = 32;
constexpr int STREAM_BYTES = 64;

using Beat = std::array<uint8_t, AXI_BYTES>;
using StreamBeat = std::array<uint8_t, STREAM_BYTES>;

enum : uint8_t { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2 };
enum : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };

struct AxiAddr {
  bool valid = false;
  bool ready = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t lock = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
  uint8_t qos = 0;
  uint8_t region = 0;
};

struct AxiW {
  bool valid = false;
  bool ready = false;
  Beat data{};
  uint32_t strb = 0;
  bool last = false;
};

struct AxiB {
  bool valid = false;
  bool ready = false;
  uint8_t id = 0;
  uint8_t resp = 0;
};

struct AxiR {
  bool valid = false;
  bool ready = false;
  uint8_t id = 0;
  Beat data{};
  uint8_t resp = 0;
  bool last = false;
};

// One AXI4 interface, seen from either side
struct AxiPort {
  AxiAddr aw;
  AxiW w;
  AxiB b;
  AxiAddr ar;
  AxiR r;
};

struct StreamPort {
  bool valid = false;
  bool ready = false;
  StreamBeat data{};
  bool last = false;
  uint8_t bytes = 0;
};

}  // namespace qd
