// Checks of the AXI and stream models without the adapter

#pragma once

#include "qd_ideal.h"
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

// Faults fed straight into the scoreboards, each of which must be reported
inline bool check_axi_faults() {
  IdealDut dut;
  Bench b(dut, 1);
  b.max_errors = 1000;
  b.rst[HOST] = b.rst[HOME] = false;
  AxiUnit axi(b);
  StreamUnit st(b);
  bool ok = true;
  auto caught = [&](const char* what, std::function<void()> fault) {
    int before = b.errors;
    fault();
    bool seen = b.errors > before;
    printf("  %s: %s\n", what, seen ? "reported" : "NOT REPORTED");
    ok = ok && seen;
  };
  uint64_t base = AXI_WINDOW[HOME];
  AxiManager& host = axi.manager[HOST];

  // Take a read at the subordinate port
  auto take_read = [&](Burst bu) -> AxiTxn {
    axi.issue(HOST, make_txn(b.rng, false, bu));
    AxiTxn t = host.ar_queue.front();
    AxiPort p;
    p.ar.valid = p.ar.ready = true;
    host.sample(p, b);
    return t;
  };
  auto r_beat = [&](uint8_t id, const Beat& data, bool last, uint8_t resp = RESP_OKAY) {
    AxiPort p;
    p.r.valid = p.r.ready = true;
    p.r.id = id;
    p.r.data = data;
    p.r.last = last;
    p.r.resp = resp;
    host.sample(p, b);
  };

  AxiTxn t = take_read(Burst{1, base, 1, 5, BURST_INCR});
  caught("R data with one byte changed", [&] {
    Beat wrong = t.expect[0];
    wrong[5] ^= 0x10;
    r_beat(1, wrong, false);
  });
  caught("RLAST missing on the last beat", [&] { r_beat(1, t.expect[1], false); });

  AxiTxn first = take_read(Burst{2, base + 0x1000, 3, 5, BURST_INCR});
  AxiTxn second = take_read(Burst{3, base + 0x2000, 3, 5, BURST_INCR});
  caught("R beats of one line request split by another ID", [&] {
    r_beat(2, first.expect[0], false);
    r_beat(3, second.expect[0], false);
  });
  caught("RRESP other than the reference's", [&] { r_beat(2, first.expect[1], false, RESP_SLVERR); });

  // Writes at the subordinate port and their line transactions at the far manager port
  AxiTxn w = make_txn(b.rng, true, Burst{4, base + 0x3010, 0, 4, BURST_INCR}, 0);
  axi.issue(HOST, w);
  AxiPort aw;
  aw.aw.valid = aw.aw.ready = true;
  host.sample(aw, b);
  AxiMemory& far = axi.memory[HOME];
  caught("manager-port write that is not a line transaction", [&] {
    AxiPort m;
    m.aw.valid = m.aw.ready = true;
    m.aw.id = 4;
    m.aw.addr = base + 0x3010;
    m.aw.len = 0;
    m.aw.size = 4;
    m.aw.burst = BURST_INCR;
    m.w.valid = m.w.ready = m.w.last = true;
    far.sample(m, b);
  });
  AxiTxn w2 = make_txn(b.rng, true, Burst{5, base + 0x4000, 1, 5, BURST_INCR}, 0);
  axi.issue(HOST, w2);
  host.sample(aw, b);
  caught("manager-port write strobes that differ from the line request", [&] {
    AxiPort m;
    m.aw.valid = m.aw.ready = true;
    m.aw.id = 5;
    m.aw.addr = base + 0x4000;
    m.aw.len = 1;
    m.aw.size = 5;
    m.aw.burst = BURST_INCR;
    m.w.valid = m.w.ready = true;
    m.w.data = w2.data[0];
    m.w.strb = 0x7fffffffu;
    far.sample(m, b);
  });
  caught("manager-port read of a line no request asked for", [&] {
    AxiPort m;
    m.ar.valid = m.ar.ready = true;
    m.ar.id = 9;
    m.ar.addr = base + 0x9000;
    m.ar.len = 1;
    m.ar.size = 5;
    m.ar.burst = BURST_INCR;
    far.sample(m, b);
  });

  // Stream beats delivered wrong
  DieIo io[2];
  st.send(HOST, std::vector<uint8_t>(100, 0x5a));
  st.drive(io, 0);
  io[HOST].st_in.ready = true;
  st.sample(io, 0);
  StreamPort out = io[HOST].st_in;
  out.bytes = 64;
  caught("stream beat with one byte changed", [&] {
    DieIo deliver[2];
    deliver[HOME].st_out = out;
    deliver[HOME].st_out.data[3] ^= 1;
    deliver[HOME].st_out.valid = deliver[HOME].st_out.ready = true;
    st.sample(deliver, 1);
  });
  caught("stream abort beat without a link reset", [&] {
    DieIo deliver[2];
    deliver[HOME].st_out.valid = deliver[HOME].st_out.ready = true;
    deliver[HOME].st_out.last = true;
    deliver[HOME].st_out.bytes = 0;
    st.sample(deliver, 2);
  });
  return ok;
}

// Reopening after a link reset: AR against the older reads and AW against the older writes, each reported on its
// own, and the crossings that the reopening rule allows left alone
inline bool check_axi_reopen() {
  bool ok = true;
  auto run_case = [&](const char* what, bool want_report, int& errors, std::function<void()> handshake) {
    int before = errors;
    handshake();
    bool seen = errors > before;
    printf("  %s: %s\n", what, seen ? "reported" : "not reported");
    ok = ok && seen == want_report;
  };
  uint64_t base = AXI_WINDOW[HOME] + 0x10000;

  for (int part = 0; part < 2; ++part) {
    IdealDut dut;
    Bench b(dut, 7);
    b.max_errors = 1000;
    b.rst[HOST] = b.rst[HOME] = false;
    AxiUnit axi(b);
    AxiManager& host = axi.manager[HOST];
    auto take = [&](bool write, Burst bu) -> AxiTxn {
      axi.issue(HOST, make_txn(b.rng, write, bu, 0));
      AxiTxn t = write ? host.aw_queue.front() : host.ar_queue.front();
      AxiPort p;
      (write ? p.aw : p.ar).valid = true;
      (write ? p.aw : p.ar).ready = true;
      host.sample(p, b);
      ++b.now;
      return t;
    };
    auto r_beat = [&](uint8_t id, const Beat& data, bool last, uint8_t resp) {
      AxiPort p;
      p.r.valid = p.r.ready = true;
      p.r.id = id;
      p.r.data = data;
      p.r.last = last;
      p.r.resp = resp;
      host.sample(p, b);
      ++b.now;
    };

    // Take an old read of four lines and an old write with its W beats held, then reset the link
    b.now = 10;
    take(false, Burst{10, base, 7, 5, BURST_INCR});
    AxiTxn received = take(false, Burst{11, base + 0x1000, 7, 5, BURST_INCR});
    take(true, Burst{12, base + 0x2000, 1, 5, BURST_INCR});
    b.now = 20;
    b.open_window(HOME);
    host.sample(AxiPort{}, b);
    b.now = 30;
    b.close_window();
    host.sample(AxiPort{}, b);
    b.now = 40;

    if (part == 0) {
      // Spend the AW budget first, so that a wrong AR must still be reported
      for (int i = 0; i < 3; ++i)
        run_case("new AW while an older write waits for its W beats", true, b.errors,
                 [&] { take(true, Burst{uint8_t(20 + i), base + 0x3000 + uint64_t(i) * 0x1000, 0, 5, BURST_INCR}); });
      run_case("new AR while older reads are open, after three AW reports", true, b.errors,
               [&] { take(false, Burst{30, base + 0x8000, 0, 5, BURST_INCR}); });
      continue;
    }

    // Close the cut read by its first SLVERR beats, and take the received read up to its last line
    r_beat(10, Beat{}, false, RESP_SLVERR);
    r_beat(10, Beat{}, false, RESP_SLVERR);
    for (int beat = 0; beat < 6; ++beat) r_beat(11, received.expect[size_t(beat)], false, received.resp);
    run_case("new AR before the first beat of an older read's last line", true, b.errors,
             [&] { take(false, Burst{31, base + 0x9000, 0, 5, BURST_INCR}); });
    r_beat(11, received.expect[6], false, received.resp);
    run_case("new AR with the older reads closed and an older write open", false, b.errors,
             [&] { take(false, Burst{32, base + 0xa000, 0, 5, BURST_INCR}); });
  }
  return ok;
}

}  // namespace qd
