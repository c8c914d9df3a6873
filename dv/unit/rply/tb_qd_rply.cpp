// Replay unit testbench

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
#include <string>
#include <vector>

#include "Vqd_rply_tb.h"
#include "Vqd_rply_tb__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

namespace {

constexpr int kWords = 32;
constexpr int kSeqMask = 0xff;
constexpr int kLatency = 30;
constexpr int kSidebandLatency = 50;
constexpr int kCodeBits = 72;

// Event bits of qd_rp_evt_t, most significant field first
enum Event {
  kRbUncorrectable = 0,
  kRbCorrected,
  kRetrainReq,
  kTimerExpiry,
  kReplay,
  kNakRcvd,
  kCrcErrH1,
  kCrcErrH0,
  kEvents
};

const char* const kEventNames[kEvents] = {"rb_uncorrectable", "rb_corrected", "retrain_req", "timer_expiry",
                                          "replay",           "nak_rcvd",     "crc_err_h1",  "crc_err_h0"};

struct Half {
  bool half1 = false;
  bool bad = false;
  bool flushed = false;
  uint32_t w[kWords] = {};
  int stream() const { return w[0] & 3; }
  int seq() const { return (w[0] >> 2) & kSeqMask; }
  int ack() const { return (w[0] >> 10) & kSeqMask; }
  bool nak() const { return (w[0] >> 18) & 1; }
};

// A half 0 that left s4, by the cycle it left, and its NAK bit
struct Placed {
  long cycle = 0;
  bool nak = false;
};

struct InFlight {
  long due = 0;
  Half half;
};

uint32_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return static_cast<uint32_t>(x);
}

// Build the halves the packer model offers for one flit
void make_flit(int side, uint64_t serial, Half& h0, Half& h1) {
  for (int i = 0; i < kWords; i++) {
    h0.w[i] = mix((serial << 8) ^ (side << 6) ^ i);
    h1.w[i] = mix((serial << 8) ^ (side << 6) ^ 0x20 ^ i);
  }
  // Header: payload stream, seq, ack and nak zero, the rest random
  h0.w[0] = (h0.w[0] & ~0x7ffffu) | 1u;
  h0.w[2] = static_cast<uint32_t>(serial);
  h0.w[3] = static_cast<uint32_t>(side);
  h1.w[0] = static_cast<uint32_t>(serial);
  h0.w[31] = 0;
  h1.w[31] = 0;
  h0.half1 = false;
  h1.half1 = true;
}

struct Scenario {
  std::string name;
  uint64_t seed = 1;
  bool x8 = false;
  long traffic = 4000;
  double fill = 0.8;
  double fill_side1 = -1.0;
  double loss[2] = {0.0, 0.0};
  long sync_latency[2] = {kSidebandLatency, kSidebandLatency};
  // Main band latency of the halves each side sends
  long latency[2] = {kLatency, kLatency};
  int timeout = 256;
  long drain_limit = 60000;
  // Optional hooks: per-cycle control and a corruption choice per transmitted half
  std::function<void(class Bench&)> hook;
  std::function<bool(class Bench&, int, const Half&)> corrupt;
  std::function<bool(class Bench&)> verdict;
};

class Bench {
 public:
  explicit Bench(const Scenario& sc)
      : sc_(sc), rng_(sc.seed), junk_(sc.seed ^ 0x6a756e6bULL), ctx_(new VerilatedContext) {
    ctx_->randReset(2);
    ctx_->fatalOnError(false);
    top_.reset(new Vqd_rply_tb{ctx_.get()});
    svSetScope(svGetScopeFromName("TOP.qd_rply_tb"));
    for (auto& side : rx_ack_since)
      for (long& since : side) since = -1;
  }

  // Public state for the hooks
  long cycle = 0;
  bool link_up = true;
  bool active[2] = {true, true};
  bool flush[2] = {false, false};
  long evt_count[2][kEvents] = {};
  long evt_first[2][kEvents] = {};
  long retrain_cycles[2][4] = {};
  long plans_stalled[2] = {};
  long accepted[2] = {};
  long generated[2] = {};
  long bad_streams[2] = {};
  long naks_placed[2] = {};
  std::vector<Placed> placed[2];
  long bad_rx_cycle[2] = {-1, -1};
  long stale_syncs[2] = {};
  long duplicates[2] = {};
  long duplicates_at_sync[2] = {};
  long syncs[2] = {};
  long empty_checks = 0;
  long sent_new_seq_count[2][256] = {};
  long idle_checked[2] = {};
  long releases_up[2] = {};
  std::vector<long> replay_cycles[2];
  // A hook may have one flit formed at the first grant from a cycle on, whatever the fill
  long gen_at[2] = {-1, -1};
  uint64_t last_serial[2] = {};
  long last_gen_cycle[2] = {-1, -1};
  // The cycle of the advance at which each flit's half 0 is offered at s3, the number of times each flit's half 0
  // left the CRC stage, and the cycle at which the last NAK a side sent reaches the peer
  std::map<uint64_t, long> take_cycle[2];
  std::map<uint64_t, int> sends[2];
  long nak_due[2] = {-1, -1};
  int nak_ack[2] = {};
  // One past the seq of the newest flit each side has sent, from its half 0s on the wire
  int tx_next_seq[2] = {};
  // The cycle from which each side has taken each ack, set when a good half 0 at r1 carries a new ack
  long rx_ack_since[2][256];
  bool traffic_on = true;
  bool ack_hold[2] = {false, false};
  int hold_base[2] = {-1, -1};
  int hold_ahead_max[2] = {0, 0};
  // Receive faults the hooks turn on: halves framed at the wrong parity, and a share of halves damaged
  bool rx_misframe[2] = {false, false};
  double rx_damage[2] = {0.0, 0.0};
  bool rx_damage_flush[2] = {false, false};
  long rx_in_flush[2] = {};
  long rx_reserved_in_flush[2] = {};
  long rx_bad_in_flush[2] = {};
  long rx_bad_at_flush_end[2] = {};
  long cut_flits[2] = {};
  long flits_checked[2] = {};
  int errors = 0;

  void fail(const char* fmt, ...) {
    if (errors < 10) {
      va_list args;
      va_start(args, fmt);
      std::printf("  FAIL %s cycle %ld: ", sc_.name.c_str(), cycle);
      std::vprintf(fmt, args);
      std::printf("\n");
      va_end(args);
    }
    errors++;
  }

  bool empty(int side) const { return (top_->empty >> side) & 1; }
  // The flush of a side was high the given number of cycles ago
  bool flush_at(int side, long back) const {
    long c = cycle - back;
    return c >= 0 && c < static_cast<long>(flush_log_[side].size()) && flush_log_[side][c];
  }
  int next_seq(int side) const { return (top_->next_seq >> (8 * side)) & kSeqMask; }
  // The seq under which a side first sent a flit, or -1 while it has not left
  int sent_seq(int side, uint64_t serial) const {
    auto it = formed_seq_[side].find(serial);
    return it == formed_seq_[side].end() ? -1 : it->second;
  }
  void flip(int side, int row, int bit) { flip_bit(side, row, bit); }
  // Deliver a SEQ_SYNC with the given number to a side at a later cycle, outside any round
  void send_sync(int side, int value, long at) {
    sync_due_[side] = at;
    sync_val_[side] = value & kSeqMask;
  }

  // Start a resynchronization round: each die sends its next expected number over the sideband
  void start_round() {
    for (int side = 0; side < 2; side++) {
      sync_due_[1 - side] = cycle + sc_.sync_latency[1 - side];
      sync_val_[1 - side] = next_seq(side);
    }
    round_open_ = true;
  }

  // Take the link down, losing every half on the wire, and bring it up after a while
  void link_down(long duration) {
    link_up = false;
    up_at_ = cycle + duration;
    for (int d = 0; d < 2; d++) {
      wire_[d].clear();
      framed_[d] = false;
    }
    active[0] = active[1] = false;
    round_open_ = false;
    sync_due_[0] = sync_due_[1] = -1;
  }

  // Reset the link on both dies: flush, and start both sequences again
  void link_reset(long duration) {
    link_down(duration);
    flush[0] = flush[1] = true;
    flush_until_ = cycle + 20;
  }

  // Reset the link and hold the flush until the round starts, a while after the link is up again, as the link
  // state machine does. The flush ends in the slot after a plan slot when after_plan is set, else after a half 1.
  void link_reset_held(long duration, long up_time, bool after_plan) {
    link_down(duration);
    flush[0] = flush[1] = true;
    flush_until_ = up_at_ + up_time;
    hold_round_ = true;
    release_after_plan_ = after_plan;
  }

  bool run() {
    reset();
    long end = sc_.traffic;
    long limit = sc_.traffic + sc_.drain_limit;
    while (cycle < limit) {
      traffic_on = cycle < end;
      if (sc_.hook) sc_.hook(*this);
      link_control();
      step();
      if (cycle >= end && drained()) break;
    }
    if (cycle >= limit)
      std::printf("  empty %d, link up %d, round open %d, packer %zu/%zu\n", top_->empty, link_up, round_open_,
                  packer_[0].size(), packer_[1].size());
    if (cycle >= limit) fail("did not drain: generated %ld/%ld accepted %ld/%ld", generated[0], generated[1],
                             accepted[1], accepted[0]);
    for (int s = 0; s < 2; s++) {
      if (delivered_serial_[1 - s] != next_serial_[s])
        fail("side %d delivered %llu of %llu flits", 1 - s, (unsigned long long)delivered_serial_[1 - s],
             (unsigned long long)next_serial_[s]);
    }
    if (sc_.verdict && !sc_.verdict(*this)) fail("scenario verdict failed");
    if (ctx_->gotError()) fail("assertion failed");
    top_->final();
#if VM_COVERAGE
    qd_coverage_write(ctx_.get());
#endif
    std::printf("  %s: %ld cycles, flits %ld/%ld, replays %ld/%ld, naks %ld/%ld, timer %ld/%ld, crc errors %ld/%ld\n",
                sc_.name.c_str(), cycle, generated[0], generated[1], evt_count[0][kReplay], evt_count[1][kReplay],
                naks_placed[0], naks_placed[1], evt_count[0][kTimerExpiry],
                evt_count[1][kTimerExpiry], evt_count[0][kCrcErrH0] + evt_count[0][kCrcErrH1],
                evt_count[1][kCrcErrH0] + evt_count[1][kCrcErrH1]);
    return errors == 0;
  }

 private:
  Scenario sc_;
  std::mt19937_64 rng_;
  std::mt19937 junk_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vqd_rply_tb> top_;
  std::deque<InFlight> wire_[2];
  bool framed_[2] = {true, true};
  long up_at_ = -1;
  long flush_until_ = -1;
  bool hold_round_ = false;
  bool release_after_plan_ = false;
  bool last_plan_ = false;
  bool tx_idle_h0_[2] = {};
  bool round_open_ = false;
  long sync_due_[2] = {-1, -1};
  int sync_val_[2] = {};
  long adv_count_[2] = {};
  std::map<long, std::pair<Half, uint64_t>> packer_[2];
  uint64_t next_serial_[2] = {};
  uint64_t delivered_serial_[2] = {};
  std::map<uint64_t, std::pair<Half, Half>> sent_[2];
  std::map<uint64_t, std::pair<Half, Half>> formed_[2];
  std::map<uint64_t, int> formed_seq_[2];
  std::map<uint64_t, long> last_plan_cycle_[2];
  std::vector<char> flush_log_[2];
  std::vector<long> adv_cycle_[2];
  Half tx_h0_[2];
  long tx_h0_adv_[2] = {};
  bool tx_have_h0_[2] = {};
  long last_bad_in_flush_[2] = {-10, -10};
  std::map<long, Half> rx_r1_[2];
  Half last_h0_[2];
  bool have_h0_[2] = {};
  int model_expected_[2] = {};
  bool model_h0_ok_[2] = {};
  int rx_ack_[2] = {-1, -1};
  bool tx_sent_any_[2] = {};
  uint32_t tx_newest_serial_[2] = {};

  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  bool drained() const {
    if (!link_up || round_open_ || flush[0] || flush[1]) return false;
    for (int s = 0; s < 2; s++) {
      if (!((top_->empty >> s) & 1)) return false;
      if (delivered_serial_[1 - s] != next_serial_[s]) return false;
      if (!packer_[s].empty()) return false;
    }
    return true;
  }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->cfg_timeout = sc_.timeout;
    top_->adv = 3;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
  }

  void link_control() {
    bool held_release = !hold_round_ || (link_up && last_plan_ == release_after_plan_);
    if (flush_until_ >= 0 && cycle >= flush_until_ && held_release) {
      flush[0] = flush[1] = false;
      flush_until_ = -1;
      for (int s = 0; s < 2; s++) {
        // Note a damaged half taken in one of the last two flush cycles
        if (last_bad_in_flush_[s] >= cycle - 2) rx_bad_at_flush_end[s]++;
        // Discard what was in flight: the new session starts with the next flit generated. Halves still on a
        // live link are idle and keep their place in the receive pipeline.
        packer_[s].clear();
        sent_[s].clear();
        tx_next_seq[s] = 0;
        delivered_serial_[1 - s] = next_serial_[s];
        model_expected_[1 - s] = 0;
        have_h0_[1 - s] = false;
        if (!link_up) rx_r1_[1 - s].clear();
        if (link_up) releases_up[s]++;
      }
      if (hold_round_) {
        hold_round_ = false;
        start_round();
      }
    }
    if (!link_up && cycle >= up_at_ && (flush_until_ < 0 || hold_round_)) {
      link_up = true;
      if (!hold_round_) start_round();
    }
    for (int s = 0; s < 2; s++) {
      top_->sync_valid &= ~(1u << s);
      if (sync_due_[s] >= 0 && cycle == sync_due_[s]) {
        // A number the peer has already moved past is stale by the time it arrives
        if (next_seq(1 - s) != sync_val_[s]) stale_syncs[s]++;
        syncs[s]++;
        duplicates_at_sync[1 - s] = duplicates[1 - s];
        top_->sync_valid |= 1u << s;
        top_->sync_seq = (top_->sync_seq & ~(0xffu << (8 * s))) | (static_cast<uint32_t>(sync_val_[s]) << (8 * s));
        sync_due_[s] = -2;
      }
    }
    if (round_open_ && sync_due_[0] == -2 && sync_due_[1] == -2 && empty(0) && empty(1)) {
      round_open_ = false;
      active[0] = active[1] = true;
    }
  }

  void step() {
    bool adv_now[2];
    for (int s = 0; s < 2; s++) adv_now[s] = !sc_.x8 || (cycle % 2 == 0);
    top_->adv = (adv_now[0] ? 1 : 0) | (adv_now[1] ? 2 : 0);
    for (int s = 0; s < 2; s++) {
      flush_log_[s].push_back(flush[s]);
      if (adv_now[s]) adv_cycle_[s].push_back(cycle);
    }
    // Leave the active state at the end, as for a resynchronization, so that rp_lsm_empty can rise
    bool hold = !traffic_on;
    top_->active = (active[0] && !hold ? 1 : 0) | (active[1] && !hold ? 2 : 0);
    top_->flush = (flush[0] ? 1 : 0) | (flush[1] ? 2 : 0);
    top_->ack_hold = (ack_hold[0] ? 1 : 0) | (ack_hold[1] ? 2 : 0);

    // Drive the packer halves due at this advance
    for (int s = 0; s < 2; s++) {
      auto it = packer_[s].find(adv_count_[s]);
      bool valid = it != packer_[s].end();
      top_->pk_valid = (top_->pk_valid & ~(1u << s)) | ((valid ? 1u : 0u) << s);
      const Half* h = valid ? &it->second.first : nullptr;
      if (valid && !h->half1 && adv_now[s]) take_cycle[s][it->second.second] = cycle;
      top_->pk_half1 = (top_->pk_half1 & ~(1u << s)) | (((valid && h->half1) ? 1u : 0u) << s);
      // Data without valid is meaningless, so drive it with junk
      for (int i = 0; i < kWords; i++) top_->pk_data[s * kWords + i] = valid ? h->w[i] : junk_();
    }

    // Deliver received halves at r1
    for (int d = 0; d < 2; d++) {
      int r = 1 - d;
      bool valid = !wire_[d].empty() && wire_[d].front().due == cycle;
      top_->rx_valid = (top_->rx_valid & ~(1u << r)) | ((valid ? 1u : 0u) << r);
      if (valid) {
        Half h = wire_[d].front().half;
        if (rx_misframe[r]) h.half1 = !h.half1;
        bool damage = chance(rx_damage[r]);
        if (damage || (rx_damage_flush[r] && flush[r])) {
          int bit = static_cast<int>(rng_() % 992);
          h.w[bit / 32] ^= 1u << (bit % 32);
          h.bad = true;
        }
        if (h.bad) bad_rx_cycle[r] = cycle;
        top_->rx_half1 = (top_->rx_half1 & ~(1u << r)) | ((h.half1 ? 1u : 0u) << r);
        for (int i = 0; i < kWords; i++) top_->rx_data[r * kWords + i] = h.w[i];
        if (flush[r]) h.flushed = true;

        // Note the cycle from which the receiver holds each ack
        if (!h.half1 && !h.bad && !h.flushed && !rx_misframe[r] && h.ack() != rx_ack_[r]) {
          rx_ack_[r] = h.ack();
          rx_ack_since[r][h.ack()] = cycle;
        }
        rx_r1_[r][cycle] = h;
        wire_[d].pop_front();
        if (flush[r]) {
          rx_in_flush[r]++;
          if (h.bad) {
            rx_bad_in_flush[r]++;
            last_bad_in_flush_[r] = cycle;
          }
          if (!h.bad && !h.half1 && h.stream() >= 2) rx_reserved_in_flush[r]++;
        }
      }
    }

    top_->clk = 0;
    top_->eval();

    // Compare the receive sequence state with the model. A flush in the last cycle returns it to zero.
    for (int r = 0; r < 2; r++) {
      if (!flush[r] && next_seq(r) != model_expected_[r])
        fail("side %d next_seq %d, model %d", r, next_seq(r), model_expected_[r]);
      if (flush_at(r, 1) && next_seq(r) != 0) fail("side %d next_seq %d after a flush cycle", r, next_seq(r));
    }

    // An empty replay unit has every flit it was granted accepted by the peer
    for (int s = 0; s < 2; s++) {
      if (flush[0] || flush[1] || !empty(s)) continue;
      empty_checks++;
      if (delivered_serial_[1 - s] != next_serial_[s])
        fail("side %d empty with %llu of %llu flits accepted", s, (unsigned long long)delivered_serial_[1 - s],
             (unsigned long long)next_serial_[s]);
    }

    for (int s = 0; s < 2; s++) {
      observe_tx(s, adv_now[s]);
      observe_rx(s);
      uint32_t evt = (top_->evt >> (kEvents * s)) & ((1u << kEvents) - 1);
      check_flush_events(s, evt);
      for (int e = 0; e < kEvents; e++) {
        if ((evt >> e) & 1) {
          if (evt_count[s][e] == 0) evt_first[s][e] = cycle;
          evt_count[s][e]++;
        }
      }
      if ((evt >> kReplay) & 1) replay_cycles[s].push_back(cycle);
      if ((top_->retrain_req >> s) & 1) {
        if (evt_count[s][kRetrainReq] <= 4) retrain_cycles[s][evt_count[s][kRetrainReq] - 1] = cycle;
      }
      if ((top_->bad_stream >> s) & 1) bad_streams[s]++;
      if (adv_now[s]) adv_count_[s]++;
    }

    top_->clk = 1;
    top_->eval();
    cycle++;
  }

  void observe_tx(int s, bool adv) {
    if (!adv) return;
    bool plan = (top_->plan >> s) & 1;
    if (s == 0) last_plan_ = plan;
    bool grant = (top_->grant >> s) & 1;
    if (plan && active[s] && !grant) plans_stalled[s]++;
    if (plan && grant) {
      double fill = (s == 1 && sc_.fill_side1 >= 0) ? sc_.fill_side1 : sc_.fill;
      bool forced = gen_at[s] >= 0 && cycle >= gen_at[s];
      if (traffic_on && (chance(fill) || forced)) {
        if (forced) gen_at[s] = -1;
        last_serial[s] = next_serial_[s];
        last_gen_cycle[s] = cycle;
        Half h0, h1;
        make_flit(s, next_serial_[s], h0, h1);
        sent_[s][next_serial_[s]] = {h0, h1};
        formed_[s][next_serial_[s]] = {h0, h1};
        packer_[s][adv_count_[s] + 2] = {h0, next_serial_[s]};
        packer_[s][adv_count_[s] + 3] = {h1, next_serial_[s]};
        next_serial_[s]++;
        generated[s]++;
      }
    }
    packer_[s].erase(adv_count_[s]);

    // Put the transmitted half on the wire
    if (!((top_->tx_valid >> s) & 1)) return;
    Half h;
    h.half1 = (top_->tx_half1 >> s) & 1;
    for (int i = 0; i < kWords; i++) h.w[i] = top_->tx_data[s * kWords + i];
    if (!h.half1) note_placed(s, h);

    // Track how far the sent ack runs past its value when the hold began
    if (!h.half1 && ack_hold[s]) {
      if (hold_base[s] < 0) hold_base[s] = h.ack();
      hold_ahead_max[s] = std::max(hold_ahead_max[s], (h.ack() - hold_base[s]) & kSeqMask);
    }
    if (!h.half1 && h.stream() == 1) sent_new_seq_count[s][h.seq()]++;

    // Follow the newest flit sent. A replay only sends older serials.
    if (!h.half1 && h.stream() == 1 && (!tx_sent_any_[s] || h.w[2] > tx_newest_serial_[s])) {
      tx_sent_any_[s] = true;
      tx_newest_serial_[s] = h.w[2];
      tx_next_seq[s] = (h.seq() + 1) & kSeqMask;
    }
    check_formed(s, h);
    if (!link_up) return;
    if (!framed_[s]) {
      if (h.half1) return;
      framed_[s] = true;
    }
    check_idle(s, h);
    bool hit = chance(sc_.loss[s] / 2);
    if (sc_.corrupt && sc_.corrupt(*this, s, h)) hit = true;
    if (hit) {
      int bit = static_cast<int>(rng_() % 992);
      h.w[bit / 32] ^= 1u << (bit % 32);
      h.bad = true;
    }
    if (!h.half1 && h.nak() && !h.bad) {
      nak_due[s] = cycle + sc_.latency[s];
      nak_ack[s] = h.ack();
    }
    wire_[s].push_back({cycle + sc_.latency[s], h});
  }

  // Count the NAKs the unit places in the half 0s leaving s4. The owed NAK is cleared by a flush at the next edge,
  // so a half 0 that leaves s4 in the first cycle of a flush still carries it, and none that leaves in the cycle
  // after a flush cycle may.
  void note_placed(int s, const Half& h) {
    if (adv_count_[s] < 1) return;
    long left = adv_cycle_[s][adv_count_[s] - 1];
    placed[s].push_back({left, h.nak()});
    if (!h.nak()) return;
    naks_placed[s]++;
    if (left > 0 && flush_log_[s][left - 1]) fail("side %d placed a NAK in the cycle after a flush cycle", s);
  }

  // Check that an idle flit carries ack and NAK only, with every other field and slot zero, CRC aside
  void check_idle(int s, const Half& h) {
    if (!h.half1) tx_idle_h0_[s] = h.stream() == 0;
    if (!tx_idle_h0_[s]) return;
    uint32_t first = h.half1 ? h.w[0] : h.w[0] & ~0x7fc00u;
    bool zero = first == 0;
    for (int i = 1; i < 31; i++) zero = zero && h.w[i] == 0;
    if (!zero) fail("side %d sent a non-zero field in half %d of an idle flit", s, h.half1 ? 1 : 0);
    idle_checked[s]++;
  }

  static bool all_ones(const Half& h, uint32_t first_mask) {
    bool ones = (h.w[0] & first_mask) == first_mask;
    for (int i = 1; i < 31; i++) ones = ones && h.w[i] == ~0u;
    return ones;
  }

  // Check every flit that leaves the CRC stage, whatever the link does: it is idle, exactly as the packer formed it,
  // or a flit that the peer never accepts (a replayed half that failed its check goes out as all ones). Each half
  // leaves with a good CRC, so a half altered on its way to the CRC stage would reach the peer as good.
  void check_formed(int s, const Half& h) {
    long s3_adv = adv_count_[s] - 2;
    if (!h.half1) {
      tx_h0_[s] = h;
      tx_h0_adv_[s] = s3_adv;
      tx_have_h0_[s] = true;
      // A half 0 stamped after two flush cycles carries the reset ack and no NAK
      if (flush_at(s, 3) && flush_at(s, 2) && (h.ack() != kSeqMask || h.nak()))
        fail("side %d sent ack %d nak %d under a flush", s, h.ack(), h.nak());
      return;
    }
    if (!tx_have_h0_[s]) {
      fail("side %d sent a half 1 without its half 0", s);
      return;
    }
    tx_have_h0_[s] = false;
    const Half& h0 = tx_h0_[s];
    if (s3_adv != tx_h0_adv_[s] + 1) fail("side %d sent the halves of a flit at advances %ld and %ld", s,
                                          tx_h0_adv_[s], s3_adv);
    flits_checked[s]++;
    if (all_ones(h0, ~0x7fc00u)) return;
    if (h0.stream() == 0) {
      bool zero = (h0.w[0] & ~0x7fc00u) == 0;
      for (int i = 1; i < 31; i++) zero = zero && h0.w[i] == 0;
      for (int i = 0; i < 31; i++) zero = zero && h.w[i] == 0;
      if (!zero) fail("side %d sent an idle flit with a non-zero field", s);
      return;
    }
    if (h0.stream() != 1) {
      fail("side %d sent stream %d", s, h0.stream());
      return;
    }

    // Count the flits whose half 1 was still due when the flush was high
    long from = adv_cycle_[s][s3_adv - 1];
    long to = adv_cycle_[s][s3_adv];
    bool cut = false;
    for (long c = from; c < to; c++) cut = cut || flush_log_[s][c];
    if (cut) cut_flits[s]++;

    uint64_t serial = h0.w[2];
    auto ref = formed_[s].find(serial);
    if (ref == formed_[s].end()) {
      fail("side %d sent serial %llu that was never formed", s, (unsigned long long)serial);
      return;
    }
    auto seq = formed_seq_[s].emplace(serial, h0.seq()).first;
    if (seq->second != h0.seq()) fail("side %d sent serial %llu as seq %d, first as %d", s,
                                      (unsigned long long)serial, h0.seq(), seq->second);
    check_resend(s, serial, tx_h0_adv_[s]);
    for (int i = 0; i < 31; i++) {
      uint32_t mask = (i == 0) ? ~0x7fffcu : ~0u;
      if ((h0.w[i] ^ ref->second.first.w[i]) & mask) {
        fail("side %d sent serial %llu with half 0 word %d altered%s", s, (unsigned long long)serial, i,
             cut ? " after a flush" : "");
        return;
      }
    }
    if (all_ones(h, ~0u)) return;
    for (int i = 0; i < 31; i++) {
      if (h.w[i] != ref->second.second.w[i]) {
        fail("side %d sent serial %llu with half 1 word %d altered%s", s, (unsigned long long)serial, i,
             cut ? " after a flush" : "");
        return;
      }
    }
  }

  // Send a flit again only after a replay event that can include it. A flit planned at an advance is sent as
  // planned, so an event decided from that advance on, which the registered events show a cycle later, may resend
  // it. Every such event is counted, in CNT_REPLAY and toward the retrain.
  void check_resend(int s, uint64_t serial, long s3_adv) {
    sends[s][serial]++;
    auto last = last_plan_cycle_[s].find(serial);
    long plan_cycle = adv_cycle_[s][std::max(0L, s3_adv - 2)];
    if (last != last_plan_cycle_[s].end()) {
      if (replay_cycles[s].empty() || replay_cycles[s].back() <= last->second)
        fail("side %d sent serial %llu seq %d again without a replay event since it was planned at cycle %ld", s,
             (unsigned long long)serial, formed_seq_[s][serial], last->second);
    }
    last_plan_cycle_[s][serial] = plan_cycle;
  }

  // Nothing received while the flush is high is judged or counted, and no NAK or replay comes of it. The events
  // are registered, so an event in this cycle was decided in the last one.
  void check_flush_events(int s, uint32_t evt) {
    if (!flush_at(s, 1)) return;
    static const int kJudged[] = {kCrcErrH0, kCrcErrH1, kNakRcvd, kReplay, kTimerExpiry, kRetrainReq};
    for (int e : kJudged) {
      if ((evt >> e) & 1) fail("side %d %s event after a flush cycle", s, kEventNames[e]);
    }
    if ((top_->bad_stream >> s) & 1) fail("side %d bad stream after a flush cycle", s);
  }

  // Check each flit decision against the model of the receiver
  void observe_rx(int r) {
    int sender = 1 - r;
    bool done = (top_->done >> r) & 1;
    bool accept = (top_->accept >> r) & 1;
    auto it = rx_r1_[r].find(cycle - 2);
    bool expect_done = it != rx_r1_[r].end() && it->second.half1;
    if (it != rx_r1_[r].end() && !it->second.half1) {
      last_h0_[r] = it->second;
      have_h0_[r] = true;
    }
    if (done != expect_done) fail("side %d done %d, expected %d", r, done, expect_done);
    Half h1;
    if (it != rx_r1_[r].end()) {
      h1 = it->second;
      rx_r1_[r].erase(it);
    }
    if (!expect_done) {
      if (accept) fail("side %d accept without done", r);
      return;
    }
    const Half& h0 = last_h0_[r];
    // Neither half may be taken or judged under the flush
    bool model = !flush[r] && !flush_at(r, 1) && !h0.flushed && !h1.flushed && have_h0_[r] && !h0.bad && !h1.bad &&
                 h0.stream() == 1 && h0.seq() == model_expected_[r];
    int behind = (model_expected_[r] - h0.seq()) & kSeqMask;
    if (have_h0_[r] && !h0.bad && !h1.bad && h0.stream() == 1 && behind >= 1 && behind <= 64) duplicates[r]++;
    have_h0_[r] = false;
    if (accept != model) {
      fail("side %d accept %d, model %d (seq %d expected %d, bad %d/%d)", r, accept, model, h0.seq(),
           model_expected_[r], h0.bad, h1.bad);
      return;
    }
    if (!accept) return;
    model_expected_[r] = (model_expected_[r] + 1) & kSeqMask;
    accepted[r]++;
    uint64_t serial = h0.w[2];
    if (serial != (delivered_serial_[r] & 0xffffffffu)) {
      fail("side %d accepted serial %llu, expected %llu", r, (unsigned long long)serial,
           (unsigned long long)delivered_serial_[r]);
      return;
    }
    auto ref = sent_[sender].find(delivered_serial_[r]);
    if (ref == sent_[sender].end()) {
      fail("side %d accepted serial %llu that was never sent", r, (unsigned long long)serial);
      return;
    }
    for (int i = 0; i < 31; i++) {
      uint32_t mask = (i == 0) ? ~0x7fffcu : ~0u;
      if ((h0.w[i] ^ ref->second.first.w[i]) & mask) fail("side %d serial %llu half 0 word %d differs", r,
                                                         (unsigned long long)serial, i);
      if (h1.w[i] != ref->second.second.w[i]) fail("side %d serial %llu half 1 word %d differs", r,
                                                   (unsigned long long)serial, i);
    }
    sent_[sender].erase(ref);
    delivered_serial_[r]++;
  }
};

// Build the scenario list
std::vector<Scenario> scenarios(uint64_t seed) {
  std::vector<Scenario> list;
  auto add = [&](Scenario sc) {
    sc.seed = seed * 1000 + list.size();
    list.push_back(sc);
  };

  {
    Scenario sc;
    sc.name = "clean_x16";
    sc.verdict = [](Bench& b) {
      return b.evt_count[0][kReplay] == 0 && b.evt_count[1][kReplay] == 0 && b.naks_placed[0] == 0 &&
             b.naks_placed[1] == 0 && b.generated[0] > 1000;
    };
    add(sc);
  }
  {
    Scenario sc;
    sc.name = "clean_x8";
    sc.x8 = true;
    sc.verdict = [](Bench& b) { return b.evt_count[0][kReplay] == 0 && b.generated[0] > 500; };
    add(sc);
  }
  {
    // Side 0 holds its ack while side 1 streams, so the sent ack must stop 128 past its value at the start
    Scenario sc;
    sc.name = "ack_hold_cap";
    sc.fill = 1.0;
    sc.traffic = 3000;
    sc.timeout = 4000;
    sc.hook = [](Bench& b) { b.ack_hold[0] = b.cycle >= 200 && b.cycle < 1500; };
    sc.verdict = [](Bench& b) {
      std::printf("  sent ack ran %d past its value when the hold began, side 1 stalled at %ld plans\n",
                  b.hold_ahead_max[0], b.plans_stalled[1]);
      // The first half 0 seen may have been stamped a flit before the hold took its value
      return b.hold_ahead_max[0] >= 128 && b.hold_ahead_max[0] <= 129 && b.plans_stalled[1] > 100;
    };
    add(sc);
  }
  {
    // The only ack for a full buffer is lost once, and the next flit carries it
    Scenario sc;
    sc.name = "full_buffer_ack_lost_once";
    sc.fill = 1.0;
    sc.traffic = 1500;
    sc.timeout = 2000;
    auto first = std::make_shared<bool>(true);
    sc.corrupt = [first](Bench& b, int s, const Half& h) {
      if (s != 1) return false;
      if (b.cycle >= 100 && b.cycle < 500) return true;
      if (b.cycle >= 500 && *first && !h.half1) {
        *first = false;
        return true;
      }
      return false;
    };
    sc.verdict = [](Bench& b) {
      return b.plans_stalled[0] > 20 && b.evt_count[0][kTimerExpiry] == 0 && b.evt_count[0][kReplay] == 0;
    };
    add(sc);
  }
  {
    // The acks stay lost until the timer replays the full buffer
    Scenario sc;
    sc.name = "full_buffer_timer";
    sc.fill = 1.0;
    sc.traffic = 1500;
    sc.corrupt = [](Bench& b, int s, const Half&) { return s == 1 && b.cycle >= 100 && b.cycle < 800; };
    sc.verdict = [](Bench& b) {
      return b.plans_stalled[0] > 20 && b.evt_count[0][kTimerExpiry] >= 1 && b.evt_count[0][kRetrainReq] == 0 &&
             b.naks_placed[1] == 0;
    };
    add(sc);
  }
  {
    // NAKs whose replays cross the sequence wrap
    Scenario sc;
    sc.name = "nak_across_wrap";
    sc.fill = 1.0;
    sc.traffic = 3000;
    auto hits = std::make_shared<int>(0);
    sc.corrupt = [hits](Bench& b, int s, const Half& h) {
      if (s != 0 || h.half1 || h.stream() != 1) return false;
      if (*hits == 0 && h.seq() == 255 && b.sent_new_seq_count[0][255] == 1) {
        (*hits)++;
        return true;
      }
      if (*hits == 1 && h.seq() == 0 && b.sent_new_seq_count[0][0] >= 3) {
        (*hits)++;
        return true;
      }
      return false;
    };
    sc.verdict = [hits](Bench& b) {
      return *hits == 2 && b.evt_count[0][kNakRcvd] == 2 && b.evt_count[0][kReplay] == 2 &&
             b.evt_count[0][kTimerExpiry] == 0;
    };
    add(sc);
  }
  {
    // Four replays without progress ask for a retrain
    Scenario sc;
    sc.name = "four_replays_retrain";
    sc.traffic = 3500;
    sc.corrupt = [](Bench& b, int s, const Half&) { return s == 0 && b.cycle >= 500 && b.cycle < 2200; };
    sc.verdict = [](Bench& b) {
      if (b.evt_count[0][kRetrainReq] < 1) return false;
      long first = b.retrain_cycles[0][0];
      int before = 0;
      for (long c : b.replay_cycles[0]) {
        if (c >= 500 && c <= first) before++;
      }
      std::printf("  retrain request at cycle %ld after %d replays\n", first, before);
      return before == 4;
    };
    add(sc);
  }
  {
    // A single-bit error in a replayed half is corrected
    Scenario sc;
    sc.name = "rb_single_bit";
    sc.fill = 1.0;
    sc.traffic = 1500;
    auto done = std::make_shared<bool>(false);
    auto pending = std::make_shared<bool>(false);
    sc.corrupt = [done, pending](Bench& b, int s, const Half& h) {
      if (s != 0 || *done || h.half1 || h.stream() != 1 || h.seq() != 40) return false;
      *done = true;
      *pending = true;
      return true;
    };
    // Flip the stored bits in the next cycle, when the write of half 1 has reached the RAM
    sc.hook = [pending](Bench& b) {
      if (!*pending) return;
      *pending = false;
      b.flip(0, 80, 5 * kCodeBits + 17);
      b.flip(0, 81, 9 * kCodeBits + 3);
    };
    sc.verdict = [](Bench& b) {
      return b.evt_count[0][kRbCorrected] == 2 && b.evt_count[0][kRbUncorrectable] == 0 &&
             b.evt_count[0][kReplay] == 1;
    };
    add(sc);
  }
  // A double-bit error is fatal, the peer never accepts the half, and a link reset a while after the error
  // recovers, as the sideband would make it. At x8 the all-ones half stays two cycles at s3.
  auto add_double_bit = [&](const char* name, bool x8, long traffic, long reset_after) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.fill = 1.0;
    sc.traffic = traffic;
    auto done = std::make_shared<bool>(false);
    auto reset_done = std::make_shared<bool>(false);
    sc.corrupt = [done](Bench& b, int s, const Half& h) {
      if (s != 0 || *done || h.half1 || h.stream() != 1 || h.seq() != 40) return false;
      *done = true;
      b.flip(0, 80, 5 * kCodeBits + 17);
      b.flip(0, 80, 5 * kCodeBits + 40);
      return true;
    };
    sc.hook = [reset_done, reset_after](Bench& b) {
      if (!*reset_done && b.evt_count[0][kRbUncorrectable] > 0 &&
          b.cycle > b.evt_first[0][kRbUncorrectable] + reset_after) {
        *reset_done = true;
        b.link_reset(200);
      }
    };
    sc.verdict = [](Bench& b) {
      std::printf("  uncorrectable %ld, peer bad stream %ld, accepted %ld\n", b.evt_count[0][kRbUncorrectable],
                  b.bad_streams[1], b.accepted[1]);
      return b.evt_count[0][kRbUncorrectable] == 1 && b.bad_streams[1] >= 1 && b.accepted[1] > 300;
    };
    add(sc);
  };
  add_double_bit("rb_double_bit", false, 2500, 100);
  add_double_bit("rb_double_bit_x8", true, 5000, 200);
  {
    // An error in an idle flit makes a NAK with nothing to replay
    Scenario sc;
    sc.name = "idle_error";
    sc.fill = 0.0;
    sc.traffic = 1000;
    auto hits = std::make_shared<int>(0);
    sc.corrupt = [hits](Bench& b, int s, const Half& h) {
      if (s != 0 || b.cycle < 301 || *hits > 0 || h.half1) return false;
      ++*hits;
      return true;
    };
    sc.verdict = [hits](Bench& b) {
      return *hits == 1 && b.naks_placed[1] == 1 && b.evt_count[0][kNakRcvd] == 1 &&
             b.evt_count[0][kReplay] == 0;
    };
    add(sc);
  }
  {
    // The peer sends only idle flits, and the one that held the ack for a full buffer is corrupted
    Scenario sc;
    sc.name = "ack_in_idle";
    sc.fill = 1.0;
    sc.fill_side1 = 0.0;
    sc.traffic = 1500;
    sc.timeout = 2000;
    auto first = std::make_shared<bool>(true);
    sc.corrupt = [first](Bench& b, int s, const Half& h) {
      if (s != 1) return false;
      if (b.cycle >= 100 && b.cycle < 500) return true;
      if (b.cycle >= 500 && *first && !h.half1) {
        *first = false;
        return true;
      }
      return false;
    };
    sc.verdict = [](Bench& b) {
      return b.generated[1] == 0 && b.plans_stalled[0] > 20 && b.evt_count[0][kTimerExpiry] == 0 &&
             b.evt_count[0][kReplay] == 0;
    };
    add(sc);
  }
  {
    // The only NAK of an episode is lost, and the sender's timer recovers
    Scenario sc;
    sc.name = "lost_nak_timer";
    sc.fill = 1.0;
    sc.fill_side1 = 0.0;
    sc.traffic = 2000;
    auto hits = std::make_shared<int>(0);
    sc.corrupt = [hits](Bench& b, int s, const Half& h) {
      if (h.half1) return false;
      if (s == 0 && *hits == 0 && h.stream() == 1 && h.seq() == 20) {
        ++*hits;
        return true;
      }
      if (s == 1 && *hits == 1 && h.nak()) {
        ++*hits;
        return true;
      }
      return false;
    };
    sc.verdict = [hits](Bench& b) {
      return *hits == 2 && b.naks_placed[1] == 1 && b.evt_count[0][kNakRcvd] == 0 &&
             b.evt_count[0][kTimerExpiry] >= 1;
    };
    add(sc);
  }
  {
    // SEQ_SYNC arrives after replays and acks in idle flits have freed the flits it covers
    Scenario sc;
    sc.name = "stale_seq_sync";
    sc.fill = 1.0;
    sc.traffic = 4000;
    sc.sync_latency[0] = sc.sync_latency[1] = 1200;
    sc.hook = [](Bench& b) {
      if (b.cycle == 1000) b.link_down(200);
    };
    sc.verdict = [](Bench& b) {
      // A stale number frees nothing and replays nothing the peer already has
      std::printf("  stale SEQ_SYNC %ld/%ld, duplicates after it %ld/%ld\n", b.stale_syncs[0], b.stale_syncs[1],
                  b.duplicates[0] - b.duplicates_at_sync[0], b.duplicates[1] - b.duplicates_at_sync[1]);
      return b.stale_syncs[0] >= 1 && b.stale_syncs[1] >= 1 && b.evt_count[0][kTimerExpiry] >= 1 &&
             b.duplicates[0] == b.duplicates_at_sync[0] && b.duplicates[1] == b.duplicates_at_sync[1];
    };
    add(sc);
  }
  {
    // One die gets the peer's SEQ_SYNC at once, the other long after
    Scenario sc;
    sc.name = "early_seq_sync";
    sc.fill = 1.0;
    sc.traffic = 4000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.sync_latency[0] = 1;
    sc.sync_latency[1] = 700;
    sc.hook = [](Bench& b) {
      if (b.cycle == 1000 || b.cycle == 2500) b.link_down(150);
    };
    sc.verdict = [](Bench& b) { return b.syncs[0] == 2 && b.syncs[1] == 2; };
    add(sc);
  }
  {
    // A second retrain after one die has the peer's SEQ_SYNC and before the other has it
    Scenario sc;
    sc.name = "retrain_in_resync";
    sc.fill = 1.0;
    sc.traffic = 5000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.sync_latency[0] = 20;
    sc.sync_latency[1] = 400;
    sc.hook = [](Bench& b) {
      if (b.cycle == 1000 || b.cycle == 1300) b.link_down(200);
    };
    sc.verdict = [](Bench& b) { return b.syncs[0] == 2 && b.syncs[1] == 1; };
    add(sc);
  }
  {
    // The link leaves the active state again and again with grants in flight and flits unacknowledged
    Scenario sc;
    sc.name = "drained_before_empty";
    sc.fill = 1.0;
    sc.traffic = 8000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.hook = [](Bench& b) {
      bool on = (b.cycle / 97) % 3 != 2;
      b.active[0] = b.active[1] = on && b.link_up;
    };
    sc.verdict = [](Bench& b) {
      std::printf("  empty checked in %ld cycles\n", b.empty_checks);
      return b.empty_checks > 200;
    };
    add(sc);
  }
  {
    Scenario sc;
    sc.name = "random_loss_1e-2";
    sc.traffic = 30000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.verdict = [](Bench& b) { return b.evt_count[0][kReplay] > 10 && b.evt_count[1][kReplay] > 10; };
    add(sc);
  }
  {
    Scenario sc;
    sc.name = "random_loss_1e-3";
    sc.traffic = 60000;
    sc.loss[0] = sc.loss[1] = 0.001;
    sc.verdict = [](Bench& b) { return b.evt_count[0][kReplay] > 2 && b.evt_count[1][kReplay] > 2; };
    add(sc);
  }
  {
    Scenario sc;
    sc.name = "random_loss_x8_1e-2";
    sc.x8 = true;
    sc.traffic = 30000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.verdict = [](Bench& b) { return b.evt_count[0][kReplay] > 5 && b.evt_count[1][kReplay] > 5; };
    add(sc);
  }
  {
    Scenario sc;
    sc.name = "heavy_loss_1e-1";
    sc.traffic = 20000;
    sc.loss[0] = sc.loss[1] = 0.1;
    add(sc);
  }
  {
    // Retrains in mid-traffic, one of them during the resynchronization round of another
    Scenario sc;
    sc.name = "retrain_resync";
    sc.traffic = 12000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.hook = [](Bench& b) {
      if (b.cycle == 2000 || b.cycle == 6000 || b.cycle == 6330) b.link_down(300);
    };
    add(sc);
  }
  {
    // A link reset in mid-traffic empties both dies and restarts the sequence numbers
    Scenario sc;
    sc.name = "link_reset";
    sc.traffic = 8000;
    sc.loss[0] = sc.loss[1] = 0.01;
    auto checked = std::make_shared<int>(0);
    sc.hook = [checked](Bench& b) {
      if (b.cycle == 3000) b.link_reset(300);
      if (b.cycle == 3010) {
        for (int s = 0; s < 2; s++) {
          if (b.empty(s) && b.next_seq(s) == 0) ++*checked;
        }
      }
    };
    sc.verdict = [checked](Bench&) { return *checked == 2; };
    add(sc);
  }
  {
    // Link resets whose flush ends while the link is up, once into a half 1 and once into a half 0
    Scenario sc;
    sc.name = "flush_after_link_up";
    sc.traffic = 8000;
    sc.loss[0] = sc.loss[1] = 0.01;
    sc.hook = [](Bench& b) {
      if (b.cycle == 3000) b.link_reset_held(300, 41, true);
      if (b.cycle == 5000) b.link_reset_held(300, 41, false);
    };
    sc.verdict = [](Bench& b) {
      std::printf("  flush ends with the link up %ld/%ld, idle halves checked %ld/%ld\n", b.releases_up[0],
                  b.releases_up[1], b.idle_checked[0], b.idle_checked[1]);
      return b.releases_up[0] == 2 && b.releases_up[1] == 2 && b.idle_checked[0] > 0 && b.idle_checked[1] > 0;
    };
    add(sc);
  }

  // Raise the flush of side 0 alone, with the link up, as a link reset that this die enters does, once at each
  // offset from a trigger: the replay event of a NAK for one corrupted half, or a fixed cycle of new traffic. A
  // replay's first flits reach s3 within three flit slots of its event, so its offsets start there. The offsets
  // cover every cycle of two or more flits, so the flush rises between the halves of some of them. A link reset of
  // both dies then recovers, and the next round starts. Every flit sent must stay as it was formed.
  auto add_flush_cut = [&](const char* name, bool x8, bool replay, int offsets, long min_cuts) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.fill = 1.0;
    sc.traffic = (x8 ? 900 : 700) * offsets + 600;
    struct Sweep {
      int round = 0;
      long start = 600;
      bool corrupt = false;
      bool waiting = false;
      long replays = 0;
      long rise = -1;
    };
    auto sweep = std::make_shared<Sweep>();
    sc.corrupt = [sweep](Bench&, int s, const Half& h) {
      if (s != 0 || !sweep->corrupt || h.half1 || h.stream() != 1) return false;
      sweep->corrupt = false;
      return true;
    };
    long lead = replay ? (x8 ? 12 : 6) : 0;
    sc.hook = [sweep, replay, offsets, lead](Bench& b) {
      if (sweep->round >= offsets) return;
      bool calm = b.link_up && b.active[0] && b.active[1] && !b.flush[0] && !b.flush[1];
      if (sweep->rise < 0 && !sweep->waiting && calm && b.cycle >= sweep->start) {
        if (replay) {
          sweep->corrupt = true;
          sweep->waiting = true;
          sweep->replays = b.evt_count[0][kReplay];
        } else {
          sweep->rise = b.cycle + sweep->round;
        }
      }
      if (sweep->waiting && b.evt_count[0][kReplay] > sweep->replays) {
        sweep->waiting = false;
        sweep->rise = b.cycle + lead + sweep->round;
      }
      if (b.cycle == sweep->rise) b.flush[0] = true;
      if (sweep->rise >= 0 && b.cycle == sweep->rise + 40) {
        b.link_reset(100);
        sweep->round++;
        sweep->rise = -1;
        sweep->start = b.cycle + 400;
      }
    };
    sc.verdict = [sweep, offsets, min_cuts](Bench& b) {
      std::printf("  rounds %d, flits checked %ld, flits cut by the flush %ld\n", sweep->round, b.flits_checked[0],
                  b.cut_flits[0]);
      return sweep->round == offsets && b.cut_flits[0] >= min_cuts;
    };
    add(sc);
  };
  add_flush_cut("flush_cut_replay_x16", false, true, 8, 4);
  add_flush_cut("flush_cut_replay_x8", true, true, 16, 8);
  add_flush_cut("flush_cut_new_x8", true, false, 16, 4);
  add_flush_cut("flush_cut_new_x16", false, false, 8, 0);

  // Flush side 1 alone while side 0 streams to it, as after a reset of side 1 with the link left up, and feed it
  // halves framed at either parity or damaged. Nothing it receives under the flush may be judged or counted. A
  // link reset of both dies then recovers.
  auto add_rx_flush = [&](const char* name, bool x8, bool misframe, double damage) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.traffic = 3000;
    auto counts = std::make_shared<std::vector<long>>();
    auto snapshot = [](Bench& b) {
      std::vector<long> v;
      for (int e = 0; e < kEvents; e++) v.push_back(b.evt_count[1][e]);
      v.push_back(b.bad_streams[1]);
      v.push_back(b.naks_placed[1]);
      v.push_back(b.accepted[1]);
      return v;
    };
    auto quiet = std::make_shared<bool>(false);
    sc.hook = [=](Bench& b) {
      if (b.cycle == 1000) {
        b.flush[1] = true;
        b.rx_misframe[1] = misframe;
        b.rx_damage[1] = damage;
      }
      // Take the counts once the last half judged before the flush has had its events
      if (b.cycle == 1002) *counts = snapshot(b);
      if (b.cycle == 1500) {
        b.rx_misframe[1] = false;
        b.rx_damage[1] = 0.0;
        b.link_reset(300);
      }
      if (b.cycle == 1600) *quiet = snapshot(b) == *counts;
    };
    sc.verdict = [=](Bench& b) {
      std::printf("  halves received under the flush %ld, reserved streams %ld, damaged %ld, quiet %d\n",
                  b.rx_in_flush[1], b.rx_reserved_in_flush[1], b.rx_bad_in_flush[1], *quiet);
      bool fed = b.rx_in_flush[1] > (x8 ? 100 : 300);
      if (misframe) fed = fed && b.rx_reserved_in_flush[1] > 0;
      if (damage > 0) fed = fed && b.rx_bad_in_flush[1] > 0;
      return *quiet && fed;
    };
    add(sc);
  };
  add_rx_flush("rx_flush_x16_framed", false, false, 0.05);
  add_rx_flush("rx_flush_x16_misframed", false, true, 0.0);
  add_rx_flush("rx_flush_x8_misframed", true, true, 0.5);
  add_rx_flush("rx_flush_x8_framed", true, false, 0.5);

  // End held link resets with the link up while side 1 takes every half under the flush damaged. The halves taken
  // in the last cycles of the flush reach the CRC check after it ends, and none of them may be counted or owe a NAK.
  auto add_rx_flush_end = [&](const char* name, bool x8) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.traffic = 8000;
    sc.hook = [](Bench& b) {
      b.rx_damage_flush[1] = true;
      if (b.cycle == 3000) b.link_reset_held(300, 41, true);
      if (b.cycle == 5000) b.link_reset_held(300, 41, false);
    };
    sc.verdict = [](Bench& b) {
      long crc_errors = b.evt_count[1][kCrcErrH0] + b.evt_count[1][kCrcErrH1];
      std::printf("  damaged halves under the flush %ld, flush ends right after one %ld, crc errors %ld, naks %ld\n",
                  b.rx_bad_in_flush[1], b.rx_bad_at_flush_end[1], crc_errors, b.naks_placed[1]);
      return b.rx_bad_at_flush_end[1] == 2 && crc_errors == 0 && b.naks_placed[1] == 0;
    };
    add(sc);
  };
  add_rx_flush_end("rx_flush_end_x16", false);
  add_rx_flush_end("rx_flush_end_x8", true);

  // Corrupt one half 1 from side 0, so that side 1 owes a NAK from the third cycle after it takes that half, and
  // raise the flush of side 1 alone at each offset from a cycle before then. The owed NAK goes into the first half 0
  // that leaves s4 from that cycle on, unless the flush rose before it left. One offset makes the flush rise as it
  // leaves, and the NAK must still be placed. A link reset of both dies then recovers.
  auto add_nak_at_flush = [&](const char* name, bool x8) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.fill = 1.0;
    int offsets = x8 ? 6 : 4;
    sc.traffic = 700 * offsets + 600;
    struct Sweep {
      int round = 0;
      long start = 600;
      long armed = -1;
      bool corrupt = false;
      long rise = -1;
      long owed_from = -1;
      int before = 0;
      int at_rise = 0;
      int after = 0;
    };
    auto sweep = std::make_shared<Sweep>();
    sc.corrupt = [sweep](Bench&, int s, const Half& h) {
      if (s != 0 || !sweep->corrupt || !h.half1) return false;
      sweep->corrupt = false;
      return true;
    };
    sc.hook = [sweep, offsets](Bench& b) {
      if (sweep->round >= offsets) return;
      bool calm = b.link_up && b.active[0] && b.active[1] && !b.flush[0] && !b.flush[1];
      if (sweep->armed < 0 && calm && b.cycle >= sweep->start) {
        sweep->armed = b.cycle;
        sweep->corrupt = true;
        b.bad_rx_cycle[1] = -1;
      }
      if (sweep->armed >= 0 && sweep->rise < 0 && b.bad_rx_cycle[1] >= 0) {
        sweep->owed_from = b.bad_rx_cycle[1] + 3;
        sweep->rise = sweep->owed_from + sweep->round - 1;
      }
      if (b.cycle == sweep->rise) b.flush[1] = true;
      if (sweep->rise < 0 || b.cycle != sweep->rise + 40) return;

      // Judge the round from the half 0s side 1 placed since it was armed
      const Placed* owner = nullptr;
      for (const Placed& p : b.placed[1]) {
        if (p.cycle < sweep->armed) continue;
        if (!owner && p.cycle >= sweep->owed_from) {
          owner = &p;
          continue;
        }
        if (p.nak) b.fail("side 1 placed a NAK at cycle %ld, not in the half 0 that was owed it", p.cycle);
      }
      if (!owner) {
        b.fail("side 1 placed no half 0 after the NAK was owed");
      } else {
        bool want = sweep->rise >= owner->cycle;
        if (owner->nak != want)
          b.fail("side 1 NAK %d in the half 0 that left s4 at cycle %ld, flush rose at %ld, expected %d", owner->nak,
                 owner->cycle, sweep->rise, want);
        if (sweep->rise < owner->cycle) sweep->before++;
        if (sweep->rise == owner->cycle) sweep->at_rise++;
        if (sweep->rise > owner->cycle) sweep->after++;
      }
      b.link_reset(100);
      sweep->round++;
      sweep->armed = -1;
      sweep->rise = -1;
      sweep->start = b.cycle + 400;
    };
    sc.verdict = [sweep, offsets](Bench& b) {
      std::printf("  rounds %d, flush rose before the owed half 0 left %d, as it left %d, after %d, naks %ld\n",
                  sweep->round, sweep->before, sweep->at_rise, sweep->after, b.naks_placed[1]);
      return sweep->round == offsets && sweep->before >= 1 && sweep->at_rise >= 1 && sweep->after >= 1;
    };
    add(sc);
  };
  add_nak_at_flush("nak_at_flush_x16", false);
  add_nak_at_flush("nak_at_flush_x8", true);

  // Side 0 takes a replay event whose start is its next sequence number, while nothing is being replayed, and
  // side 1 sends no payload. The event does nothing, also in the cycle in which side 0 stores a granted flit: that
  // flit goes out once, as new, and no replay follows. Only an event after the flit is stored replays it, and that
  // replay is counted. Each round forms one flit at a grant swept around the event, so that its half 0 is offered
  // at s3 before, at or after the advance in which the event takes effect.
  struct AtNext {
    int round = 0;
    int step = 0;
    long start = 600;
    long effect = -1;
    long judge = -1;
    uint64_t serial = 0;
    long replays = 0;
    long naks = 0;
    int seq = 0;
    int nak_ack = 0;
    long nak_rx = -1;
    bool corrupt = false;
    bool hide_ack = false;
    int hits[2] = {};
    int replayed[2] = {};
  };
  auto judge_at_next = [](Bench& b, AtNext& w, int variant, const char* event) {
    auto take = b.take_cycle[0].find(w.serial);
    if (take == b.take_cycle[0].end()) {
      b.fail("round %d: the flit formed at cycle %ld was never offered", w.round, b.last_gen_cycle[0]);
      return;
    }
    bool replay = take->second < w.effect;
    int want = replay ? 2 : 1;
    long replays = b.evt_count[0][kReplay] - w.replays;
    if (b.sends[0][w.serial] != want || replays != (replay ? 1 : 0))
      b.fail("round %d: %s at cycle %ld, flit offered at %ld: sent %d times, %ld replay events, expected %d and %d",
             w.round, event, w.effect, take->second, b.sends[0][w.serial], replays, want, replay ? 1 : 0);
    if (take->second == w.effect) w.hits[variant]++;
    if (replay) w.replayed[variant]++;
  };

  // A NAK from side 1 whose ack is side 0's newest stored flit: with every flit acknowledged before it, or with the
  // newest flit acknowledged by the NAK itself. Side 1 places the NAK after a corrupted idle flit of side 0. The
  // latency from side 1 is odd, and one past a multiple of four, so that the NAK can take effect in a plan advance.
  auto add_nak_at_next = [&](const char* name, bool x8) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.fill = 0.0;
    sc.latency[1] = kLatency + 3;
    int lead = x8 ? 4 : 2;
    int offsets = x8 ? 12 : 6;
    sc.traffic = 600 + 2 * offsets * 500;
    auto w = std::make_shared<AtNext>();
    sc.corrupt = [w](Bench&, int s, const Half& h) {
      if (h.half1) return false;
      if (s == 0 && w->corrupt && h.stream() == 0) {
        w->corrupt = false;
        return true;
      }
      // Keep the newest ack from side 0 until the NAK carries it
      return s == 1 && w->hide_ack && !h.nak() && h.ack() == w->seq;
    };
    sc.hook = [w, lead, offsets, judge_at_next](Bench& b) {
      if (w->round >= 2 * offsets) return;
      int variant = w->round % 2;
      int offset = w->round / 2;
      // Every flit of side 0 is accepted, and its ack has had a hundred cycles to return
      bool calm = b.link_up && b.active[0] && b.active[1] && !b.flush[0] && !b.flush[1] &&
                  b.accepted[1] == b.generated[0];
      switch (w->step) {
        case 0:
          if (!calm || b.cycle < w->start) return;
          w->replays = b.evt_count[0][kReplay];
          w->naks = b.evt_count[0][kNakRcvd];
          w->seq = b.next_seq(1);
          b.nak_due[1] = -1;
          if (variant == 1) {
            // Send one flit first, and corrupt the idle flit after it
            b.gen_at[0] = b.cycle;
            w->hide_ack = true;
            w->step = 1;
          } else {
            w->corrupt = true;
            w->step = 2;
          }
          return;
        case 1:
          if (b.gen_at[0] >= 0 || b.sends[0][b.last_serial[0]] == 0) return;
          w->corrupt = true;
          w->step = 2;
          return;
        case 2:
          if (b.nak_due[1] < 0) return;

          // Check that the NAK acknowledges the newest flit side 0 has sent
          w->nak_ack = b.nak_ack[1];
          w->nak_rx = b.nak_due[1];
          if (((w->nak_ack + 1) & kSeqMask) != b.tx_next_seq[0])
            b.fail("round %d: side 1 sent a NAK with ack %d, but side 0's newest flit is seq %d", w->round,
                   w->nak_ack, (b.tx_next_seq[0] - 1) & kSeqMask);

          // The NAK reaches side 0 at r1 and takes effect three cycles later
          w->hide_ack = false;
          w->effect = b.nak_due[1] + 3;
          b.gen_at[0] = w->effect - 2 * lead - 1 + offset;
          w->step = 3;
          return;
        case 3:
          if (b.gen_at[0] >= 0) return;
          w->serial = b.last_serial[0];
          w->judge = w->effect + 300;
          w->step = 4;
          return;
        default:
          if (b.cycle < w->judge) return;
          judge_at_next(b, *w, variant, "NAK");
          if (b.evt_count[0][kNakRcvd] - w->naks != 1)
            b.fail("round %d: side 0 took %ld NAKs", w->round, b.evt_count[0][kNakRcvd] - w->naks);

          // Check that the NAK asked for the flit formed at the grant, the first one after its ack
          if (b.sent_seq(0, w->serial) != ((w->nak_ack + 1) & kSeqMask))
            b.fail("round %d: the flit formed at the grant left as seq %d, but the NAK asked for %d", w->round,
                   b.sent_seq(0, w->serial), (w->nak_ack + 1) & kSeqMask);

          // Check that the flit sent before the NAK had its ack reach side 0 only with the NAK
          if (variant == 1 && b.rx_ack_since[0][w->nak_ack] != w->nak_rx)
            b.fail("round %d: side 0 has taken ack %d since cycle %ld, but the NAK carrying it arrived at %ld",
                   w->round, w->nak_ack, b.rx_ack_since[0][w->nak_ack], w->nak_rx);
          w->round++;
          w->step = 0;
          w->start = b.cycle + 100;
          return;
      }
    };
    sc.verdict = [w, offsets](Bench& b) {
      std::printf("  rounds %d, NAK in the advance that stores the flit %d/%d, replays of a flit stored before %d/%d\n",
                  w->round, w->hits[0], w->hits[1], w->replayed[0], w->replayed[1]);
      return w->round == 2 * offsets && w->hits[0] >= 1 && w->hits[1] >= 1 && w->replayed[0] >= 1 &&
             w->replayed[1] >= 1;
    };
    add(sc);
  };
  add_nak_at_next("nak_at_next_x16", false);
  add_nak_at_next("nak_at_next_x8", true);

  // A SEQ_SYNC for side 0 whose number is side 0's next sequence number, or a stale number while nothing is
  // unacknowledged, which replays from the oldest unacknowledged flit, that is from the next one. As when the peer's
  // SEQ_SYNC starts this die's round, side 0 leaves the active state after its last grant and takes the SEQ_SYNC
  // around the advance that stores the granted flit.
  auto add_sync_at_next = [&](const char* name, bool x8) {
    Scenario sc;
    sc.name = name;
    sc.x8 = x8;
    sc.fill = 0.0;
    int offsets = x8 ? 7 : 4;
    sc.traffic = 600 + 2 * offsets * 400;
    auto w = std::make_shared<AtNext>();
    sc.hook = [w, offsets, judge_at_next](Bench& b) {
      if (w->round >= 2 * offsets) return;
      int variant = w->round % 2;
      int offset = w->round / 2;
      // Every flit of side 0 is accepted, and its ack has had a hundred cycles to return
      bool calm = b.link_up && b.active[0] && b.active[1] && !b.flush[0] && !b.flush[1] &&
                  b.accepted[1] == b.generated[0];
      switch (w->step) {
        case 0:
          if (!calm || b.cycle < w->start) return;
          w->replays = b.evt_count[0][kReplay];
          b.gen_at[0] = b.cycle;
          w->step = 1;
          return;
        case 1: {
          if (b.gen_at[0] >= 0) return;
          w->serial = b.last_serial[0];
          b.active[0] = false;
          // Side 1 has accepted every flit before this one, so its next expected number is this flit's
          int value = variant == 0 ? b.next_seq(1) : b.next_seq(1) + 128;
          w->seq = value & kSeqMask;
          w->effect = b.last_gen_cycle[0] + 1 + offset;
          b.send_sync(0, value, w->effect);
          w->judge = w->effect + 300;
          w->step = 2;
          return;
        }
        default:
          if (b.cycle == w->effect + 10) b.active[0] = true;
          if (b.cycle < w->judge) return;
          judge_at_next(b, *w, variant, "SEQ_SYNC");

          // Check the number against the flit formed at the grant: its seq in even rounds, 128 past it in odd ones
          int seq = b.sent_seq(0, w->serial);
          int ahead = variant == 0 ? 0 : 128;
          if (seq < 0 || ((w->seq - seq) & kSeqMask) != ahead)
            b.fail("round %d: SEQ_SYNC number %d, but the flit formed at the grant left as seq %d", w->round,
                   w->seq, seq);
          w->round++;
          w->step = 0;
          w->start = b.cycle + 100;
          return;
      }
    };
    sc.verdict = [w, offsets](Bench& b) {
      std::printf("  rounds %d, SEQ_SYNC in the advance that stores the flit %d/%d, replays of a flit stored "
                  "before %d/%d\n", w->round, w->hits[0], w->hits[1], w->replayed[0], w->replayed[1]);
      return w->round == 2 * offsets && w->hits[0] >= 1 && w->hits[1] >= 1 && w->replayed[0] >= 1 &&
             w->replayed[1] >= 1;
    };
    add(sc);
  };
  add_sync_at_next("seq_sync_at_next_x16", false);
  add_sync_at_next("seq_sync_at_next_x8", true);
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
  }
  int passed = 0;
  int failed = 0;
  for (auto& sc : scenarios(seed)) {
    if (only && sc.name != only) continue;
    std::printf("Running %s\n", sc.name.c_str());
    std::fflush(stdout);
    Bench bench(sc);
    bool ok = bench.run();
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", sc.name.c_str());
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
