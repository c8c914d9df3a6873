// Checks of the testbench models without the adapter

#include "qd_axi_selftest.h"
#include "qd_ideal.h"
#include "qd_tests.h"

using namespace qd;

static int passed = 0, failed = 0;

static void result(const char* name, bool ok) {
  printf("%s: %s\n", name, ok ? "PASS" : "FAIL");
  fflush(stdout);
  ok ? ++passed : ++failed;
}

// Bitwise reflected CRC-32, independent of zlib
static uint32_t crc_bitwise(const uint8_t* bytes, size_t count) {
  uint32_t crc = 0xffffffffu;
  for (size_t i = 0; i < count; ++i) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; ++b) crc = (crc >> 1) ^ (0xedb88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

static void seal(uint32_t* half) { half[31] = half_crc(half); }

static void check_crc() {
  const char* text = "123456789";
  bool ok = crc32(0L, reinterpret_cast<const Bytef*>(text), 9) == 0xcbf43926u;
  ok = ok && crc_bitwise(reinterpret_cast<const uint8_t*>(text), 9) == 0xcbf43926u;
  Rng rng(3);
  for (int trial = 0; trial < 20 && ok; ++trial) {
    uint32_t half[HALF_WORDS];
    for (auto& w : half) w = uint32_t(rng.bits());
    uint8_t bytes[128];
    memcpy(bytes, half, 128);
    ok = half_crc(half) == crc_bitwise(bytes, 124);
    seal(half);
    ok = ok && half_crc_ok(half) && bytes[0] == (half[0] & 0xff);
    half[7] ^= 0x100;
    ok = ok && !half_crc_ok(half);
  }
  result("crc_against_bitwise_and_check_value", ok);
}

static void check_packing() {
  Rng rng(5);
  bool ok = true;
  for (int trial = 0; trial < 50 && ok; ++trial) {
    Req r;
    r.op = uint8_t(rng.below(16));
    r.id = uint8_t(rng.bits());
    r.laddr = rng.bits() & ((1ull << 42) - 1);
    r.ptag = uint8_t(rng.below(16));
    r.tagop = uint8_t(rng.below(4));
    r.gmask = uint8_t(rng.below(16));
    r.mask = rng.bits();
    r.atag = uint16_t(rng.bits());
    r.data = rng.line();
    uint32_t w[48] = {};
    pack(w, REQ_BITS, r);
    Req back;
    unpack(w, REQ_BITS, back);
    ok = back == r && get_bits(w, 0, 64) == 0;
    ok = ok && get_bits(w, REQ_BITS + 652, 4) == r.op && get_bits(w, REQ_BITS + 512, 16) == r.atag;
    Dat d;
    d.op = uint8_t(rng.below(16));
    d.id = uint8_t(rng.bits());
    d.status = uint8_t(rng.below(8));
    d.atag = uint16_t(rng.bits());
    d.data = rng.line();
    memset(w, 0, sizeof w);
    pack(w, DAT_BITS, d);
    Dat dback;
    unpack(w, DAT_BITS, dback);
    ok = ok && dback == d && get_bits(w, DAT_BITS + 539, 4) == d.op;
  }
  result("message_packing", ok);
}

static void check_reference() {
  RefModel ref;
  TagRef tags;
  tags.cfg.enable = tags.cfg.sync = true;
  tags.cfg.base = 0x200000000ull;
  tags.cfg.limit = tags.cfg.base + (64ull << 20);
  tags.cfg.carve = 0x100000000ull;
  uint64_t laddr = (tags.cfg.base >> 6) + 0x55;
  uint64_t tline = tags.cfg.carve + (0x55 * 64 >> 11) * 64;
  TagLine carved = initial_tag_line(tline);
  uint16_t tags0 = 0;
  for (int g = 0; g < 4; ++g) tags0 = uint16_t(tags0 | (nibble_of(carved, (0x55 * 4 + g) % 128) << (4 * g)));

  // Fetch from the carve-out, and a plain read with the tag fields cleared
  Req fetch;
  fetch.op = REQ_RD_SHARED;
  fetch.laddr = laddr;
  fetch.tagop = TAGOP_FETCH;
  fetch.gmask = 0xf;
  TagPlan p = tags.predict(fetch, 0);
  Outcome o = ref.execute(TagRef::mc_form(fetch));
  bool ok = p.atag == tags0 && p.mc == MC_MUST && o.data == initial_line(laddr) && o.opcodes == 3;
  Req plain = TagRef::mc_form(fetch);
  ok = ok && plain.tagop == 0 && plain.gmask == 0 && plain.mask == ~0ull;

  // Store two granules, then checks that pass and fail
  Req store;
  store.op = REQ_WR_TAGS;
  store.laddr = laddr;
  store.tagop = TAGOP_STORE;
  store.gmask = 0x6;
  store.atag = 0x9a70;
  p = tags.predict(store, 1);
  uint16_t tags1 = uint16_t((tags0 & 0xf00f) | 0x0a70);
  ok = ok && p.mc == MC_NEVER && p.status == ST_OK && tags.line_tags(laddr) == tags1;
  Req check = fetch;
  check.tagop = TAGOP_CHECK;
  check.gmask = 0x2;
  check.ptag = 7;
  p = tags.predict(check, 2);
  ok = ok && p.status == ST_OK && p.atag == 0 && !p.fault;
  check.gmask = 0x6;
  p = tags.predict(check, 3);
  ok = ok && p.status == ST_TAG_MISM && p.zero_data && p.fault && p.rec.gfail == 0x4 && p.rec.atag == tags1;

  // Suppressed write in sync mode, and the same write forwarded in async mode
  Req write;
  write.op = REQ_WR_LINE;
  write.laddr = laddr;
  write.tagop = TAGOP_CHECK;
  write.gmask = 0x4;
  write.ptag = 0xb;
  write.mask = 0x00000000ffff0000ull;
  write.data.fill(0xee);
  p = tags.predict(write, 4);
  ok = ok && p.status == ST_TAG_MISM && p.mc == MC_NEVER;
  tags.cfg.sync = false;
  p = tags.predict(write, 5);
  ok = ok && p.status == ST_OK && p.mc == MC_MUST && p.fault && !p.rec.sync;
  ref.execute(TagRef::mc_form(write));
  Line expect = initial_line(laddr);
  for (int i = 16; i < 32; ++i) expect[i] = 0xee;
  ok = ok && ref.mem.at(laddr).data == expect && tags.mismatches == 3 && tags.faults.size() == 3;

  // Tag checking off: every request behaves as if its tag op were none
  tags.cfg.enable = false;
  p = tags.predict(check, 6);
  ok = ok && !p.active && p.status == ST_OK && p.atag == 0 && p.mc == MC_MUST;
  p = tags.predict(store, 7);
  ok = ok && !p.active && p.mc == MC_NEVER && tags.line_tags(laddr) == tags1;
  result("reference_model_hand_trace", ok);
}

// Build a flit from slots and check the monitor's decode
static void check_monitor() {
  std::vector<std::string> errors;
  FlitMonitor mon;
  mon.name = "test";
  mon.error = [&](const std::string& text) { errors.push_back(text); };
  uint32_t h0[HALF_WORDS] = {}, h1[HALF_WORDS] = {};
  auto slot = [&](int s, int lsb, int width, uint64_t value) {
    if (s < 7) set_bits(h0, 64 + 128 * s + lsb, width, value);
    else set_bits(h1, 128 * (s - 7) + lsb, width, value);
  };

  // Payload flit 0: request, snoop, two responses, data header and three of its slots
  uint32_t slot_map = (1u << 4) | (1u << 5) | (1u << 6);
  set_bits(h0, 0, 2, 1);
  set_bits(h0, 2, 8, 0);
  set_bits(h0, 19, 14, slot_map);
  slot(0, 0, 4, MK_C_REQ);
  slot(0, 4, 4, REQ_RD_SHARED);
  slot(0, 8, 8, 17);
  slot(1, 0, 4, MK_C_SNP);
  slot(1, 8, 6, 3);
  slot(2, 0, 4, MK_C_RSP);
  slot(2, 8, 8, 9);
  slot(2, 64, 4, MK_C_RSP);
  slot(2, 72, 8, 10);
  slot(3, 0, 4, MK_C_DAT);
  slot(3, 8, 8, 33);
  for (int s = 4; s < 7; ++s) slot(s, 0, 64, 0x1111111111111111ull * uint64_t(s));
  seal(h0);
  seal(h1);
  mon.half(100, h0);
  mon.half(101, h1);
  bool ok = errors.empty() && mon.messages == 5 && mon.lines == 0;
  ok = ok && mon.proto_halves[0] == 13 && mon.proto_halves[1] == 0 && mon.proto_halves[2] == 0;

  // Payload flit 1 finishes the line in slot 0
  memset(h0, 0, sizeof h0);
  memset(h1, 0, sizeof h1);
  set_bits(h0, 0, 2, 1);
  set_bits(h0, 2, 8, 1);
  set_bits(h0, 19, 14, 1);
  set_bits(h0, 960, 4, 0xc);
  seal(h0);
  seal(h1);
  mon.half(102, h0);
  mon.half(103, h1);
  ok = ok && errors.empty() && mon.lines == 1 && mon.log.back().complete && mon.proto_halves[0] == 2;
  const FlitMsg& dat = mon.log[4];
  ok = ok && dat.kind == MK_C_DAT && dat.id == 33 && dat.complete_cycle == 102 && (dat.tags >> 12) == 0xc;

  // An invalid kind and a data slot with no line are caught
  memset(h0, 0, sizeof h0);
  set_bits(h0, 0, 2, 1);
  set_bits(h0, 2, 8, 2);
  set_bits(h0, 19, 14, 1u << 3);
  slot(0, 0, 4, 6);
  seal(h0);
  mon.half(104, h0);
  mon.half(105, h1);
  ok = ok && errors.size() == 2;

  // A replay that differs from its first copy is caught
  memset(h0, 0, sizeof h0);
  set_bits(h0, 0, 2, 1);
  set_bits(h0, 2, 8, 1);
  set_bits(h0, 19, 14, 3);
  seal(h0);
  mon.half(106, h0);
  mon.half(107, h1);
  ok = ok && errors.size() == 3;
  for (auto& e : errors) printf("  expected monitor error: %s\n", e.c_str());
  result("flit_monitor_decode_and_rules", ok);
}

// Run a test on the stand-in pair and report its error count
template <class Body> static int ideal_run(uint64_t seed, Body body, IdealDut* faulty = nullptr) {
  IdealDut plain;
  IdealDut& dut = faulty ? *faulty : plain;
  Bench b(dut, seed);
  b.max_errors = 5;
  body(b);
  return b.errors;
}

int main() {
  check_crc();
  check_packing();
  check_reference();
  check_monitor();
  result("axi_arithmetic", check_axi_arithmetic());
  result("axi_stream_faults_caught", check_axi_faults());
  result("axi_reopen_checked", check_axi_reopen());

  TestOptions o;
  o.ideal = true;
  o.scale = 0.5;
  result("ideal_directed_coherent", ideal_run(1, [&](Bench& b) { test_directed(b, o); }) == 0);
  result("ideal_random_coherent", ideal_run(2, [&](Bench& b) { test_random(b, o); }) == 0);
  result("ideal_throughput", ideal_run(3, [&](Bench& b) { test_throughput(b, o, 0.0); }) == 0);

  // Report faults planted in the stand-in
  IdealDut corrupt;
  corrupt.corrupt_rdat = 40;
  result("ideal_fault_read_data_caught", ideal_run(4, [&](Bench& b) { test_random(b, o); }, &corrupt) > 0);
  IdealDut lossy;
  lossy.drop_cmp = 30;
  result("ideal_fault_lost_completion_caught", ideal_run(5, [&](Bench& b) { test_random(b, o); }, &lossy) > 0);

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
