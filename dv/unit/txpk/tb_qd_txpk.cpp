// Packer unit testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <unordered_set>
#include <vector>

#include "Vqd_txpk.h"
#include "txpk_flit.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

using namespace txpk;

namespace {

constexpr int kAvailBits = 4;
constexpr int kDebitBits = 3;
constexpr int kHeldBits = 4;
constexpr int kPlenty = 400;
constexpr int kIdleLatencyMax = 3;
constexpr int kServeFlits = 64;
constexpr int kFitViews = 4;
constexpr int kFitBits = 2;

struct Config {
  const char* name = "";
  uint64_t seed = 1;
  long cycles = 20000;
  double arrive[kSources] = {};
  bool saturate[kSources] = {};
  double wreq = 0.3;
  double partial = 0.4;
  double awreq = 0.5;
  int limit[kPools] = {};
  int delay_min = 4;
  int delay_max = 40;
  double grant = 1.0;
  double hold_off = 0.0;
  int hold_len = 40;
  bool x8 = false;
  double flush = 0.0;
  double owed_rate = 0.0;
  uint32_t weight_proto = 0x224;
  uint32_t weight_coh = 0x4212;
  bool drain = true;
  int queue_depth = 8;
  long starve_bound = 0;
  long measure_from = -1;
  bool idle_latency = false;
  unsigned fill_pools = 0;  // pools whose flits must carry four each, or fill the flit
  int fill_after_hold = 0;  // check only the first flit after a grant hold of at least this many cycles
  double stale = 0.0;       // share of pushed messages that their source hides and drops
  double flush_payload = 0.0;  // chance of a flush in the cycle after a take, its payload cycle
  bool link_reset = false;  // a flush also empties the sources, as a link reset does
  long swing = 0;           // cycles between changes of the arrival rates, which then triple every other time
};

struct Stats {
  long flits = 0;
  long lines = 0;
  long msgs = 0;
  long measured_flits = 0;
  long measured_lines = 0;
  long measured_msgs = 0;
  long max_wait[kSources] = {};
  long latency_max[2] = {};
  long latency_min[2] = {1 << 30, 1 << 30};
  long latency_count[2] = {};
  long delivered[kSources] = {};
  long cover[kCoverPoints] = {};
  long fill_flits = 0;
  long fill_ok = 0;
  long fill_halves = 0;
  long fill_msgs = 0;
  long fill_four = 0;
  long measured_halves[3] = {};
  long proto_gap[3] = {};
  long full_flits = 0;
  long tight_takes = 0;
  long popped = 0;
  long held_checks = 0;
  long take_pairs[kSources][3][3] = {};
  long drops_between = 0;
  long payload_flushes = 0;
  long discarded = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const Config& config)
      : cfg_(config), rng_(config.seed), context_(context), top_(new Vqd_txpk{context}) {
    rep_.phase = cfg_.name;
    for (int p = 0; p < kPools; p++) {
      limit_[p] = cfg_.limit[p] < 0 ? 0 : (cfg_.limit[p] == 0 ? kPlenty : cfg_.limit[p]);
      credit_[p] = limit_[p];
    }
    reader_.on_delivered = [this](const Msg& m, long) {
      rep_.check(delivered_serials_.insert(m.serial).second, cycle_, "serial %llu delivered twice",
                 static_cast<unsigned long long>(m.serial));
      schedule_return(m);
    };
  }

  Report run(Stats& stats) {
    errors_before_ = context_->errorCount();
    reset();
    long hold = 0;
    long hold_length = 0;
    for (long n = 0; n < cfg_.cycles; n++) {
      bool draining = cfg_.drain && n >= cfg_.cycles - drain_cycles();
      if (hold > 0) {
        hold--;
        if (hold == 0 && cfg_.fill_after_hold > 0 && hold_length >= cfg_.fill_after_hold) hold_ended_ = true;
      }
      if (!draining && hold == 0 && chance(cfg_.hold_off)) {
        hold = 1 + static_cast<long>(rng_() % cfg_.hold_len);
        hold_length = hold;
      }
      bool flush = !draining && chance(cfg_.flush);
      bool grant = draining || (hold == 0 && chance(cfg_.grant));
      if (cfg_.idle_latency && !draining) idle_arrivals(n);
      step(grant, flush, draining);
      measuring_ = cfg_.measure_from >= 0 && n >= cfg_.measure_from && n < cfg_.cycles - drain_cycles();
      if (n == cfg_.measure_from) {
        base_flits_ = reader_.flits;
        base_lines_ = reader_.lines;
        base_msgs_ = total_delivered();
        proto_halves(base_halves_);
      }
      // Stop measuring when the drain starts, because the queues then run dry
      if (cfg_.measure_from >= 0 && n == cfg_.cycles - drain_cycles()) {
        end_flits_ = reader_.flits;
        end_lines_ = reader_.lines;
        end_msgs_ = total_delivered();
        proto_halves(end_halves_);
      }
    }
    finish(stats);
    rep_.check(context_->errorCount() == errors_before_, cycle_, "%d checker assertions failed",
               context_->errorCount() - errors_before_);
    return rep_;
  }

#if VM_COVERAGE
  ~Bench() { qd_coverage_write(top_->contextp()); }
#endif

 private:
  Config cfg_;
  std::mt19937_64 rng_;
  VerilatedContext* context_;
  std::unique_ptr<Vqd_txpk> top_;
  Report rep_;
  FlitReader reader_;
  std::deque<Msg> queue_[kSources];
  int limit_[kPools] = {};
  int credit_[kPools] = {};
  int shown_[kPools] = {};
  int last_debit_[kPools] = {};
  bool last_take_ok_ = false;
  long stats_tight_ = 0;
  long popped_ = 0;
  bool flushed_ = false;
  int pending_pop_[kSources] = {};
  bool last_adv_ = false;
  int last_take_[kSources] = {};
  long take_pairs_[kSources][3][3] = {};
  long drops_between_ = 0;
  long payload_flushes_ = 0;
  long discarded_ = 0;
  long source_dropped_ = 0;
  std::unordered_set<uint64_t> popped_serials_;
  std::unordered_set<uint64_t> delivered_serials_;

  // Held count model: debits by the cycle of their take and by the cycle of the plan that sent them
  using PoolCounts = std::array<int, kPools>;
  std::map<long, PoolCounts> taken_at_;
  std::map<long, PoolCounts> sent_at_;
  std::deque<long> commits_;
  std::deque<std::pair<long, PoolCounts>> held_seen_;
  PoolCounts taken_run_ = {};
  PoolCounts sent_run_ = {};
  long held_checks_ = 0;
  int owed_[kPools] = {};
  std::vector<std::pair<long, int>> returns_;
  long cycle_ = 0;
  long adv_count_ = 0;
  bool plan_phase_ = false;
  uint64_t serial_ = 1;
  std::deque<long> expect_half0_;
  std::deque<long> expect_half1_;
  uint8_t half0_[kHalfBytes] = {};
  long half0_cycle_ = -1;
  bool have_half0_ = false;
  long base_flits_ = 0;
  long base_lines_ = 0;
  long base_msgs_ = 0;
  long end_flits_ = 0;
  long end_lines_ = 0;
  long end_msgs_ = 0;
  long base_halves_[3] = {};
  long end_halves_[3] = {};
  long gap_[3] = {};
  long gap_max_[3] = {};
  long full_flits_ = 0;
  long max_wait_[kSources] = {};
  Stats* stats_ = nullptr;
  long lat_max_[2] = {};
  long lat_min_[2] = {1 << 30, 1 << 30};
  long lat_count_[2] = {};
  long idle_next_ = 0;
  bool measuring_ = false;
  long fill_flits_ = 0;
  long fill_ok_ = 0;
  long fill_halves_ = 0;
  long fill_msgs_ = 0;
  long fill_four_ = 0;
  bool hold_ended_ = false;
  int errors_before_ = 0;
  int idle_kind_ = 0;

  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  long drain_cycles() const { return cfg_.x8 ? 3000 : 1500; }

  void proto_halves(long* halves) const {
    for (int p = 0; p < 3; p++) halves[p] = 0;
    for (int s = 0; s < kSources; s++) halves[s < 4 ? 0 : (s < 7 ? 1 : 2)] += reader_.delivered_halves[s];
  }

  long total_delivered() const {
    long total = 0;
    for (int s = 0; s < kSources; s++) total += reader_.delivered[s];
    return total;
  }

  int pick_kind(int source) {
    switch (source) {
      case 0: return chance(cfg_.wreq) ? kMkCWreq : kMkCReq;
      case 1: return kMkCSnp;
      case 2: return kMkCRsp;
      case 3: return kMkCDat;
      case 4: return chance(cfg_.awreq) ? kMkAWreq : kMkARreq;
      case 5: return kMkARsp;
      case 6: return kMkADat;
      default: return kMkSDat;
    }
  }

  void push(int source, int kind) {
    Msg m = make_msg(rng_, kind, chance(cfg_.partial), serial_++);
    m.stale = chance(cfg_.stale);
    queue_[source].push_back(m);
  }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->lsm_tx_adv = 1;
    top_->lsm_pk_flush = 0;
    top_->rp_pk_plan_s1 = 0;
    top_->rp_pk_grant_s1 = 0;
    top_->crd_pk_ret_pending = 0;
    top_->cfg_weight_proto = cfg_.weight_proto;
    top_->cfg_weight_coh = cfg_.weight_coh;
    for (int i = 0; i < 4; i++) {
      top_->clk = 0;
      top_->eval();
      rep_.check(!top_->pk_rp_valid_s3, cycle_, "valid half during reset");
      top_->clk = 1;
      top_->eval();
    }
    top_->rst_n = 1;
  }

  void drive(bool adv, bool plan, bool grant, bool flush) {
    top_->lsm_tx_adv = adv;
    top_->lsm_pk_flush = flush;
    top_->rp_pk_plan_s1 = plan;
    top_->rp_pk_grant_s1 = grant;
    // Show each source as it stood before the pop now leaving the packer: the fit fields of its four oldest
    // entries and the payload of its two oldest. A stale entry hides itself and every entry behind it.
    uint32_t valid = 0;
    uint64_t fit = 0;
    uint32_t words[kMsgWords];
    for (int s = 0; s < kSources; s++) {
      int depth = static_cast<int>(queue_[s].size());
      bool shown = true;
      for (int k = 0; k < kFitViews; k++) {
        if (k >= depth) break;
        Msg& m = queue_[s][k];
        shown = shown && !m.stale;
        if (shown) valid |= 1u << (kFitViews * s + k);
        uint64_t fields = (m.line ? 2u : 0u) | (m.ext ? 1u : 0u);
        fit |= fields << (kFitBits * (kFitViews * s + k));
        if (shown && k == pending_pop_[s] && m.visible < 0) {
          m.visible = cycle_;
          m.visible_plan = plan;
        }
      }
      for (int lane = 0; lane < 2; lane++) {
        if (depth > lane) {
          pack_msg(queue_[s][lane], words);
        } else {
          std::memset(words, 0, sizeof(words));
        }
        insert_bits(top_->src_pk_msg, (2 * s + lane) * kMsgBits, words, kMsgBits);
      }
    }
    top_->src_pk_valid = valid;
    top_->src_pk_fit = fit;
    // Show the credits net of every debit so far as the flags of one to four credits
    uint64_t avail = 0;
    for (int p = 0; p < kPools; p++) {
      shown_[p] = std::min(credit_[p], kAvailBits);
      avail |= static_cast<uint64_t>((1u << shown_[p]) - 1) << (kAvailBits * p);
    }
    top_->crd_pk_avail = avail;
    uint32_t ret = 0;
    bool pending = false;
    for (int p = 0; p < kPools; p++) {
      ret |= static_cast<uint32_t>(std::min(owed_[p], 7)) << (kRetBits * p);
      pending = pending || owed_[p] > 0;
    }
    top_->crd_pk_ret = ret;
    top_->crd_pk_ret_pending = pending;
  }

  void step(bool grant_wanted, bool flush, bool draining) {
    bool adv = !cfg_.x8 || (cycle_ % 2 == 0);
    bool plan = adv && plan_phase_;
    bool grant = plan && grant_wanted;

    // The pops and debits of the last cycle's take leave the packer's registers now. The sources apply the
    // pops at the end of this cycle, so the packer still sees the taken entries, and reads their payload.
    uint32_t pops = top_->pk_src_pop;
    uint32_t debits = top_->pk_crd_debit;
    check_pops(pops, debits, last_take_ok_);
    apply_pops(pops);
    count_takes(pops, last_adv_);
    last_adv_ = adv;
    if (!flush && !draining && pops != 0 && chance(cfg_.flush_payload)) {
      flush = true;
      payload_flushes_++;
    }
    last_take_ok_ = adv && !flush;
    PoolCounts held;
    for (int p = 0; p < kPools; p++) {
      held[p] = static_cast<int>((top_->pk_crd_held >> (kHeldBits * p)) & ((1u << kHeldBits) - 1));
    }
    held_seen_.push_back({cycle_, held});
    check_held();

    drive(adv, plan, grant, flush);
    top_->clk = 0;
    top_->eval();

    // Sample what the packer did this cycle
    bool taken = top_->pk_crd_ret_taken;
    bool out_valid = top_->pk_rp_valid_s3;
    bool out_half1 = top_->pk_rp_half1_s3;
    uint8_t out[kHalfBytes];
    for (int w = 0; w < kHalfBytes / 4; w++) {
      uint32_t word = top_->pk_rp_data_s3[w];
      for (int b = 0; b < 4; b++) out[4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
    }

    check_returns(taken, adv, plan, grant, flush);
    if (adv && !flush) check_output(out_valid, out_half1, out);

    top_->clk = 1;
    top_->eval();

    // Apply the cycle's effects
    if (flush) apply_flush();
    settle_sources(flush);
    if (adv) {
      adv_count_++;
      plan_phase_ = !plan_phase_;
    }
    deliver_returns();
    if (!draining) {
      arrivals();
      if (chance(cfg_.owed_rate)) owed_[rng_() % kPools]++;
    }
    cycle_++;
  }

  void check_pops(uint32_t pops, uint32_t debits, bool take_ok) {
    int expect_debit[kPools] = {};
    for (int s = 0; s < kSources; s++) {
      bool lane0 = (pops >> (2 * s)) & 1;
      bool lane1 = (pops >> (2 * s + 1)) & 1;
      if (!lane0 && !lane1) continue;
      rep_.check(!lane1 || lane0, cycle_, "source %d pops lane 1 without lane 0", s);
      rep_.check(static_cast<int>(queue_[s].size()) >= (lane1 ? 2 : 1), cycle_, "source %d pops an empty lane", s);
      rep_.check(take_ok, cycle_, "pop of a take outside an advancing cycle");
      for (int lane = 0; lane < (lane1 ? 2 : 1) && lane < static_cast<int>(queue_[s].size()); lane++) {
        const Msg& m = queue_[s][lane];
        expect_debit[kind_pool(m.kind)]++;
        if (kind_line_pool(m.kind) >= 0) expect_debit[kind_line_pool(m.kind)]++;
      }
    }
    for (int p = 0; p < kPools; p++) {
      int debit = static_cast<int>((debits >> (kDebitBits * p)) & 7);
      rep_.check(debit == expect_debit[p], cycle_, "pool %d debit %d, pops need %d", p, debit, expect_debit[p]);
      rep_.check(debit <= shown_[p], cycle_, "pool %d debit %d, %d credits shown to the take", p, debit, shown_[p]);
      rep_.check(debit <= credit_[p], cycle_, "pool %d debit %d with %d credits", p, debit, credit_[p]);
      credit_[p] -= debit;
      if (debit > 0 && credit_[p] < 4 && last_debit_[p] > 0) stats_tight_++;
      last_debit_[p] = debit;
    }
  }

  void check_returns(bool taken, bool adv, bool plan, bool grant, bool flush) {
    bool pending = top_->crd_pk_ret_pending;
    if (taken) {
      rep_.check(adv && plan && grant && !flush, cycle_, "returns taken outside a granted plan cycle");
      uint32_t ret = top_->crd_pk_ret;
      reader_.expected_crd.push_back(ret);
      for (int p = 0; p < kPools; p++) owed_[p] -= static_cast<int>((ret >> (kRetBits * p)) & 7);
      commits_.push_back(cycle_);
      expect_half0_.push_back(adv_count_ + 2);
      expect_half1_.push_back(adv_count_ + 3);
    } else {
      rep_.check(!(grant && pending && !flush), cycle_, "credit returns pending but no flit planned");
    }
  }

  void check_output(bool valid, bool half1, const uint8_t* out) {
    bool want0 = !expect_half0_.empty() && expect_half0_.front() == adv_count_;
    bool want1 = !expect_half1_.empty() && expect_half1_.front() == adv_count_;
    rep_.check(valid == (want0 || want1), cycle_, "half valid %d, expected %d", valid, want0 || want1);
    if (!valid) return;
    rep_.check(half1 == want1, cycle_, "half1 flag %d, expected %d", half1, want1);
    if (want0) expect_half0_.pop_front();
    if (want1) expect_half1_.pop_front();
    if (!half1) {
      std::memcpy(half0_, out, kHalfBytes);
      half0_cycle_ = cycle_;
      have_half0_ = true;
      return;
    }
    rep_.check(have_half0_, cycle_, "half 1 without half 0");
    if (!have_half0_) return;
    have_half0_ = false;
    long before = total_delivered();
    std::deque<Msg> heads[kSources];
    for (int s = 0; s < kSources; s++) heads[s] = reader_.expected[s];
    reader_.read(half0_, out, half0_cycle_, rep_);
    if (measuring_ && cfg_.fill_pools != 0 && (cfg_.fill_after_hold == 0 || hold_ended_)) count_fill();
    if (measuring_) {
      for (int p = 0; p < 3; p++) {
        gap_[p] = reader_.last_proto[p] ? 0 : gap_[p] + 1;
        gap_max_[p] = std::max(gap_max_[p], gap_[p]);
      }
      if (reader_.last_halves >= 2 * kSlots - 1) full_flits_++;
    }
    hold_ended_ = false;

    // Waiting and latency of the heads this flit carried, and the debits its plan sent
    long commit = commits_.empty() ? -1 : commits_.front();
    rep_.check(commit >= 0, cycle_, "flit with no plan");
    if (!commits_.empty()) commits_.pop_front();
    PoolCounts& sent = sent_at_[commit];
    for (int s = 0; s < kSources; s++) {
      size_t taken = heads[s].size() - reader_.expected[s].size();
      for (size_t i = 0; i < taken; i++) {
        const Msg& m = heads[s][i];
        add_debit(sent, m);
        long latency = half0_cycle_ - m.visible;
        if (cfg_.idle_latency) {
          int phase = m.visible_plan ? 0 : 1;
          lat_max_[phase] = std::max(lat_max_[phase], latency);
          lat_min_[phase] = std::min(lat_min_[phase], latency);
          lat_count_[phase]++;
        }
      }
    }
    (void)before;
  }

  // A flit of backlogged small messages holds four of each class, or leaves at most one slot free
  void count_fill() {
    bool four = true;
    int msgs = 0;
    for (int p = 0; p < kPools; p++) {
      msgs += reader_.last_class[p];
      if ((cfg_.fill_pools >> p) & 1) four = four && reader_.last_class[p] == kClassMax;
    }
    bool full = reader_.last_halves >= 2 * kSlots - 2;
    fill_flits_++;
    fill_halves_ += reader_.last_halves;
    fill_msgs_ += msgs;
    if (four) fill_four_++;
    if (four || full) fill_ok_++;
    rep_.check(four || full, cycle_, "flit with %d messages in %d half-slots, neither four of each class nor full", msgs,
               reader_.last_halves);
  }

  static void add_debit(PoolCounts& counts, const Msg& m) {
    counts[kind_pool(m.kind)]++;
    if (kind_line_pool(m.kind) >= 0) counts[kind_line_pool(m.kind)]++;
  }

  // Check every held count once the flits of all plans before it are read: it holds every debit taken before
  // its cycle less those of the messages that plans before its cycle sent
  void check_held() {
    while (!held_seen_.empty()) {
      long t = held_seen_.front().first;
      if (!commits_.empty() && commits_.front() <= t - 1) return;
      while (!taken_at_.empty() && taken_at_.begin()->first <= t - 1) {
        for (int p = 0; p < kPools; p++) taken_run_[p] += taken_at_.begin()->second[p];
        taken_at_.erase(taken_at_.begin());
      }
      while (!sent_at_.empty() && sent_at_.begin()->first <= t - 1) {
        for (int p = 0; p < kPools; p++) sent_run_[p] += sent_at_.begin()->second[p];
        sent_at_.erase(sent_at_.begin());
      }
      for (int p = 0; p < kPools; p++) {
        int expect = taken_run_[p] - sent_run_[p];
        rep_.check(held_seen_.front().second[p] == expect, t, "pool %d held count %d, %d debited and not sent", p,
                   held_seen_.front().second[p], expect);
      }
      held_checks_++;
      held_seen_.pop_front();
    }
  }

  // Note the entries that the pops take. They leave their source at the end of the cycle.
  void apply_pops(uint32_t pops) {
    for (int s = 0; s < kSources; s++) {
      int count = static_cast<int>((pops >> (2 * s)) & 1) + static_cast<int>((pops >> (2 * s + 1)) & 1);
      pending_pop_[s] = std::min(count, static_cast<int>(queue_[s].size()));
      for (int i = 0; i < pending_pop_[s]; i++) {
        const Msg& m = queue_[s][i];
        rep_.check(popped_serials_.insert(m.serial).second, cycle_, "serial %llu popped twice",
                   static_cast<unsigned long long>(m.serial));
        popped_++;
        add_debit(taken_at_[cycle_ - 1], m);
        if (m.visible >= 0) max_wait_[s] = std::max(max_wait_[s], cycle_ - m.visible);
        reader_.expected[s].push_back(m);
      }
    }
  }

  // Count the takes of every source in consecutive cycles
  void count_takes(uint32_t pops, bool take_cycle) {
    if (!take_cycle) return;
    for (int s = 0; s < kSources; s++) {
      int count = static_cast<int>((pops >> (2 * s)) & 1) + static_cast<int>((pops >> (2 * s + 1)) & 1);
      take_pairs_[s][last_take_[s]][count]++;
      last_take_[s] = count;
    }
  }

  // Apply the pops at the end of the cycle, then drop a stale head behind them. A link reset empties the
  // sources, and the pop that leaves the packer in its cycle goes with them.
  void settle_sources(bool flush) {
    for (int s = 0; s < kSources; s++) {
      for (int i = 0; i < pending_pop_[s]; i++) queue_[s].pop_front();
      if (!queue_[s].empty() && queue_[s].front().stale) {
        if (pending_pop_[s] > 0) drops_between_++;
        queue_[s].pop_front();
        source_dropped_++;
      }
      pending_pop_[s] = 0;
      if (flush && cfg_.link_reset) {
        source_dropped_ += static_cast<long>(queue_[s].size());
        queue_[s].clear();
      }
    }
  }

  void apply_flush() {
    flushed_ = true;
    for (int s = 0; s < kSources; s++) discarded_ += static_cast<long>(reader_.expected[s].size());
    discarded_ += reader_.waiting_lines();
    reader_.reset();
    taken_at_.clear();
    sent_at_.clear();
    commits_.clear();
    held_seen_.clear();
    taken_run_ = {};
    sent_run_ = {};
    expect_half0_.clear();
    expect_half1_.clear();
    have_half0_ = false;
    returns_.clear();
    for (int p = 0; p < kPools; p++) {
      credit_[p] = limit_[p];
      owed_[p] = 0;
    }
  }

  void schedule_return(const Msg& m) {
    long delay = cfg_.delay_min + static_cast<long>(rng_() % (cfg_.delay_max - cfg_.delay_min + 1));
    returns_.push_back({cycle_ + delay, kind_pool(m.kind)});
    if (kind_line_pool(m.kind) >= 0) returns_.push_back({cycle_ + delay, kind_line_pool(m.kind)});
  }

  void deliver_returns() {
    for (size_t i = 0; i < returns_.size();) {
      if (returns_[i].first <= cycle_) {
        int p = returns_[i].second;
        credit_[p]++;
        rep_.check(credit_[p] <= limit_[p], cycle_, "pool %d credit above its limit", p);
        returns_[i] = returns_.back();
        returns_.pop_back();
      } else {
        i++;
      }
    }
  }

  double arrive_rate(int source) const {
    bool high = cfg_.swing > 0 && (cycle_ / cfg_.swing) % 2 == 1;
    return high ? std::min(0.9, 3 * cfg_.arrive[source]) : cfg_.arrive[source];
  }

  void arrivals() {
    for (int s = 0; s < kSources; s++) {
      int depth = static_cast<int>(queue_[s].size());
      if (cfg_.saturate[s]) {
        while (depth < cfg_.queue_depth) {
          push(s, pick_kind(s));
          depth++;
        }
      } else if (chance(arrive_rate(s)) && depth < cfg_.queue_depth) {
        push(s, pick_kind(s));
        if (chance(0.5) && depth + 1 < cfg_.queue_depth) push(s, pick_kind(s));
      }
    }
  }

  // One message at a time into an idle packer, alternating kinds and flit phases
  void idle_arrivals(long n) {
    bool idle = reader_.owed_slots() == 0 && !have_half0_ && expect_half0_.empty() && expect_half1_.empty();
    for (int s = 0; s < kSources; s++) idle = idle && queue_[s].empty() && reader_.expected[s].empty();
    if (!idle || n < idle_next_) return;
    static const int kinds[] = {kMkCReq, kMkCWreq, kMkCSnp, kMkCRsp, kMkCDat, kMkARreq, kMkAWreq,
                                kMkARsp, kMkADat,  kMkSDat};
    int kind = kinds[idle_kind_ % 10];
    Msg m = make_msg(rng_, kind, (idle_kind_ / 10) % 2 == 1, serial_++);
    queue_[m.source].push_back(m);
    idle_kind_++;
    idle_next_ = n + 6 + static_cast<long>(rng_() % 3);
  }

  void finish(Stats& stats) {
    if (cfg_.drain) {
      for (int s = 0; s < kSources; s++) {
        if (cfg_.limit[kind_pool(pick_kind_for_check(s))] < 0) continue;
        rep_.check(queue_[s].empty(), cycle_, "source %d still holds %zu messages after the drain", s,
                   queue_[s].size());
        rep_.check(reader_.expected[s].empty(), cycle_, "source %d: %zu popped messages never arrived", s,
                   reader_.expected[s].size());
      }
      rep_.check(reader_.owed_slots() == 0, cycle_, "a line is still incomplete after the drain");
      rep_.check(static_cast<long>(delivered_serials_.size()) + discarded_ == popped_, cycle_,
                 "%ld messages popped, %zu delivered and %ld discarded by a flush", popped_,
                 delivered_serials_.size(), discarded_);
    }
    if (cfg_.starve_bound > 0) {
      for (int s = 0; s < kSources; s++) {
        rep_.check(max_wait_[s] <= cfg_.starve_bound, cycle_, "source %d waited %ld cycles", s, max_wait_[s]);
      }
    }
    stats.flits = reader_.flits;
    stats.lines = reader_.lines;
    stats.msgs = total_delivered();
    stats.measured_flits = end_flits_ - base_flits_;
    stats.measured_lines = end_lines_ - base_lines_;
    stats.measured_msgs = end_msgs_ - base_msgs_;
    for (int s = 0; s < kSources; s++) {
      stats.max_wait[s] = max_wait_[s];
      stats.delivered[s] = reader_.delivered[s];
    }
    for (int point = 0; point < kCoverPoints; point++) stats.cover[point] = reader_.cover[point];
    stats.fill_flits = fill_flits_;
    stats.fill_ok = fill_ok_;
    stats.fill_halves = fill_halves_;
    stats.fill_msgs = fill_msgs_;
    stats.fill_four = fill_four_;
    for (int p = 0; p < 3; p++) {
      stats.measured_halves[p] = end_halves_[p] - base_halves_[p];
      stats.proto_gap[p] = gap_max_[p];
    }
    stats.full_flits = full_flits_;
    stats.tight_takes = stats_tight_;
    stats.popped = popped_;
    stats.held_checks = held_checks_;
    std::memcpy(stats.take_pairs, take_pairs_, sizeof(take_pairs_));
    stats.drops_between = drops_between_;
    stats.payload_flushes = payload_flushes_;
    stats.discarded = discarded_;
    for (int p = 0; p < 2; p++) {
      stats.latency_max[p] = lat_max_[p];
      stats.latency_min[p] = lat_min_[p];
      stats.latency_count[p] = lat_count_[p];
    }
  }

  int pick_kind_for_check(int source) const {
    static const int kinds[kSources] = {kMkCReq, kMkCSnp, kMkCRsp, kMkCDat, kMkARreq, kMkARsp, kMkADat, kMkSDat};
    return kinds[source];
  }
};

struct Tally {
  int passed = 0;
  int failed = 0;
  void add(const char* name, uint64_t seed, const Report& rep, const char* extra) {
    bool ok = rep.errors == 0 && rep.checks > 0;
    if (ok) {
      passed++;
    } else {
      failed++;
    }
    std::printf("%s %-14s seed %-4llu %8ld checks %s%s\n", ok ? "PASS" : "FAIL", name,
                static_cast<unsigned long long>(seed), rep.checks, extra, "");
    std::fflush(stdout);
  }
};

Config base_mixed(const char* name, uint64_t seed) {
  Config c;
  c.name = name;
  c.seed = seed;
  std::mt19937_64 rng(seed * 7919);
  for (int s = 0; s < kSources; s++) c.arrive[s] = 0.05 + 0.3 * std::uniform_real_distribution<double>(0, 1)(rng);
  for (int p = 0; p < kPools; p++) c.limit[p] = 1 + static_cast<int>(rng() % 8);
  c.grant = 0.8;
  c.hold_off = 0.01;
  c.owed_rate = 0.2;
  c.delay_min = 4;
  c.delay_max = 60;
  c.weight_proto = static_cast<uint32_t>(rng() & 0xFFF);
  c.weight_coh = static_cast<uint32_t>(rng() & 0xFFFF);
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Count failed assertions per test instead of stopping at the first
  context->fatalOnError(false);
  context->errorLimit(1 << 30);
  Tally tally;
  char extra[256];
  long cover[kCoverPoints] = {};
  auto gather = [&cover](const Stats& st) {
    for (int point = 0; point < kCoverPoints; point++) cover[point] += st.cover[point];
  };

  // Idle latency, every kind in both flit phases
  {
    Config c;
    c.name = "idle_latency";
    c.seed = 11;
    c.cycles = 4000;
    c.idle_latency = true;
    c.owed_rate = 0.0;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.latency_count[0] > 20 && st.latency_count[1] > 20, 0, "too few latency samples");
    rep.check(st.latency_max[0] <= 2, 0, "head shown in a plan cycle reached half 0 after %ld cycles",
              st.latency_max[0]);
    rep.check(st.latency_max[1] <= kIdleLatencyMax, 0, "head reached half 0 after %ld cycles", st.latency_max[1]);
    std::snprintf(extra, sizeof(extra),
                  "  head to half 0: %ld cycles in a plan cycle, %ld in the other (port to PHY %ld)",
                  st.latency_max[0], st.latency_max[1], std::max(st.latency_max[0], st.latency_max[1]) + 3);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Read data stream
  {
    Config c;
    c.name = "cdat_stream";
    c.seed = 21;
    c.cycles = 6000;
    c.saturate[3] = true;
    c.measure_from = 1000;
    c.drain = true;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    double per_flit = st.measured_flits ? static_cast<double>(st.measured_lines) / st.measured_flits : 0;
    rep.check(per_flit >= 2.85, 0, "%.3f lines per flit, below 2.85", per_flit);
    std::snprintf(extra, sizeof(extra), "  %.3f lines per flit over %ld flits", per_flit, st.measured_flits);
    tally.add(c.name, c.seed, rep, extra);
  }

  // One-slot request stream
  {
    Config c;
    c.name = "creq_stream";
    c.seed = 22;
    c.cycles = 6000;
    c.saturate[0] = true;
    c.wreq = 0.0;
    c.measure_from = 1000;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    double per_flit = st.measured_flits ? static_cast<double>(st.measured_msgs) / st.measured_flits : 0;
    rep.check(per_flit >= 4.0 - 1e-9, 0, "%.3f requests per flit, below 4", per_flit);
    std::snprintf(extra, sizeof(extra), "  %.3f requests per flit over %ld flits", per_flit, st.measured_flits);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Takes in consecutive cycles with every pool at one to four credits: no message is sent twice or lost, and
  // no pool is overdrawn by a take that follows another before its debit reached the flags
  for (uint64_t seed : {23, 24}) {
    Config c;
    c.name = "credit_edge";
    c.seed = seed;
    c.cycles = 20000;
    for (int s = 0; s < kSources; s++) c.saturate[s] = true;
    for (int p = 0; p < kPools; p++) c.limit[p] = 1 + (p + static_cast<int>(seed)) % 4;
    c.delay_min = 1;
    c.delay_max = 6;
    c.grant = 0.95;
    c.wreq = 0.5;
    c.partial = 0.5;
    c.awreq = 0.5;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.tight_takes > 1000, 0, "only %ld takes right behind another take of a pool below four credits",
              st.tight_takes);
    rep.check(st.held_checks > 1000, 0, "only %ld held counts checked", st.held_checks);
    std::snprintf(extra, sizeof(extra),
                  "  %ld messages popped and delivered once, %ld takes right behind a take, %ld held counts",
                  st.popped, st.tight_takes, st.held_checks);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Random traffic of every kind at x16 and x8
  for (uint64_t seed : {1, 2, 3, 4}) {
    Config c = base_mixed("mixed_x16", seed);
    c.cycles = 30000;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    gather(st);
    std::snprintf(extra, sizeof(extra), "  %ld flits, %ld messages, %ld lines", st.flits, st.msgs, st.lines);
    tally.add(c.name, c.seed, rep, extra);
  }
  for (uint64_t seed : {5, 6}) {
    Config c = base_mixed("mixed_x8", seed);
    c.cycles = 30000;
    c.x8 = true;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    gather(st);
    std::snprintf(extra, sizeof(extra), "  %ld flits, %ld messages, %ld lines", st.flits, st.msgs, st.lines);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Link resets in mid-traffic
  for (uint64_t seed : {7, 8}) {
    Config c = base_mixed("flush", seed);
    c.cycles = 30000;
    c.flush = 0.002;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    gather(st);
    std::snprintf(extra, sizeof(extra), "  %ld flits, %ld messages", st.flits, st.msgs);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Takes of none, one and two entries from every source in consecutive take cycles, each payload read in
  // the cycle after its take
  for (bool x8 : {false, true}) {
    Config c = base_mixed(x8 ? "take_runs_x8" : "take_runs_x16", x8 ? 41 : 40);
    c.cycles = 30000;
    c.x8 = x8;
    for (int s = 0; s < kSources; s++) c.arrive[s] = 0.12;
    for (int p = 0; p < kPools; p++) c.limit[p] = 0;
    c.swing = 300;
    c.grant = 0.9;
    c.owed_rate = 0.0;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    long fewest = -1;
    for (int s = 0; s < kSources; s++) {
      for (int a = 0; a < 3; a++) {
        for (int b = 0; b < 3; b++) {
          rep.check(st.take_pairs[s][a][b] > 0, 0, "source %d never took %d then %d entries", s, a, b);
          if (fewest < 0 || st.take_pairs[s][a][b] < fewest) fewest = st.take_pairs[s][a][b];
        }
      }
    }
    std::snprintf(extra, sizeof(extra), "  %ld messages, every source and pair of takes seen %ld times or more",
                  st.popped, fewest);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Stale heads that their source drops between two takes
  for (bool x8 : {false, true}) {
    Config c = base_mixed(x8 ? "stale_drop_x8" : "stale_drop_x16", x8 ? 43 : 42);
    c.cycles = 30000;
    c.x8 = x8;
    c.stale = 0.15;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.drops_between > 200, 0, "only %ld heads dropped right behind a pop", st.drops_between);
    std::snprintf(extra, sizeof(extra), "  %ld messages, %ld stale heads dropped right behind a pop", st.popped,
                  st.drops_between);
    tally.add(c.name, c.seed, rep, extra);
  }

  // A flush, and a link reset that also empties the sources, in the cycle between a take and its payload read
  for (bool reset : {false, true}) {
    for (bool x8 : {false, true}) {
      const char* name = reset ? (x8 ? "payload_reset_x8" : "payload_reset_x16")
                               : (x8 ? "payload_flush_x8" : "payload_flush_x16");
      Config c = base_mixed(name, 44 + (reset ? 2 : 0) + (x8 ? 1 : 0));
      c.cycles = 30000;
      c.x8 = x8;
      c.flush_payload = 0.01;
      c.link_reset = reset;
      Stats st;
      Bench bench(context.get(), c);
      Report rep = bench.run(st);
      rep.check(st.payload_flushes > 20, 0, "only %ld flushes in a payload cycle", st.payload_flushes);
      std::snprintf(extra, sizeof(extra), "  %ld popped, %ld discarded by %ld flushes in a payload cycle", st.popped,
                    st.discarded, st.payload_flushes);
      tally.add(c.name, c.seed, rep, extra);
    }
  }

  // Every source saturated: nobody starves, weights shape the shares
  for (uint64_t seed : {9, 10, 15}) {
    Config c;
    c.name = "saturated";
    c.seed = seed;
    c.cycles = 20000;
    for (int s = 0; s < kSources; s++) c.saturate[s] = true;
    c.grant = 0.9;
    c.owed_rate = 0.1;
    c.starve_bound = 200;
    if (seed == 10) {
      c.weight_proto = 0x118;
      c.weight_coh = 0x8111;
    }
    // The largest head, a partial write with its line, at the lowest weight
    if (seed == 15) {
      c.wreq = 1.0;
      c.partial = 1.0;
      c.weight_proto = 0x11F;
      c.weight_coh = 0xFF11;
    }
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    int len = std::snprintf(extra, sizeof(extra), "  max wait");
    for (int s = 0; s < kSources; s++) len += std::snprintf(extra + len, sizeof(extra) - len, " %ld", st.max_wait[s]);
    len += std::snprintf(extra + len, sizeof(extra) - len, ", messages");
    for (int s = 0; s < kSources; s++) len += std::snprintf(extra + len, sizeof(extra) - len, " %ld", st.delivered[s]);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Backlogged small messages of every class fill the flit, four of each class up to fourteen slots
  struct FillCase {
    const char* name;
    uint64_t seed;
    std::vector<int> sources;
  };
  for (const FillCase& fc : {FillCase{"fill_coherent", 16, {0, 1, 2}}, FillCase{"fill_all", 17, {0, 1, 2, 4, 5}}}) {
    Config c;
    c.name = fc.name;
    c.seed = fc.seed;
    c.cycles = 8000;
    c.wreq = 0.0;
    c.awreq = 0.0;
    c.measure_from = 500;
    for (int s : fc.sources) {
      c.saturate[s] = true;
      c.fill_pools |= 1u << kind_pool(s == 0 ? kMkCReq : (s == 1 ? kMkCSnp : (s == 2 ? kMkCRsp : (s == 4 ? kMkARreq : kMkARsp))));
    }
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.fill_flits > 1000, 0, "only %ld flits measured", st.fill_flits);
    double msgs = st.fill_flits ? static_cast<double>(st.fill_msgs) / st.fill_flits : 0;
    double slots = st.fill_flits ? static_cast<double>(st.fill_halves) / (2.0 * st.fill_flits) : 0;
    std::snprintf(extra, sizeof(extra), "  %.2f messages and %.2f slots a flit, %ld of %ld flits with four of each class",
                  msgs, slots, st.fill_four, st.fill_flits);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Room that the protocols with weight left cannot use goes to the spent one, so the flit still fills
  {
    Config c;
    c.name = "fill_weighted";
    c.seed = 33;
    c.cycles = 8000;
    c.wreq = 0.0;
    c.measure_from = 500;
    c.weight_proto = 0xFF1;
    for (int s : {0, 1, 2, 5, 7}) c.saturate[s] = true;
    for (int s : {0, 1, 2, 5}) c.fill_pools |= 1u << kind_pool(s == 0 ? kMkCReq : (s == 1 ? kMkCSnp : (s == 2 ? kMkCRsp : kMkARsp)));
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.fill_flits > 1000, 0, "only %ld flits measured", st.fill_flits);
    double slots = st.fill_flits ? static_cast<double>(st.fill_halves) / (2.0 * st.fill_flits) : 0;
    double coh = st.measured_halves[0] + st.measured_halves[1] + st.measured_halves[2];
    coh = coh > 0 ? st.measured_halves[0] / coh : 0;
    std::snprintf(extra, sizeof(extra), "  %.2f slots a flit, coherent share %.3f at weight 1 beside 15 and 15", slots,
                  coh);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Queues that fill while grants are held back send four of each class in the first flit after the hold
  {
    Config c;
    c.name = "fill_after_hold";
    c.seed = 20;
    c.cycles = 20000;
    c.wreq = 0.0;
    c.awreq = 0.0;
    c.measure_from = 500;
    c.hold_off = 0.02;
    c.hold_len = 60;
    c.fill_after_hold = 24;
    for (int s : {0, 2, 4, 5}) {
      c.arrive[s] = 0.5;
      c.fill_pools |= 1u << kind_pool(s == 0 ? kMkCReq : (s == 2 ? kMkCRsp : (s == 4 ? kMkARreq : kMkARsp)));
    }
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.fill_flits > 50, 0, "only %ld flits after a hold measured", st.fill_flits);
    rep.check(st.fill_four == st.fill_flits, 0, "%ld of %ld flits after a hold with four of each class", st.fill_four,
              st.fill_flits);
    std::snprintf(extra, sizeof(extra), "  %ld of %ld flits after a hold with four of each class", st.fill_four,
                  st.fill_flits);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Protocol shares of the half-slots follow the weights when lines contend for the flit
  {
    Config c;
    c.name = "weights_proto";
    c.seed = 14;
    c.cycles = 20000;
    for (int s : {3, 4, 6, 7}) c.saturate[s] = true;
    c.awreq = 1.0;
    c.weight_proto = 0x124;  // coherent 4, AXI 2, stream 1
    c.measure_from = 2000;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    double coh = static_cast<double>(st.measured_halves[0]);
    double axi = static_cast<double>(st.measured_halves[1]);
    double str = static_cast<double>(st.measured_halves[2]);
    auto near = [](double value, double target) { return value > 0.9 * target && value < 1.1 * target; };
    rep.check(str > 0 && near(coh / str, 4.0) && near(axi / str, 2.0), 0,
              "coherent, AXI and stream half-slots %.0f:%.0f:%.0f, weights give 4:2:1", coh, axi, str);
    std::snprintf(extra, sizeof(extra), "  half-slots %.0f | %.0f | %.0f (weights 4 | 2 | 1)", coh, axi, str);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Coherent channel shares follow their weights
  {
    Config c;
    c.name = "weights_coh";
    c.seed = 18;
    c.cycles = 20000;
    for (int s : {0, 1, 3}) c.saturate[s] = true;
    c.wreq = 1.0;
    c.partial = 0.0;
    c.weight_coh = 0x3021;  // REQ 1, SNP 2, DAT 3
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    double req = static_cast<double>(st.delivered[0]);
    auto near = [](double value, double target) { return value > 0.9 * target && value < 1.1 * target; };
    rep.check(req > 0 && near(st.delivered[1] / req, 2.0) && near(st.delivered[3] / req, 3.0), 0,
              "coherent shares %ld:%ld:%ld, weights give 1:2:3", st.delivered[0], st.delivered[1], st.delivered[3]);
    std::snprintf(extra, sizeof(extra), "  messages %ld %ld %ld (weights 1 2 3)", st.delivered[0], st.delivered[1],
                  st.delivered[3]);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Weight 1 beside weight 15 never starves
  {
    Config c;
    c.name = "weight_one";
    c.seed = 19;
    c.cycles = 20000;
    for (int s = 0; s < kSources; s++) c.saturate[s] = true;
    c.wreq = 0.5;
    c.partial = 0.5;
    c.weight_proto = 0x1FF;  // stream 1
    c.weight_coh = 0xF1FF;   // response 1
    c.starve_bound = 200;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.delivered[2] > 100 && st.delivered[7] > 100, 0, "weight-1 sources sent %ld and %ld", st.delivered[2],
              st.delivered[7]);
    int len = std::snprintf(extra, sizeof(extra), "  max wait");
    for (int s = 0; s < kSources; s++) len += std::snprintf(extra + len, sizeof(extra) - len, " %ld", st.max_wait[s]);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Protocol shares of the half-slots follow the weights with every class backlogged
  struct ShareCase {
    const char* name;
    uint64_t seed;
    uint32_t weight_proto;
    double weight[3];
  };
  for (const ShareCase& sc : {ShareCase{"share_reset", 30, 0x224, {4, 2, 2}},
                              ShareCase{"share_1_2_2", 31, 0x221, {1, 2, 2}},
                              ShareCase{"share_1_15_15", 32, 0xFF1, {1, 15, 15}}}) {
    Config c;
    c.name = sc.name;
    c.seed = sc.seed;
    c.cycles = 24000;
    for (int s = 0; s < kSources; s++) c.saturate[s] = true;
    c.wreq = 0.5;
    c.partial = 0.5;
    c.awreq = 0.5;
    c.weight_proto = sc.weight_proto;
    c.measure_from = 2000;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    double total = static_cast<double>(st.measured_halves[0] + st.measured_halves[1] + st.measured_halves[2]);
    double sum = sc.weight[0] + sc.weight[1] + sc.weight[2];
    double share[3];
    for (int p = 0; p < 3; p++) {
      share[p] = total > 0 ? st.measured_halves[p] / total : 0;
      rep.check(std::fabs(share[p] - sc.weight[p] / sum) <= 0.10, 0, "protocol %d has %.3f of the half-slots, weight share %.3f",
                p, share[p], sc.weight[p] / sum);
    }
    long gap = std::max(st.proto_gap[0], std::max(st.proto_gap[1], st.proto_gap[2]));
    rep.check(gap <= kServeFlits, 0, "a protocol went %ld flits without a message (bound %d)", gap, kServeFlits);
    double full = st.measured_flits ? static_cast<double>(st.full_flits) / st.measured_flits : 0;
    std::snprintf(extra, sizeof(extra),
                  "  half-slot shares %.3f %.3f %.3f (weights %.3f %.3f %.3f), longest gap %ld %ld %ld flits, %.3f full",
                  share[0], share[1], share[2], sc.weight[0] / sum, sc.weight[1] / sum, sc.weight[2] / sum,
                  st.proto_gap[0], st.proto_gap[1], st.proto_gap[2], full);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Requests without credit hold back no response
  {
    Config c = base_mixed("rsp_no_wait", 12);
    c.cycles = 20000;
    c.saturate[0] = true;
    c.limit[kCReq] = -1;
    c.limit[kCWd] = -1;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.delivered[0] == 0, 0, "requests sent without credit");
    rep.check(st.delivered[2] > 100 && st.delivered[3] > 100, 0, "responses held back (%ld, %ld)", st.delivered[2],
              st.delivered[3]);
    std::snprintf(extra, sizeof(extra), "  responses %ld, data %ld", st.delivered[2], st.delivered[3]);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Credit returns alone
  {
    Config c;
    c.name = "credit_only";
    c.seed = 13;
    c.cycles = 5000;
    c.owed_rate = 0.3;
    c.grant = 0.7;
    Stats st;
    Bench bench(context.get(), c);
    Report rep = bench.run(st);
    rep.check(st.flits > 500, 0, "only %ld credit-return flits", st.flits);
    std::snprintf(extra, sizeof(extra), "  %ld flits with returns only", st.flits);
    tally.add(c.name, c.seed, rep, extra);
  }

  // Every layout case came up in the random tests
  {
    Report rep;
    rep.phase = "cover";
    int len = 0;
    for (int point = 0; point < kCoverPoints; point++) {
      rep.check(cover[point] > 0, 0, "%s never seen", cover_name(point));
      len += std::snprintf(extra + len, sizeof(extra) - len, "%s%s %ld", point ? ", " : "  ", cover_name(point),
                           cover[point]);
    }
    tally.add("cover", 0, rep, extra);
  }

  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
