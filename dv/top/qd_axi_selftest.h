// Checks of the AXI and stream models without the adapter

#pragma once

#include "qd_ideal.h"
#include "qd_tests_axi.h"

namespace qd {

// Beat addresses, lanes and line requests written out from the AXI4 rules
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

  // FIXED beats stay at the start address, packed 64 bytes of beats to a line request
  Burst fixed{0, 0x2005, 3, 1, BURST_FIXED};
  expect(beat_addr(fixed, 3) == 0x2005 && beat_lanes(fixed, 3) == 0x20u, "FIXED address and lane");
  expect(run_starts(fixed) == std::vector<int>({0}), "FIXED of four 2-byte beats in one line request");
  expect(run_starts(Burst{0, 0x2004, 35, 2, BURST_FIXED}) == std::vector<int>({0, 16, 32}), "FIXED of 4-byte beats");
  expect(run_starts(Burst{0, 0x2000, 15, 5, BURST_FIXED}).size() == 8, "FIXED of 32-byte beats");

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

  // Far transactions keep the size, type and attributes and carry only the beats of their line
  AxiRef ref;
  int calls = 0;
  auto far_of = [&](bool write, Burst bu, std::vector<uint32_t> strb) {
    AxiTxn t;
    t.write = write;
    t.burst = bu;
    int call = calls++;
    for (int beat = 0; beat < beat_count(bu) && write; ++beat) {
      Beat data;
      for (int i = 0; i < AXI_BYTES; ++i) data[size_t(i)] = uint8_t(16 * beat + i + 64 * call);
      t.data.push_back(data);
      t.strb.push_back(beat < int(strb.size()) ? strb[size_t(beat)] : beat_lanes(bu, beat));
    }
    prepare(t, ref);
    return t;
  };
  Burst across{7, 0x103e, 2, 1, BURST_INCR, 0, 0x2, 5, 9, 3};
  AxiTxn t = far_of(true, across, {0xc0000000u, 0x3u, 0x4u});
  expect(t.requests.size() == 2, "parts of a write across a line end");
  if (t.requests.size() == 2) {
    Burst first = across, second = across;
    first.len = 0;
    second.addr = 0x1040;
    second.len = 1;
    expect(same_burst(t.requests[0].far, first) && t.requests[0].strb == std::vector<uint32_t>({0xc0000000u}),
           "first part: one 2-byte beat at 0x103e with the attributes");
    expect(same_burst(t.requests[1].far, second) && t.requests[1].strb == std::vector<uint32_t>({0x3u, 0x4u}) &&
               t.requests[1].data[1][2] == 34,
           "second part: two 2-byte beats at 0x1040");
  }
  expect(ref.image.read(0x103e) == 30 && ref.image.read(0x1040) == 16 && ref.image.read(0x1042) == 34 &&
             ref.image.read(0x1043) == initial_axi_byte(0, 0x1043),
         "reference image after the write");

  t = far_of(false, Burst{1, 0x3004, 35, 2, BURST_FIXED, 0, 0, 0, 0, 0}, {});
  expect(t.requests.size() == 3 && t.requests[0].far.len == 15 && t.requests[2].far.len == 3 &&
             t.requests[2].far.addr == 0x3004 && t.requests[2].far.burst == BURST_FIXED,
         "FIXED read of 36 4-byte beats as FIXED parts of 16, 16 and 4 beats");
  t = far_of(false, twice, {});
  expect(t.requests.size() == 3 && t.requests[1].far.addr == 0x1040 && t.requests[1].far.len == 1 &&
             t.requests[1].far.burst == BURST_INCR && t.requests[2].far.addr == 0x1000,
         "WRAP over two lines as INCR parts");
  t = far_of(false, Burst{2, 0x1030, 3, 2, BURST_WRAP, 0, 0, 0, 0, 0}, {});
  expect(t.requests.size() == 1 && same_burst(t.requests[0].far, t.burst), "WRAP inside a line as itself");

  // A counter page returns a new value at every read of a byte
  ref.image.counter_pages.insert(0x6);
  t = far_of(false, Burst{3, 0x6010, 3, 2, BURST_FIXED, 0, 0, 0, 0, 0}, {});
  expect(t.expect[1][16] == uint8_t(t.expect[0][16] + 1) && t.expect[3][19] == uint8_t(t.expect[0][19] + 3) &&
             t.expect[3][20] == t.expect[0][20],
         "counter page read beat by beat");

  // Exclusive pairs: EXOKAY while the reservation holds, OKAY and no write once it is lost or refused
  Burst excl{5, 0x7040, 1, 3, BURST_INCR, 1, 0, 0, 0, 0};
  expect(far_of(false, excl, {}).resp == RESP_EXOKAY, "exclusive read inside a line");
  AxiTxn w = far_of(true, excl, {});
  uint8_t stored = ref.image.read(0x7040);
  expect(w.resp == RESP_EXOKAY && w.requests.size() == 1 && w.requests[0].far.lock == 1 && stored == w.data[0][0],
         "exclusive write with its reservation");
  expect(far_of(true, excl, {}).resp == RESP_OKAY && ref.image.read(0x7040) == stored, "exclusive write without one");
  far_of(false, excl, {});
  ref.monitor.fail_writes = 1;
  expect(far_of(true, excl, {}).resp == RESP_OKAY && ref.image.read(0x7040) == stored,
         "exclusive write that the far monitor fails");
  far_of(false, excl, {});
  Burst other = excl;
  other.addr = 0x7048;
  other.len = 0;
  other.lock = 0;
  other.id = 6;
  far_of(true, other, {});
  stored = ref.image.read(0x7040);
  expect(far_of(true, excl, {}).resp == RESP_OKAY && ref.image.read(0x7040) == stored,
         "exclusive write after another ID wrote its bytes");
  Burst big{5, 0x7030, 3, 3, BURST_INCR, 1, 0, 0, 0, 0};
  AxiTxn refused = far_of(true, big, {});
  expect(refused.resp == RESP_OKAY && refused.requests.empty() && ref.image.read(0x7040) == stored,
         "exclusive write over two lines answered OKAY, nothing sent or written");
  ref.errors.pages[0x7] = RESP_SLVERR;
  expect(far_of(true, big, {}).resp == RESP_OKAY, "exclusive write over two lines to an error page answered OKAY");
  ref.errors.pages.clear();
  AxiTxn refused_read = far_of(false, big, {});
  expect(refused_read.resp == RESP_OKAY && refused_read.requests.size() == 2 && refused_read.requests[0].far.lock == 0,
         "exclusive read over two lines answered OKAY as two plain reads");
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

  // Transactions at the far manager port that differ from the reference's, each reported
  AxiMemory& far = axi.memory[HOME];
  AxiPort aw;
  aw.aw.valid = aw.aw.ready = true;
  AxiPort ar;
  ar.ar.valid = ar.ar.ready = true;
  auto far_aw = [&](const Burst& bu, const AxiTxn& t) {
    AxiPort m;
    m.aw.valid = m.aw.ready = true;
    m.aw.id = bu.id;
    m.aw.addr = bu.addr;
    m.aw.len = bu.len;
    m.aw.size = bu.size;
    m.aw.burst = bu.burst;
    m.aw.lock = bu.lock;
    m.aw.cache = bu.cache;
    m.aw.prot = bu.prot;
    m.aw.qos = bu.qos;
    m.aw.region = bu.region;
    far.sample(m, b);
    for (int beat = 0; beat < beat_count(bu); ++beat) {
      AxiPort wp;
      wp.w.valid = wp.w.ready = true;
      wp.w.last = beat == beat_count(bu) - 1;
      if (beat < beat_count(t.burst)) {
        wp.w.data = t.data[size_t(beat)];
        wp.w.strb = t.strb[size_t(beat)];
      }
      far.sample(wp, b);
    }
  };
  auto far_ar = [&](const Burst& bu) {
    AxiPort m;
    m.ar.valid = m.ar.ready = true;
    m.ar.id = bu.id;
    m.ar.addr = bu.addr;
    m.ar.len = bu.len;
    m.ar.size = bu.size;
    m.ar.burst = bu.burst;
    m.ar.lock = bu.lock;
    m.ar.cache = bu.cache;
    m.ar.prot = bu.prot;
    m.ar.qos = bu.qos;
    m.ar.region = bu.region;
    far.sample(m, b);
  };
  auto take_write = [&](Burst bu) -> AxiTxn {
    axi.issue(HOST, make_txn(b.rng, true, bu, 0));
    AxiTxn t = host.aw_queue.front();
    host.sample(aw, b);
    for (int beat = 0; beat < beat_count(bu); ++beat) {
      AxiPort p;
      p.w.valid = p.w.ready = true;
      p.w.last = beat == beat_count(bu) - 1;
      host.sample(p, b);
    }
    return t;
  };

  Burst narrow{4, base + 0x3010, 0, 4, BURST_INCR, 0, 0x3, 2, 7, 1};
  AxiTxn narrow_txn = take_write(narrow);
  caught("manager-port write widened to a whole line", [&] {
    Burst line = narrow;
    line.addr = base + 0x3000;
    line.len = 1;
    line.size = 5;
    far_aw(line, narrow_txn);
  });
  for (int k = 0; k < 5; ++k) {
    static const char* what[5] = {"AxCACHE", "AxPROT", "AxQOS", "AxREGION", "AxLOCK"};
    Burst bu = narrow;
    bu.id = uint8_t(10 + k);
    bu.addr = base + 0x3100 + 0x100 * uint64_t(k);
    AxiTxn taken = take_write(bu);
    std::string text = std::string("manager-port write with ") + what[k] + " changed";
    caught(text.c_str(), [&] {
      Burst seen = bu;
      if (k == 0) seen.cache ^= 0x2;
      if (k == 1) seen.prot ^= 0x4;
      if (k == 2) seen.qos ^= 0x8;
      if (k == 3) seen.region ^= 0x1;
      if (k == 4) seen.lock = 1;
      far_aw(seen, taken);
    });
  }
  Burst fixed{20, base + 0x3800, 15, 2, BURST_FIXED, 0, 0, 0, 0, 0};
  AxiTxn fixed_txn = take_write(fixed);
  caught("FIXED write issued as INCR", [&] {
    Burst seen = fixed;
    seen.burst = BURST_INCR;
    far_aw(seen, fixed_txn);
  });
  Burst two{21, base + 0x3900, 3, 3, BURST_INCR, 0, 0, 0, 0, 0};
  AxiTxn two_lines = take_write(two);
  caught("manager-port write with an extra beat", [&] {
    Burst seen = two;
    seen.len = 4;
    far_aw(seen, two_lines);
  });
  AxiTxn w2 = take_write(Burst{5, base + 0x4000, 1, 5, BURST_INCR});
  caught("manager-port write strobes that differ from the reference's", [&] {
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
  AxiPort second_beat;
  second_beat.w.valid = second_beat.w.ready = second_beat.w.last = true;
  second_beat.w.data = w2.data[1];
  second_beat.w.strb = w2.strb[1];
  far.sample(second_beat, b);
  AxiTxn w3 = take_write(Burst{6, base + 0x4100, 0, 5, BURST_INCR});
  caught("manager-port write with a strobed byte changed", [&] {
    AxiPort m;
    m.aw.valid = m.aw.ready = true;
    m.aw.id = 6;
    m.aw.addr = base + 0x4100;
    m.aw.size = 5;
    m.aw.burst = BURST_INCR;
    m.w.valid = m.w.ready = m.w.last = true;
    m.w.data = w3.data[0];
    m.w.data[9] ^= 0x40;
    m.w.strb = w3.strb[0];
    far.sample(m, b);
  });
  caught("manager-port read of a line no request asked for", [&] {
    far_ar(Burst{9, base + 0x9000, 1, 5, BURST_INCR});
  });
  caught("manager-port read that crosses a line", [&] {
    far_ar(Burst{9, base + 0x9020, 1, 5, BURST_INCR});
  });

  // Exclusive responses at the subordinate port
  Burst excl{30, base + 0x5040, 1, 3, BURST_INCR, 1, 0, 0, 0, 0};
  AxiTxn xr = take_read(excl);
  caught("RRESP OKAY on an exclusive read the reference answers EXOKAY",
         [&] { r_beat(30, xr.expect[0], false, RESP_OKAY); });
  r_beat(30, xr.expect[1], true, RESP_EXOKAY);
  AxiTxn xw = take_write(excl);
  caught("BRESP OKAY on an exclusive write the reference answers EXOKAY", [&] {
    AxiPort resp;
    resp.b.valid = resp.b.ready = true;
    resp.b.id = 30;
    resp.b.resp = RESP_OKAY;
    host.sample(resp, b);
  });
  (void)xw;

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
