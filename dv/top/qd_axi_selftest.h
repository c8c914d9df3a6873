// Checks of the AXI and stream models without the adapter

#pragma once

#include "qd_tests_axi.h"

namespace qd {

// Beat addresses, lanes and line requests worked by hand from the AXI4 rules
inline bool check_axi_arithmetic() {
  bool ok = true;
  auto expect = [&](bool good, const char* what) {
    if (!good) printf("  AXI arithmetic: %s is wrong\n", what);
    ok = ok && good;
  };

  // WRAP of four 4-byte beats from 0x38 wraps in the 16-byte window at 0x30
  Burst wrap{0, 0x38, 3, 2, BURST_WRAP};
  expect(beat_addr(wrap, 0) == 0x38 && beat_addr(wrap, 1) == 0x3c && beat_addr(wrap, 2) == 0x30 &&
             beat_addr(wrap, 3) == 0x34,
         "WRAP beat addresses");
  expect(beat_lanes(wrap, 0) == 0x0f000000u && beat_lanes(wrap, 2) == 0x000f0000u, "WRAP lanes");

  // Unaligned INCR of 4-byte beats from 0x1003: the first beat has one lane
  Burst incr{0, 0x1003, 2, 2, BURST_INCR};
  expect(beat_addr(incr, 0) == 0x1003 && beat_addr(incr, 1) == 0x1004 && beat_addr(incr, 2) == 0x1008,
         "unaligned INCR beat addresses");
  expect(beat_lanes(incr, 0) == 0x8u && beat_lanes(incr, 1) == 0xf0u && beat_lanes(incr, 2) == 0xf00u,
         "unaligned INCR lanes");

  // FIXED beats stay at the start address, each its own line request
  Burst fixed{0, 0x2005, 3, 1, BURST_FIXED};
  expect(beat_addr(fixed, 3) == 0x2005 && beat_lanes(fixed, 3) == 0x20u, "FIXED address and lane");
  expect(run_starts(fixed) == std::vector<int>({0, 1, 2, 3}), "FIXED line requests");

  // A 128-byte WRAP window starting at byte 32 of a line visits that line twice
  Burst twice{0, 0x1020, 3, 5, BURST_WRAP};
  expect(run_starts(twice) == std::vector<int>({0, 1, 3}), "WRAP line requests");

  // INCR of 128 full beats over a 4 KB page makes 64 line requests
  Burst page{0, 0x5000, 127, 5, BURST_INCR};
  expect(run_starts(page).size() == 64 && unsupported(page).empty(), "INCR of a full page");

  // Bursts the port does not support
  expect(!unsupported(Burst{0, 0x5fe0, 1, 5, BURST_INCR}).empty(), "4 KB crossing");
  expect(!unsupported(Burst{0, 0x5000, 2, 5, BURST_WRAP}).empty(), "WRAP of three beats");
  expect(!unsupported(Burst{0, 0x5002, 3, 2, BURST_WRAP}).empty(), "unaligned WRAP");
  expect(!unsupported(Burst{0, 0x5000, 0, 6, BURST_INCR}).empty(), "AxSIZE 6");
  expect(!unsupported(Burst{0, 0x5000, 0, 5, 3}).empty(), "AxBURST 3");
  expect(unsupported(Burst{0, 0x5003, 255, 0, BURST_FIXED}).empty(), "FIXED of 256 beats");

  // Write line requests carry the touched and strobed bytes, zero elsewhere
  AxiRef ref;
  AxiTxn t;
  t.write = true;
  t.burst = Burst{7, 0x103e, 2, 1, BURST_INCR};
  for (int beat = 0; beat < 3; ++beat) {
    Beat data;
    for (int i = 0; i < AXI_BYTES; ++i) data[size_t(i)] = uint8_t(16 * beat + i);
    t.data.push_back(data);
    t.strb.push_back(0xffffffffu);
  }
  t.strb[2] = 0x5u;
  prepare(t, ref);
  expect(t.requests.size() == 2, "line requests of a write across a line end");
  if (t.requests.size() == 2) {
    expect(t.requests[0].laddr == 0x40 && t.requests[0].mask == (3ull << 62) && t.requests[0].data[62] == 30 &&
               t.requests[0].data[0] == 0,
           "first line request");
    expect(t.requests[1].laddr == 0x41 && t.requests[1].mask == 7ull && t.requests[1].data[0] == 16 &&
               t.requests[1].data[2] == 34 && t.requests[1].data[3] == 0,
           "second line request, with a strobe outside the beat's lanes ignored");
  }
  expect(ref.image.read(0x103e) == 30 && ref.image.read(0x1040) == 16 && ref.image.read(0x1042) == 34 &&
             ref.image.read(0x1043) == initial_axi_byte(0, 0x1043),
         "reference image after the write");
  return ok;
}

}  // namespace qd
