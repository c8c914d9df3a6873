// AXI burst table testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vqd_axib_tab.h"
#include "verilated.h"

namespace {

constexpr int kEntries = 64;
constexpr int kIdBits = 6;

struct Burst {
  int id = 0;
  int entry = 0;
  long taken = 0;
};

// The table as the design description gives it: an entry is filled in the cycle after its handshake and is
// the head of its ID from the next cycle when it is the oldest of its ID, and in the cycle after a free the
// freed ID has no head.
class Bench {
 public:
  Bench(uint32_t seed, bool late_close) : rng_(seed), late_close_(late_close), dut_(new Vqd_axib_tab) {}

  void reset();
  void step(bool take, int take_id, int free_entry);
  bool can_take() const { return open_ < kEntries; }
  int head_of(int id) const;
  int errors() const { return errors_; }
  long cycle() const { return cycle_; }
  int open() const { return open_; }
  bool close_pending() const { return close_in_ >= 0; }
  std::mt19937& rng() { return rng_; }

 private:
  void fail(const std::string& what) {
    if (errors_ < 10) std::printf("  cycle %ld: %s\n", cycle_, what.c_str());
    errors_++;
  }
  int ent_id(int entry) const {
    int bit = entry * kIdBits;
    int value = 0;
    for (int b = 0; b < kIdBits; b++) value |= ((dut_->ent_id[(bit + b) / 32] >> ((bit + b) % 32)) & 1) << b;
    return value;
  }
  bool ent_head(int entry) const { return (dut_->ent_head >> entry) & 1; }
  void check();

  std::mt19937 rng_;
  bool late_close_;
  std::unique_ptr<Vqd_axib_tab> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  int open_ = 0;
  int close_in_ = -1;
  std::vector<Burst> bursts_;
  std::vector<int> freed_last_;
};

void Bench::reset() {
  dut_->rst_n = 0;
  dut_->clk = 0;
  dut_->take = 0;
  dut_->free = 0;
  dut_->close = 0;
  dut_->eval();
  for (int i = 0; i < 3; i++) {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }
  dut_->rst_n = 1;
  dut_->eval();
}

// Oldest burst of the ID that the table has filled, or -1 in the cycle after a free of the ID
int Bench::head_of(int id) const {
  for (int freed : freed_last_) {
    if (freed == id) return -1;
  }
  for (const Burst& b : bursts_) {
    if (b.id == id) return b.taken <= cycle_ - 2 ? b.entry : -1;
  }
  return -1;
}

void Bench::check() {
  bool want_head[kEntries] = {};
  for (int id = 0; id < (1 << kIdBits); id++) {
    int entry = head_of(id);
    if (entry >= 0) want_head[entry] = true;
  }
  for (int e = 0; e < kEntries; e++) {
    if (ent_head(e) != want_head[e]) {
      char text[120];
      std::snprintf(text, sizeof text, "entry %d is %sa head, the model says %s", e, ent_head(e) ? "" : "not ",
                    want_head[e] ? "it is" : "it is not");
      fail(text);
    }
    if (want_head[e]) {
      for (const Burst& b : bursts_) {
        if (b.entry == e && b.id != ent_id(e)) fail("head entry " + std::to_string(e) + " has the wrong ID");
      }
    }
  }
  if (bool(dut_->full) != (open_ == kEntries)) fail("full flag wrong");
  if (bool(dut_->idle) != (open_ == 0)) fail("idle flag wrong");
}

// One cycle: check the outputs, drive the inputs, then clock
void Bench::step(bool take, int take_id, int free_entry) {
  check();

  // Handshake and entry
  dut_->take = take;
  dut_->take_id = take_id;
  dut_->eval();
  int take_entry = dut_->take_idx;
  if (take) {
    for (const Burst& b : bursts_) {
      if (b.entry == take_entry) fail("entry " + std::to_string(take_entry) + " reserved while in use");
    }
  }

  // Free a head and close it now or a few cycles later
  bool close = false;
  if (close_in_ == 0) {
    close = true;
    close_in_ = -1;
  } else if (close_in_ > 0) {
    close_in_--;
  }
  std::vector<int> freed;
  dut_->free = 0;
  dut_->free_hot = 0;
  dut_->free_id = 0;
  if (free_entry >= 0) {
    int index = -1;
    for (size_t i = 0; i < bursts_.size(); i++) {
      if (bursts_[i].entry == free_entry) index = static_cast<int>(i);
    }
    dut_->free = 1;
    dut_->free_hot = uint64_t{1} << free_entry;
    dut_->free_id = bursts_[size_t(index)].id;
    freed.push_back(bursts_[size_t(index)].id);
    bursts_.erase(bursts_.begin() + index);
    if (late_close_) {
      close_in_ = static_cast<int>(rng_() % 4);
      if (close_in_ == 0) {
        close = true;
        close_in_ = -1;
      }
    } else {
      close = true;
    }
  }
  dut_->close = close;
  dut_->eval();

  // Clock
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  if (take) bursts_.push_back({take_id, take_entry, cycle_});
  open_ += int(take) - int(close);
  freed_last_ = freed;
  cycle_++;
}

// Free the head of one ID at a set offset from the handshake of a new burst of the same ID
int directed(bool late_close) {
  int errors = 0;
  for (int waiting = 0; waiting < 3; waiting++) {
    for (int offset = -3; offset <= 3; offset++) {
      Bench bench(1, late_close);
      bench.reset();
      const int id = 5;

      // Older bursts of the ID, and one of another ID
      for (int i = 0; i <= waiting; i++) bench.step(true, id, -1);
      bench.step(true, 9, -1);
      for (int i = 0; i < 4; i++) bench.step(false, 0, -1);

      // Free the head in cycle 0 and take a new burst of the ID in cycle offset
      for (int cycle = std::min(0, offset); cycle <= std::max(0, offset); cycle++) {
        int free_entry = -1;
        if (cycle == 0) {
          free_entry = bench.head_of(id);
          if (free_entry < 0) std::printf("  offset %d: the ID has no head to free\n", offset);
        }
        while (bench.close_pending() && free_entry >= 0) bench.step(false, 0, -1);
        bench.step(cycle == offset, id, free_entry);
      }

      // Every burst of the ID reaches the head in turn
      for (int cycle = 0; cycle < 40 && bench.open() > 0; cycle++) {
        int head = bench.head_of(id);
        if (head < 0) head = bench.head_of(9);
        if (bench.close_pending() || head < 0) {
          bench.step(false, 0, -1);
        } else {
          bench.step(false, 0, head);
        }
      }
      while (bench.close_pending()) bench.step(false, 0, -1);
      bench.step(false, 0, -1);
      if (bench.open() != 0) {
        std::printf("  %d waiting, offset %d: %d bursts never reached the head\n", waiting, offset, bench.open());
        errors++;
      }
      errors += bench.errors();
    }
  }
  return errors;
}

// Random handshakes and frees over a few IDs, with the table often full
int random_run(uint32_t seed, int ids, bool late_close) {
  Bench bench(seed, late_close);
  bench.reset();
  auto& rng = bench.rng();
  for (int cycle = 0; cycle < 20000; cycle++) {
    bool take = bench.can_take() && (rng() % 100) < 55;
    int id = static_cast<int>(rng() % ids);
    int free_entry = -1;
    if (!bench.close_pending() && (rng() % 100) < 50) {
      int first = static_cast<int>(rng() % ids);
      for (int k = 0; k < ids && free_entry < 0; k++) free_entry = bench.head_of((first + k) % ids);
    }
    bench.step(take, id, free_entry);
    if (cycle % 5000 == 4999) std::printf("  cycle %ld, %d open\n", bench.cycle(), bench.open());
  }
  return bench.errors();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int passed = 0, failed = 0;
  auto report = [&](const char* name, int errors) {
    std::printf("axib_tab: %s %s\n", name, errors ? "FAILED" : "passed");
    (errors ? failed : passed)++;
  };

  std::printf("axib_tab: free_beside_take\n");
  report("free_beside_take", directed(false));
  std::printf("axib_tab: free_beside_take_late_close\n");
  report("free_beside_take_late_close", directed(true));
  std::printf("axib_tab: random_two_ids\n");
  report("random_two_ids", random_run(21, 2, false));
  std::printf("axib_tab: random_eight_ids_late_close\n");
  report("random_eight_ids_late_close", random_run(22, 8, true));
  std::printf("axib_tab: random_all_ids\n");
  report("random_all_ids", random_run(23, 64, true));

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
