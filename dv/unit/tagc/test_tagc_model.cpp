// Tag cache model self-test

#include <cstdio>
#include <string>

#include "tagc_model.h"

using namespace tagc;

namespace {

int failures = 0;
int checks = 0;

void expect(bool ok, const char* what) {
  checks++;
  if (!ok) {
    failures++;
    std::printf("  FAIL %s\n", what);
  }
}

Config config() {
  Config cfg;
  cfg.prot_base = 0x8000;
  cfg.prot_limit = 0x9000;
  cfg.carve_base = 0x4000;
  return cfg;
}

void pack(const Line& line, uint32_t* words) {
  for (int w = 0; w < kLineWords; w++) {
    words[w] = 0;
    for (int n = 0; n < 8; n++) words[w] |= static_cast<uint32_t>(line[w * 8 + n]) << (4 * n);
  }
}

// Carve-out geometry and range arithmetic
void geometry() {
  std::printf("Checking the carve-out geometry\n");
  Config cfg = config();
  expect(cfg.carve_start() == 0x40000000ULL, "carve-out starts at carve_base x 64 KB");
  expect(cfg.carve_end() == 0x40000000ULL + (256ULL << 20) / 32, "carve-out is a thirty-second of protected memory");
  expect(cfg.tlines() == 131072, "256 MB of protected memory has 131,072 tag lines");
  expect(cfg.line_address(3) == 0x400000c0ULL, "tag line 3 lies 192 bytes into the carve-out");
  uint64_t first, last;
  cfg.range_lines(0x8002, 0x8003, first, last);
  expect(first == 64 && last == 96, "one 64 KB unit holds 32 tag lines");
  cfg.range_lines(0x7000, 0x8001, first, last);
  expect(first == 0 && last == 32, "a range below the protected base is clamped");
  cfg.range_lines(0x9000, 0x9004, first, last);
  expect(first == last, "a range past the protected limit is empty");
}

// Memory ordering, pending writes and the carve-out check
void memory() {
  std::printf("Checking the tag-line memory model\n");
  Config cfg = config();
  TagMemory mem(cfg, 7, 3);
  std::string last;
  int reports = 0;
  mem.fail = [&](const std::string& text) {
    last = text;
    reports++;
  };
  mem.read_latency_min = mem.read_latency_max = 5;
  mem.write_latency_min = mem.write_latency_max = 5;
  mem.response_chance = 1.0;
  uint32_t zero[kLineWords] = {};
  uint32_t data[kLineWords];
  Line value = mem.line(10);
  value[0] = (value[0] + 1) & 0xf;
  pack(value, data);

  mem.request(0, false, cfg.line_address(9), zero);
  mem.request(1, true, cfg.line_address(10), data);
  expect(reports == 0, "a read and a write inside the carve-out are legal");
  expect(mem.nibble(10, 0) == value[0], "a write updates the memory at once");
  expect(mem.pending_writes(10) == 1, "the write waits for its response");
  mem.request(2, false, cfg.line_address(10), zero);
  expect(reports == 1 && mem.read_while_write == 1, "a read of a line with its write pending is reported");
  expect(mem.offer_read(4) == nullptr, "read data waits for its latency");
  const Line* first = mem.offer_read(5);
  expect(first && mem.offered_read_line() == 9, "reads return in request order");
  mem.read_taken();
  expect(mem.offer_write_response(6), "the write response follows its latency");
  mem.write_response_taken();
  expect(mem.pending_writes(10) == 0, "a response ends the pending write");
  const Line* second = mem.offer_read(7);
  expect(second && (*second)[0] == value[0], "a read after a write returns the written line");

  mem.request(8, false, cfg.line_address(11) + 4, zero);
  expect(reports == 2, "an unaligned address is reported");
  mem.request(9, false, cfg.carve_end(), zero);
  expect(reports == 3, "an address past the carve-out is reported");
  uint32_t junk[kLineWords] = {1};
  mem.request(10, false, cfg.line_address(12), junk);
  expect(reports == 4, "a read carrying data is reported");

  size_t outstanding = mem.reads_outstanding();
  mem.reset();
  expect(outstanding > 0 && mem.idle() && mem.dropped == static_cast<long>(outstanding),
         "a reset drops every outstanding read");
}

// Lookup order, range operations and damage
void model() {
  std::printf("Checking the reference model\n");
  Config cfg = config();
  TagMemory mem(cfg, 11, 5);
  TagModel tags(mem);
  const uint64_t line = 300;
  uint8_t fill = mem.nibble(line, 4 * 6 + 2);

  Expect e = tags.lookup(line, 6, false, 0xf, 0);
  expect(e.known[2] && e.value[2] == fill, "a first check sees the carve-out's tag");
  tags.lookup(line, 6, true, 0x4, 0x0a00);
  e = tags.lookup(line, 6, false, 0xf, 0);
  expect(e.value[2] == 0xa, "a check sees the last tag stored");
  expect(e.value[1] == mem.nibble(line, 25), "a store leaves the granules outside gmask alone");
  tags.lookup(line, 6, true, 0x4, 0x0300);
  e = tags.lookup(line, 6, false, 0xf, 0);
  expect(e.value[2] == 0x3, "a second store wins");

  // An invalidate leaves the stored tag or the memory's, until a lookup after it settles which
  tags.range_start(kRopInvalidate, 288, 320);
  e = tags.lookup(line, 6, false, 0xf, 0);
  expect(!e.known[2] && ((e.candidates[2] >> 3) & 1) && ((e.candidates[2] >> fill) & 1) && !e.settles,
         "during an invalidate a dirty granule may hold either tag");
  expect(e.known[1], "a granule that the memory already holds stays known");
  tags.range_end();
  e = tags.lookup(line, 6, false, 0xf, 0);
  expect(!e.known[2] && e.settles, "the first check after the invalidate settles the granule");
  tags.settle(line, 26, fill);
  e = tags.lookup(line, 6, false, 0xf, 0);
  expect(e.known[2] && e.value[2] == fill, "a settled granule is known");
  expect(tags.may_write(line, 26, 0x3) && tags.may_write(line, 26, fill), "an older stored tag may still be written");
  uint8_t never = 0;
  while (never == fill || never == 0x3 || never == 0xa) never++;
  expect(!tags.may_write(line, 26, never), "a tag never stored may not be written");

  // A quiet invalidate drops to the memory's tags exactly
  tags.lookup(line, 7, true, 0xf, 0x5555);
  tags.drop_to_memory(288, 320);
  e = tags.lookup(line, 7, false, 0xf, 0);
  expect(e.value[0] == mem.nibble(line, 28), "a quiet invalidate drops the stores");

  // Damage stays until a tag is stored to the granule, also through an invalidate
  tags.damage(line, 16, 16);
  e = tags.lookup(line, 5, true, 0x1, 0x0009);
  expect(e.damaged == 0xf, "a store sees the damage of its chunk");
  e = tags.lookup(line, 5, false, 0xf, 0);
  expect(e.damaged == 0xe && e.value[0] == 0x9, "a store ends the damage of its granule only");
  e = tags.lookup(line, 8, false, 0xf, 0);
  expect(e.damaged == 0, "other words are not damaged");
  tags.drop_to_memory(288, 320);
  e = tags.lookup(line, 5, false, 0xf, 0);
  expect(e.damaged == 0xe, "an invalidate keeps the damage");
  tags.lose(line, 20, 4);
  e = tags.lookup(line, 5, false, 0xf, 0);
  expect(e.damaged == 0 && e.value[0] == mem.nibble(line, 20), "lost granules come back from memory");

  // A reset loses what the memory does not hold
  tags.lookup(line, 9, true, 0xf, 0x1234);
  tags.reset_to_memory();
  e = tags.lookup(line, 9, false, 0xf, 0);
  expect(e.value[0] == mem.nibble(line, 36), "a reset loses dirty tags");
}

}  // namespace

int main() {
  geometry();
  memory();
  model();
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
