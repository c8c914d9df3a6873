// Tag cache testbench

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vqd_tagc_tb.h"
#include "Vqd_tagc_tb__Dpi.h"
#include "svdpi.h"
#include "tagc_model.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

using namespace tagc;

namespace {

constexpr int kTickets = 128;
constexpr int kTicketW = 7;
constexpr long kRangeTimeout = 40000;
constexpr int kReportLimit = 12;
constexpr long kOwedCycles = 2000;

// Seed of the run (+seed=N) and a tag line to trace (+trace=N)
uint64_t run_seed = 1;
int64_t trace_line = -1;

// Protected memory of 256 MB at 2 GB, and the carve-out at 1 GB
constexpr uint32_t kProtBase = 0x8000;
constexpr uint32_t kProtLimit = 0x9000;
constexpr uint32_t kCarveBase = 0x4000;

// Lookups a cycle needed when every read is checked, 2.85 lines a flit at one flit per two cycles
constexpr double kLookupRateTarget = 2.85 / 2;

struct Lookup {
  bool store = false;
  uint64_t tline = 0;
  int chunk = 0;
  uint8_t gmask = 0xf;
  uint16_t stag = 0;
};

struct Lane {
  bool valid = false;
  int ticket = 0;
  Lookup look;
};

struct Outstanding {
  bool live = false;
  bool accepted = false;
  Lookup look;
  Expect expect;
  long cycle = 0;
};

struct Traffic {
  std::vector<uint64_t> pool;
  double store = 0.4;
  double lane0 = 0.8;
  double lane1 = 0.6;
  double same_line = 0.5;
  double full_mask = 0.3;
  int chunks = 8;
  double rop = 0.0;
  bool invalidates = true;
};

struct Fault {
  uint64_t tline = 0;
  uint8_t words = 0;
  bool set_only = false;
  bool not_held = false;
  long cycle = 0;
};

struct Scenario {
  std::string name;
  uint64_t seed = 1;
  std::function<void(class Bench&)> body;
};

uint64_t key(uint64_t tline, int chunk) { return tline * kChunks + static_cast<uint64_t>(chunk); }

void set_field(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) words[bit / 32] |= mask;
    else words[bit / 32] &= ~mask;
  }
}

class Bench {
 public:
  Bench(const Scenario& sc, uint64_t seed)
      : name_(sc.name),
        rng_(seed),
        memory_(config(), seed * 0x9e3779b97f4a7c15ULL, seed ^ 0x6d656d6fULL),
        model_(memory_),
        ctx_(new VerilatedContext) {
    ctx_->randReset(2);
    ctx_->fatalOnError(false);
    top_.reset(new Vqd_tagc_tb{ctx_.get()});
    svSetScope(svGetScopeFromName("TOP.qd_tagc_tb"));
    memory_.fail = [this](const std::string& text) { fail("%s", text.c_str()); };
    memory_.known_line = [this](uint64_t tline) { return named_.count(tline) != 0; };
    memory_.on_write = [this](uint64_t tline, const Line& value) { check_write(tline, value); };
    for (int t = kTickets - 1; t >= 0; t--) free_tickets_.push_back(t);
  }

  static Config config() {
    Config cfg;
    cfg.prot_base = kProtBase;
    cfg.prot_limit = kProtLimit;
    cfg.carve_base = kCarveBase;
    return cfg;
  }

  bool rop_in_reset = false;

  // Called with every result before its ticket is freed, with every read data beat taken, and at range_done
  std::function<void(int, const Outstanding&, uint16_t)> on_result;
  std::function<void(uint64_t)> on_read_data;
  std::function<void(const Outstanding&)> on_accept;
  std::function<void()> on_range_done;

  long accepts() const { return accepts_; }
  long results() const { return results_; }
  bool accepted(int ticket) const { return outstanding_[ticket].live && outstanding_[ticket].accepted; }
  bool range_busy() const { return range_.active; }

  TagMemory& memory() { return memory_; }
  TagModel& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  long cycle() const { return cycle_; }
  int errors() const { return errors_; }
  long corrected() const { return corrected_; }
  long uncorrectable() const { return uncorrectable_; }
  long table_full() const { return table_full_; }
  int damaged_words() const { return damaged_words_; }
  int done_damaged_words() const { return done_damaged_; }
  const std::vector<Fault>& faults() const { return faults_; }
  int report_peak() const { return report_peak_; }

  // Hold the reader of the double-error reports, or release it
  void hold_reports(bool hold) { report_ready_ = !hold; }

  void fail(const char* fmt, ...) {
    if (errors_ < kReportLimit) {
      va_list args;
      va_start(args, fmt);
      std::printf("  FAIL %s (+seed=%llu) cycle %ld: ", name_.c_str(), static_cast<unsigned long long>(run_seed), cycle_);
      std::vprintf(fmt, args);
      std::printf("\n");
      std::fflush(stdout);
      va_end(args);
    }
    errors_++;
  }

  void note(const char* fmt, ...) {
    va_list args;
    va_start(args, fmt);
    std::printf("  %s: ", name_.c_str());
    std::vprintf(fmt, args);
    std::printf("\n");
    std::fflush(stdout);
    va_end(args);
  }

  bool chance(double p) { return p >= 1.0 || (p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p); }
  int draw(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  uint64_t unit_of(uint64_t tline) const { return kProtBase + (tline >> (kRangeLsb - kTagLineSpanLog2)); }

  // Reset the cache from power-up
  void power_up(int cycles) {
    // Start with the reset released so that asserting it is an edge
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    rst_n_ = false;
    for (int i = 0; i < cycles; i++) step();
    rst_n_ = true;
  }

  // Reset in mid-traffic, which cancels everything outstanding
  void reset_pulse(int cycles) {
    rst_n_ = false;
    memory_.reset();
    model_.reset_to_memory();
    stores_open_.clear();
    owed_.clear();
    for (int t = 0; t < kTickets; t++) {
      if (outstanding_[t].live) {
        outstanding_[t].live = false;
        busy_chunks_.erase(key(outstanding_[t].look.tline, outstanding_[t].look.chunk));
        free_tickets_.push_back(t);
      }
    }
    for (int i = 0; i < cycles; i++) step();
    if (range_.active) {
      range_.active = false;
      model_.range_end();
    }
    count_base_[0] = memory_.reads;
    count_base_[1] = memory_.writes;
    count_base_[2] = event_reads_;
    count_base_[3] = event_writes_;
    if (!lanes_[0].valid) fail("no lookup waits for the first cycle after reset");
    for (auto& o : outstanding_) o.accepted = false;
    rst_n_ = true;
  }

  // Queue a lookup for the directed driver, which sends them in order
  void send(const Lookup& look) {
    named_.insert(look.tline);
    directed_.push_back(look);
  }

  size_t queued() const { return directed_.size(); }
  bool lookups_idle() const { return directed_.empty() && !lanes_[0].valid && live_count() == 0; }
  int live_count() const {
    int count = 0;
    for (auto& entry : outstanding_) count += entry.live ? 1 : 0;
    return count;
  }

  // Run until every queued lookup has its result
  bool finish_lookups(long limit) {
    long end = cycle_ + limit;
    while (!lookups_idle() && cycle_ < end) step();
    if (!lookups_idle()) {
      fail("%d lookups still without a result after %ld cycles", live_count(), limit);
      dump_outstanding();
      return false;
    }
    return true;
  }

  // Run until no lookup is outstanding and the tag-line port has been idle for a while
  bool settle_port(long limit) {
    if (!finish_lookups(limit)) return false;
    long end = cycle_ + limit;
    long idle = 0;
    long reads = memory_.reads;
    long writes = memory_.writes;
    while (cycle_ < end && idle < 40) {
      step();
      bool quiet = memory_.idle() && !tl_request_seen_ && !range_.active;
      idle = quiet ? idle + 1 : 0;
    }
    if (idle < 40) {
      fail("tag-line port not idle after %ld cycles (%ld reads and %ld writes in that time, %zu and %zu outstanding, "
           "range operation %s)",
           limit, memory_.reads - reads, memory_.writes - writes, memory_.reads_outstanding(),
           memory_.writes_outstanding(), range_.active ? "running" : "idle");
      return false;
    }
    return true;
  }

  void run(long cycles) {
    for (long i = 0; i < cycles; i++) step();
  }

  // Run random traffic for a number of cycles
  void random_traffic(const Traffic& traffic, long cycles) {
    for (uint64_t tline : traffic.pool) named_.insert(tline);
    traffic_ = &traffic;
    for (long i = 0; i < cycles; i++) {
      if (traffic.rop > 0 && !range_.active && !rop_pulse_ && rst_n_ && chance(traffic.rop)) random_range(traffic);
      step();
    }
    traffic_ = nullptr;
  }

  // Send a range operation in the next cycle
  void start_range(int op, uint32_t base, uint32_t limit, bool quiet) {
    rop_pulse_ = true;
    rop_op_ = op;
    rop_base_ = base;
    rop_limit_ = limit;
    rop_quiet_ = quiet;
  }

  bool wait_range(long limit) {
    long end = cycle_ + limit;
    while ((rop_pulse_ || range_.active) && cycle_ < end) step();
    if (rop_pulse_ || range_.active) {
      fail("range operation %d [0x%x, 0x%x) not done after %ld cycles", range_.op, range_.base, range_.limit, limit);
      return false;
    }
    return true;
  }

  // A range operation with no traffic, checked exactly
  bool quiet_range(int op, uint32_t base, uint32_t limit) {
    if (!settle_port(20000)) return false;
    long writes = memory_.writes;
    start_range(op, base, limit, true);
    if (!wait_range(kRangeTimeout)) return false;
    uint64_t first;
    uint64_t last;
    config().range_lines(base, limit, first, last);
    if (op == kRopInvalidate) {
      if (memory_.writes != writes)
        fail("invalidate [0x%x, 0x%x) wrote %ld tag lines", base, limit, memory_.writes - writes);
      model_.drop_to_memory(first, last);
    } else {
      compare_memory(first, last, op == kRopFlush ? "flush" : "flush-invalidate");
      if (op == kRopFlushInvalidate) model_.drop_to_memory(first, last);
    }
    return true;
  }

  // The memory must hold exactly the model's tags for every line in [first, last)
  int compare_memory(uint64_t first, uint64_t last, const char* what) {
    int wrong = 0;
    for (uint64_t tline : model_.lines()) {
      if (tline < first || tline >= last) continue;
      for (int n = 0; n < kNibbles; n++) {
        Granule& granule = model_.granule(tline, n);
        if (granule.damaged) continue;
        uint8_t held = memory_.nibble(tline, n);
        if (!granule.known) {
          fail("after %s, line %llu nibble %d is still unsettled", what, (unsigned long long)tline, n);
          wrong++;
        } else if (held != granule.value) {
          if (wrong < 4)
            fail("after %s, line %llu nibble %d holds %x in memory, model %x (tag lost)", what,
                 (unsigned long long)tline, n, held, granule.value);
          wrong++;
        }
      }
    }
    if (wrong > 4) fail("after %s, %d nibbles differ from the model", what, wrong);
    if (wrong == 0) model_.synchronize();
    return wrong;
  }

  // Check every chunk of every line with an unsettled tag, then flush everything and compare
  void final_flush() {
    if (!settle_port(60000)) return;
    for (uint64_t tline : model_.lines()) {
      for (int chunk = 0; chunk < kChunks; chunk++) {
        bool unsettled = false;
        for (int g = 0; g < kGranules; g++) unsettled |= !model_.granule(tline, chunk * kGranules + g).known;
        if (unsettled) send({false, tline, chunk, 0xf, 0});
      }
    }
    quiet_range(kRopFlush, kProtBase, kProtLimit);
    if (!injected_ && (corrected_ != 0 || uncorrectable_ != 0))
      fail("%ld corrected and %ld uncorrectable events with no error injected", corrected_, uncorrectable_);
    long before = memory_.writes;
    quiet_range(kRopFlush, kProtBase, kProtLimit);
    if (memory_.writes != before) fail("a second flush wrote %ld lines; the first left them dirty", memory_.writes - before);
    check_event_counts();
  }

  // Count from the last reset, because a reset may cut off the pulse of a request taken just before it
  void check_event_counts() {
    long reads = memory_.reads - count_base_[0];
    long writes = memory_.writes - count_base_[1];
    long read_events = event_reads_ - count_base_[2];
    long write_events = event_writes_ - count_base_[3];
    if (read_events != reads) fail("tl_read events %ld, tag-line reads %ld", read_events, reads);
    if (write_events != writes) fail("tl_write events %ld, tag-line writes %ld", write_events, writes);
  }

  // Measure the lookup rate of a queued stream from its first to its last handshake
  double measured_rate() const {
    if (taken_count_ == 0) return 0;
    return static_cast<double>(taken_count_) / static_cast<double>(last_taken_ - first_taken_ + 1);
  }
  long last_taken() const { return last_taken_; }
  void start_rate() {
    taken_count_ = 0;
    first_taken_ = -1;
    last_taken_ = -1;
  }

  // Find the way of a line in the data array by its contents, which the model knows exactly
  int find_way(uint64_t tline) {
    int set = static_cast<int>(tline % kSets);
    int found = -1;
    for (int way = 0; way < kWays; way++) {
      bool same = true;
      for (int word = 0; word < 8 && same; word++) {
        uint64_t held = static_cast<uint64_t>(data_access(set % 4, 8 * (set / 4) + way, word, 0));
        uint64_t expected = 0;
        for (int n = 0; n < 16; n++)
          expected |= static_cast<uint64_t>(model_.granule(tline, 16 * word + n).value) << (4 * n);
        same = held == expected;
      }
      if (same) {
        if (found >= 0) fail("line %llu matches ways %d and %d of set %d", (unsigned long long)tline, found, way, set);
        found = way;
      }
    }
    if (found < 0) fail("line %llu not found in the data array of set %d", (unsigned long long)tline, set);
    return found;
  }

  // Flip bit (0 to 36) of the directory entry of a way: tag bits first, then the seven check bits
  void flip_dir(uint64_t tline, int way, int bit) {
    int set = static_cast<int>(tline % kSets);
    int row_bit = 37 * way + bit;
    injected_ = true;
    dir_access(set % 4, set / 4, row_bit / 64, static_cast<long long>(1ULL << (row_bit % 64)));
  }

  // Flip bit (0 to 175) of the mask row of a line: valid bit n at n, check bit j of mask word k at 128 + 6k + j
  void flip_mask(uint64_t tline, int way, int bit) {
    int set = static_cast<int>(tline % kSets);
    int row = 8 * (set / 4) + way;
    injected_ = true;
    mask_access(set % 4, row, bit / 64, static_cast<long long>(1ULL << (bit % 64)));
  }

  // Flip data bit (0 to 63) or check bit (64 to 71) of one SECDED word of a line
  void flip(uint64_t tline, int way, int word, int bit) {
    int set = static_cast<int>(tline % kSets);
    int row = 8 * (set / 4) + way;
    injected_ = true;
    if (bit < 64) data_access(set % 4, row, word, static_cast<long long>(1ULL << bit));
    else data_access(set % 4, row, 8, static_cast<long long>(1ULL << (8 * word + bit - 64)));
  }

  bool finish() {
    if (ctx_->gotError()) fail("assertion failed");
    top_->final();
#if VM_COVERAGE
    qd_coverage_write(ctx_.get());
#endif
    return errors_ == 0;
  }

  Vqd_tagc_tb* top() { return top_.get(); }

  void summary() {
    note("%ld cycles, %ld results checked (%ld after acceptance), %ld tags settled after invalidates, range operations %ld/%ld/%ld "
         "(flush/invalidate/both), tag-line reads %ld, writes %ld, at most %zu reads outstanding",
         cycle_, results_, accepts_, settled_, ops_[1], ops_[2], ops_[3], memory_.reads, memory_.writes, memory_.most_reads);
  }

 private:
  struct RangeState {
    bool active = false;
    bool quiet = false;
    int op = 0;
    uint32_t base = 0;
    uint32_t limit = 0;
    uint64_t first = 0;
    uint64_t last = 0;
    long start = 0;
    long done = -1;
  };

  std::string name_;
  std::mt19937_64 rng_;
  TagMemory memory_;
  TagModel model_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vqd_tagc_tb> top_;

  long cycle_ = 0;
  int errors_ = 0;
  bool rst_n_ = false;

  Lane lanes_[2];
  std::deque<Lookup> directed_;
  const Traffic* traffic_ = nullptr;
  std::vector<int> free_tickets_;
  Outstanding outstanding_[kTickets];
  std::set<uint64_t> busy_chunks_;
  std::set<uint64_t> named_;

  bool rop_pulse_ = false;
  bool rop_quiet_ = false;
  int rop_op_ = 0;
  uint32_t rop_base_ = 0;
  uint32_t rop_limit_ = 0;
  RangeState range_;

  bool tl_request_seen_ = false;
  bool tl_held_ = false;
  bool tl_held_write_ = false;
  uint64_t tl_held_addr_ = 0;
  uint32_t tl_held_data_[kLineWords] = {};

  long corrected_ = 0;
  long uncorrectable_ = 0;
  long table_full_ = 0;
  int damaged_words_ = 0;
  int done_damaged_ = -1;
  std::vector<Fault> faults_;
  long event_reads_ = 0;
  long event_writes_ = 0;
  long range_dones_ = 0;
  long results_ = 0;
  long accepts_ = 0;
  long accept_cycle_[kTickets] = {};
  long settled_ = 0;
  long ops_[4] = {};
  long count_base_[4] = {};
  struct Owed {
    long deadline;
    Line tags;
  };
  std::map<uint64_t, int> stores_open_;
  std::map<uint64_t, long> last_store_;
  std::vector<uint64_t> flushed_;
  std::map<uint64_t, Owed> owed_;
  bool injected_ = false;
  bool report_ready_ = true;
  bool report_ready_last_ = true;
  int report_peak_ = 0;

  long taken_count_ = 0;
  long first_taken_ = -1;
  long last_taken_ = -1;

  void dump_outstanding() {
    int shown = 0;
    for (int t = 0; t < kTickets && shown < 4; t++) {
      if (!outstanding_[t].live) continue;
      auto& o = outstanding_[t];
      std::printf("    ticket %d: %s line %llu chunk %d since cycle %ld\n", t, o.look.store ? "store" : "check",
                  (unsigned long long)o.look.tline, o.look.chunk, o.cycle);
      shown++;
    }
  }

  // Start a range operation over part of the pool, or over all of protected memory
  void random_range(const Traffic& traffic) {
    int op = traffic.invalidates ? draw(1, 3) : (chance(0.5) ? kRopFlush : kRopFlushInvalidate);
    uint32_t base = kProtBase;
    uint32_t limit = kProtLimit;
    if (!chance(0.2)) {
      uint64_t tline = traffic.pool[draw(0, static_cast<int>(traffic.pool.size()) - 1)];
      base = static_cast<uint32_t>(unit_of(tline)) - static_cast<uint32_t>(draw(0, 1));
      limit = base + static_cast<uint32_t>(draw(1, 6));
    }
    start_range(op, base, limit, false);
  }

  Lookup random_lookup(const Traffic& traffic, const Lookup* beside) {
    Lookup look;
    for (int attempt = 0; attempt < 8; attempt++) {
      if (beside && chance(traffic.same_line)) look.tline = beside->tline;
      else look.tline = traffic.pool[draw(0, static_cast<int>(traffic.pool.size()) - 1)];
      look.chunk = draw(0, traffic.chunks - 1);
      bool clash = busy_chunks_.count(key(look.tline, look.chunk)) != 0;
      if (beside && beside->tline == look.tline && beside->chunk == look.chunk) clash = true;
      if (!clash) break;
      look.chunk = -1;
    }
    look.store = chance(traffic.store);
    look.gmask = chance(traffic.full_mask) ? 0xf : static_cast<uint8_t>(draw(1, 15));
    look.stag = static_cast<uint16_t>(rng_());
    return look;
  }

  // Place lookups on free lanes, keeping a waiting lane as it is
  void fill_lanes() {
    if (free_tickets_.size() < 2) return;
    auto place = [&](int lane, const Lookup& look) {
      lanes_[lane].valid = true;
      lanes_[lane].look = look;
      lanes_[lane].ticket = free_tickets_.back();
      free_tickets_.pop_back();
      busy_chunks_.insert(key(look.tline, look.chunk));
    };
    if (!directed_.empty()) {
      if (!lanes_[0].valid && busy_chunks_.count(key(directed_.front().tline, directed_.front().chunk)) == 0) {
        place(0, directed_.front());
        directed_.pop_front();
      }
      if (lanes_[0].valid && !lanes_[1].valid && !directed_.empty() &&
          busy_chunks_.count(key(directed_.front().tline, directed_.front().chunk)) == 0) {
        place(1, directed_.front());
        directed_.pop_front();
      }
      return;
    }
    if (!traffic_) return;
    if (!lanes_[0].valid && chance(traffic_->lane0)) {
      Lookup look = random_lookup(*traffic_, nullptr);
      if (look.chunk >= 0) place(0, look);
    }
    if (lanes_[0].valid && !lanes_[1].valid && chance(traffic_->lane1)) {
      Lookup look = random_lookup(*traffic_, &lanes_[0].look);
      if (look.chunk >= 0) place(1, look);
    }
  }

  void drive() {
    top_->rst_n = rst_n_;
    top_->prot_base = kProtBase;
    top_->prot_limit = kProtLimit;
    top_->carve_base = kCarveBase;

    // Lookup lanes
    uint32_t tline_words[3] = {};
    uint32_t valid = 0, store = 0, chunk = 0, gmask = 0, stag = 0, ticket = 0;
    for (int lane = 0; lane < 2; lane++) {
      const Lane& l = lanes_[lane];
      Lookup look = l.look;
      if (!l.valid) {
        look.tline = rng_() & ((1ULL << 37) - 1);
        look.chunk = draw(0, 31);
        look.stag = static_cast<uint16_t>(rng_());
      }
      valid |= (l.valid ? 1u : 0u) << lane;
      store |= (look.store ? 1u : 0u) << lane;
      set_field(tline_words, 37 * lane, 37, look.tline);
      chunk |= static_cast<uint32_t>(look.chunk & 31) << (5 * lane);
      gmask |= static_cast<uint32_t>(look.gmask & 15) << (4 * lane);
      stag |= static_cast<uint32_t>(look.stag) << (16 * lane);
      ticket |= static_cast<uint32_t>(l.valid ? l.ticket : draw(0, kTickets - 1)) << (kTicketW * lane);
    }
    top_->look_valid = valid;
    top_->look_store = store;
    for (int w = 0; w < 3; w++) top_->look_tline[w] = tline_words[w];
    top_->look_chunk = chunk;
    top_->look_gmask = gmask;
    top_->look_stag = stag;
    top_->look_ticket = ticket;

    // Range operation pulse
    top_->rop_valid = (rop_pulse_ && rst_n_) || (!rst_n_ && rop_in_reset) ? 1 : 0;
    top_->rop_op = rop_op_;
    top_->rop_base = rop_base_;
    top_->rop_limit = rop_limit_;
    top_->report_ready = report_ready_ ? 1 : 0;

    // Tag-line memory
    top_->tl_req_ready = rst_n_ && memory_.draw_ready(cycle_) ? 1 : 0;
    const Line* data = rst_n_ ? memory_.offer_read(cycle_) : nullptr;
    top_->tl_rdata_valid = data ? 1 : 0;
    uint32_t words[kLineWords] = {};
    for (int w = 0; w < kLineWords; w++) {
      if (data) {
        for (int n = 0; n < 8; n++) words[w] |= static_cast<uint32_t>((*data)[w * 8 + n]) << (4 * n);
      } else {
        words[w] = static_cast<uint32_t>(rng_());
      }
      top_->tl_rdata[w] = words[w];
    }
    top_->tl_wrsp_valid = rst_n_ && memory_.offer_write_response(cycle_) ? 1 : 0;
  }

 public:
  void step() {
    fill_lanes();
    drive();
    top_->clk = 0;
    top_->eval();

    if (!rst_n_) {
      observe_reset();
    } else {
      observe_results();
      observe_port();
      observe_events();
      observe_range();
      check_owed();
    }
    bool taken = rst_n_ && lanes_[0].valid && top_->look_ready;
    bool rop_sent = rop_pulse_ && rst_n_;

    top_->clk = 1;
    top_->eval();

    if (rop_sent) {
      rop_pulse_ = false;
      range_ = RangeState();
      range_.active = true;
      range_.quiet = rop_quiet_;
      range_.op = rop_op_;
      range_.base = rop_base_;
      range_.limit = rop_limit_;
      range_.start = cycle_;
      ops_[rop_op_ & 3]++;
      if (trace_line >= 0)
        std::printf("    trace cycle %ld: range operation %d [0x%x, 0x%x)\n", cycle_, rop_op_, rop_base_, rop_limit_);
      flushed_.clear();
      config().range_lines(rop_base_, rop_limit_, range_.first, range_.last);
      model_.range_start(rop_op_, range_.first, range_.last);
      if (rop_op_ == kRopInvalidate) widen_outstanding();
      if (rop_op_ != kRopInvalidate)
        for (uint64_t tline : model_.lines())
          if (tline >= range_.first && tline < range_.last && !stores_open_.count(tline)) flushed_.push_back(tline);
    }
    if (taken) take_lookups();
    cycle_++;
  }

 private:
  void take_lookups() {
    for (int lane = 0; lane < 2; lane++) {
      Lane& l = lanes_[lane];
      if (!l.valid) continue;
      Outstanding& o = outstanding_[l.ticket];
      o.live = true;
      o.look = l.look;
      o.cycle = cycle_;
      o.expect = model_.lookup(l.look.tline, l.look.chunk, l.look.store, l.look.gmask, l.look.stag);
      if (static_cast<int64_t>(l.look.tline) == trace_line)
        std::printf("    trace cycle %ld: %s chunk %d gmask %x stag %04x ticket %d\n", cycle_,
                    l.look.store ? "store" : "check", l.look.chunk, l.look.gmask, l.look.stag, l.ticket);
      if (l.look.store) {
        stores_open_[l.look.tline]++;
        last_store_[l.look.tline] = cycle_;
      }
      l.valid = false;
      if (first_taken_ < 0) first_taken_ = cycle_;
      last_taken_ = cycle_;
      taken_count_++;
    }
  }

  void observe_reset() {
    tl_held_ = false;
    if (top_->look_ready) fail("lookup ready during reset");
    if (top_->done_valid) fail("result during reset");
    if (top_->acc_valid) fail("acceptance during reset");
    if (top_->tl_req_valid) fail("tag-line request during reset");
    if (top_->evt_range_done || top_->evt_tl_read || top_->evt_tl_write) fail("event pulse during reset");
  }

  void observe_results() {
    for (int lane = 0; lane < 2; lane++) {
      if (!((top_->acc_valid >> lane) & 1)) continue;
      check_accept((top_->acc_ticket >> (kTicketW * lane)) & (kTickets - 1));
    }
    if (((top_->acc_valid >> 1) & 1) && !(top_->acc_valid & 1)) fail("acceptance on lane 1 alone");
    for (int lane = 0; lane < 2; lane++) {
      if (!((top_->done_valid >> lane) & 1)) continue;
      int ticket = (top_->done_ticket >> (kTicketW * lane)) & (kTickets - 1);
      uint16_t atag = static_cast<uint16_t>(top_->done_atag >> (16 * lane));
      uint8_t uncorr = (top_->done_uncorr >> (4 * lane)) & 15;
      check_result(ticket, atag, uncorr);
    }
  }

  // An accepted check or fetch keeps its place in the order, so a later lookup of its chunk may be sent
  void check_accept(int ticket) {
    Outstanding& o = outstanding_[ticket];
    if (!o.live) {
      fail("acceptance of ticket %d, which has no lookup outstanding", ticket);
      return;
    }
    if (o.look.store) fail("acceptance of store ticket %d", ticket);
    if (o.accepted) fail("second acceptance of ticket %d", ticket);
    o.accepted = true;
    accepts_++;
    accept_cycle_[ticket] = cycle_;
    if (on_accept) on_accept(o);
    busy_chunks_.erase(key(o.look.tline, o.look.chunk));
  }

  void check_result(int ticket, uint16_t atag, uint8_t uncorr) {
    Outstanding& o = outstanding_[ticket];
    if (!o.live) {
      fail("result for ticket %d, which has no lookup outstanding", ticket);
      return;
    }
    const Lookup& look = o.look;
    const Expect& e = o.expect;
    if (e.store) {
      if (uncorr != 0)
        fail("store ticket %d line %llu chunk %d gmask %x: uncorr %x, a store is never refused for damage", ticket,
             (unsigned long long)look.tline, look.chunk, look.gmask, uncorr);
    } else {
      if (uncorr != e.damaged)
        fail("check ticket %d line %llu chunk %d (taken cycle %ld): uncorr %x, expected %x", ticket,
             (unsigned long long)look.tline, look.chunk, o.cycle, uncorr, e.damaged);
      for (int g = 0; g < kGranules; g++) {
        uint8_t seen = (atag >> (4 * g)) & 0xf;
        int nibble = look.chunk * kGranules + g;
        if ((e.damaged >> g) & 1) {
          if (seen != 0)
            fail("check ticket %d line %llu chunk %d granule %d damaged, atag nibble %x, expected 0", ticket,
                 (unsigned long long)look.tline, look.chunk, g, seen);
        } else if (e.known[g]) {
          if (seen != e.value[g])
            fail("check ticket %d line %llu chunk %d granule %d (taken cycle %ld): atag %x, expected %x", ticket,
                 (unsigned long long)look.tline, look.chunk, g, o.cycle, seen, e.value[g]);
        } else if (!((e.candidates[g] >> seen) & 1)) {
          fail("check ticket %d line %llu chunk %d granule %d after an invalidate: atag %x, allowed mask %04x", ticket,
               (unsigned long long)look.tline, look.chunk, g, seen, e.candidates[g]);
        } else if (e.settles) {
          model_.settle(look.tline, nibble, seen);
          settled_++;
        }
      }
    }
    if (static_cast<int64_t>(look.tline) == trace_line)
      std::printf("    trace cycle %ld: result ticket %d chunk %d atag %04x uncorr %x\n", cycle_, ticket, look.chunk, atag,
                  uncorr);
    if (look.store && --stores_open_[look.tline] == 0) stores_open_.erase(look.tline);
    results_++;
    if (on_result) on_result(ticket, o, atag);
    if (!o.accepted) busy_chunks_.erase(key(look.tline, look.chunk));
    o.live = false;
    o.accepted = false;
    free_tickets_.push_back(ticket);
  }

  // A line whose stores all had their results before a flush began, and which took no store since, must reach
  // the memory by the end of the flush. A copy already evicted may still sit in the write-back buffer, so such a
  // line may instead be written within kOwedCycles with the tags it had at range_done.
  void owe_flushed_lines() {
    for (uint64_t tline : flushed_) {
      auto it = last_store_.find(tline);
      if (it != last_store_.end() && it->second >= range_.start) continue;
      Line expected;
      bool exact = true;
      bool same = true;
      for (int n = 0; n < kNibbles; n++) {
        Granule& granule = model_.granule(tline, n);
        exact &= granule.known && !granule.damaged;
        expected[n] = granule.value;
        same &= memory_.nibble(tline, n) == granule.value;
      }
      if (exact && !same) owed_[tline] = {cycle_ + kOwedCycles, expected};
    }
    flushed_.clear();
  }

  void check_owed() {
    for (auto it = owed_.begin(); it != owed_.end();) {
      if (cycle_ > it->second.deadline) {
        fail("line %llu was dirty before a flush in traffic and is still not written %ld cycles after range_done",
             (unsigned long long)it->first, kOwedCycles);
        it = owed_.erase(it);
      } else {
        ++it;
      }
    }
  }

  // A check still in flight when an invalidate starts races the walk, so it may see the tag it was ordered after or
  // what the invalidate leaves
  void widen_outstanding() {
    for (auto& o : outstanding_) {
      if (!o.live || o.look.store || o.look.tline < range_.first || o.look.tline >= range_.last) continue;
      for (int g = 0; g < kGranules; g++) {
        int nibble = o.look.chunk * kGranules + g;
        Granule& granule = model_.granule(o.look.tline, nibble);
        uint16_t before = o.expect.known[g] ? static_cast<uint16_t>(1u << o.expect.value[g]) : o.expect.candidates[g];
        uint16_t after = granule.known ? static_cast<uint16_t>(1u << granule.value) : granule.candidates;
        o.expect.candidates[g] = before | after | static_cast<uint16_t>(1u << memory_.nibble(o.look.tline, nibble));
        o.expect.known[g] = false;
      }
      o.expect.settles = false;
    }
  }

  void check_write(uint64_t tline, const Line& value) {
    if (static_cast<int64_t>(tline) == trace_line) {
      std::printf("    trace cycle %ld: write, chunks", cycle_);
      for (int chunk = 0; chunk < kChunks; chunk++)
        std::printf(" %x%x%x%x", value[4 * chunk + 3], value[4 * chunk + 2], value[4 * chunk + 1], value[4 * chunk]);
      std::printf("\n");
    }
    auto owed = owed_.find(tline);
    if (owed != owed_.end() && owed->second.tags == value) owed_.erase(owed);
    for (int n = 0; n < kNibbles; n++) {
      Granule& granule = model_.granule(tline, n);
      if (granule.damaged) {
        if (value[n] != memory_.nibble(tline, n))
          fail("write of line %llu changes damaged nibble %d from %x to %x", (unsigned long long)tline, n,
               memory_.nibble(tline, n), value[n]);
      } else if (!model_.may_write(tline, n, value[n])) {
        fail("write of line %llu nibble %d: %x was never stored there", (unsigned long long)tline, n, value[n]);
      }
    }
  }

  void observe_port() {
    if (!top_->tl_rdata_ready) fail("tl_rdata_ready low out of reset");
    if (!top_->tl_wrsp_ready) fail("tl_wrsp_ready low out of reset");
    if (top_->tl_rdata_valid && top_->tl_rdata_ready) {
      if (static_cast<int64_t>(memory_.offered_read_line()) == trace_line)
        std::printf("    trace cycle %ld: read data returned\n", cycle_);
      if (on_read_data) on_read_data(memory_.offered_read_line());
      memory_.read_taken();
    }
    if (top_->tl_wrsp_valid && top_->tl_wrsp_ready) memory_.write_response_taken();

    bool valid = top_->tl_req_valid;
    tl_request_seen_ = valid;
    uint32_t data[kLineWords];
    for (int w = 0; w < kLineWords; w++) data[w] = top_->tl_req_data[w];
    bool write = top_->tl_req_write;
    uint64_t address = top_->tl_req_addr;
    if (tl_held_) {
      if (!valid) fail("tag-line request withdrawn before it was taken");
      else if (write != tl_held_write_ || address != tl_held_addr_ ||
               std::memcmp(data, tl_held_data_, sizeof data) != 0)
        fail("tag-line request changed while waiting (0x%llx to 0x%llx)", (unsigned long long)tl_held_addr_,
             (unsigned long long)address);
    }
    if (valid && top_->tl_req_ready) {
      if (!write && address == config().line_address(static_cast<uint64_t>(trace_line)))
        std::printf("    trace cycle %ld: read\n", cycle_);
      memory_.request(cycle_, write, address, data);
      tl_held_ = false;
    } else if (valid) {
      tl_held_ = true;
      tl_held_write_ = write;
      tl_held_addr_ = address;
      std::memcpy(tl_held_data_, data, sizeof data);
    } else {
      tl_held_ = false;
    }
  }

  void observe_events() {
    corrected_ += __builtin_popcount(top_->evt_corrected);
    uncorrectable_ += top_->evt_uncorrectable;
    table_full_ += top_->evt_table_full;
    damaged_words_ = top_->evt_damaged_words;
    report_peak_ = std::max(report_peak_, static_cast<int>(top_->report_count));
    // An event shows the report taken at the previous edge
    if (!report_ready_last_ && top_->evt_uncorrectable) fail("report taken while the reader was held");
    report_ready_last_ = report_ready_;
    if (top_->evt_fault_valid) {
      Fault record;
      record.tline = (static_cast<uint64_t>(top_->evt_fault_tline) & ((1ULL << 37) - 1));
      record.words = top_->evt_fault_words;
      record.set_only = top_->evt_fault_set_only;
      record.not_held = top_->evt_fault_not_held;
      record.cycle = cycle_;
      faults_.push_back(record);
      if (static_cast<int64_t>(record.tline) == trace_line)
        std::printf("    trace cycle %ld: fault record words %02x%s%s\n", cycle_, record.words,
                    record.set_only ? " set only" : "", record.not_held ? " not held" : "");
    }
    event_reads_ += top_->evt_tl_read;
    event_writes_ += top_->evt_tl_write;
  }

  void observe_range() {
    bool busy = top_->rop_busy;
    bool done = top_->evt_range_done;
    if (done) {
      range_dones_++;
      done_damaged_ = top_->evt_damaged_words;
      if (trace_line >= 0) std::printf("    trace cycle %ld: range_done\n", cycle_);
      if (!range_.active || range_.done >= 0) {
        fail("range_done with no range operation running");
      } else {
        range_.done = cycle_;
        if (on_range_done) on_range_done();
        if (range_.quiet && memory_.writes_outstanding() != 0)
          fail("range_done with %zu tag-line writes still waiting for a response", memory_.writes_outstanding());
        if (!range_.quiet) owe_flushed_lines();
      }
    }
    if (!range_.active) {
      if (busy) fail("busy with no range operation running");
      return;
    }
    if (range_.done < 0) {
      if (!busy && !done) fail("busy low while range operation %d runs (started cycle %ld)", range_.op, range_.start);
      if (cycle_ - range_.start > kRangeTimeout) {
        fail("range operation %d started at cycle %ld never finished", range_.op, range_.start);
        range_.active = false;
        model_.range_end();
      }
      return;
    }
    if (cycle_ > range_.done && busy) {
      fail("busy still high a cycle after range_done");
    }
    if (!busy) {
      range_.active = false;
      model_.range_end();
    }
  }

};

// Scenarios

// A few sets, several lines each, so that stores, fills and victim write-backs meet
std::vector<uint64_t> set_pool(std::mt19937_64& rng, const std::vector<int>& sets, int lines_per_set, int blocks) {
  std::vector<uint64_t> pool;
  std::vector<int> order(blocks);
  for (int b = 0; b < blocks; b++) order[b] = b;
  std::shuffle(order.begin(), order.end(), rng);
  for (int set : sets)
    for (int i = 0; i < lines_per_set; i++) pool.push_back(static_cast<uint64_t>(order[i % blocks]) * kSets + set);
  return pool;
}

void random_run(Bench& bench, Traffic traffic, long cycles) {
  bench.power_up(4);
  bench.random_traffic(traffic, cycles);
  bench.final_flush();
  bench.summary();
}

// Fill a line whole, then dirty a few of its chunks
void prepare_line(Bench& b, uint64_t tline, const std::vector<int>& stored) {
  for (int chunk = 0; chunk < kChunks; chunk++) b.send({false, tline, chunk, 0xf, 0});
  for (int chunk : stored) b.send({true, tline, chunk, 0xf, static_cast<uint16_t>(b.rng()())});
  b.settle_port(20000);
}

void check_chunks(Bench& b, uint64_t tline, const std::vector<int>& chunks) {
  for (int chunk : chunks) b.send({false, tline, chunk, 0xf, 0});
  b.finish_lookups(20000);
}

void ecc_scenarios(std::vector<Scenario>& list, uint64_t seed) {
  list.push_back({"ecc_single", seed + 9, [](Bench& b) {
                    b.power_up(4);
                    const uint64_t line = 5 * kSets + 22;
                    prepare_line(b, line, {9, 30});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    // One data bit of word 2 (chunks 8 to 11), then one check bit of word 7 (chunks 28 to 31)
                    long before = b.corrected();
                    b.flip(line, way, 2, 17);
                    check_chunks(b, line, {9, 8});
                    if (b.corrected() == before) b.fail("single data-bit error not counted as corrected");
                    before = b.corrected();
                    b.flip(line, way, 7, 64 + 3);
                    check_chunks(b, line, {30});
                    if (b.corrected() == before) b.fail("single check-bit error not counted as corrected");
                    if (b.uncorrectable() != 0) b.fail("%ld uncorrectable events for single errors", b.uncorrectable());
                    b.note("way %d, %ld corrected events", way, b.corrected());
                    b.final_flush();
                  }});

  list.push_back({"ecc_double", seed + 10, [](Bench& b) {
                    b.power_up(4);
                    const uint64_t line = 7 * kSets + 45;
                    const uint32_t unit = b.unit_of(line);
                    prepare_line(b, line, {5, 12});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    // Two bits of word 1 (chunks 4 to 7), whose chunk 5 is dirty
                    uint8_t older[16];
                    for (int n = 0; n < 16; n++) older[n] = b.memory().nibble(line, 16 + n);
                    b.flip(line, way, 1, 5);
                    b.flip(line, way, 1, 40);
                    b.model().damage(line, 16, 16);
                    check_chunks(b, line, {5, 6, 12, 5});
                    if (b.uncorrectable() != 1) b.fail("%ld uncorrectable events, expected 1", b.uncorrectable());
                    // Store to two damaged granules, which ends their damage only, and to another word
                    b.send({true, line, 4, 0x3, 0x00ff});
                    b.send({true, line, 13, 0xf, 0x2468});
                    b.finish_lookups(20000);
                    check_chunks(b, line, {4, 7, 13});
                    // A flush keeps the carve-out's older tags for the damaged granules and keeps the damage
                    b.quiet_range(kRopFlush, unit, unit + 1);
                    for (int n = 2; n < 16; n++)
                      if (b.memory().nibble(line, 16 + n) != older[n])
                        b.fail("flush wrote damaged nibble %d: %x, older %x", 16 + n, b.memory().nibble(line, 16 + n),
                               older[n]);
                    check_chunks(b, line, {5});
                    // An invalidate keeps the damage, which only stores end
                    b.quiet_range(kRopInvalidate, unit, unit + 1);
                    check_chunks(b, line, {4, 5, 6, 7, 12, 13});
                    b.note("way %d, %ld uncorrectable events", way, b.uncorrectable());
                    b.final_flush();
                  }});

  list.push_back({"ecc_flush", seed + 14, [](Bench& b) {
                    b.power_up(4);
                    const uint64_t line = 4 * kSets + 63;
                    const uint32_t unit = b.unit_of(line);
                    prepare_line(b, line, {1, 17, 30});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    // Errors that no lookup has met before the flush reads the line: one bit in word 0, two in word 4
                    uint8_t older[16];
                    for (int n = 0; n < 16; n++) older[n] = b.memory().nibble(line, 64 + n);
                    b.flip(line, way, 0, 6);
                    b.flip(line, way, 4, 9);
                    b.flip(line, way, 4, 64 + 2);
                    b.model().damage(line, 64, 16);
                    b.quiet_range(kRopFlush, unit, unit + 1);
                    for (int n = 0; n < 16; n++)
                      if (b.memory().nibble(line, 64 + n) != older[n])
                        b.fail("flush wrote damaged nibble %d: %x, older %x", 64 + n, b.memory().nibble(line, 64 + n),
                               older[n]);
                    check_chunks(b, line, {1, 17, 30});
                    // A flush-invalidate drops the line and keeps the damage
                    b.quiet_range(kRopFlushInvalidate, unit, unit + 1);
                    check_chunks(b, line, {1, 16, 17, 30});
                    if (b.corrected() == 0 || b.uncorrectable() == 0)
                      b.fail("%ld corrected and %ld uncorrectable events", b.corrected(), b.uncorrectable());
                    b.final_flush();
                  }});

  list.push_back({"ecc_eviction", seed + 11, [](Bench& b) {
                    b.power_up(4);
                    const int set = 90;
                    const uint64_t line = 2 * kSets + set;
                    prepare_line(b, line, {2, 6});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    uint8_t older[16];
                    for (int n = 0; n < 16; n++) older[n] = b.memory().nibble(line, 16 + n);
                    b.flip(line, way, 1, 0);
                    b.flip(line, way, 1, 63);
                    b.model().damage(line, 16, 16);
                    check_chunks(b, line, {6});
                    // Sixteen other lines of the set, twice over, push the damaged line out
                    for (int round = 0; round < 2; round++)
                      for (int i = 0; i < 16; i++) b.send({false, static_cast<uint64_t>(10 + i) * kSets + set, 0, 0xf, 0});
                    b.settle_port(40000);
                    for (int n = 0; n < 16; n++)
                      if (b.memory().nibble(line, 16 + n) != older[n])
                        b.fail("eviction wrote damaged nibble %d: %x, older %x", 16 + n,
                               b.memory().nibble(line, 16 + n), older[n]);
                    bool evicted = false;
                    for (uint64_t written : b.memory().write_log) evicted |= written == line;
                    if (!evicted) b.fail("the dirty damaged line was not written back after 32 misses in its set");
                    // The evicted line's damaged granules are still answered as damaged
                    long reads = b.memory().reads;
                    check_chunks(b, line, {6, 2, 5});
                    if (b.memory().reads == reads) b.fail("the damaged line was not read again after its eviction");
                    b.note("way %d, %ld uncorrectable events", way, b.uncorrectable());
                    b.final_flush();
                  }});
}

// Expect exactly one fault record of the tag cache, for a tag line and its damaged words or for a set
void expect_fault(Bench& b, uint64_t tline, uint8_t words, bool set_only, bool not_held) {
  if (b.faults().size() != 1) {
    b.fail("%zu fault records of the tag cache, expected 1", b.faults().size());
    return;
  }
  const Fault& f = b.faults().front();
  if (f.tline != tline || f.words != words || f.set_only != set_only || f.not_held != not_held)
    b.fail("fault record line %llu words %02x set only %d not held %d, expected line %llu words %02x set only %d "
           "not held %d",
           (unsigned long long)f.tline, f.words, f.set_only, f.not_held, (unsigned long long)tline, words, set_only,
           not_held);
}

void expect_counts(Bench& b, long uncorrectable, bool corrected) {
  if (b.uncorrectable() != uncorrectable)
    b.fail("%ld uncorrectable events, expected %ld", b.uncorrectable(), uncorrectable);
  if (corrected != (b.corrected() != 0)) b.fail("%ld corrected events", b.corrected());
}

// Directory and mask errors in a clean line (all chunks fetched) or a dirty one (two chunks stored)
void meta_scenarios(std::vector<Scenario>& list, uint64_t seed) {
  for (int dirty = 0; dirty < 2; dirty++) {
    const char* kind = dirty ? "dirty" : "clean";

    list.push_back({std::string("dir_single_") + kind, seed + 40 + dirty, [dirty](Bench& b) {
                      b.power_up(4);
                      const uint64_t line = 6 * kSets + 33;
                      prepare_line(b, line, dirty ? std::vector<int>{3, 20} : std::vector<int>{});
                      int way = b.find_way(line);
                      if (way < 0) return;
                      long reads = b.memory().reads;
                      b.flip_dir(line, way, 11);
                      check_chunks(b, line, {0, 3, 20});
                      expect_counts(b, 0, true);
                      // A second upset of the entry is single again only if the first was scrubbed
                      long corrected = b.corrected();
                      b.flip_dir(line, way, 33);
                      check_chunks(b, line, {1});
                      if (b.corrected() == corrected) b.fail("check-bit error of the entry not corrected");
                      expect_counts(b, 0, true);
                      if (b.memory().reads != reads) b.fail("line read again after a single error");
                      if (!b.faults().empty()) b.fail("fault record for a single error");
                      b.final_flush();
                    }});

    list.push_back({std::string("dir_double_") + kind, seed + 42 + dirty, [dirty](Bench& b) {
                      b.power_up(4);
                      const uint64_t line = 11 * kSets + 70;
                      prepare_line(b, line, dirty ? std::vector<int>{2, 9} : std::vector<int>{});
                      int way = b.find_way(line);
                      if (way < 0) return;
                      long reads = b.memory().reads;
                      b.flip_dir(line, way, 4);
                      b.flip_dir(line, way, 19);
                      // A dirty line is dropped with its stores, which were never written back
                      if (dirty) b.model().lose(line, 0, kNibbles);
                      check_chunks(b, line, {2, 9, 0});
                      expect_counts(b, 1, false);
                      if (b.memory().reads != reads + 1) b.fail("%ld reads after the drop, expected 1", b.memory().reads - reads);
                      if (dirty) expect_fault(b, line % kSets, 0xff, true, false);
                      else if (!b.faults().empty()) b.fail("fault record for a clean line");
                      if (b.damaged_words() != 0) b.fail("%d damaged words held", b.damaged_words());
                      b.final_flush();
                    }});

    list.push_back({std::string("mask_single_") + kind, seed + 44 + dirty, [dirty](Bench& b) {
                      b.power_up(4);
                      const uint64_t line = 3 * kSets + 101;
                      prepare_line(b, line, dirty ? std::vector<int>{9, 30} : std::vector<int>{});
                      int way = b.find_way(line);
                      if (way < 0) return;
                      long reads = b.memory().reads;
                      // A valid bit of word 2 (chunk 10), then a check bit of mask word 7
                      b.flip_mask(line, way, 40);
                      check_chunks(b, line, {10});
                      long corrected = b.corrected();
                      b.flip_mask(line, way, 128 + 6 * 7 + 2);
                      check_chunks(b, line, {30, 9});
                      if (b.corrected() == corrected) b.fail("check-bit error of the mask not corrected");
                      expect_counts(b, 0, true);
                      if (b.memory().reads != reads) b.fail("line read again after a single error");
                      b.final_flush();
                    }});

    list.push_back({std::string("mask_double_") + kind, seed + 46 + dirty, [dirty](Bench& b) {
                      b.power_up(4);
                      const uint64_t line = 8 * kSets + 58;
                      prepare_line(b, line, dirty ? std::vector<int>{9, 30} : std::vector<int>{});
                      int way = b.find_way(line);
                      if (way < 0) return;
                      long reads = b.memory().reads;
                      // Two valid bits of mask word 2 (chunks 8 to 11)
                      b.flip_mask(line, way, 33);
                      b.flip_mask(line, way, 46);
                      if (dirty) b.model().damage(line, 32, 16);
                      check_chunks(b, line, {9, 8, 12});
                      expect_counts(b, 1, false);
                      if (dirty) {
                        expect_fault(b, line, 0x04, false, false);
                        if (b.damaged_words() != 1) b.fail("%d damaged words held, expected 1", b.damaged_words());
                        if (b.memory().reads != reads) b.fail("damaged word read from the carve-out");
                      } else {
                        if (!b.faults().empty()) b.fail("fault record for a clean line");
                        if (b.memory().reads != reads + 1) b.fail("%ld reads after the error, expected 1", b.memory().reads - reads);
                      }
                      b.final_flush();
                    }});
  }
}

// Damaged-word table: stores into a damaged word, a flush of a word never looked up, and a full table
void table_scenarios(std::vector<Scenario>& list, uint64_t seed) {
  list.push_back({"dmg_store_one", seed + 50, [](Bench& b) {
                    b.power_up(4);
                    const uint64_t line = 9 * kSets + 14;
                    prepare_line(b, line, {12, 29});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    // The store finds the double error in word 3 and stores one granule of it
                    b.flip(line, way, 3, 7);
                    b.flip(line, way, 3, 50);
                    b.model().damage(line, 48, 16);
                    b.send({true, line, 13, 0x4, 0x0a00});
                    b.finish_lookups(20000);
                    check_chunks(b, line, {12, 13, 14, 15});
                    expect_counts(b, 1, false);
                    expect_fault(b, line, 0x08, false, false);
                    if (b.damaged_words() != 1) b.fail("%d damaged words held, expected 1", b.damaged_words());
                    // Stores to every other granule of the word empty its entry
                    for (int chunk = 12; chunk < 16; chunk++)
                      b.send({true, line, chunk, static_cast<uint8_t>(chunk == 13 ? 0xb : 0xf), static_cast<uint16_t>(b.rng()())});
                    b.finish_lookups(20000);
                    check_chunks(b, line, {12, 13, 14, 15});
                    b.run(10);
                    if (b.damaged_words() != 0) b.fail("%d damaged words held after every granule was stored", b.damaged_words());
                    b.final_flush();
                  }});

  list.push_back({"dmg_flush_unseen", seed + 51, [](Bench& b) {
                    b.power_up(4);
                    const uint64_t line = 13 * kSets + 87;
                    const uint32_t unit = b.unit_of(line);
                    prepare_line(b, line, {20, 21, 2});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    uint8_t older[16];
                    for (int n = 0; n < 16; n++) older[n] = b.memory().nibble(line, 80 + n);
                    // No lookup meets the double error in word 5 before the flush
                    b.flip(line, way, 5, 12);
                    b.flip(line, way, 5, 64 + 6);
                    b.model().damage(line, 80, 16);
                    b.quiet_range(kRopFlush, unit, unit + 1);
                    expect_counts(b, 1, false);
                    expect_fault(b, line, 0x20, false, false);
                    if (b.done_damaged_words() != 1)
                      b.fail("range done reports %d damaged words, expected 1", b.done_damaged_words());
                    for (int n = 0; n < 16; n++)
                      if (b.memory().nibble(line, 80 + n) != older[n])
                        b.fail("flush wrote damaged nibble %d: %x, older %x", 80 + n, b.memory().nibble(line, 80 + n),
                               older[n]);
                    check_chunks(b, line, {20, 21, 22, 23, 2});
                    b.final_flush();
                  }});

  list.push_back({"dmg_two_words", seed + 53, [](Bench& b) {
                    b.power_up(4);
                    const uint64_t line = 6 * kSets + 29;
                    prepare_line(b, line, {5, 13});
                    int way = b.find_way(line);
                    if (way < 0) return;
                    // One check of word 5 finds double errors in words 1 and 3, and the table takes word 1 only
                    b.flip(line, way, 1, 2);
                    b.flip(line, way, 1, 61);
                    b.flip(line, way, 3, 9);
                    b.flip(line, way, 3, 64 + 1);
                    check_chunks(b, line, {20});
                    b.run(10);
                    expect_counts(b, 1, false);
                    expect_fault(b, line, 0x0a, false, true);
                    if (b.table_full() != 1) b.fail("%ld table-full events, expected 1", b.table_full());
                    if (b.damaged_words() != 1) b.fail("%d damaged words held, expected 1", b.damaged_words());
                    b.model().damage(line, 16, 16);
                    b.model().lose(line, 48, 16);
                    check_chunks(b, line, {5, 4, 13, 12});
                    b.final_flush();
                  }});

  list.push_back({"dmg_full", seed + 52, [](Bench& b) {
                    b.power_up(4);
                    // Five dirty lines of bank 0, each with a double error in word 0 found by a check
                    std::vector<uint64_t> lines;
                    for (int i = 0; i < 5; i++) lines.push_back(static_cast<uint64_t>(i + 2) * kSets + 8 * (i + 1));
                    for (uint64_t line : lines) prepare_line(b, line, {0, 7});
                    for (size_t i = 0; i < lines.size(); i++) {
                      int way = b.find_way(lines[i]);
                      if (way < 0) return;
                      b.flip(lines[i], way, 0, 3);
                      b.flip(lines[i], way, 0, 44);
                      b.model().damage(lines[i], 0, 16);
                      check_chunks(b, lines[i], {1});
                      b.run(10);
                      if (b.table_full() != (i < 4 ? 0 : 1)) b.fail("%ld table-full events after %zu words", b.table_full(), i + 1);
                      if (b.faults().size() != i + 1) b.fail("%zu fault records after %zu words", b.faults().size(), i + 1);
                      else if (b.faults().back().tline != lines[i] || b.faults().back().words != 0x01 ||
                               b.faults().back().not_held != (i == 4))
                        b.fail("fault record %zu: line %llu words %02x not held %d", i, (unsigned long long)b.faults().back().tline,
                               b.faults().back().words, b.faults().back().not_held);
                    }
                    if (b.damaged_words() != 4) b.fail("%d damaged words held, expected 4", b.damaged_words());
                    // The word not held falls back to the carve-out's tags once its own check has its answer
                    b.model().lose(lines[4], 0, 16);
                    check_chunks(b, lines[4], {1, 2, 0});
                    check_chunks(b, lines[0], {2});
                    // A reset empties the table
                    b.send({false, lines[1], 3, 0xf, 0});
                    b.reset_pulse(3);
                    b.run(4);
                    if (b.damaged_words() != 0) b.fail("%d damaged words held after reset", b.damaged_words());
                    check_chunks(b, lines[1], {3, 1});
                    b.final_flush();
                  }});
}

// Double errors in 40 lines over every bank, found while the reader of the reports is held. Two lines of each
// bank are dirty and make fault records, which the damaged-word table holds. The rest are clean.
void report_scenarios(std::vector<Scenario>& list, uint64_t seed) {
  list.push_back({"report_queue_full", seed + 54, [](Bench& b) {
                    constexpr int kLines = 40;
                    constexpr int kDirty = 8;
                    // The queue holds 64 reports and stops new lookups above 24
                    constexpr int kReportDepth = 64;
                    constexpr int kReportOpen = 24;
                    b.power_up(4);
                    std::vector<uint64_t> lines;
                    for (int i = 0; i < kLines; i++)
                      lines.push_back(static_cast<uint64_t>(i + 2) * kSets + static_cast<uint64_t>((5 * i) % kSets));
                    for (int i = 0; i < kLines; i++)
                      prepare_line(b, lines[i], i < kDirty ? std::vector<int>{9} : std::vector<int>{});

                    // Two bits of word 2 (chunks 8 to 11) in every line
                    std::vector<Fault> expected;
                    for (int i = 0; i < kLines; i++) {
                      int way = b.find_way(lines[i]);
                      if (way < 0) return;
                      b.flip(lines[i], way, 2, 6);
                      b.flip(lines[i], way, 2, 51);
                      if (i < kDirty) {
                        b.model().damage(lines[i], 32, 16);
                        Fault fault;
                        fault.tline = lines[i];
                        fault.words = 0x04;
                        expected.push_back(fault);
                      }
                    }

                    // Check every line with the reader held
                    long before = b.uncorrectable();
                    b.hold_reports(true);
                    for (uint64_t line : lines) b.send({false, line, 8, 0xf, 0});
                    b.run(600);
                    if (b.report_peak() <= kReportOpen)
                      b.fail("report queue held at most %d reports, expected more than %d", b.report_peak(), kReportOpen);
                    if (b.report_peak() > kReportDepth)
                      b.fail("report queue held %d reports, more than its %d entries", b.report_peak(), kReportDepth);
                    if (b.lookups_idle()) b.fail("every lookup finished while the report queue was full");
                    if (b.uncorrectable() != before) b.fail("%ld reports left while the reader was held", b.uncorrectable() - before);
                    b.note("%d reports waiting at most, %d lookups held", b.report_peak(), b.live_count());

                    // Release the reader and take every report exactly once
                    b.hold_reports(false);
                    b.finish_lookups(20000);
                    b.run(100);
                    if (b.uncorrectable() - before != kLines)
                      b.fail("%ld uncorrectable events, expected %d", b.uncorrectable() - before, kLines);
                    if (b.faults().size() != expected.size())
                      b.fail("%zu fault records, expected %zu", b.faults().size(), expected.size());
                    for (const Fault& want : expected) {
                      int seen = 0;
                      for (const Fault& got : b.faults())
                        if (got.tline == want.tline && got.words == want.words && !got.set_only && !got.not_held) seen++;
                      if (seen != 1)
                        b.fail("fault record of line %llu words %02x seen %d times", (unsigned long long)want.tline,
                               want.words, seen);
                    }
                    if (b.table_full() != 0) b.fail("%ld table-full events", b.table_full());
                    b.final_flush();
                  }});
}

// Lines of set 0 around a check that misses, and a walk over four of them that reaches the set right behind it.
// With full set the miss takes a victim way, otherwise the way left free.
void walk_behind_miss(Bench& b, int op, const char* what, bool full) {
  const uint64_t missed = 40 * kSets;
  const uint64_t spare = missed + kSets;
  const uint64_t dirty_in = missed + 2 * kSets;
  const uint64_t clean_in = missed + 3 * kSets;
  const uint64_t dirty_out = missed - kSets;
  const std::vector<uint64_t> clean_out = {missed + 5 * kSets, missed + 6 * kSets, missed + 7 * kSets,
                                           missed + 8 * kSets};
  const uint32_t base = b.unit_of(missed);
  const uint32_t limit = b.unit_of(clean_in) + 1;
  uint64_t first;
  uint64_t last;
  Bench::config().range_lines(base, limit, first, last);
  std::vector<uint64_t> clean = clean_out;
  clean.push_back(clean_in);
  if (full) clean.push_back(spare);
  const std::vector<int> chunks = {3, 9, 20};
  int trials = 0;

  for (int delay = -3; delay <= 50; delay++) {
    int chunk = (delay + 3) % kChunks;

    // Drop the missed line and the spare one, then fill the others
    if (!b.quiet_range(kRopInvalidate, base, b.unit_of(spare) + 1)) return;
    for (uint64_t line : clean)
      for (int c : chunks) b.send({false, line, c, 0xf, 0});
    if (!b.finish_lookups(20000)) return;

    // Dirty one line inside the range and one outside, last, so that neither is the victim
    b.send({true, dirty_in, 3, 0xf, static_cast<uint16_t>(b.rng()())});
    b.send({true, dirty_in, 20, 0x5, static_cast<uint16_t>(b.rng()())});
    for (int c : chunks) b.send({false, dirty_in, c, 0xf, 0});
    if (!b.finish_lookups(20000)) return;
    b.send({true, dirty_out, 9, 0xf, static_cast<uint16_t>(b.rng()())});
    for (int c : chunks) b.send({false, dirty_out, c, 0xf, 0});
    if (!b.settle_port(20000)) return;
    long writes = b.memory().writes;
    size_t read_mark = b.memory().read_log.size();

    // Start the walk a few cycles before or after the missing check is taken
    if (delay >= 0) {
      long taken = b.last_taken();
      b.send({false, missed, chunk, 0xf, 0});
      for (int i = 0; i < 100 && b.last_taken() == taken; i++) b.step();
      if (b.last_taken() == taken) b.fail("the check of line %llu was not taken", (unsigned long long)missed);
      b.run(delay);
      b.start_range(op, base, limit, false);
    } else {
      b.start_range(op, base, limit, false);
      b.run(-delay);
      b.send({false, missed, chunk, 0xf, 0});
    }
    if (!b.wait_range(kRangeTimeout) || !b.settle_port(20000)) return;

    // Compare what the walk wrote
    long written = b.memory().writes - writes;
    if (op == kRopInvalidate && written != 0)
      b.fail("%s at delay %d wrote %ld tag lines, expected none", what, delay, written);
    if (op == kRopFlushInvalidate) {
      if (written != 1) b.fail("%s at delay %d wrote %ld tag lines, expected 1", what, delay, written);
      b.compare_memory(first, last, what);
    }
    b.model().drop_to_memory(first, last);

    // Check every line again, and the missed chunk
    for (uint64_t line : clean)
      for (int c : chunks) b.send({false, line, c, 0xf, 0});
    for (int c : chunks) b.send({false, dirty_in, c, 0xf, 0});
    for (int c : chunks) b.send({false, dirty_out, c, 0xf, 0});
    b.send({false, missed, chunk, 0xf, 0});
    if (!b.finish_lookups(20000)) return;
    for (uint64_t line : {dirty_in, clean_in}) {
      auto from = b.memory().read_log.begin() + static_cast<long>(read_mark);
      if (std::find(from, b.memory().read_log.end(), line) == b.memory().read_log.end())
        b.fail("%s at delay %d left line %llu in the cache", what, delay, (unsigned long long)line);
    }

    // Any second result would now meet a free ticket
    b.run(300);
    trials++;
  }
  b.note("%s with the set %s: %d walks, started from 3 cycles before to 50 cycles after the miss", what,
         full ? "full" : "one way short", trials);
}

// The walker meets a held way and then a pinned way in set 0. The held line is dirty, and stores make it fully
// valid while its fill is out, so nothing but the hold keeps the walk from writing it back. The next way holds a
// clean line, and a store to it is sent at each offset from the held line's fill, so that in some walk the store
// passes t3 to t5 just as the walker reaches its way.
void walk_meets_held_and_pinned(Bench& b, int op, const char* what) {
  const uint64_t held = 40 * kSets;
  const uint64_t pinned = 41 * kSets;
  const uint32_t base = b.unit_of(held);
  const uint32_t limit = b.unit_of(pinned) + 1;
  const int pinned_chunk = 9;
  const int last_offset = 30;
  int written = 0;
  int kept = 0;
  int trials = 0;

  for (int offset = 0; offset <= last_offset; offset++) {
    // Empty the cache, so that the held line takes way 0 and the pinned line way 1
    if (!b.quiet_range(kRopFlushInvalidate, kProtBase, kProtLimit)) return;
    b.send({true, held, 0, 0xf, static_cast<uint16_t>(b.rng()())});
    if (!b.finish_lookups(2000)) return;
    b.send({false, pinned, pinned_chunk, 0xf, 0});
    if (!b.settle_port(20000)) return;

    // Miss on the held line, then store to every other chunk while its fill is out
    long fill = -1;
    b.on_read_data = [&](uint64_t tline) {
      if (tline == held) fill = b.cycle();
    };
    long accepts = b.accepts();
    b.send({false, held, 5, 0xf, 0});
    for (int i = 0; i < 200 && b.accepts() == accepts; i++) b.step();
    if (b.accepts() == accepts) {
      b.fail("%s offset %d: the check of line %llu was not accepted", what, offset, (unsigned long long)held);
      return;
    }
    for (int chunk = 1; chunk < kChunks; chunk++) b.send({true, held, chunk, 0xf, static_cast<uint16_t>(b.rng()())});
    while (b.queued() != 0) b.step();
    b.run(20);

    // Start the walk while the fill is out, and store to the pinned line at the offset from the fill
    size_t write_mark = b.memory().write_log.size();
    long start = b.cycle();
    b.start_range(op, base, limit, false);
    while (fill < 0 && b.cycle() < start + 2000) b.step();
    if (fill < 0) {
      b.fail("%s offset %d: no fill of line %llu", what, offset, (unsigned long long)held);
      return;
    }
    if (fill <= start)
      b.fail("%s offset %d: the fill of line %llu came before the walk", what, offset, (unsigned long long)held);
    while (b.cycle() < fill + offset) b.step();
    b.send({true, pinned, pinned_chunk, 0xf, static_cast<uint16_t>(b.rng()())});
    if (!b.wait_range(kRangeTimeout) || !b.settle_port(20000)) return;
    b.on_read_data = nullptr;

    // A flush-invalidate writes the held line back after its fill. It writes the pinned line when the store
    // reached it before the walk, and leaves the line to the store otherwise.
    auto from = b.memory().write_log.begin() + static_cast<long>(write_mark);
    auto to = b.memory().write_log.end();
    if (op == kRopFlushInvalidate) {
      if (std::find(from, to, held) == to)
        b.fail("%s offset %d: line %llu was not written back", what, offset, (unsigned long long)held);
      (std::find(from, to, pinned) != to ? written : kept)++;
    }

    // Check both lines whole, which also settles what an invalidate left open
    for (int chunk = 0; chunk < kChunks; chunk++) {
      b.send({false, held, chunk, 0xf, 0});
      b.send({false, pinned, chunk, 0xf, 0});
    }
    if (!b.finish_lookups(20000)) return;
    trials++;
  }
  b.note("%s over a held and a pinned way: %d walks, the store from 0 to %d cycles after the fill", what, trials,
         last_offset);
  if (op == kRopFlushInvalidate) {
    b.note("%s wrote the pinned line in %d walks and left it to the store in %d", what, written, kept);
    if (written == 0 || kept == 0)
      b.fail("%s: the store never crossed the walker's visit of the pinned line", what);
  }
}

void walk_scenarios(std::vector<Scenario>& list, uint64_t seed) {
  list.push_back({"walk_drop_behind_miss", seed + 15, [](Bench& b) {
                    b.power_up(4);
                    b.memory().read_latency_min = 150;
                    b.memory().read_latency_max = 180;
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    for (bool full : {true, false}) {
                      walk_behind_miss(b, kRopInvalidate, "invalidate", full);
                      walk_behind_miss(b, kRopFlushInvalidate, "flush-invalidate", full);
                    }
                    walk_meets_held_and_pinned(b, kRopFlushInvalidate, "flush-invalidate");
                    walk_meets_held_and_pinned(b, kRopInvalidate, "invalidate");
                    b.final_flush();
                    b.summary();
                  }});

  list.push_back({"range_waits_older_writeback", seed + 17, [](Bench& b) {
                    b.power_up(4);
                    b.memory().read_latency_min = 400;
                    b.memory().read_latency_max = 400;
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    const int set = 37;
                    uint64_t block = 700;

                    // Store one chunk of a line, so it is dirty and only partly valid
                    uint64_t partial = block++ * kSets + set;
                    b.send({true, partial, 0, 0xf, 0x5a5a});
                    if (!b.finish_lookups(2000)) return;

                    // Evict it with store misses, so it waits in the write-back buffer for its completion read
                    long reads = b.memory().reads;
                    for (int i = 0; i < kWays; i++) b.send({true, block++ * kSets + set, 1, 0xf, 0x1234});
                    if (!b.finish_lookups(2000)) return;
                    b.run(20);
                    if (b.memory().reads == reads || b.memory().written(partial)) {
                      b.fail("line %llu was not left waiting for its completion read (reads %ld to %ld)",
                             (unsigned long long)partial, reads, b.memory().reads);
                      return;
                    }

                    // A flush of an empty range must still wait for that write-back
                    b.note("flush started with line %llu in the write-back buffer, %zu reads outstanding",
                           (unsigned long long)partial, b.memory().reads_outstanding());
                    b.start_range(kRopFlush, kProtBase + 0x100, kProtBase + 0x100, true);
                    if (!b.wait_range(kRangeTimeout)) return;
                    if (!b.memory().written(partial))
                      b.fail("range_done before the write-back of line %llu, which was in the buffer at the start",
                             (unsigned long long)partial);
                    b.final_flush();
                    b.summary();
                  }});

  list.push_back({"writeback_turn_in_step", seed + 16, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    const long bound = 2000;
                    uint64_t block = 60;
                    long slowest = 0;
                    // Every bank, with the responses resuming at each phase of the turn
                    for (int round = 0; round < 16; round++) {
                      const int set = 52 + round % 4;
                      const long hold = 300 + round / 4;

                      // Fill the set's eight ways with whole dirty lines
                      std::vector<uint64_t> lines;
                      for (int i = 0; i < kWays; i++) lines.push_back(block++ * kSets + set);
                      for (uint64_t line : lines) b.send({false, line, 0, 0xf, 0});
                      for (uint64_t line : lines) b.send({true, line, 1, 0xf, static_cast<uint16_t>(b.rng()())});
                      if (!b.settle_port(20000)) return;

                      // Hold the write responses and evict dirty lines with store misses until one has to wait
                      b.memory().hold_write_responses = true;
                      uint64_t waiting = 0;
                      for (int i = 0; i < 8 && waiting == 0; i++) {
                        uint64_t line = block++ * kSets + set;
                        b.send({true, line, 2, 0xf, static_cast<uint16_t>(b.rng()())});
                        for (int c = 0; c < 200 && !b.lookups_idle(); c++) b.step();
                        if (!b.lookups_idle()) waiting = line;
                      }
                      if (waiting == 0) {
                        b.fail("set %d: eight store misses over dirty lines all finished with write responses held", set);
                        b.memory().hold_write_responses = false;
                        return;
                      }
                      size_t held = b.memory().writes_outstanding();

                      // Keep the write-back buffer full, then let the responses go
                      b.run(hold);
                      if (b.lookups_idle())
                        b.fail("set %d: store to line %llu finished with every way dirty and %zu writes held", set,
                               (unsigned long long)waiting, held);
                      b.memory().hold_write_responses = false;
                      long resumed = b.cycle();
                      if (!b.finish_lookups(bound)) {
                        b.fail("set %d: store to line %llu not done %ld cycles after the write responses resumed", set,
                               (unsigned long long)waiting, bound);
                        return;
                      }
                      long took = b.cycle() - resumed;
                      slowest = std::max(slowest, took);

                      // Check the stored chunk and a neighbour
                      b.send({false, waiting, 2, 0xf, 0});
                      b.send({false, waiting, 3, 0xf, 0});
                      if (!b.settle_port(20000)) return;
                      b.note("set %d: %zu writes held for %ld cycles, store done %ld cycles after they resumed", set,
                             held, hold, took);
                    }
                    b.note("slowest store %ld cycles after the write responses resumed (bound %ld)", slowest, bound);
                    b.final_flush();
                  }});
}

// Run until a condition holds, at most limit cycles
bool run_until(Bench& b, long limit, const std::function<bool()>& done) {
  long end = b.cycle() + limit;
  while (!done() && b.cycle() < end) b.step();
  return done();
}

uint16_t memory_tags(Bench& b, uint64_t tline, int chunk) {
  uint16_t tags = 0;
  for (int g = 0; g < kGranules; g++)
    tags |= static_cast<uint16_t>(b.memory().nibble(tline, chunk * kGranules + g) << (4 * g));
  return tags;
}

uint16_t model_tags(Bench& b, uint64_t tline, int chunk) {
  uint16_t tags = 0;
  for (int g = 0; g < kGranules; g++)
    tags |= static_cast<uint16_t>(b.model().granule(tline, chunk * kGranules + g).value << (4 * g));
  return tags;
}

struct Seen {
  bool store;
  long taken;
  long cycle;
  uint16_t atag;
};

void acceptance_scenarios(std::vector<Scenario>& list, uint64_t seed) {
  // The model's counterexample: a fetch waits for its fill, a store to the same granule passes it, and a second
  // fetch follows. The first fetch must get the older tag and the second the stored one.
  list.push_back({"fetch_store_fetch_on_fill", seed + 20, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    const uint64_t line = 11 * kSets + 9;
                    const int chunk = 6;
                    std::vector<Seen> seen;
                    b.on_result = [&](int, const Outstanding& o, uint16_t atag) {
                      if (o.look.tline == line) seen.push_back({o.look.store, o.cycle, b.cycle(), atag});
                    };
                    uint16_t older = memory_tags(b, line, chunk);
                    uint16_t newer = static_cast<uint16_t>((older & 0xfff0) | ((older + 1) & 0xf));
                    b.memory().hold_reads = true;
                    b.send({false, line, chunk, 0xf, 0});
                    b.send({true, line, chunk, 0x1, newer});
                    b.send({false, line, chunk, 0xf, 0});
                    bool stored = run_until(b, 500, [&] { return seen.size() == 1; });
                    if (!stored || !seen[0].store) b.fail("the store did not finish while the first fetch waited");
                    if (b.accepts() != 1) b.fail("%ld acceptances before the fill, expected 1", b.accepts());
                    run_until(b, 100, [&] { return b.accepts() == 2; });
                    if (b.accepts() != 2) b.fail("the second fetch was not accepted on the same fill");
                    b.memory().hold_reads = false;
                    if (!b.finish_lookups(2000)) return;
                    std::sort(seen.begin(), seen.end(), [](const Seen& x, const Seen& y) { return x.taken < y.taken; });
                    if (seen.size() != 3) {
                      b.fail("%zu results for the line, expected 3", seen.size());
                    } else {
                      if (seen[0].atag != older) b.fail("first fetch got %04x, expected the older %04x", seen[0].atag, older);
                      if (seen[2].atag != newer) b.fail("second fetch got %04x, expected the stored %04x", seen[2].atag, newer);
                      b.note("first fetch %04x, store %04x, second fetch %04x, the store's result %ld cycles before the "
                             "first fetch's", seen[0].atag, newer, seen[2].atag, seen[0].cycle - seen[1].cycle);
                    }
                    b.on_result = nullptr;
                    b.final_flush();
                  }});

  // A check waits for its fill, a store fills every granule of its chunk, and a fetch of the chunk finds it
  // present. The store and the fetch finish while the fill is held, so the check's answer comes last and must
  // still carry the older tags.
  list.push_back({"check_store_fetch_before_fill", seed + 25, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    const uint64_t line = 13 * kSets + 41;
                    const int chunk = 8;
                    std::vector<Seen> seen;
                    b.on_result = [&](int, const Outstanding& o, uint16_t atag) {
                      if (o.look.tline == line) seen.push_back({o.look.store, o.cycle, b.cycle(), atag});
                    };
                    uint16_t older = memory_tags(b, line, chunk);
                    uint16_t newer = static_cast<uint16_t>(~older);
                    b.memory().hold_reads = true;
                    b.send({false, line, chunk, 0x8, 0});
                    b.send({true, line, chunk, 0xf, newer});
                    b.send({false, line, chunk, 0xf, 0});
                    if (!run_until(b, 500, [&] { return seen.size() == 2; }))
                      b.fail("the store and the fetch did not finish while the check waited");
                    if (b.accepts() != 1) b.fail("%ld acceptances before the fill, expected 1", b.accepts());
                    b.memory().hold_reads = false;
                    if (!b.finish_lookups(2000)) return;
                    if (seen.size() != 3) {
                      b.fail("%zu results for the line, expected 3", seen.size());
                    } else {
                      if (!seen[0].store) b.fail("the first result of the line is not the store's");
                      if (seen[1].atag != newer) b.fail("fetch got %04x, expected the stored %04x", seen[1].atag, newer);
                      if (seen[2].atag != older) b.fail("check got %04x, expected the older %04x", seen[2].atag, older);
                      b.note("check %04x, store %04x, fetch %04x, the check's answer %ld cycles after the fetch's result",
                             seen[2].atag, newer, seen[1].atag, seen[2].cycle - seen[1].cycle);
                    }
                    b.on_result = nullptr;
                    b.final_flush();
                  }});

  // Design review row 13: a checked read waits for its fill, stores make the line fully valid, and set pressure
  // and a flush-invalidate come before the fill returns. The line stays in its way until the fill has merged.
  list.push_back({"fill_held_line", seed + 21, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    const int set = 77;
                    uint64_t block = 300;
                    const uint64_t line = block++ * kSets + set;
                    const uint32_t unit = b.unit_of(line);
                    b.memory().hold_reads = true;
                    b.send({false, line, 25, 0x1, 0});
                    if (!run_until(b, 200, [&] { return b.accepts() == 1; })) b.fail("the checked read was not accepted");
                    long results = b.results();
                    for (int chunk = 0; chunk < kChunks; chunk++)
                      b.send({true, line, chunk, 0xf, static_cast<uint16_t>(b.rng()())});
                    if (!run_until(b, 2000, [&] { return b.results() == results + kChunks; }))
                      b.fail("the stores to the line did not finish while its fill was held");
                    for (int i = 0; i < 10; i++)
                      b.send({true, block++ * kSets + set, 0, 0xf, static_cast<uint16_t>(b.rng()())});
                    b.run(200);
                    b.start_range(kRopFlushInvalidate, unit, unit + 1, false);
                    b.run(300);
                    if (!b.range_busy()) b.fail("the flush-invalidate ended while the line's fill was held");
                    if (b.memory().written(line)) b.fail("line written back while its fill was outstanding");
                    b.memory().hold_reads = false;
                    if (!b.wait_range(kRangeTimeout) || !b.settle_port(20000)) return;
                    uint64_t first;
                    uint64_t last;
                    Bench::config().range_lines(unit, unit + 1, first, last);
                    b.compare_memory(first, last, "flush-invalidate of the held line");
                    for (int chunk = 0; chunk < kChunks; chunk++) b.send({false, line, chunk, 0xf, 0});
                    if (!b.finish_lookups(20000)) return;
                    b.note("line %llu held through 32 stores, 10 misses of its set and a flush-invalidate",
                           (unsigned long long)line);
                    b.final_flush();
                    b.summary();
                  }});

  // A lookup already in the pipeline at a flush command evicts a partial dirty line of the range, which waits for
  // its completion read. Done must wait for its write-back.
  list.push_back({"range_done_after_eviction", seed + 22, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    b.memory().read_latency_min = 300;
                    b.memory().read_latency_max = 300;
                    uint64_t block = 500;
                    int trials = 0;
                    for (int delay = -3; delay <= 8; delay++) {
                      // Fill an empty set in way order with partial dirty lines, so way 0 is the next victim
                      const int set = 64 + delay;
                      std::vector<uint64_t> lines;
                      for (int i = 0; i < kWays; i++) lines.push_back(block++ * kSets + set);
                      for (uint64_t line : lines) b.send({true, line, 0, 0xf, static_cast<uint16_t>(b.rng()())});
                      if (!b.finish_lookups(2000)) return;
                      const uint64_t victim = lines[0];
                      const uint32_t unit = b.unit_of(victim);
                      bool checked = false;
                      b.on_range_done = [&] {
                        checked = true;
                        if (!b.memory().written(victim) || b.memory().pending_writes(victim) != 0)
                          b.fail("delay %d: range_done before the write-back of line %llu had its response", delay,
                                 (unsigned long long)victim);
                        else if (memory_tags(b, victim, 0) != model_tags(b, victim, 0))
                          b.fail("delay %d: line %llu written with the wrong tags", delay, (unsigned long long)victim);
                      };
                      size_t read_mark = b.memory().read_log.size();
                      uint64_t evicting = block++ * kSets + set;
                      if (delay < 0) {
                        b.start_range(kRopFlush, unit, unit + 1, false);
                        b.run(-delay);
                        b.send({true, evicting, 1, 0xf, 0x1234});
                      } else {
                        b.send({true, evicting, 1, 0xf, 0x1234});
                        b.run(delay);
                        b.start_range(kRopFlush, unit, unit + 1, false);
                      }
                      if (!b.wait_range(kRangeTimeout)) return;
                      b.on_range_done = nullptr;
                      if (!checked) b.fail("delay %d: no range_done seen", delay);
                      auto from = b.memory().read_log.begin() + static_cast<long>(read_mark);
                      if (std::find(from, b.memory().read_log.end(), victim) == b.memory().read_log.end())
                        b.fail("delay %d: line %llu was not the victim", delay, (unsigned long long)victim);
                      if (!b.settle_port(20000)) return;
                      trials++;
                    }
                    b.note("%d flushes, from 3 cycles before to 8 cycles after the evicting store", trials);
                    b.final_flush();
                    b.summary();
                  }});

  // Worst case of the answers' wait for result lanes: a hundred lookups wait on one fill while hits fill both
  // lanes in every cycle, so every answer leaves through a cycle without lookups
  list.push_back({"answer_bound", seed + 23, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    b.memory().read_latency_min = 4;
                    b.memory().read_latency_max = 4;
                    const uint64_t waited = 13 * kSets + 8;
                    const uint64_t hit_a = 14 * kSets + 9;
                    const uint64_t hit_b = 15 * kSets + 10;
                    const int waiters = 100;
                    prepare_line(b, hit_a, {});
                    prepare_line(b, hit_b, {});
                    long fill = -1;
                    std::vector<long> answers;
                    b.on_read_data = [&](uint64_t tline) {
                      if (tline == waited) fill = b.cycle();
                    };
                    b.on_result = [&](int, const Outstanding& o, uint16_t) {
                      if (o.look.tline == waited) answers.push_back(b.cycle());
                    };
                    b.memory().hold_reads = true;
                    long accepts = b.accepts();
                    for (int i = 0; i < waiters; i++) b.send({false, waited, i % kChunks, 0xf, 0});
                    if (!run_until(b, 4000, [&] { return b.accepts() == accepts + waiters; })) {
                      b.fail("%ld of %d lookups accepted", b.accepts() - accepts, waiters);
                      return;
                    }
                    for (int i = 0; i < 3000; i++) {
                      b.send({false, hit_a, i % kChunks, 0xf, 0});
                      b.send({false, hit_b, i % kChunks, 0xf, 0});
                    }
                    b.run(100);
                    long results = b.results();
                    b.memory().hold_reads = false;
                    if (!run_until(b, 4000, [&] { return answers.size() == waiters; })) {
                      b.fail("%zu of %d answers", answers.size(), waiters);
                      return;
                    }
                    long drained = b.cycle();
                    double rate = static_cast<double>(b.results() - results - waiters) /
                                  static_cast<double>(drained - fill);
                    long worst = 0;
                    for (size_t k = 1; k <= answers.size(); k++) {
                      long bound = 9 + 15 * static_cast<long>((k + 1) / 2);
                      long took = answers[k - 1] - fill;
                      if (took > bound) b.fail("answer %zu after %ld cycles, bound %ld", k, took, bound);
                      worst = std::max(worst, took - bound);
                    }
                    if (answers.back() - fill > 1000 + 6) b.fail("last answer after %ld cycles", answers.back() - fill);
                    b.note("%d answers in %ld cycles beside %.3f hits a cycle, closest to the bound by %ld cycles",
                           waiters, answers.back() - fill, rate, -worst);
                    if (rate < 1.8) b.fail("hits took only %.3f lanes a cycle, so the lanes were not full", rate);
                    b.on_read_data = nullptr;
                    b.on_result = nullptr;
                    if (!b.finish_lookups(20000)) return;
                    b.final_flush();
                  }});

  // Worst case of a copy from the write-back buffer: the memory gathers read data and returns it back to back,
  // and a miss stream keeps reads coming, so the copy starts its wait inside an unbroken run of read data
  list.push_back({"copy_bound", seed + 24, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    b.memory().read_latency_min = 4;
                    b.memory().read_latency_max = 4;
                    const int set = 40;
                    const long bound = 20;
                    const long lead = 10;
                    uint64_t block = 900;
                    const uint64_t copied = block++ * kSets + set;
                    for (int chunk = 0; chunk < kChunks; chunk++)
                      b.send({true, copied, chunk, 0xf, static_cast<uint16_t>(b.rng()())});
                    // Dirty the other ways too, so the eviction cannot fall back on a clean way
                    for (int i = 0; i < kWays - 1; i++) b.send({true, block++ * kSets + set, 0, 0xf, 0x4321});
                    if (!b.settle_port(20000)) return;
                    b.memory().hold_write_responses = true;
                    b.send({false, block++ * kSets + set, 0, 0xf, 0});
                    if (!b.finish_lookups(2000)) return;
                    b.run(20);
                    if (b.memory().pending_writes(copied) == 0) {
                      b.fail("line %llu is not waiting in the write-back buffer", (unsigned long long)copied);
                      return;
                    }

                    // Record every cycle with read data, and the copied line's acceptance and answer
                    std::set<long> beats;
                    long accepted = -1;
                    long answered = -1;
                    b.on_read_data = [&](uint64_t) { beats.insert(b.cycle()); };
                    b.on_accept = [&](const Outstanding& o) {
                      if (o.look.tline == copied) accepted = b.cycle();
                    };
                    b.on_result = [&](int, const Outstanding& o, uint16_t) {
                      if (o.look.tline == copied) answered = b.cycle();
                    };
                    auto run_length = [&](long cycle) {
                      long length = 0;
                      while (beats.count(cycle - length)) length++;
                      return length;
                    };

                    // Keep misses on other sets queued, and send the copied line's lookup once the read data
                    // has come in every cycle for a while
                    b.memory().gather_reads = 15;
                    uint64_t fresh = 10;
                    bool sent = false;
                    long longest = 0;
                    long end = b.cycle() + 6000;
                    while (answered < 0 && b.cycle() < end) {
                      while (b.queued() < 4) {
                        uint64_t tline = fresh * kSets + (fresh % (kSets - 1) + set + 1) % kSets;
                        fresh++;
                        b.send({false, tline, 0, 0xf, 0});
                      }
                      b.step();
                      long length = run_length(b.cycle() - 1);
                      longest = std::max(longest, length);
                      if (!sent && length >= lead) {
                        b.send({false, copied, 3, 0xf, 0});
                        sent = true;
                      }
                    }
                    b.memory().gather_reads = 0;
                    b.on_accept = nullptr;
                    if (!sent) {
                      b.fail("read data never came %ld cycles in a row, longest run %ld", lead, longest);
                    } else if (answered < 0 || accepted < 0) {
                      b.fail("the lookup of line %llu, copied from the write-back buffer, got no %s",
                             (unsigned long long)copied, accepted < 0 ? "acceptance" : "result");
                    } else {
                      long before = std::max(run_length(accepted), run_length(accepted - 1));
                      std::string pattern;
                      for (long c = accepted - 40; c <= answered; c++)
                        pattern += c == accepted ? 'A' : c == answered ? 'R' : beats.count(c) ? '#' : '.';
                      b.note("read data (#) around the acceptance (A) and the answer (R): %s", pattern.c_str());
                      long waited = 0;
                      for (long cycle : beats) waited += cycle > accepted && cycle <= answered ? 1 : 0;
                      b.note("copy answered %ld cycles after acceptance, %ld read beats meanwhile (bound %ld), "
                             "%ld beats in a row up to the acceptance, longest run %ld",
                             answered - accepted, waited, bound, before, longest);
                      if (before < bound)
                        b.fail("only %ld beats in a row up to the acceptance, so the copy did not wait in a full run",
                               before);
                      if (waited > bound + 1) b.fail("%ld read beats passed the waiting copy, bound %ld", waited, bound);
                    }
                    b.on_read_data = nullptr;
                    b.on_result = nullptr;
                    b.memory().hold_write_responses = false;
                    if (!b.finish_lookups(20000)) return;
                    b.final_flush();
                  }});

  // Worst case of the wait of any answer from a fill. Up to 126 lookups, which leaves the two tickets that a pair of
  // hits needs, wait on one fill, on one fill with the last of them on a second, or on sixteen fills. The reads are
  // held until every waiter is accepted and then return back to back or one in 15 cycles, while hits keep both
  // result lanes busy. The wait is measured from the read data, which comes before the merge.
  list.push_back({"fill_answer_bound", seed + 26, [](Bench& b) {
                    b.power_up(4);
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    b.memory().read_latency_min = 4;
                    b.memory().read_latency_max = 4;
                    const long bound = 1000;
                    const uint64_t hit_a = 14 * kSets + 9;
                    const uint64_t hit_b = 15 * kSets + 10;
                    prepare_line(b, hit_a, {});
                    prepare_line(b, hit_b, {});
                    uint64_t block = 200;
                    long worst = 0;
                    int runs = 0;

                    for (int waiters : {96, 112, 120, 124, 126}) {
                      for (int shape = 0; shape < 3; shape++) {
                        const int lines = shape == 0 ? 1 : shape == 1 ? 2 : 16;
                        for (int spacing : {1, 15}) {
                          // Park the waiters on their fills while the reads are held
                          std::vector<uint64_t> waited;
                          for (int i = 0; i < lines; i++) waited.push_back(block++ * kSets + 20 + 3 * i);
                          std::map<uint64_t, long> fill;
                          std::vector<std::pair<uint64_t, long>> answers;
                          b.on_read_data = [&](uint64_t tline) {
                            if (!fill.count(tline)) fill[tline] = b.cycle();
                          };
                          b.on_result = [&](int, const Outstanding& o, uint16_t) {
                            if (std::find(waited.begin(), waited.end(), o.look.tline) != waited.end())
                              answers.push_back({o.look.tline, b.cycle()});
                          };
                          b.memory().hold_reads = true;
                          long accepts = b.accepts();
                          for (int i = 0; i < waiters; i++) {
                            int line = shape == 1 ? (i + 1 == waiters ? 1 : 0) : i % lines;
                            b.send({false, waited[line], (i / lines) % kChunks, 0xf, 0});
                          }
                          if (!run_until(b, 4000, [&] { return b.accepts() == accepts + waiters; })) {
                            b.fail("%ld of %d lookups accepted", b.accepts() - accepts, waiters);
                            return;
                          }

                          // Fill both result lanes with hits, then let the fills come
                          for (int i = 0; i < 3000; i++) {
                            b.send({false, hit_a, i % kChunks, 0xf, 0});
                            b.send({false, hit_b, i % kChunks, 0xf, 0});
                          }
                          b.run(100);
                          long results = b.results();
                          long released = b.cycle();
                          while (answers.size() < static_cast<size_t>(waiters) && b.cycle() < released + 4000) {
                            b.memory().hold_reads = (b.cycle() - released) % spacing != 0;
                            b.step();
                          }
                          b.memory().hold_reads = false;
                          if (answers.size() < static_cast<size_t>(waiters)) {
                            b.fail("%zu of %d answers", answers.size(), waiters);
                            return;
                          }
                          long drained = b.cycle();
                          double rate = static_cast<double>(b.results() - results - waiters) /
                                        static_cast<double>(drained - released);
                          long longest = 0;
                          for (auto& answer : answers) longest = std::max(longest, answer.second - fill[answer.first]);
                          worst = std::max(worst, longest);
                          b.note("%d waiters on %d fills, one fill in %d cycles: longest wait %ld cycles from the read "
                                 "data, %.3f hits a cycle beside them", waiters, lines, spacing, longest, rate);
                          if (longest > bound)
                            b.fail("%d waiters on %d fills: an answer waited %ld cycles, bound %ld", waiters, lines,
                                   longest, bound);
                          if (rate < 1.75)
                            b.fail("%d waiters on %d fills: only %.3f hits a cycle, so the result lanes were not full",
                                   waiters, lines, rate);
                          b.on_read_data = nullptr;
                          b.on_result = nullptr;
                          if (!b.finish_lookups(20000)) return;
                          runs++;
                        }
                      }
                    }
                    b.note("%d runs, longest wait of an answer %ld cycles from its fill's read data, bound %ld", runs,
                           worst, bound);
                    b.final_flush();
                  }});
}

std::vector<Scenario> scenarios(uint64_t seed) {
  std::vector<Scenario> list;

  list.push_back({"directed_basic", seed, [](Bench& b) {
                    b.power_up(4);
                    // Fill, hit, store and check back on two lines of one set
                    uint64_t a = 3 * kSets + 5;
                    uint64_t c = 9 * kSets + 5;
                    for (int chunk = 0; chunk < 4; chunk++) b.send({false, a, chunk, 0xf, 0});
                    b.send({true, a, 1, 0x5, 0xabcd});
                    b.send({false, a, 1, 0xf, 0});
                    b.send({true, c, 7, 0x8, 0x9000});
                    b.send({false, c, 7, 0x1, 0});
                    b.send({true, c, 7, 0x1, 0x0003});
                    b.send({false, c, 7, 0x1, 0});
                    b.finish_lookups(5000);
                    b.final_flush();
                  }});

  list.push_back({"same_line_meets", seed + 12, [](Bench& b) {
                    b.power_up(4);
                    b.memory().read_latency_min = 30;
                    b.memory().read_latency_max = 40;
                    // A check that must fetch its line, with stores to the other chunks of the line right behind it
                    for (int i = 0; i < 6; i++) {
                      uint64_t line = static_cast<uint64_t>(20 + i) * kSets + 11 + i;
                      b.send({false, line, 3, 0xf, 0});
                      b.send({true, line, 4, static_cast<uint8_t>(1 + i), static_cast<uint16_t>(0x1357 * (i + 1))});
                      b.send({true, line, 2, 0xf, static_cast<uint16_t>(0x2468 * (i + 1))});
                      b.send({false, line, 5, 0xf, 0});
                      b.send({true, line, 3, 0x9, 0x7007});
                      b.send({false, line, 4, 0xf, 0});
                      b.send({false, line, 2, 0xf, 0});
                      b.send({false, line, 3, 0xf, 0});
                    }
                    b.finish_lookups(20000);
                    // Stores to every chunk of one row, two a cycle, then every chunk checked
                    const uint64_t row_line = 33 * kSets + 7;
                    for (int pass = 0; pass < 3; pass++)
                      for (int chunk = 0; chunk < kChunks; chunk++)
                        b.send({true, row_line, chunk, static_cast<uint8_t>(pass == 1 ? 0x5 : 0xf),
                                static_cast<uint16_t>(b.rng()())});
                    for (int chunk = 0; chunk < kChunks; chunk++) b.send({false, row_line, chunk, 0xf, 0});
                    b.finish_lookups(20000);
                    b.final_flush();
                  }});

  list.push_back({"random_sets", seed + 1, [](Bench& b) {
                    Traffic t;
                    t.pool = set_pool(b.rng(), {3, 35, 70, 100}, 12, 16);
                    t.rop = 0.0008;
                    random_run(b, t, 20000);
                  }});

  list.push_back({"random_pressure", seed + 2, [](Bench& b) {
                    Traffic t;
                    t.pool = set_pool(b.rng(), {17, 81}, 24, 32);
                    t.store = 0.6;
                    t.chunks = 32;
                    t.lane0 = 1.0;
                    t.lane1 = 0.9;
                    t.rop = 0.0004;
                    b.memory().read_latency_min = 40;
                    b.memory().read_latency_max = 120;
                    b.memory().write_latency_min = 30;
                    b.memory().write_latency_max = 150;
                    b.memory().ready_chance = 0.5;
                    b.memory().stall_every = 700;
                    b.memory().stall_length = 120;
                    random_run(b, t, 20000);
                  }});

  list.push_back({"random_wide", seed + 13, [](Bench& b) {
                    Traffic t;
                    std::vector<int> sets;
                    for (int set = 0; set < kSets; set += 3) sets.push_back(set);
                    t.pool = set_pool(b.rng(), sets, 10, 16);
                    t.store = 0.35;
                    t.chunks = 32;
                    t.lane0 = 1.0;
                    t.lane1 = 1.0;
                    t.same_line = 0.3;
                    t.rop = 0.0003;
                    b.memory().read_latency_min = 100;
                    b.memory().read_latency_max = 200;
                    b.memory().write_latency_min = 40;
                    b.memory().write_latency_max = 120;
                    b.memory().ready_chance = 0.8;
                    random_run(b, t, 15000);
                  }});

  list.push_back({"random_fast", seed + 3, [](Bench& b) {
                    Traffic t;
                    t.pool = set_pool(b.rng(), {0, 1, 64, 127}, 10, 12);
                    t.store = 0.5;
                    t.chunks = 4;
                    t.same_line = 0.8;
                    t.lane0 = 1.0;
                    t.lane1 = 1.0;
                    t.rop = 0.001;
                    b.memory().read_latency_min = 1;
                    b.memory().read_latency_max = 4;
                    b.memory().write_latency_min = 1;
                    b.memory().write_latency_max = 4;
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    random_run(b, t, 15000);
                  }});

  list.push_back({"store_meets_fill_and_writeback", seed + 4, [](Bench& b) {
                    b.power_up(4);
                    b.memory().read_latency_min = 60;
                    b.memory().read_latency_max = 80;
                    b.memory().write_latency_min = 60;
                    b.memory().write_latency_max = 80;
                    b.memory().ready_chance = 0.6;
                    // Fill set 42 with partial dirty lines allocated by stores
                    const int set = 42;
                    std::vector<uint64_t> lines;
                    for (int i = 0; i < 12; i++) lines.push_back(static_cast<uint64_t>(i + 1) * kSets + set);
                    for (int i = 0; i < kWays; i++) b.send({true, lines[i], 2, 0x6, static_cast<uint16_t>(0x1111 * (i + 1))});
                    b.finish_lookups(20000);
                    // Misses that evict partial dirty victims, with partial stores to the victims and the new lines
                    for (int i = kWays; i < 12; i++) {
                      b.send({false, lines[i], 0, 0xf, 0});
                      b.send({true, lines[i], 1, 0x4, 0x0500});
                      b.send({true, lines[i - kWays], 3, 0x2, 0x00a0});
                      b.send({false, lines[i - kWays], 2, 0xf, 0});
                      b.send({true, lines[i], 0, 0x1, 0x000e});
                      b.send({false, lines[i - kWays], 3, 0xf, 0});
                      b.send({false, lines[i], 1, 0xf, 0});
                    }
                    b.finish_lookups(40000);
                    for (uint64_t line : lines)
                      for (int chunk = 0; chunk < 4; chunk++) b.send({false, line, chunk, 0xf, 0});
                    b.finish_lookups(40000);
                    b.final_flush();
                  }});

  list.push_back({"range_ops", seed + 5, [](Bench& b) {
                    b.power_up(4);
                    // Dirty lines in four 64 KB units, then one quiet operation of each kind
                    std::vector<uint64_t> lines;
                    for (int unit = 0; unit < 4; unit++)
                      for (int i = 0; i < 3; i++) lines.push_back(static_cast<uint64_t>(unit) * 32 + 64 + i * 7);
                    auto dirty = [&](uint16_t tag) {
                      for (uint64_t line : lines)
                        for (int chunk = 0; chunk < 3; chunk++) {
                          b.send({false, line, chunk + 8, 0xf, 0});
                          b.send({true, line, chunk, static_cast<uint8_t>(1 + chunk), static_cast<uint16_t>(tag + chunk)});
                        }
                      b.finish_lookups(20000);
                    };
                    uint32_t unit0 = kProtBase + 2;
                    dirty(0x1234);
                    b.quiet_range(kRopFlush, unit0, unit0 + 1);
                    long before = b.memory().writes;
                    b.quiet_range(kRopFlush, unit0, unit0 + 1);
                    if (b.memory().writes != before) b.fail("flushed lines were left dirty");
                    b.quiet_range(kRopInvalidate, unit0 + 1, unit0 + 2);
                    b.quiet_range(kRopFlushInvalidate, unit0 + 2, unit0 + 3);
                    b.quiet_range(kRopInvalidate, kProtLimit, kProtLimit + 4);
                    b.quiet_range(kRopFlush, unit0 + 3, unit0 + 3);
                    // Lines dropped by an invalidate must be read again on their next lookup
                    long reads = b.memory().reads;
                    for (uint64_t line : lines)
                      if (line >= 96 && line < 160) b.send({false, line, 0, 0xf, 0});
                    b.finish_lookups(20000);
                    if (b.memory().reads - reads != 6)
                      b.fail("after invalidates, 6 dropped lines looked up, %ld tag-line reads", b.memory().reads - reads);
                    dirty(0x5a5a);
                    b.quiet_range(kRopFlushInvalidate, kProtBase, kProtLimit);
                    b.final_flush();
                  }});

  list.push_back({"reset_in_traffic", seed + 6, [](Bench& b) {
                    Traffic t;
                    t.pool = set_pool(b.rng(), {9, 73}, 12, 16);
                    t.store = 0.5;
                    t.rop = 0.0005;
                    b.memory().read_latency_min = 20;
                    b.memory().read_latency_max = 60;
                    b.power_up(4);
                    for (int round = 0; round < 3; round++) {
                      b.random_traffic(t, 3000);
                      long waited = 0;
                      while (b.memory().reads_outstanding() < 2 && waited < 2000) {
                        b.random_traffic(t, 1);
                        waited++;
                      }
                      if (b.memory().reads_outstanding() < 2) b.fail("no tag-line reads outstanding to reset under");
                      uint64_t line = b.memory().read_log.back();
                      b.note("reset with %zu tag-line reads outstanding", b.memory().reads_outstanding());
                      // Reset, then a lookup of a line that was being read, waiting in the first cycle after reset
                      b.send({false, line, 5, 0xf, 0});
                      b.send({true, line, 6, 0xf, 0x7777});
                      // A range operation offered during reset must not be taken
                      b.rop_in_reset = round == 1;
                      b.reset_pulse(3 + round);
                      b.rop_in_reset = false;
                      b.random_traffic(t, 2000);
                    }
                    b.final_flush();
                    b.summary();
                  }});

  list.push_back({"throughput", seed + 7, [](Bench& b) {
                    b.memory().read_latency_min = 4;
                    b.memory().read_latency_max = 8;
                    b.memory().ready_chance = 1.0;
                    b.memory().response_chance = 1.0;
                    b.power_up(4);
                    const uint64_t first = 4096;
                    const int count = 64;
                    double rates[3];
                    for (int pass = 0; pass < 3; pass++) {
                      b.start_rate();
                      for (int i = 0; i < count; i++)
                        for (int chunk = 0; chunk < kChunks; chunk++)
                          b.send({pass == 2, first + i, chunk, 0xf, static_cast<uint16_t>(0x1111 * (i & 15))});
                      b.finish_lookups(50000);
                      rates[pass] = b.measured_rate();
                    }
                    b.note("sequential chunks, lookups per cycle: %.3f missing, %.3f hitting, %.3f storing", rates[0],
                           rates[1], rates[2]);
                    bool pass = rates[1] >= kLookupRateTarget;
                    std::printf("TARGET lookup rate: %.3f a cycle on sequential hits (target: at least %.3f, 2.85 lines "
                                "a flit at one flit per two cycles) %s\n",
                                rates[1], kLookupRateTarget, pass ? "PASS" : "FAIL");
                    if (!pass) b.fail("sequential hits at %.3f lookups a cycle", rates[1]);
                    b.final_flush();
                  }});

  list.push_back({"coalescing", seed + 8, [](Bench& b) {
                    b.memory().ready_chance = 0.8;
                    b.power_up(4);
                    // 1 MB of single-granule stores, each tag line whole before the next
                    const uint64_t first = 1024;
                    const int count = 512;
                    b.start_rate();
                    long granules = 0;
                    for (int i = 0; i < count; i++) {
                      for (int g = 0; g < kGranules; g++)
                        for (int chunk = 0; chunk < kChunks; chunk++) {
                          b.send({true, first + i, chunk, static_cast<uint8_t>(1 << g),
                                  static_cast<uint16_t>(b.rng()())});
                          granules++;
                        }
                    }
                    b.finish_lookups(400000);
                    double rate = b.measured_rate();
                    uint32_t base = b.unit_of(first);
                    b.quiet_range(kRopFlush, base, base + 16);
                    long reads = b.memory().reads;
                    long writes = b.memory().writes;
                    bool pass = reads == 0 && writes * 128 <= granules;
                    std::printf("TARGET coalescing: reads=%ld writes=%ld granules=%ld (target: 0 reads, at most 1 write "
                                "per 128 granules) %s\n",
                                reads, writes, granules, pass ? "PASS" : "FAIL");
                    b.note("store stream at %.3f lookups a cycle", rate);
                    if (!pass) b.fail("coalescing target missed");
                    b.check_event_counts();
                  }});

  ecc_scenarios(list, seed);
  meta_scenarios(list, seed);
  report_scenarios(list, seed);
  table_scenarios(list, seed);
  walk_scenarios(list, seed);
  acceptance_scenarios(list, seed);
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* only = nullptr;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (!std::strncmp(argv[i], "+only=", 6)) only = argv[i] + 6;
    if (!std::strncmp(argv[i], "+trace=", 7)) trace_line = std::strtoll(argv[i] + 7, nullptr, 10);
  }
  run_seed = seed;
  int passed = 0;
  int failed = 0;
  for (auto& sc : scenarios(seed)) {
    if (only && sc.name != only) continue;
    std::printf("Running %s\n", sc.name.c_str());
    std::fflush(stdout);
    Bench bench(sc, sc.seed);
    sc.body(bench);
    bool ok = bench.finish();
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", sc.name.c_str());
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
