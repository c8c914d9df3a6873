// Unpacker unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <algorithm>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "rxup_flit.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

#ifdef QD_RXUP_AXI
#include "Vrxup_axi.h"
using Dut = Vrxup_axi;
constexpr bool kAxi = true;
#else
#include "Vrxup.h"
using Dut = Vrxup;
constexpr bool kAxi = false;
#endif

using namespace rxup;

namespace {

constexpr int kFailPrints = 12;

// Timing of the halves
enum class Pace { kX16, kX8, kRandom };

// What the link puts in a flit period
enum class Show { kNew, kIdle, kGarbage, kDuplicate };

// A flit built by the sender, with what the receiver must do when it accepts it
struct Built {
  long seq = 0;
  Flit flit;
  bool bad = false;
  std::string why;
  std::vector<Push> pushes;
  RxState after;
  int cont_before = 0;
};

// One flit on the wire
struct Shown {
  long id = 0;
  Show show = Show::kIdle;
  Flit flit;
  long seq = -1;
  bool corrupt = false;
  long c0 = 0;
  long c1 = 0;
  long decide = 0;
};

// Push expectations of one accepted flit
struct Window {
  long id = 0;
  long decide = 0;
  std::array<std::deque<Bits>, kPools> pool;
};

// Knobs of one scenario
struct Scenario {
  std::string name;
  uint64_t seed = 1;
  Pace pace = Pace::kX16;
  int flits = 400;
  Mix mix;
  double p_idle = 0.0;
  double p_garbage = 0.0;
  double p_dup = 0.0;
  double p_corrupt = 0.0;
  double p_mutate = 0.0;
  double p_flush = 0.0;
  // Directed flits, taken before any random one; each gets the sender's line state
  std::vector<std::function<Flit(std::mt19937_64&, const RxState&)>> script;
  // Present each scripted flit once rejected before it is accepted
  bool reject_first = false;
  // After a bad flit, present one good flit before the flush
  bool flit_after_bad = true;
};

struct Stats {
  long checks = 0;
  long fails = 0;
  long accepted = 0;
  long bad = 0;
  long flushes = 0;
  long pushes[kPools] = {};
  long cont_seen[5] = {};
  long lines3 = 0;
  long partial_writes = 0;
  long mutated_legal = 0;
  long killed_accepted = 0;
  long writes = 0;
};

class Bench {
 public:
  Bench(const Scenario& sc, int argc, char** argv) : sc_(sc), rng_(sc.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    ctx_->randSeed(static_cast<int>(sc.seed & 0x7fffffff));
    ctx_->fatalOnError(false);
    ctx_->errorLimit(1000000);
    dut_ = std::make_unique<Dut>(ctx_.get(), "top");
  }

  Stats run() {
    reset();
    long quiet_after = -1;
    while (true) {
      if (!stopping_ && built_count_ >= sc_.flits && script_pos_ >= sc_.script.size() &&
          window_.empty() && !await_flush_) {
        stopping_ = true;
      }
      if (stopping_ && quiet_after < 0 && in_flight_.empty() && !await_flush_) quiet_after = cycle_ + 6;
      if (quiet_after >= 0 && cycle_ >= quiet_after) break;
      if (cycle_ > 200000) {
        fail("scenario did not finish");
        break;
      }
      step();
    }
    if (!windows_.empty()) fail("expected pushes never came");
    if (ctx_->errorCount() > 0) {
      stats_.fails++;
      std::printf("  FAIL %s: %d assertion(s) failed\n", sc_.name.c_str(), ctx_->errorCount());
    }
    dut_->final();
#if VM_COVERAGE
    qd_coverage_write(ctx_.get());
#endif
    return stats_;
  }

 private:
  // ---------------------------------------------------------------- DUT access
  void set_half(const Bits& b) {
    for (int i = 0; i < kHalfBits / 32; i++) dut_->lsm_up_data_r1[i] = static_cast<uint32_t>(b.get(32 * i, 32));
  }

  Bits entry(int pool, int lane) const {
    Bits e(kEntBits);
    int base = (pool * 2 + lane) * kEntBits;
    for (int i = 0; i < kEntBits; i++) {
      int bit = base + i;
      e.bit(i, (dut_->up_rx_ent[bit / 32] >> (bit % 32)) & 1);
    }
    return e;
  }

  bool valid(int pool, int lane) const { return (dut_->up_rx_valid >> (pool * 2 + lane)) & 1; }
  bool committed(int pool, int lane) const { return (dut_->up_rx_commit >> (pool * 2 + lane)) & 1; }

  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->lsm_up_valid_r1 = 0;
    dut_->lsm_up_half1_r1 = 0;
    dut_->rp_up_done_r3 = 0;
    dut_->rp_up_accept_r3 = 0;
    dut_->lsm_up_flush = 0;
    Bits zero(kHalfBits);
    set_half(zero);
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_n = 1;
    for (int i = 0; i < 2; i++) tick();
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
  }

  // ---------------------------------------------------------------- checks
  void check(bool ok, const std::string& what) {
    stats_.checks++;
    if (!ok) fail(what);
  }

  void fail(const std::string& what) {
    stats_.fails++;
    if (stats_.fails <= kFailPrints) {
      std::printf("  FAIL %s cycle %ld: %s\n", sc_.name.c_str(), cycle_, what.c_str());
    }
  }

  // ---------------------------------------------------------------- sender
  double uni() { return std::uniform_real_distribution<double>(0, 1)(rng_); }

  void push_built(Built b) {
    b.seq = next_seq_++;
    window_.push_back(std::move(b));
    built_count_++;
  }

  // Build the next new payload flit into the replay window
  bool build_next() {
    if (!build_possible()) return false;
    Built b;
    if (await_flush_) {
      // A good flit behind a bad one: the receiver holds, so it commits nothing
      Encoder enc;
      enc.state = snd_;
      std::vector<Push> pushes;
      b.flit = enc.build(rng_, sc_.mix, pushes);
      post_bad_left_--;
      push_built(std::move(b));
      return true;
    }
    b.cont_before = snd_.cont();
    if (script_pos_ < sc_.script.size()) {
      b.flit = sc_.script[script_pos_++](rng_, snd_);
      Decoded d = decode_flit(b.flit, snd_, kAxi);
      b.bad = d.bad;
      b.why = d.why;
      b.pushes = d.pushes;
      b.after = d.next;
    } else if (built_count_ < sc_.flits) {
      Encoder enc;
      enc.state = snd_;
      std::vector<Push> pushes;
      b.flit = enc.build(rng_, sc_.mix, pushes);
      Decoded d = decode_flit(b.flit, snd_, kAxi);
      check(!d.bad, "encoder built a flit the reference decoder rejects: " + d.why);
      check(same_pushes(d.pushes, pushes), "encoder and reference decoder disagree on the pushes");
      b.pushes = pushes;
      b.after = enc.state;
      if (uni() < sc_.p_mutate) {
        mutate(b.flit);
        Decoded m = decode_flit(b.flit, snd_, kAxi);
        b.bad = m.bad;
        b.why = m.why;
        b.pushes = m.pushes;
        b.after = m.next;
        if (!m.bad) stats_.mutated_legal++;
      }
    } else {
      return false;
    }
    if (b.bad) {
      await_flush_ = true;
      post_bad_left_ = sc_.flit_after_bad ? 1 : 0;
    } else {
      snd_ = b.after;
    }
    push_built(std::move(b));
    return true;
  }

  static bool same_pushes(const std::vector<Push>& a, const std::vector<Push>& b) {
    std::array<std::vector<const Bits*>, kPools> pa, pb;
    for (const auto& p : a) pa[p.pool].push_back(&p.ent);
    for (const auto& p : b) pb[p.pool].push_back(&p.ent);
    for (int p = 0; p < kPools; p++) {
      if (pa[p].size() != pb[p].size()) return false;
      for (size_t i = 0; i < pa[p].size(); i++) {
        if (*pa[p][i] != *pb[p][i]) return false;
      }
    }
    return true;
  }

  void mutate(Flit& f) {
    int s = static_cast<int>(rng_() % kSlots);
    switch (rng_() % 5) {
      case 0:
        f.set_slot_bits(s, 0, 4, rng_());
        break;
      case 1:
        f.set_slot_bits(s, 64, 4, rng_());
        break;
      case 2:
        f.set_map(f.map() ^ (1u << s));
        break;
      case 3:
        f.set_slot_bits(s, 0, 4, kMkCWreq);
        f.set_slot_bits(s, 68, 1, 1);
        break;
      default:
        f.set_slot_bits(s, static_cast<int>(rng_() % kSlotBits), 1, rng_());
        break;
    }
  }

  // Choose what goes on the wire in the next flit period
  Shown choose() {
    Shown sh;
    sh.id = next_id_++;
    double r = uni();
    bool payload_possible = send_ptr_ < window_.size() || build_possible();
    if (r < sc_.p_idle || !payload_possible) {
      sh.show = Show::kIdle;
      sh.flit = idle_flit(rng_);
    } else if ((r -= sc_.p_idle) < sc_.p_garbage) {
      sh.show = Show::kGarbage;
      sh.flit = garbage_flit(rng_);
    } else if ((r -= sc_.p_garbage) < sc_.p_dup && !history_.empty()) {
      sh.show = Show::kDuplicate;
      const Built& old = history_[rng_() % history_.size()];
      sh.flit = old.flit;
      sh.seq = old.seq;
    } else {
      if (send_ptr_ >= window_.size()) build_next();
      if (send_ptr_ >= window_.size()) {
        sh.show = Show::kIdle;
        sh.flit = idle_flit(rng_);
        return sh;
      }
      const Built& b = window_[send_ptr_++];
      sh.show = Show::kNew;
      sh.flit = b.flit;
      sh.seq = b.seq;
      bool scripted_first = sc_.reject_first && rejected_once_.count(b.seq) == 0;
      if (scripted_first || uni() < sc_.p_corrupt) {
        sh.corrupt = true;
        rejected_once_.insert(b.seq);
        if (uni() < 0.5) sh.flit.half[rng_() % 2].bit(static_cast<int>(rng_() % kHalfBits), true);
      }
    }
    return sh;
  }

  bool build_possible() const {
    if (await_flush_) return post_bad_left_ > 0;
    return script_pos_ < sc_.script.size() || built_count_ < sc_.flits;
  }

  // ---------------------------------------------------------------- receiver model
  void decide(Shown& sh) {
    bool killed = false;
    for (long x : flush_cycles_) {
      if (x >= sh.c0 && x <= sh.decide) killed = true;
    }
    bool accept = sh.show == Show::kNew && !sh.corrupt && !killed && sh.seq == rx_expected_;
    dut_->rp_up_done_r3 = 1;
    dut_->rp_up_accept_r3 = accept;

    // A flit that a flush cut commits nothing, even when accepted
    if (killed && uni() < 0.5) {
      dut_->rp_up_accept_r3 = 1;
      stats_.killed_accepted++;
    }

    if (!accept) {
      if (sh.show == Show::kNew && sh.seq >= rx_expected_) send_ptr_ = 0;
      return;
    }
    Built b = window_.front();
    window_.pop_front();
    if (send_ptr_ > 0) send_ptr_--;
    rx_expected_++;
    history_.push_back(b);
    if (history_.size() > 16) history_.pop_front();
    if (hold_) return;
    stats_.accepted++;
    if (b.bad) {
      stats_.bad++;
      exp_bad_.insert(cycle_ + 1);
      hold_ = true;
      schedule_flush(cycle_ + 1 + static_cast<long>(rng_() % 4), 1 + static_cast<int>(rng_() % 2));
      return;
    }
    exp_crd_[cycle_ + 1] = b.flit.crd();
    Window w;
    w.id = sh.id;
    w.decide = cycle_;
    int lines = 0;
    for (const auto& p : b.pushes) {
      w.pool[p.pool].push_back(p.ent);
      if (p.pool == kCWd || p.pool == kCDat || p.pool == kAWd || p.pool == kADat || p.pool == kSDat) lines++;
      if (p.pool == kCReq && p.ent.get(kEntMask, 64) != ~uint64_t{0}) stats_.partial_writes++;
    }
    if (lines == 3) stats_.lines3++;
    stats_.cont_seen[b.cont_before]++;
    windows_.push_back(std::move(w));
    partial_changes_.push_back({cycle_ + 1, b.after.pool()});
  }

  void schedule_flush(long at, int len) {
    if (at <= flush_until_) return;
    flush_start_ = at;
    flush_until_ = at + len - 1;
  }

  void apply_flush() {
    stats_.flushes++;
    flush_cycles_.push_back(cycle_);
    snd_ = RxState();
    window_.clear();
    send_ptr_ = 0;
    rx_expected_ = next_seq_;
    hold_ = false;
    await_flush_ = false;
    post_bad_left_ = 0;
    partial_changes_.push_back({cycle_ + 1, -1});
  }

  // ---------------------------------------------------------------- one cycle
  void step() {
    dut_->lsm_up_valid_r1 = 0;
    dut_->lsm_up_half1_r1 = 0;
    dut_->rp_up_done_r3 = 0;
    dut_->rp_up_accept_r3 = 0;

    // Link reset, random or after a bad flit
    if (sc_.p_flush > 0 && flush_until_ < cycle_ && uni() < sc_.p_flush) {
      schedule_flush(cycle_, 1 + static_cast<int>(rng_() % 3));
    }
    bool flush_now = cycle_ >= flush_start_ && cycle_ <= flush_until_;
    dut_->lsm_up_flush = flush_now;
    if (flush_now) flush_cycles_.push_back(cycle_);
    if (cycle_ == flush_start_) apply_flush();

    // Decision for the flit whose half 1 was at r1 two cycles ago
    for (auto it = in_flight_.begin(); it != in_flight_.end(); ++it) {
      if (it->decide == cycle_) {
        decide(*it);
        in_flight_.erase(it);
        break;
      }
    }

    // Halves
    if (cycle_ == next_c0_) {
      Shown sh = choose();
      sh.c0 = cycle_;
      sh.c1 = cycle_ + gap();
      sh.decide = sh.c1 + 2;
      set_half(sh.flit.half[0]);
      dut_->lsm_up_valid_r1 = 1;
      pending_half1_ = sh;
      have_half1_ = true;
    } else if (have_half1_ && cycle_ == pending_half1_.c1) {
      set_half(pending_half1_.flit.half[1]);
      dut_->lsm_up_valid_r1 = 1;
      dut_->lsm_up_half1_r1 = 1;
      in_flight_.push_back(pending_half1_);
      have_half1_ = false;
      if (!stopping_) next_c0_ = cycle_ + gap();
    } else if (uni() < 0.5) {
      Bits junk(kHalfBits);
      junk.randomize(rng_);
      set_half(junk);
    }
    if (stopping_ && !have_half1_ && next_c0_ <= cycle_) next_c0_ = -1;

    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  int gap() {
    switch (sc_.pace) {
      case Pace::kX16:
        return 1;
      case Pace::kX8:
        return 2;
      default:
        return 1 + static_cast<int>(rng_() % 3);
    }
  }

  void check_outputs() {
    check(bool(dut_->up_lsm_bad_encoding) == (exp_bad_.count(cycle_) > 0), "bad-encoding pulse");
    auto crd = exp_crd_.find(cycle_);
    check(bool(dut_->up_crd_ret_valid) == (crd != exp_crd_.end()), "credit return valid");
    if (crd != exp_crd_.end() && dut_->up_crd_ret_valid) {
      check(dut_->up_crd_ret == crd->second, "credit return value");
    }

    // The pair written in one cycle commits in the next, the first pair a cycle after the decision and the
    // second pair a cycle later
    Window* w = nullptr;
    for (auto& x : windows_) {
      if (cycle_ >= x.decide + 1 && cycle_ <= x.decide + 2) w = &x;
    }
    for (int p = 0; p < kPools; p++) {
      if (valid(p, 1) && !valid(p, 0)) fail(std::string("lane 1 written without lane 0 in ") + pool_name(p));
      if (committed(p, 1) && !committed(p, 0)) fail(std::string("lane 1 committed without lane 0 in ") + pool_name(p));
      for (int l = 0; l < 2; l++) {
        if (!committed(p, l)) continue;
        stats_.checks++;
        if (l >= static_cast<int>(written_[p].size())) {
          fail(std::string("commit of a lane not written in ") + pool_name(p));
          continue;
        }
        if (!w || w->pool[p].empty()) {
          fail(std::string("unexpected commit into ") + pool_name(p));
          continue;
        }
        const Bits& got = written_[p][l];
        if (got != w->pool[p].front()) {
          fail(std::string("wrong entry in ") + pool_name(p) + "\n    got  " + got.hex() +
               "\n    want " + w->pool[p].front().hex());
        }
        w->pool[p].pop_front();
        stats_.pushes[p]++;
      }
      if (committed(p, 0)) {
        check(committed(p, 1) == (written_[p].size() > 1), std::string("whole pair committed in ") + pool_name(p));
      }
    }
    while (!windows_.empty() && windows_.front().decide + 2 <= cycle_) {
      for (int p = 0; p < kPools; p++) {
        check(windows_.front().pool[p].empty(), std::string("missing commit into ") + pool_name(p));
      }
      windows_.pop_front();
    }

    // Keep this cycle's writes for the next cycle's commit
    for (int p = 0; p < kPools; p++) {
      written_[p].clear();
      for (int l = 0; l < 2; l++) {
        if (valid(p, l)) {
          written_[p].push_back(entry(p, l));
          stats_.writes++;
        }
      }
    }

    while (!partial_changes_.empty() && partial_changes_.front().first <= cycle_) {
      partial_pool_ = partial_changes_.front().second;
      partial_changes_.pop_front();
    }
    uint32_t want = partial_pool_ < 0 ? 0 : (1u << partial_pool_);
    check(dut_->up_crd_partial == want, "partial line flags");
    exp_crd_.erase(exp_crd_.begin(), exp_crd_.lower_bound(cycle_));
  }

  Scenario sc_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Dut> dut_;
  Stats stats_;
  long cycle_ = 0;

  // Sender
  RxState snd_;
  std::deque<Built> window_;
  size_t send_ptr_ = 0;
  long next_seq_ = 0;
  long built_count_ = 0;
  size_t script_pos_ = 0;
  std::deque<Built> history_;
  std::set<long> rejected_once_;
  bool await_flush_ = false;
  int post_bad_left_ = 0;
  bool stopping_ = false;

  // Wire
  long next_id_ = 0;
  long next_c0_ = 2;
  Shown pending_half1_;
  bool have_half1_ = false;
  std::deque<Shown> in_flight_;
  long flush_start_ = -10;
  long flush_until_ = -10;
  std::vector<long> flush_cycles_;

  // Receiver model
  long rx_expected_ = 0;
  std::array<std::vector<Bits>, kPools> written_;
  bool hold_ = false;
  std::set<long> exp_bad_;
  std::map<long, uint32_t> exp_crd_;
  std::deque<Window> windows_;
  std::deque<std::pair<long, int>> partial_changes_;
  int partial_pool_ = -1;
};

// ------------------------------------------------------------------ directed flits

struct Hand {
  Flit f;
  uint32_t map = 0;
  std::mt19937_64* rng;
  explicit Hand(std::mt19937_64& r) : rng(&r) {
    f.set_stream(1);
    f.set_crd(static_cast<uint32_t>((*rng)()) & ((1u << kCrdBits) - 1));
  }
  Hand& full(int s, const Msg& m) {
    f.set_slot(s, m.img);
    return *this;
  }
  Hand& half(int s, int which, const Msg& m) {
    f.set_slot_bits(s, which * kHalfSlotBits, kHalfSlotBits, m.img.get(0, kHalfSlotBits));
    return *this;
  }
  Hand& raw(int s, int pos, int width, uint64_t v) {
    f.set_slot_bits(s, pos, width, v);
    return *this;
  }
  Hand& data(int s) {
    Bits b(kSlotBits);
    b.randomize(*rng);
    f.set_slot(s, b);
    f.set_tag(s, static_cast<int>((*rng)() & 0xF));
    map |= 1u << s;
    return *this;
  }
  Hand& data(int from, int to) {
    for (int s = from; s <= to; s++) data(s);
    return *this;
  }
  Flit done() {
    f.set_map(map);
    return f;
  }
};

using Script = std::function<Flit(std::mt19937_64&, const RxState&)>;

Msg msg(int kind, std::mt19937_64& rng, bool partial = false) {
  Msg m = make_msg(kind, rng, partial ? 1.0 : 0.0);
  return m;
}

// Data slots that finish the sender's open line
int continue_line(Hand& h, const RxState& st) {
  int c = st.cont();
  if (c > 0) h.data(0, c - 1);
  return c;
}

std::vector<Script> legal_script() {
  std::vector<Script> v;
  // Every coherent kind, a partial write with a response beside its mask, and one line
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    h.full(s, msg(kMkCReq, r));
    h.full(s + 1, msg(kMkCWreq, r, true));
    h.raw(s + 2, 0, 64, r()).half(s + 2, 1, msg(kMkCRsp, r));
    h.full(s + 3, msg(kMkCSnp, r));
    h.half(s + 4, 0, msg(kMkCRsp, r)).half(s + 4, 1, msg(kMkCDat, r));
    h.data(s + 5, s + 8);
    return h.done();
  });
  // Lines that straddle by one, two, three and four slots
  for (int left = 1; left <= 4; left++) {
    v.push_back([left](std::mt19937_64& r, const RxState& st) {
      Hand h(r);
      int s = continue_line(h, st);
      int at = kSlots - 1 - (4 - left);
      int placed[3] = {};
      for (int i = s; i < at; i++) {
        int k = (i - s) % 3;
        if (placed[k]++ >= kClassMax) continue;
        if (k == 0) h.full(i, msg(kMkCReq, r));
        if (k == 1) h.full(i, msg(kMkCSnp, r));
        if (k == 2) h.half(i, 0, msg(kMkCRsp, r));
      }
      h.half(at, 1, msg(kMkCDat, r));
      if (at + 1 < kSlots) h.data(at + 1, kSlots - 1);
      return h.done();
    });
  }
  // A mask slot that looks like a partial write: the slot after it is a request
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    Msg rsp = msg(kMkCRsp, r);
    rsp.img.set(4, 4, 1);
    h.full(s, msg(kMkCReq, r));
    h.full(s + 1, msg(kMkCWreq, r, true));
    h.raw(s + 2, 0, 64, (r() & ~uint64_t{0xF}) | kMkCWreq).half(s + 2, 1, rsp);
    h.full(s + 3, msg(kMkCReq, r));
    h.data(s + 4, s + 7);
    return h.done();
  });
  // Three lines complete and a fourth announced with no data
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    if (s > 0) {
      h.full(s, msg(kMkCReq, r));
      return h.done();
    }
    h.half(0, 0, msg(kMkCDat, r)).half(0, 1, msg(kMkCDat, r));
    h.data(1, 8);
    h.half(9, 0, msg(kMkCDat, r)).half(9, 1, msg(kMkCDat, r));
    h.data(10, 13);
    return h.done();
  });
  // Data slots spread between messages
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    h.half(s, 0, msg(kMkCDat, r)).half(s, 1, msg(kMkCRsp, r));
    h.full(s + 1, msg(kMkCReq, r));
    h.data(s + 2);
    h.full(s + 3, msg(kMkCSnp, r));
    h.data(s + 4, s + 5);
    h.half(s + 6, 1, msg(kMkCRsp, r));
    h.data(s + 7);
    return h.done();
  });
  // Four messages of each coherent class in one flit
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    if (s > 0) return h.done();
    h.full(0, msg(kMkCReq, r)).full(1, msg(kMkCReq, r)).full(2, msg(kMkCReq, r)).full(3, msg(kMkCReq, r));
    h.full(4, msg(kMkCSnp, r)).full(5, msg(kMkCSnp, r)).full(6, msg(kMkCSnp, r)).full(7, msg(kMkCSnp, r));
    h.half(8, 0, msg(kMkCRsp, r)).half(8, 1, msg(kMkCRsp, r));
    h.half(9, 0, msg(kMkCRsp, r)).half(9, 1, msg(kMkCRsp, r));
    h.half(10, 0, msg(kMkCDat, r));
    h.data(11, 13);
    return h.done();
  });
  // A partial write whose mask crosses into half 1
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    for (int i = std::max(s, 2); i < 6; i++) h.full(i, msg(kMkCSnp, r));
    h.full(6, msg(kMkCWreq, r, true));
    h.raw(7, 0, 64, r());
    h.data(8, 11);
    return h.done();
  });
  // Credit returns alone
  v.push_back([](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    continue_line(h, st);
    return h.done();
  });
  return v;
}

// Flits that break one encoding rule each, after a flit that sets the stage
struct BadCase {
  std::string name;
  Script setup;
  Script bad;
};

Script plain_setup() {
  return [](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    int s = continue_line(h, st);
    h.full(s, msg(kMkCReq, r));
    return h.done();
  };
}

// Leave a C_DAT line short by the given number of slots
Script straddle_setup(int left) {
  return [left](std::mt19937_64& r, const RxState& st) {
    Hand h(r);
    continue_line(h, st);
    int at = kSlots - 1 - (4 - left);
    h.half(at, 0, msg(kMkCDat, r));
    if (at + 1 < kSlots) h.data(at + 1, kSlots - 1);
    return h.done();
  };
}

std::vector<BadCase> bad_cases() {
  std::vector<BadCase> v;
  auto simple = [&](const std::string& name, std::function<void(Hand&, std::mt19937_64&)> body) {
    v.push_back({name, plain_setup(), [body](std::mt19937_64& r, const RxState&) {
                   Hand h(r);
                   body(h, r);
                   return h.done();
                 }});
  };
  // Invalid kinds
  for (int kind : {6, 7}) {
    simple("bad_kind_full_" + std::to_string(kind), [kind](Hand& h, std::mt19937_64& r) {
      h.full(0, msg(kMkCReq, r)).raw(1, 0, 4, kind);
    });
  }
  for (int kind : {13, 14, 15}) {
    simple("bad_kind_half_" + std::to_string(kind), [kind](Hand& h, std::mt19937_64& r) {
      h.half(2, 0, msg(kMkCRsp, r)).raw(2, 64, 4, kind);
    });
  }
  simple("bad_kind_full_in_upper_half", [](Hand& h, std::mt19937_64& r) {
    h.half(9, 0, msg(kMkCRsp, r)).raw(9, 64, 4, kMkCReq);
  });
  simple("bad_kind_mask_upper_half", [](Hand& h, std::mt19937_64& r) {
    h.full(3, msg(kMkCWreq, r, true)).raw(4, 0, 64, r()).raw(4, 64, 4, kMkCSnp);
    h.data(5, 8);
  });
  if (!kAxi) {
    for (int kind : {kMkARreq, kMkAWreq}) {
      simple("bad_kind_reserved_" + std::to_string(kind), [kind](Hand& h, std::mt19937_64& r) {
        h.full(12, make_msg(kind, r));
      });
    }
    for (int kind : {kMkARsp, kMkADat, kMkSDat}) {
      simple("bad_kind_reserved_" + std::to_string(kind), [kind](Hand& h, std::mt19937_64& r) {
        h.half(5, 1, make_msg(kind, r));
      });
    }
  }
  // Data slots with no line
  simple("bad_data_no_line", [](Hand& h, std::mt19937_64& r) {
    h.full(0, msg(kMkCReq, r));
    h.data(1);
  });
  simple("bad_data_before_header", [](Hand& h, std::mt19937_64& r) {
    h.data(0);
    h.half(1, 0, msg(kMkCDat, r));
    h.data(2, 4);
  });
  simple("bad_data_too_many", [](Hand& h, std::mt19937_64& r) {
    h.half(7, 1, msg(kMkCDat, r));
    h.data(8, 12);
  });
  simple("bad_data_before_second_header", [](Hand& h, std::mt19937_64& r) {
    h.half(0, 0, msg(kMkCDat, r));
    h.data(1, 5);
    h.half(6, 0, msg(kMkCDat, r));
    h.data(7, 9);
  });
  // Missing straddle continuation
  for (int left = 1; left <= 4; left++) {
    v.push_back({"bad_straddle_missing_" + std::to_string(left), straddle_setup(left),
                 [](std::mt19937_64& r, const RxState&) {
                   Hand h(r);
                   h.full(0, msg(kMkCReq, r));
                   return h.done();
                 }});
  }
  v.push_back({"bad_straddle_short", straddle_setup(3), [](std::mt19937_64& r, const RxState&) {
                 Hand h(r);
                 h.data(0, 1);
                 h.full(2, msg(kMkCReq, r));
                 h.data(3);
                 return h.done();
               }});
  v.push_back({"bad_straddle_last_of_four", straddle_setup(4), [](std::mt19937_64& r, const RxState&) {
                 Hand h(r);
                 h.data(0, 2);
                 h.full(3, msg(kMkCReq, r));
                 h.data(4);
                 return h.done();
               }});
  v.push_back({"bad_straddle_credit_only", straddle_setup(4), [](std::mt19937_64& r, const RxState&) {
                 Hand h(r);
                 return h.done();
               }});
  // Mask slot that is a data slot or outside the flit
  simple("bad_mask_is_data", [](Hand& h, std::mt19937_64& r) {
    h.full(2, msg(kMkCWreq, r, true));
    h.data(3, 6);
  });
  simple("bad_mask_is_data_half1", [](Hand& h, std::mt19937_64& r) {
    h.full(6, msg(kMkCWreq, r, true));
    h.data(7, 10);
  });
  simple("bad_mask_outside", [](Hand& h, std::mt19937_64& r) {
    h.full(13, msg(kMkCWreq, r, true));
  });
  // More than one incomplete line
  simple("bad_two_incomplete", [](Hand& h, std::mt19937_64& r) {
    h.half(0, 0, msg(kMkCDat, r)).half(0, 1, msg(kMkCDat, r));
    h.data(1, 3);
  });
  simple("bad_two_incomplete_at_end", [](Hand& h, std::mt19937_64& r) {
    h.full(12, msg(kMkCWreq, r));
    h.half(13, 1, msg(kMkCDat, r));
  });
  // More than four messages of a class
  simple("bad_five_rsp", [](Hand& h, std::mt19937_64& r) {
    h.half(0, 0, msg(kMkCRsp, r)).half(0, 1, msg(kMkCRsp, r));
    h.half(5, 0, msg(kMkCRsp, r)).half(8, 1, msg(kMkCRsp, r));
    h.half(13, 1, msg(kMkCRsp, r));
  });
  simple("bad_five_req", [](Hand& h, std::mt19937_64& r) {
    h.full(0, msg(kMkCReq, r)).full(1, msg(kMkCWreq, r)).full(2, msg(kMkCReq, r));
    h.data(3, 6);
    h.full(7, msg(kMkCWreq, r)).full(8, msg(kMkCReq, r));
    h.data(9, 12);
  });
  simple("bad_five_snp", [](Hand& h, std::mt19937_64& r) {
    for (int s = 2; s < 7; s++) h.full(s, msg(kMkCSnp, r));
  });
  simple("bad_five_dat", [](Hand& h, std::mt19937_64& r) {
    h.half(0, 0, msg(kMkCDat, r));
    h.data(1, 4);
    h.half(5, 0, msg(kMkCDat, r)).half(5, 1, msg(kMkCRsp, r));
    h.data(6, 9);
    h.half(10, 0, msg(kMkCDat, r)).half(10, 1, msg(kMkCDat, r));
    h.half(11, 0, msg(kMkCDat, r));
    h.data(12, 13);
  });
  return v;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<Scenario> all;

  // Shift every seed with +seed_shift=N to explore beyond the fixed seeds
  uint64_t seed_shift = 0;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed_shift=", 12) == 0) seed_shift = std::strtoull(argv[i] + 12, nullptr, 10);
  }

  Scenario base;
  base.mix.axi = kAxi;

  {
    Scenario s = base;
    s.name = "directed_legal";
    s.seed = 11;
    s.flits = 0;
    for (int rep = 0; rep < 3; rep++) {
      for (auto& f : legal_script()) s.script.push_back(f);
    }
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "directed_legal_rejected_first";
    s.seed = 12;
    s.flits = 0;
    s.pace = Pace::kRandom;
    s.script = legal_script();
    s.reject_first = true;
    all.push_back(s);
  }
  for (auto& bc : bad_cases()) {
    Scenario s = base;
    s.name = bc.name;
    s.seed = 100 + all.size();
    s.flits = 6;
    s.script = {bc.setup, bc.bad};
    s.reject_first = true;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "random_x16";
    s.seed = 21;
    s.flits = 3000;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "random_x8";
    s.seed = 22;
    s.pace = Pace::kX8;
    s.flits = 1500;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "random_gaps_idle";
    s.seed = 23;
    s.pace = Pace::kRandom;
    s.flits = 1500;
    s.p_idle = 0.3;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "lines_heavy";
    s.seed = 24;
    s.flits = 2000;
    s.mix.p_line = 0.9;
    s.mix.p_data = 0.8;
    s.mix.p_full = 0.3;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "requests_heavy";
    s.seed = 25;
    s.flits = 2000;
    s.mix.p_full = 0.85;
    s.mix.p_line = 0.3;
    s.mix.p_partial = 0.7;
    s.mix.p_empty = 0.0;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "short_flits";
    s.seed = 26;
    s.flits = 1500;
    s.mix.stop_after = 3;
    s.mix.p_credit_only = 0.2;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "replay_duplicates_garbage";
    s.seed = 27;
    s.pace = Pace::kRandom;
    s.flits = 2000;
    s.p_idle = 0.1;
    s.p_garbage = 0.1;
    s.p_dup = 0.1;
    s.p_corrupt = 0.15;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "flush_mid_traffic";
    s.seed = 28;
    s.pace = Pace::kRandom;
    s.flits = 2000;
    s.p_flush = 0.01;
    s.p_corrupt = 0.05;
    s.mix.p_line = 0.8;
    all.push_back(s);
  }
  {
    Scenario s = base;
    s.name = "mutated_flits";
    s.seed = 29;
    s.pace = Pace::kRandom;
    s.flits = 3000;
    s.p_mutate = 0.15;
    s.p_corrupt = 0.05;
    s.p_dup = 0.05;
    all.push_back(s);
  }

  long passed = 0;
  long failed = 0;
  Stats total;
  std::printf("qd_rxup unit test, %s build, %zu scenarios\n", kAxi ? "AXI and stream" : "coherent", all.size());
  for (auto& sc : all) {
    sc.seed += seed_shift * 1000;
    Bench bench(sc, argc, argv);
    Stats st = bench.run();
    long pushes = 0;
    for (int p = 0; p < kPools; p++) {
      pushes += st.pushes[p];
      total.pushes[p] += st.pushes[p];
    }
    for (int c = 0; c < 5; c++) total.cont_seen[c] += st.cont_seen[c];
    total.lines3 += st.lines3;
    total.partial_writes += st.partial_writes;
    total.mutated_legal += st.mutated_legal;
    total.bad += st.bad;
    total.killed_accepted += st.killed_accepted;
    total.writes += st.writes;
    bool ok = st.fails == 0 && st.checks > 0;
    std::printf("%-36s %s  flits %5ld  pushes %6ld  bad %3ld  flushes %3ld  checks %7ld\n", sc.name.c_str(),
                ok ? "pass" : "FAIL", st.accepted, pushes, st.bad, st.flushes, st.checks);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  long commits = 0;
  for (int p = 0; p < kPools; p++) commits += total.pushes[p];
  std::printf("entries written ahead %ld, committed %ld\n", total.writes, commits);
  if (total.writes <= commits) {
    std::printf("FAIL no entry was written ahead of a flit that was not accepted\n");
    failed++;
  }
  std::printf("commits by pool:");
  for (int p = 0; p < kPools; p++) std::printf(" %s %ld", pool_name(p), total.pushes[p]);
  std::printf("\nstraddle continuation lengths 0..4:");
  for (int c = 0; c < 5; c++) std::printf(" %ld", total.cont_seen[c]);
  std::printf("\nflits with three lines %ld, partial writes %ld, bad flits %ld, legal mutations %ld\n",
              total.lines3, total.partial_writes, total.bad, total.mutated_legal);
  std::printf("flits cut by a flush and accepted %ld\n", total.killed_accepted);
  std::printf("%ld passed, %ld failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
