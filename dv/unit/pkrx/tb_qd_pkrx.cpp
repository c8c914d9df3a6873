// Packer and unpacker pair testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <unordered_set>
#include <vector>

#include "txpk_flit.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

#ifdef QD_PKRX_AXI
#include "Vpkrx_axi.h"
using Top = Vpkrx_axi;
constexpr bool kAxiStream = true;
#else
#include "Vpkrx.h"
using Top = Vpkrx;
constexpr bool kAxiStream = false;
#endif

using namespace txpk;

namespace {

// qd_rxent_t, least significant field first
constexpr int kEntBits = 720;
constexpr int kEntAtagLsb = 512;
constexpr int kEntMaskLsb = 528;
constexpr int kEntHeadLsb = 592;
constexpr int kAvailBits = 4;
constexpr int kPlenty = 400;
constexpr int kDrain = 1500;
constexpr int kWarmup = 2000;
constexpr int kServeFlits = 64;
constexpr int kFitViews = 4;
constexpr int kFitBits = 2;

template <typename Wide>
void extract_bytes(const Wide& port, int lsb, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) {
    uint8_t value = 0;
    for (int b = 0; b < 8; b++) {
      int pos = lsb + 8 * i + b;
      if ((port[pos / 32] >> (pos % 32)) & 1) value = static_cast<uint8_t>(value | (1u << b));
    }
    bytes[i] = value;
  }
}

struct Entry {
  bool has_head = false;
  int head_bytes = 0;
  uint8_t head[16] = {};
  bool has_mask = false;
  uint8_t mask[8] = {};
  bool has_line = false;
  uint16_t atag = 0;
  uint8_t data[64] = {};
  uint64_t serial = 0;
  int halves = 0;
};

struct Config {
  const char* name = "";
  uint64_t seed = 1;
  long cycles = 20000;
  double arrive = 0.3;
  bool saturate_dat = false;
  int credit_max = 8;
  double grant = 0.85;
  double duplicate = 0.2;
  double flush = 0.0;
  double owed_rate = 0.2;
  unsigned saturate = 0;  // sources kept full
  bool reads_only = false;
  double fill_min = 0.0;  // messages a flit, at least
  uint32_t weight_proto = 0x224;
  double share[3] = {};  // expected shares of the half-slots, checked when set
  int serve_flits = 0;   // longest run of flits without a protocol's message, checked when set
  double stale = 0.0;    // share of messages that their source hides and drops
  double flush_payload = 0.0;  // chance of a flush in the cycle after a take
  bool flush_sources = false;  // a flush also empties the sources
  bool take_runs = false;      // every source takes none, one and two entries in consecutive cycles
};

class Pair {
 public:
  Pair(VerilatedContext* context, const Config& config)
      : cfg_(config), rng_(config.seed), context_(context), top_(new Top{context}) {
    rep_.phase = cfg_.name;
    for (int p = 0; p < kPools; p++) {
      limit_[p] = cfg_.credit_max > 0 ? 1 + static_cast<int>(rng_() % cfg_.credit_max) : kPlenty;
      credit_[p] = limit_[p];
    }
    sources_ = kAxiStream ? kSources : 4;
  }

  Report run(long& messages, long& flits, double& per_flit) {
    int errors_before = context_->errorCount();
    reset();
    for (long n = 0; n < cfg_.cycles; n++) step(n >= cfg_.cycles - kDrain);
    for (int p = 0; p < kPools; p++) {
      rep_.check(expected_[p].empty(), cycle_, "pool %d: %zu messages never reached the receive queue", p,
                 expected_[p].size());
    }
    for (int s = 0; s < sources_; s++) {
      rep_.check(queue_[s].empty(), cycle_, "source %d not drained", s);
    }
    rep_.check(expected_crd_.empty(), cycle_, "%zu credit-return fields never arrived", expected_crd_.size());
    rep_.check(entries_expected_ == pushed_ + discarded_, cycle_,
               "%ld receive entries expected, %ld pushed and %ld discarded by a flush", entries_expected_, pushed_,
               discarded_);
    if (cfg_.flush_payload > 0) {
      rep_.check(payload_flushes_ > 10, cycle_, "only %ld flushes in a payload cycle", payload_flushes_);
    }
    if (cfg_.stale > 0) rep_.check(drops_between_ > 100, cycle_, "only %ld stale heads dropped behind a pop", drops_between_);
    if (cfg_.take_runs) {
      for (int s = 0; s < sources_; s++) {
        for (int a = 0; a < 3; a++) {
          for (int b = 0; b < 3; b++) {
            rep_.check(take_pairs_[s][a][b] > 0, cycle_, "source %d never took %d then %d entries", s, a, b);
          }
        }
      }
    }
    rep_.check(top_->up_crd_partial == 0, cycle_, "partial line flags still set after the drain");
    rep_.check(context_->errorCount() == errors_before, cycle_, "%d checker assertions failed",
               context_->errorCount() - errors_before);
    messages = pushed_;
    flits = accepted_;
    per_flit = accepted_ ? static_cast<double>(popped_) / accepted_ : 0;
    if (cfg_.share[0] > 0) check_shares();
    if (cfg_.fill_min > 0) {
      rep_.check(per_flit >= cfg_.fill_min, cycle_, "%.2f messages a flit, expected at least %.2f", per_flit,
                 cfg_.fill_min);
    }
    return rep_;
  }

#if VM_COVERAGE
  ~Pair() { qd_coverage_write(context_); }
#endif

 private:
  struct Half {
    bool valid = false;
    bool half1 = false;
    bool accept = false;
    uint32_t words[32] = {};
  };

  Config cfg_;
  std::mt19937_64 rng_;
  VerilatedContext* context_;
  std::unique_ptr<Top> top_;
  Report rep_;
  int sources_ = 4;
  std::deque<Msg> queue_[kSources];
  std::deque<Entry> expected_[kPools];
  std::deque<uint32_t> expected_crd_;
  std::deque<uint32_t> sent_crd_;
  int limit_[kPools] = {};
  int credit_[kPools] = {};
  int shown_[kPools] = {};
  int owed_[kPools] = {};
  std::vector<std::pair<long, int>> returns_;
  long cycle_ = 0;
  bool plan_phase_ = false;
  uint64_t serial_ = 1;
  Half link_;                 // half at the unpacker input this cycle
  Half last_flit_[2];         // last payload flit, sent again as a duplicate
  bool have_last_ = false;
  std::deque<std::pair<long, bool>> decisions_;
  long pushed_ = 0;
  uint32_t written_valid_ = 0;
  bool decided_now_ = false;
  int free_after_flush_[kPools] = {};
  std::vector<uint32_t> written_ = std::vector<uint32_t>(kPools * 2 * kEntBits / 32, 0);
  long accepted_ = 0;
  long popped_ = 0;
  std::unordered_set<uint64_t> popped_serials_;
  long received_halves_[3] = {};
  int pending_pop_[kSources] = {};
  int last_take_[kSources] = {};
  long take_pairs_[kSources][3][3] = {};
  long drops_between_ = 0;
  long payload_flushes_ = 0;
  long entries_expected_ = 0;
  long discarded_ = 0;
  long gap_[3] = {};
  long gap_max_[3] = {};

  static int proto_of_pool(int pool) { return pool < kAReq ? 0 : (pool < kSDat ? 1 : 2); }

  bool measuring() const { return cycle_ >= kWarmup && cycle_ < cfg_.cycles - kDrain; }

  // Shares of the half-slots that reached the receive queues, against the weights
  void check_shares() {
    double total = static_cast<double>(received_halves_[0] + received_halves_[1] + received_halves_[2]);
    for (int p = 0; p < 3; p++) {
      double share = total > 0 ? received_halves_[p] / total : 0;
      rep_.check(std::fabs(share - cfg_.share[p]) <= 0.10, cycle_, "protocol %d has %.3f of the half-slots, weight share %.3f",
                 p, share, cfg_.share[p]);
      rep_.check(gap_max_[p] <= cfg_.serve_flits, cycle_, "protocol %d went %ld flits without a message (bound %d)", p,
                 gap_max_[p], cfg_.serve_flits);
      std::printf("  %s protocol %d: %.3f of the half-slots (weight share %.3f), longest gap %ld flits\n", cfg_.name, p,
                  share, cfg_.share[p], gap_max_[p]);
    }
  }

  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  int pick_kind(int source) {
    switch (source) {
      case 0: return !cfg_.reads_only && chance(0.35) ? kMkCWreq : kMkCReq;
      case 1: return kMkCSnp;
      case 2: return kMkCRsp;
      case 3: return kMkCDat;
      case 4: return !cfg_.reads_only && chance(0.5) ? kMkAWreq : kMkARreq;
      case 5: return kMkARsp;
      case 6: return kMkADat;
      default: return kMkSDat;
    }
  }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->lsm_tx_adv = 1;
    top_->cfg_weight_proto = cfg_.weight_proto;
    top_->cfg_weight_coh = 0x4212;
    for (int i = 0; i < 4; i++) {
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
    }
    top_->rst_n = 1;
  }

  void drive(bool plan, bool grant, bool flush) {
    top_->lsm_tx_adv = 1;
    top_->lsm_pk_flush = flush;
    top_->lsm_up_flush = flush;
    top_->rp_pk_plan_s1 = plan;
    top_->rp_pk_grant_s1 = grant;
    // Each source shows its four oldest entries as they stood before the pop that leaves the packer now. A stale
    // entry hides itself and every entry behind it.
    uint32_t valid = 0;
    uint64_t fit = 0;
    uint32_t words[kMsgWords];
    for (int s = 0; s < kSources; s++) {
      int depth = static_cast<int>(queue_[s].size());
      bool shown = true;
      for (int k = 0; k < kFitViews && k < depth; k++) {
        const Msg& m = queue_[s][k];
        shown = shown && !m.stale;
        if (shown) valid |= 1u << (kFitViews * s + k);
        uint64_t fields = (m.line ? 2u : 0u) | (m.ext ? 1u : 0u);
        fit |= fields << (kFitBits * (kFitViews * s + k));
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

    // Unpacker side, as the link state machine and the replay unit present it
    top_->lsm_up_valid_r1 = link_.valid;
    top_->lsm_up_half1_r1 = link_.half1;
    for (int w = 0; w < 32; w++) top_->lsm_up_data_r1[w] = link_.words[w];
    bool done = !decisions_.empty() && decisions_.front().first == cycle_;
    decided_now_ = done;
    top_->rp_up_done_r3 = done;
    top_->rp_up_accept_r3 = done && decisions_.front().second;
    if (done) decisions_.pop_front();
  }

  void step(bool draining) {
    bool plan = plan_phase_;
    bool flush = !draining && chance(cfg_.flush);
    bool grant = plan && (draining || chance(cfg_.grant));

    // Take the last cycle's pops and debits from the packer's registers. The sources apply the pops at the end
    // of this cycle, so the packer reads the taken entries' payload now.
    uint32_t pops = top_->pk_src_pop;
    uint32_t debits = top_->pk_crd_debit;
    apply_pops(pops);
    count_takes(pops);
    if (!flush && !draining && pops != 0 && chance(cfg_.flush_payload)) {
      flush = true;
      payload_flushes_++;
    }
    for (int p = 0; p < kPools; p++) {
      int debit = static_cast<int>((debits >> (3 * p)) & 7);
      rep_.check(debit <= shown_[p], cycle_, "pool %d debit %d, %d credits shown to the take", p, debit, shown_[p]);
      credit_[p] -= debit;
    }

    drive(plan, grant, flush);
    top_->clk = 0;
    top_->eval();

    bool taken = top_->pk_crd_ret_taken;
    Half out;
    out.valid = top_->pk_rp_valid_s3;
    out.half1 = top_->pk_rp_half1_s3;
    for (int w = 0; w < 32; w++) out.words[w] = top_->pk_rp_data_s3[w];

    check_pushes();
    rep_.check(!top_->up_lsm_bad_encoding, cycle_, "unpacker flagged an encoding error");
    if (top_->up_crd_ret_valid) {
      uint32_t ret = top_->up_crd_ret;
      rep_.check(!expected_crd_.empty() && ret == expected_crd_.front(), cycle_,
                 "credit returns %08x arrived, expected %08x", ret,
                 expected_crd_.empty() ? 0u : expected_crd_.front());
      if (!expected_crd_.empty()) expected_crd_.pop_front();
    }

    top_->clk = 1;
    top_->eval();

    settle_sources(flush);
    if (flush) {
      apply_flush();
    } else {
      if (taken) {
        uint32_t ret = top_->crd_pk_ret;
        sent_crd_.push_back(ret);
        for (int p = 0; p < kPools; p++) owed_[p] -= static_cast<int>((ret >> (kRetBits * p)) & 7);
      }
      route(out, plan);
    }
    plan_phase_ = !plan_phase_;
    deliver_returns();
    draining_ = draining;
    if (!draining) {
      arrivals();
      if (chance(cfg_.owed_rate)) owed_[rng_() % kPools]++;
    }
    cycle_++;
  }

  // Put the packer's half, an idle half or a duplicate on the link for the next cycle
  void route(const Half& out, bool half0_slot) {
    // Framing starts with a half 0 after reset and after every link reset
    if (half0_slot) framed_ = true;
    if (!framed_) {
      rep_.check(!out.valid, cycle_, "packer half before the first flit slot");
      link_ = Half{};
      return;
    }
    Half next;
    next.valid = true;
    next.half1 = !half0_slot;
    if (half0_slot) {
      if (out.valid && !out.half1) {
        slot_ = kSlotPayload;
      } else if (have_last_ && chance(cfg_.duplicate)) {
        slot_ = kSlotDuplicate;
      } else {
        slot_ = kSlotIdle;
      }
    } else if (slot_ == kSlotPayload) {
      rep_.check(out.valid && out.half1, cycle_, "half 1 missing after half 0");
    } else {
      rep_.check(!out.valid, cycle_, "half 1 without half 0");
    }
    int half = half0_slot ? 0 : 1;
    if (slot_ == kSlotPayload) {
      next = out;
      next.accept = true;
      last_flit_[half] = next;
    } else if (slot_ == kSlotDuplicate) {
      next = last_flit_[half];
      next.accept = false;
    }
    if (!half0_slot) {
      if (slot_ == kSlotPayload) {
        have_last_ = true;
        accepted_++;
        if (measuring()) {
          for (int p = 0; p < 3; p++) {
            gap_[p]++;
            gap_max_[p] = std::max(gap_max_[p], gap_[p]);
          }
        }
        rep_.check(!sent_crd_.empty(), cycle_, "payload flit without a credit-return commit");
        if (!sent_crd_.empty()) {
          expected_crd_.push_back(sent_crd_.front());
          sent_crd_.pop_front();
        }
      }
      // Half 1 is at the unpacker input next cycle, the decision two cycles after that
      decisions_.push_back({cycle_ + 3, next.accept});
    }
    link_ = next;
  }

  bool draining_ = false;

  enum SlotKind { kSlotIdle, kSlotPayload, kSlotDuplicate };
  SlotKind slot_ = kSlotIdle;
  bool framed_ = false;

  // Count the takes of every source in consecutive cycles
  void count_takes(uint32_t pops) {
    for (int s = 0; s < kSources; s++) {
      int count = static_cast<int>((pops >> (2 * s)) & 1) + static_cast<int>((pops >> (2 * s + 1)) & 1);
      take_pairs_[s][last_take_[s]][count]++;
      last_take_[s] = count;
    }
  }

  // Apply the pops at the end of the cycle, then drop a stale head behind them. A flush that is a link reset of
  // the sources empties them too.
  void settle_sources(bool flush) {
    for (int s = 0; s < kSources; s++) {
      for (int i = 0; i < pending_pop_[s]; i++) queue_[s].pop_front();
      if (!queue_[s].empty() && queue_[s].front().stale) {
        if (pending_pop_[s] > 0) drops_between_++;
        queue_[s].pop_front();
      }
      pending_pop_[s] = 0;
      if (flush && cfg_.flush_sources) queue_[s].clear();
    }
  }

  void apply_pops(uint32_t pops) {
    for (int s = 0; s < kSources; s++) {
      int count = static_cast<int>((pops >> (2 * s)) & 1) + static_cast<int>((pops >> (2 * s + 1)) & 1);
      pending_pop_[s] = std::min(count, static_cast<int>(queue_[s].size()));
      for (int i = 0; i < pending_pop_[s]; i++) {
        const Msg& m = queue_[s][i];
        rep_.check(popped_serials_.insert(m.serial).second, cycle_, "serial %llu popped twice",
                   static_cast<unsigned long long>(m.serial));
        popped_++;
        gap_[s < 4 ? 0 : (s < 7 ? 1 : 2)] = 0;
        expect(m);
      }
    }
  }

  // Receive entries the message must produce
  void expect(const Msg& m) {
    Entry head;
    head.serial = m.serial;
    head.has_head = true;
    head.halves = msg_halves(m);
    head.head_bytes = m.full ? 16 : 8;
    std::memcpy(head.head, m.head, 16);
    if (!m.full) std::memset(head.head + 8, 0, 8);
    if (m.kind == kMkCReq || m.kind == kMkCWreq) {
      head.has_mask = true;
      if (m.ext) {
        std::memcpy(head.mask, m.mask, 8);
      } else {
        std::memset(head.mask, 0xFF, 8);
      }
    }
    int line_pool = kind_line_pool(m.kind);
    if (m.line && line_pool < 0) {
      head.has_line = true;
      head.atag = m.atag;
      std::memcpy(head.data, m.data, 64);
    }
    expected_[kind_pool(m.kind)].push_back(head);
    entries_expected_++;
    if (m.line && line_pool >= 0) {
      Entry line;
      line.serial = m.serial;
      line.has_line = true;
      line.atag = m.atag;
      std::memcpy(line.data, m.data, 64);
      expected_[line_pool].push_back(line);
      entries_expected_++;
    }
  }

  // A pair written in one cycle is delivered when the next cycle commits it
  void check_pushes() {
    uint32_t commit = top_->up_rx_commit;
    for (int p = 0; p < kPools; p++) {
      bool lane0 = (commit >> (2 * p)) & 1;
      bool lane1 = (commit >> (2 * p + 1)) & 1;
      rep_.check(!lane1 || lane0, cycle_, "pool %d commits lane 1 without lane 0", p);
      for (int lane = 0; lane < 2; lane++) {
        if (!((commit >> (2 * p + lane)) & 1)) continue;
        rep_.check((written_valid_ >> (2 * p + lane)) & 1, cycle_, "pool %d commits lane %d that was not written",
                   p, lane);
        int base = (2 * p + lane) * kEntBits;
        uint8_t head[16], mask[8], data[64], atag[2];
        extract_bytes(written_, base + kEntHeadLsb, head, 16);
        extract_bytes(written_, base + kEntMaskLsb, mask, 8);
        extract_bytes(written_, base + kEntAtagLsb, atag, 2);
        extract_bytes(written_, base, data, 64);
        pushed_++;
        if (expected_[p].empty()) {
          rep_.check(false, cycle_, "pool %d push with nothing outstanding", p);
          continue;
        }
        Entry e = expected_[p].front();
        expected_[p].pop_front();
        if (measuring()) received_halves_[proto_of_pool(p)] += e.halves;
        if (e.has_head) {
          rep_.check(std::memcmp(head, e.head, 16) == 0, cycle_, "pool %d head of serial %llu differs", p,
                     static_cast<unsigned long long>(e.serial));
        }
        if (e.has_mask) {
          rep_.check(std::memcmp(mask, e.mask, 8) == 0, cycle_, "pool %d mask of serial %llu differs", p,
                     static_cast<unsigned long long>(e.serial));
        }
        if (e.has_line) {
          uint16_t tag = static_cast<uint16_t>(atag[0] | atag[1] << 8);
          rep_.check(std::memcmp(data, e.data, 64) == 0, cycle_, "pool %d line of serial %llu differs", p,
                     static_cast<unsigned long long>(e.serial));
          rep_.check(tag == e.atag, cycle_, "pool %d tag %04x of serial %llu, expected %04x", p, tag,
                     static_cast<unsigned long long>(e.serial), e.atag);
        }
        // The receiver frees the entry some time later. An entry committed after a flush counts as free in the
        // credits that the flush restored.
        if (free_after_flush_[p] > 0) {
          free_after_flush_[p]--;
        } else {
          returns_.push_back({cycle_ + 3 + static_cast<long>(rng_() % 30), p});
        }
      }
    }

    // Keep this cycle's writes for the next cycle's commit
    written_valid_ = top_->up_rx_valid;
    for (size_t w = 0; w < written_.size(); w++) written_[w] = top_->up_rx_ent[w];
  }

  // A flush drops what is not yet committed, except the second pair of a flit accepted in the cycle before,
  // which was written in this cycle and commits in the next whatever the flush
  void apply_flush() {
    for (int p = 0; p < kPools; p++) {
      size_t keep = decided_now_ ? 0 : static_cast<size_t>(__builtin_popcount((written_valid_ >> (2 * p)) & 3));
      if (expected_[p].size() > keep) {
        discarded_ += static_cast<long>(expected_[p].size() - keep);
        expected_[p].resize(keep);
      }
      free_after_flush_[p] = static_cast<int>(expected_[p].size());
    }
    expected_crd_.clear();
    sent_crd_.clear();
    decisions_.clear();
    returns_.clear();
    link_ = Half{};
    have_last_ = false;
    framed_ = false;
    slot_ = kSlotIdle;
    for (int p = 0; p < kPools; p++) {
      credit_[p] = limit_[p];
      owed_[p] = 0;
    }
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

  Msg new_msg(int source) {
    Msg m = make_msg(rng_, pick_kind(source), chance(0.4), serial_++);
    m.stale = chance(cfg_.stale);
    return m;
  }

  // A take-run test keeps the sources of one protocol that the build sends full in every other stretch of 300
  // cycles, a protocol at a time, so that queues both run dry and fill up
  void arrivals() {
    long stretch = cycle_ / 300;
    long protos = kAxiStream ? 3 : 1;
    int full_proto = cfg_.take_runs && stretch % 2 == 1 ? static_cast<int>((stretch / 2) % protos) : -1;
    for (int s = 0; s < sources_; s++) {
      bool full = (s < 4 ? 0 : (s < 7 ? 1 : 2)) == full_proto;
      if ((((cfg_.saturate >> s) & 1) || full) && !draining_) {
        while (queue_[s].size() < 8) queue_[s].push_back(new_msg(s));
      } else if (cfg_.saturate_dat && s == 3) {
        while (queue_[s].size() < 8) queue_[s].push_back(new_msg(s));
      } else if (chance(cfg_.arrive) && queue_[s].size() < 8) {
        queue_[s].push_back(new_msg(s));
      }
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1 << 30);
  int passed = 0;
  int failed = 0;
  std::printf("Packer to unpacker, %s\n", kAxiStream ? "every kind" : "coherent kinds");

  std::vector<Config> tests;
  for (uint64_t seed : {1, 2, 3}) {
    Config c;
    c.name = "random";
    c.seed = seed;
    c.arrive = 0.1 + 0.1 * static_cast<double>(seed);
    tests.push_back(c);
  }
  {
    Config c;
    c.name = "data_stream";
    c.seed = 4;
    c.saturate_dat = true;
    c.credit_max = 0;
    c.grant = 1.0;
    c.arrive = 0.05;
    tests.push_back(c);
  }
  // Takes in consecutive cycles with every pool at one to four credits: every message reaches its receive queue
  // once and in order
  {
    Config c;
    c.name = "credit_edge";
    c.seed = 10;
    c.saturate = kAxiStream ? 0xFF : 0x0F;
    c.credit_max = 4;
    c.grant = 0.95;
    c.arrive = 0.0;
    tests.push_back(c);
  }
  {
    Config c;
    c.name = "link_reset";
    c.seed = 5;
    c.flush = 0.002;
    tests.push_back(c);
  }

  // Takes of none, one and two entries from every source in consecutive cycles, with the payload read a
  // cycle after each take
  {
    Config c;
    c.name = "take_runs";
    c.seed = 11;
    c.cycles = 40000;
    c.arrive = 0.3;
    c.credit_max = 0;
    c.take_runs = true;
    tests.push_back(c);
  }
  // Stale heads that their source hides and drops between takes
  {
    Config c;
    c.name = "stale_drop";
    c.seed = 12;
    c.arrive = 0.4;
    c.stale = 0.15;
    tests.push_back(c);
  }
  // A flush, and a link reset of the sources too, in the cycle between a take and its payload read
  for (bool sources : {false, true}) {
    Config c;
    c.name = sources ? "payload_reset" : "payload_flush";
    c.seed = sources ? 14 : 13;
    c.arrive = 0.35;
    c.flush_payload = 0.01;
    c.flush_sources = sources;
    tests.push_back(c);
  }

  // Backlogged small messages of every class the build sends, four of each class up to fourteen slots
  {
    Config c;
    c.name = "small_fill";
    c.seed = 6;
    c.saturate = kAxiStream ? 0x37 : 0x07;
    c.reads_only = true;
    c.credit_max = 0;
    c.grant = 1.0;
    c.duplicate = 0.0;
    c.arrive = 0.0;
    c.fill_min = kAxiStream ? 17.0 : 11.9;
    tests.push_back(c);
  }

  // Protocol shares of the half-slots with every class backlogged, and the longest wait of a weight-1 protocol
  if (kAxiStream) {
    struct ShareCase {
      const char* name;
      uint32_t weights;
      double weight[3];
    };
    uint64_t seed = 7;
    for (const ShareCase& sc : {ShareCase{"share_reset", 0x224, {4, 2, 2}}, ShareCase{"share_1_2_2", 0x221, {1, 2, 2}},
                                ShareCase{"share_1_15_15", 0xFF1, {1, 15, 15}}}) {
      Config c;
      c.name = sc.name;
      c.seed = seed++;
      c.cycles = 24000;
      c.saturate = 0xFF;
      c.credit_max = 0;
      c.grant = 1.0;
      c.duplicate = 0.0;
      c.arrive = 0.0;
      c.weight_proto = sc.weights;
      double sum = sc.weight[0] + sc.weight[1] + sc.weight[2];
      for (int p = 0; p < 3; p++) c.share[p] = sc.weight[p] / sum;
      c.serve_flits = kServeFlits;
      tests.push_back(c);
    }
  }

  for (const Config& c : tests) {
    long messages = 0;
    long flits = 0;
    double per_flit = 0;
    Pair pair(context.get(), c);
    Report rep = pair.run(messages, flits, per_flit);
    bool ok = rep.errors == 0 && rep.checks > 0 && messages > 0;
    (ok ? passed : failed)++;
    std::printf("%s %-12s seed %-3llu %8ld checks  %ld entries from %ld accepted flits, %.2f messages a flit\n",
                ok ? "PASS" : "FAIL", c.name, static_cast<unsigned long long>(c.seed), rep.checks, messages, flits,
                per_flit);
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
