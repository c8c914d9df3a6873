// Credit edge, credit load and take race tests

#pragma once

#include <set>

#include "qd_tests_axi.h"

namespace qd {

constexpr int POOL_COUNT = 10;
enum : int { P_C_REQ, P_C_WD, P_C_SNP, P_C_RSP, P_C_DAT, P_A_REQ, P_A_WD, P_A_RSP, P_A_DAT, P_S_DAT };

// Sideband message types, in bits 31:28
constexpr uint32_t SB_CRD_INIT = 4;
constexpr uint32_t SB_ERROR = 9;

// Cycles a pool stays at zero with its consumer held before it counts as stalled, well past the credit loop
constexpr uint64_t STALL_CYCLES = 400;

// Credits of every pool of both dies as the ports show them: the peer's CRD_INIT from the cycle the sideband
// delivers it, less the messages of each new flit the die sends, plus the returns of each new flit it receives from
// the cycle that flit's half 0 can first arrive. A die's own credit unit sees returns no sooner and spends no later,
// so a count below zero here is a message sent without credit, and a count above the pool size is an overflow.
class CreditWatch {
 public:
  struct Pool {
    bool loaded = false;
    int count = 0;
    int size = 0;
    bool at_zero = false;
    uint64_t zero_since = 0;
    uint64_t sent = 0, spent = 0;
    uint64_t at_level[5] = {};  // messages sent with 1 to 4 credits left before them
  };
  Pool pool[2][POOL_COUNT];  // by sending die
  std::function<void(int to, uint32_t msg, uint64_t now)> on_delivered;

  explicit CreditWatch(Bench& bench) : b(bench) {
    for (int d = 0; d < 2; ++d) {
      for (int p = 0; p < POOL_COUNT; ++p) pool[d][p].size = advertised(p, d == HOST);
      b.phy.monitor[d].on_credit = [this, d](const int* debits, uint32_t returns, unsigned seq, uint64_t cycle) {
        flit(d, debits, returns, seq, cycle);
      };
    }
    b.phy.sb_delivered = [this](int to, uint32_t msg, uint64_t now) { delivered(to, msg, now); };
  }

  ~CreditWatch() {
    for (auto& monitor : b.phy.monitor) monitor.on_credit = nullptr;
    b.phy.sb_delivered = nullptr;
  }

  // Forget every count until the next CRD_INIT. The new session numbers its flits from zero, so the flit monitors
  // start again at that CRD_INIT, when no payload flit of either session is on the wire.
  void link_reset() {
    for (auto& die : pool)
      for (Pool& state : die) {
        state.loaded = false;
        state.at_zero = false;
      }
    for (auto& queue : pending_) queue.clear();
    restart_ = true;
  }

  int credits(int die, int p) {
    settle(die, b.now);
    return pool[die][p].count;
  }

  // Cycles the pool has stayed at zero, or zero when it holds credit
  uint64_t zero_for(int die, int p) {
    settle(die, b.now);
    const Pool& state = pool[die][p];
    return state.loaded && state.at_zero ? b.now - state.zero_since : 0;
  }

  bool all_full() {
    for (int d = 0; d < 2; ++d)
      for (int p = 0; p < POOL_COUNT; ++p)
        if (!pool[d][p].loaded || credits(d, p) != pool[d][p].size) return false;
    return true;
  }

  void report(const char* when) {
    b.say("credits %s: messages sent with 4, 3, 2 and 1 credits left, and times each pool was spent", when);
    for (int d = 0; d < 2; ++d)
      for (int p = 0; p < POOL_COUNT; ++p) {
        const Pool& state = pool[d][p];
        if (!state.size) continue;
        b.say("  %s %-5s (%3d): %7llu sent, at 4: %4llu, 3: %4llu, 2: %4llu, 1: %4llu, spent %llu, now %d",
              die_name(d), POOL_NAMES[p], state.size, (unsigned long long)state.sent,
              (unsigned long long)state.at_level[4], (unsigned long long)state.at_level[3],
              (unsigned long long)state.at_level[2], (unsigned long long)state.at_level[1],
              (unsigned long long)state.spent, credits(d, p));
      }
  }

 private:
  Bench& b;
  std::deque<std::pair<uint64_t, uint32_t>> pending_[2];  // returns by receiving die, with their first arrival
  int next_seq_[2] = {-1, -1};
  bool restart_ = false;

  void settle(int die, uint64_t upto) {
    auto& queue = pending_[die];
    while (!queue.empty() && queue.front().first <= upto) {
      for (int p = 0; p < POOL_COUNT; ++p) {
        int returned = int((queue.front().second >> (3 * p)) & 7);
        Pool& state = pool[die][p];
        if (!returned || !state.loaded) continue;
        state.count += returned;
        state.at_zero = false;
        if (state.count > state.size)
          b.fail("%s %s: a return of %d takes the credits seen at the ports to %d, above the pool size",
                 die_name(die), POOL_NAMES[p], returned, state.count);
      }
      queue.pop_front();
    }
  }

  // Count each flit once, also when a monitor that the bench restarted takes a replay for a new flit
  void flit(int d, const int* debits, uint32_t returns, unsigned seq, uint64_t cycle) {
    if (next_seq_[d] >= 0 && seq != unsigned(next_seq_[d])) return;
    next_seq_[d] = int((seq + 1) & 0xff);
    settle(d, cycle);
    for (int p = 0; p < POOL_COUNT; ++p) {
      Pool& state = pool[d][p];
      if (!debits[p] || !state.loaded) continue;
      for (int k = 0; k < debits[p]; ++k) {
        int level = state.count - k;
        if (level >= 1 && level <= 4) ++state.at_level[level];
      }
      int before = state.count;
      state.count -= debits[p];
      state.sent += uint64_t(debits[p]);
      if (state.count < 0)
        b.fail("%s %s: %d messages sent in one flit with %d credits seen at the ports", die_name(d), POOL_NAMES[p],
               debits[p], before);
      if (state.count == 0 && before > 0) {
        ++state.spent;
        state.at_zero = true;
        state.zero_since = cycle;
      }
    }
    if (returns) pending_[1 - d].push_back({cycle + uint64_t(b.phy.cfg.latency), returns});
  }

  void delivered(int to, uint32_t msg, uint64_t now) {
    if ((msg >> 28) == SB_CRD_INIT && restart_) {
      restart_ = false;
      for (int d = 0; d < 2; ++d) {
        b.phy.monitor[d].restart();
        next_seq_[d] = -1;
      }
    }
    if ((msg >> 28) == SB_CRD_INIT && (msg & 0xf) < uint32_t(POOL_COUNT)) {
      settle(to, now);
      int p = int(msg & 0xf);
      Pool& state = pool[to][p];
      state.loaded = true;
      state.count = int((msg >> 4) & 0x1ff);
      state.at_zero = state.count == 0;
      state.zero_since = now;
      if (state.count > state.size)
        b.fail("%s %s: CRD_INIT of %d above the pool size %d", die_name(to), POOL_NAMES[p], state.count, state.size);
    }
    if (on_delivered) on_delivered(to, msg, now);
  }
};

// A pool by the die that sends it
struct PoolRef {
  int die, pool;
};

inline std::string pool_name(const PoolRef& target) {
  return std::string(die_name(target.die)) + " " + POOL_NAMES[target.pool];
}

// Every source of both dies kept fed, with the ports that take chosen pools at the receiving die held, or opened a
// few cycles at a time
class Pressure {
 public:
  enum Requests { REQ_NONE, REQ_WRITES, REQ_READS, REQ_RETIRE, REQ_MIXED };

  Bench& b;
  AxiUnit& axi;
  StreamUnit& st;
  CreditWatch& watch;
  Requests requests = REQ_MIXED;
  bool snoops = true, snoop_data = false;
  bool axi_on = true, streams = true;
  bool axi_reads[2] = {true, true};  // by requesting die, writes alone when clear
  double drip_rate = 0;              // chance a cycle that a held port opens for one to three cycles

  Pressure(Bench& bench, AxiUnit& unit, StreamUnit& stream, CreditWatch& credit_watch)
      : b(bench), axi(unit), st(stream), watch(credit_watch) {}

  // Ready inputs of the ports at the receiving die that take the pool's messages
  std::vector<double*> gates(const PoolRef& target) {
    int receiver = 1 - target.die;
    switch (target.pool) {
      case P_C_REQ:
      case P_C_WD: return {&b.mc.req_ready};
      case P_C_SNP: return {&b.host.snp_ready};
      case P_C_RSP: return {target.die == HOME ? &b.host.cmp_ready : &b.mc.srsp_ready};
      case P_C_DAT: return {target.die == HOME ? &b.host.rdat_ready : &b.mc.sdat_ready};
      case P_A_REQ: return {&axi.memory[receiver].ar_ready, &axi.memory[receiver].aw_ready};
      case P_A_WD: return {&axi.memory[receiver].w_ready};
      case P_A_RSP: return {&axi.manager[receiver].b_ready};
      case P_A_DAT: return {&axi.manager[receiver].r_ready};
      default: return {&st.sink_ready[receiver]};
    }
  }

  // Every identifier of the sender in use, for the pools that have as many entries as identifiers or more
  bool ids_spent(const PoolRef& target) const {
    if (target.die == HOST && (target.pool == P_C_REQ || target.pool == P_C_WD)) return b.host.free_ids() == 0;
    if (target.die == HOME && target.pool == P_C_SNP) return b.mc.open_snoops.size() == 64;
    return true;
  }

  void hold(const std::vector<PoolRef>& pools) {
    held_.clear();
    for (const PoolRef& target : pools) {
      std::vector<double*> ports = gates(target);
      bool seen = false;
      for (const Held& held : held_) seen = seen || held.ports[0] == ports[0];
      if (!seen) held_.push_back({ports, 0});
    }
  }

  void release() {
    held_.clear();
    drip_rate = 0;
  }

  // Set the port readies and feed the sources before a step
  void tick() {
    open_all();
    for (Held& held : held_) {
      if (held.burst == 0 && drip_rate > 0 && b.rng.chance(drip_rate)) held.burst = 1 + int(b.rng.below(3));
      bool open = held.burst > 0;
      if (open) --held.burst;
      for (double* port : held.ports) *port = open ? 1.0 : 0.0;
    }
    if (b.traffic_paused()) return;
    feed_requests();
    feed_snoops();
    if (axi_on) feed_axi();
    if (streams)
      for (int d = 0; d < 2; ++d)
        while (st.source[d].packets.size() < 4) {
          std::vector<uint8_t> packet(size_t(64 * (1 + b.rng.below(8))));
          for (auto& byte : packet) byte = uint8_t(b.rng.bits());
          st.send(d, packet);
        }
  }

  void step() {
    tick();
    b.step();
  }

  bool run_until(std::function<bool()> done, uint64_t timeout, const char* what) {
    return b.run_until(
        [&] {
          if (done()) return true;
          tick();
          return false;
        },
        timeout, what);
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && b.errors <= b.max_errors; ++i) step();
  }

  // Stop feeding, open every port and wait for every transaction and credit to come home
  bool drain(uint64_t timeout = 60000) {
    Requests saved = requests;
    bool saved_snoops = snoops, saved_axi = axi_on, saved_streams = streams;
    requests = REQ_NONE;
    snoops = axi_on = streams = false;
    release();
    bool ok = run_until([&] { return b.host.idle() && b.mc.idle() && b.units_idle(); }, timeout, "the traffic to drain");
    if (ok) ok = run_until([&] { return watch.all_full(); }, 2000, "every credit to come home");
    requests = saved;
    snoops = saved_snoops;
    axi_on = saved_axi;
    streams = saved_streams;
    return ok;
  }

 private:
  struct Held {
    std::vector<double*> ports;
    int burst;
  };
  std::vector<Held> held_;
  uint64_t next_line_ = 0x900000, next_snoop_line_ = 0xa00000;
  uint64_t page_[2][2] = {{0, 0}, {0, 0}};

  void open_all() {
    b.mc.req_ready = b.mc.srsp_ready = b.mc.sdat_ready = 1.0;
    b.host.snp_ready = b.host.cmp_ready = b.host.rdat_ready = 1.0;
    for (int d = 0; d < 2; ++d) {
      axi.memory[d].ar_ready = axi.memory[d].aw_ready = axi.memory[d].w_ready = 1.0;
      axi.manager[d].b_ready = axi.manager[d].r_ready = 1.0;
      st.sink_ready[d] = 1.0;
    }
  }

  void feed_requests() {
    while (requests != REQ_NONE && b.host.req.queue.size() < 8 && b.host.free_ids() > 0) {
      Req request;
      request.laddr = next_line_++;
      request.gmask = 0xf;
      int pick = int(b.rng.below(4));
      bool write = requests == REQ_WRITES || (requests == REQ_RETIRE && pick < 2) || (requests == REQ_MIXED && pick == 0);
      bool evict = (requests == REQ_RETIRE && pick >= 2) || (requests == REQ_MIXED && pick == 1);
      if (write) {
        request.op = REQ_WR_LINE;
        request.mask = b.rng.chance(0.7) ? ~0ull : (b.rng.bits() | 1);
        request.gmask = mask_granules(request.mask);
        request.data = b.rng.line();
      } else if (evict) {
        request.op = REQ_EVICT;
      } else {
        request.op = pick == 2 ? REQ_RD_SHARED : REQ_RD_CUR;
      }
      b.host.issue(request);
    }
  }

  void feed_snoops() {
    while (snoops && b.mc.open_snoops.size() < 64 && b.mc.snp.queue.size() < 4) {
      uint64_t line = next_snoop_line_++;
      if (snoop_data) b.host.cache[line] = HostAgent::Cached{3, b.rng.line(), uint16_t(b.rng.bits())};
      if (!b.mc.issue_snoop(snoop_data ? SNP_INV : SNP_SHARED, line, b.epoch)) break;
    }
  }

  // Mix bursts of 1 to 64 lines, so that a held consumer fills its pool and an opened one frees a few entries
  void feed_axi() {
    static const int lines[5] = {1, 2, 4, 16, 64};
    for (int d = 0; d < 2; ++d)
      for (int write = 0; write < 2; ++write) {
        AxiManager& manager = axi.manager[d];
        std::deque<AxiTxn>& queue = write ? manager.aw_queue : manager.ar_queue;
        while ((write || axi_reads[d]) && queue.size() < 2) {
          uint64_t page = page_[d][write]++;
          uint64_t base = AXI_WINDOW[1 - d] + 0x4000000 + uint64_t(write) * 0x1000000;
          int beats = 2 * lines[b.rng.below(5)];
          Burst burst{uint8_t(page % 64), base + (page % 1024) * 4096, uint8_t(beats - 1), 5, BURST_INCR};
          if (!axi.issue(d, make_txn(b.rng, write != 0, burst, 0))) break;
        }
      }
  }
};

// Hold the consumers of a set of pools until each pool that must stall has stayed spent and the sender of each
// other pool has no identifier left, then open them a few cycles at a time so that takes meet 1 to 4 credits, and
// release them
inline void squeeze(Bench& b, Pressure& pressure, const std::vector<PoolRef>& held, const std::vector<PoolRef>& stall,
                    uint64_t drip, bool* reached) {
  std::string names;
  for (const PoolRef& target : held) names += " " + pool_name(target);
  b.say("holding the consumers of%s", names.c_str());
  pressure.hold(held);
  auto must_stall = [&](const PoolRef& target) {
    for (const PoolRef& other : stall)
      if (other.die == target.die && other.pool == target.pool) return true;
    return false;
  };
  auto stalled = [&] {
    for (const PoolRef& target : held)
      if (must_stall(target) ? pressure.watch.zero_for(target.die, target.pool) < STALL_CYCLES
                             : !pressure.ids_spent(target))
        return false;
    return true;
  };
  pressure.run_until(stalled, 20000, "every held pool to stall for credit");
  for (const PoolRef& target : held)
    b.say("  %s has %d credits left", pool_name(target).c_str(), pressure.watch.credits(target.die, target.pool));
  for (const PoolRef& target : stall) {
    uint64_t zero = pressure.watch.zero_for(target.die, target.pool);
    if (zero >= STALL_CYCLES) {
      reached[target.die * POOL_COUNT + target.pool] = true;
      b.say("  %s stalled, no credit for %llu cycles", pool_name(target).c_str(), (unsigned long long)zero);
    } else {
      b.fail("%s never stalled for credit with its consumer held, %d credits left", pool_name(target).c_str(),
             pressure.watch.credits(target.die, target.pool));
    }
  }
  if (drip) {
    b.say("  opening the held consumers a few cycles at a time for %llu cycles", (unsigned long long)drip);
    pressure.drip_rate = 1.0 / 60;
    pressure.run(drip);
  }
  pressure.release();
  pressure.run(800);
}

// Every source of both dies fed at x16 while the consumers of chosen pools are held, so that each pool is spent
// and stalls, and then runs at 1 to 4 credits with takes in consecutive cycles
inline void test_credit_edges(Bench& b, const TestOptions& o) {
  CreditWatch watch(b);
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  b.mc.lat_min = 2;
  b.mc.lat_max = 10;
  Pressure pressure(b, axi, st, watch);
  clear_counters(b);
  bool reached[2 * POOL_COUNT] = {};
  const uint64_t drip = uint64_t(3000 * o.scale);
  for (int round = 0; round < 4 && b.errors <= b.max_errors; ++round) {
    int held_die = round % 2;
    bool even = held_die == HOST;
    bool writes_only = round == 0 || round == 3;

    // Requests, snoops, AXI requests and streams. A read takes A_REQ alone and a write takes A_REQ and A_WD, so
    // only a requester that sends writes alone can spend A_WD.
    b.say("round %d: requests %s, AXI %s from the %s held at the %s", round, even ? "all writes" : "mixed",
          writes_only ? "writes" : "reads and writes", die_name(held_die), die_name(1 - held_die));
    pressure.requests = even ? Pressure::REQ_WRITES : Pressure::REQ_MIXED;
    pressure.snoop_data = false;
    pressure.axi_reads[held_die] = !writes_only;
    std::vector<PoolRef> ahead = {{held_die, writes_only ? P_A_WD : P_A_REQ}, {HOST, P_S_DAT}, {HOME, P_S_DAT}};
    std::vector<PoolRef> held = ahead;
    if (writes_only) held.push_back({held_die, P_A_REQ});
    held.push_back({HOST, P_C_REQ});
    held.push_back({HOME, P_C_SNP});
    squeeze(b, pressure, held, ahead, drip, reached);
    pressure.axi_reads[held_die] = true;

    // Completions, read data, snoop answers, AXI responses and read lines
    b.say("round %d: requests %s, snoops %s, AXI responses from the %s, AXI read lines from the %s", round,
          even ? "all reads" : "writes and evictions", even ? "of modified lines" : "of absent lines",
          die_name(held_die), die_name(1 - held_die));
    pressure.requests = even ? Pressure::REQ_READS : Pressure::REQ_RETIRE;
    pressure.snoop_data = even;
    std::vector<PoolRef> back = {{HOME, even ? P_C_DAT : P_C_RSP}, {HOST, even ? P_C_DAT : P_C_RSP},
                                 {held_die, P_A_RSP}, {1 - held_die, P_A_DAT}};
    squeeze(b, pressure, back, back, drip, reached);

    b.say("round %d: draining", round);
    if (!pressure.drain()) return;
    watch.report("so far");
  }
  check_no_link_reset(b);

  // The home holds more requests than the host has identifiers, and the host more snoops than the home has, so
  // C_REQ, C_WD and C_SNP are never spent while the link runs. A link reset frees the identifiers it cuts, while
  // the requests already at the home keep their entries and a snoop waiting at rq_snp stays there, so fresh
  // identifiers can then spend these pools.
  b.say("round 4: holding requests and snoops through a software link reset of the host");
  pressure.requests = Pressure::REQ_WRITES;
  pressure.snoop_data = false;
  std::vector<PoolRef> bound = {{HOST, P_C_REQ}, {HOST, P_C_WD}, {HOME, P_C_SNP}};
  pressure.hold(bound);
  pressure.run_until([&] { return b.host.free_ids() == 0 && b.mc.open_snoops.size() == 64; }, 20000,
                     "every request and snoop identifier in use");
  pressure.run(STALL_CYCLES);
  for (const PoolRef& target : bound)
    b.say("  %s has %d credits left with every identifier in use", pool_name(target).c_str(),
          watch.credits(target.die, target.pool));
  watch.link_reset();
  b.apb[HOST].write(QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
  b.open_window(HOST);
  if (!pressure.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
  for (const PoolRef& target : bound)
    b.say("  %s loaded with %d credits after the link reset", pool_name(target).c_str(),
          watch.credits(target.die, target.pool));
  squeeze(b, pressure, bound, bound, drip, reached);
  if (!pressure.drain()) return;
  watch.report("at the end");

  // Check every pool reached its limit, and no link reset but the one asked for
  for (int d = 0; d < 2; ++d)
    for (int p = 0; p < POOL_COUNT; ++p)
      if (watch.pool[d][p].size && !reached[d * POOL_COUNT + p])
        b.fail("%s %s was never driven to its limit", die_name(d), POOL_NAMES[p]);
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 1);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
    unsigned cause = fatal_cause(link_status_now(b, d));
    unsigned want = d == HOST ? QD_FATAL_NONE : QD_FATAL_PEER_ERROR;
    if (cause != want) b.fail("%s last link reset cause %u, expected %u", die_name(d), cause, want);
  }
  axi_summary(b, axi, &st);
  b.drain(60000);
}

// First handshake since arming at the port where each pool's messages enter their sending die
class TakeProbe : public BenchUnit {
 public:
  Bench& b;
  uint64_t at[2][POOL_COUNT];

  explicit TakeProbe(Bench& bench) : b(bench) {
    arm();
    b.units.push_back(this);
  }
  ~TakeProbe() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  void arm() {
    for (auto& die : at)
      for (auto& cycle : die) cycle = 0;
  }

  void drive(DieIo io[2], uint64_t now) override {
    (void)io;
    (void)now;
  }

  void sample(DieIo io[2], uint64_t now) override {
    const DieIo& host = io[HOST];
    const DieIo& home = io[HOME];
    note(HOST, P_C_REQ, host.rq_req.valid && host.rq_req.ready, now);
    note(HOST, P_C_WD, host.rq_req.valid && host.rq_req.ready, now);
    note(HOST, P_C_RSP, host.rq_srsp.valid && host.rq_srsp.ready, now);
    note(HOST, P_C_DAT, host.rq_sdat.valid && host.rq_sdat.ready, now);
    note(HOME, P_C_SNP, home.mc_snp.valid && home.mc_snp.ready, now);
    note(HOME, P_C_RSP, home.mc_cmp.valid && home.mc_cmp.ready, now);
    note(HOME, P_C_DAT, home.mc_rdat.valid && home.mc_rdat.ready, now);
    for (int d = 0; d < 2; ++d) {
      const DieIo& p = io[d];
      note(d, P_A_REQ, (p.s_axi.ar.valid && p.s_axi.ar.ready) || (p.s_axi.aw.valid && p.s_axi.aw.ready), now);
      note(d, P_A_WD, p.s_axi.w.valid && p.s_axi.w.ready && p.s_axi.w.last, now);
      note(d, P_A_RSP, p.m_axi.b.valid && p.m_axi.b.ready, now);
      note(d, P_A_DAT, p.m_axi.r.valid && p.m_axi.r.ready && p.m_axi.r.last, now);
      note(d, P_S_DAT, p.st_in.valid && p.st_in.ready, now);
    }
  }

 private:
  void note(int d, int p, bool seen, uint64_t now) {
    if (seen && !at[d][p]) at[d][p] = now;
  }
};

// One message of each of a set of pools held at its source, let go so that its port takes it a chosen number of
// cycles from the delivery of the peer's CRD_INIT of that pool. The CRD_INIT messages of a round are spread out on
// the sideband, so that each pool loads in a cycle of its own.
class Landings {
 public:
  struct Landing {
    PoolRef pool;
    bool planned = false, fired = false;
    uint64_t load = 0;
  };
  Bench& b;
  AxiUnit& axi;
  StreamUnit& st;
  std::vector<Landing> list;
  int offset = 0;
  bool scheduling = false;
  uint64_t spacing = 40;

  Landings(Bench& bench, AxiUnit& unit, StreamUnit& stream) : b(bench), axi(unit), st(stream) {
    b.phy.sb_schedule = [this](int from, uint32_t msg, uint64_t due) { return schedule(from, msg, due); };
  }
  ~Landings() { b.phy.sb_schedule = nullptr; }

  bool stage(const std::vector<PoolRef>& pools) {
    list.clear();
    next_due_[0] = next_due_[1] = 0;
    for (const PoolRef& target : pools) {
      list.push_back(Landing{target});
      if (!stage_one(target)) return false;
    }
    return true;
  }

  // Let go, before the step of this cycle, each message whose cycle has come
  void tick() {
    for (Landing& landing : list)
      if (landing.planned && !landing.fired && int64_t(b.now) == int64_t(landing.load) + offset) {
        fire(landing.pool);
        landing.fired = true;
      }
  }

  void reopen() {
    set_backpressure(b, 1.0);
    axi_backpressure(axi, &st, 1.0);
  }

 private:
  uint64_t next_due_[2] = {0, 0};
  uint64_t line_ = 0xb00000, page_ = 0;

  uint64_t schedule(int from, uint32_t msg, uint64_t due) {
    if (!scheduling || (msg >> 28) != SB_CRD_INIT) return due;
    int to = 1 - from;
    uint64_t at = std::max(due, next_due_[to]);
    next_due_[to] = at + spacing;
    for (Landing& landing : list)
      if (landing.pool.die == to && landing.pool.pool == int(msg & 0xf)) {
        landing.planned = true;
        landing.load = at;
      }
    return at;
  }

  // A burst of one 32-byte beat, or of the two beats of one line, to the peer's memory
  Burst short_burst(int die, bool line) {
    uint64_t page = page_++;
    return Burst{uint8_t(page % 64), AXI_WINDOW[1 - die] + 0x8000000 + (page % 256) * 4096, uint8_t(line ? 1 : 0), 5,
                 BURST_INCR};
  }

  bool stage_one(const PoolRef& target) {
    int d = target.die;
    bool data = target.pool == P_C_DAT;
    switch (target.pool) {
      case P_C_RSP:
      case P_C_DAT:
        if (d == HOST) {
          // Hold the host's answer to a snoop
          uint64_t line = line_++;
          if (data) b.host.cache[line] = HostAgent::Cached{3, b.rng.line(), uint16_t(b.rng.bits())};
          b.host.sdat.show_rate = b.host.srsp.show_rate = 0;
          b.mc.issue_snoop(data ? SNP_INV : SNP_SHARED, line, b.epoch);
          return b.run_until([&] { return !(data ? b.host.sdat.queue.empty() : b.host.srsp.queue.empty()); }, 3000,
                             "a snoop answer to hold");
        } else {
          // Hold the memory controller's answer to a request
          Req request;
          request.laddr = line_++;
          request.gmask = 0xf;
          request.op = data ? REQ_RD_CUR : REQ_EVICT;
          b.mc.rdat.show_rate = b.mc.cmp.show_rate = 0;
          b.host.issue(request);
          return b.run_until([&] { return !(data ? b.mc.rdat.queue.empty() : b.mc.cmp.queue.empty()); }, 3000,
                             "a completion to hold");
        }
      case P_A_REQ:
        axi.manager[d].ar_show = 0;
        return axi.issue(d, make_txn(b.rng, false, short_burst(d, true)));
      case P_A_WD: {
        // Hold the W beat of a write whose AW is taken
        AxiManager& manager = axi.manager[d];
        manager.w_show = 0;
        uint64_t before = manager.aw_count;
        if (!axi.issue(d, make_txn(b.rng, true, short_burst(d, false), 0))) return false;
        return b.run_until([&] { return manager.aw_count > before; }, 3000, "the AW of a held write");
      }
      case P_A_RSP:
      case P_A_DAT: {
        // Hold this die's memory's answer to an access of the peer, until it is due
        AxiMemory& memory = axi.memory[d];
        bool write = target.pool == P_A_RSP;
        (write ? memory.b_show : memory.r_show) = 0;
        uint64_t before = write ? memory.w_beats : memory.ar_count;
        if (!axi.issue(1 - d, make_txn(b.rng, write, short_burst(1 - d, false), 0))) return false;
        bool ok = b.run_until([&] { return (write ? memory.w_beats : memory.ar_count) > before; }, 3000,
                              "the peer's access to reach the memory");
        b.run(uint64_t(memory.lat_max) + 10);
        return ok;
      }
      case P_S_DAT:
        st.source[d].show = 0;
        st.send(d, std::vector<uint8_t>(64, uint8_t(b.rng.bits())));
        return true;
      default:
        return true;
    }
  }

  void fire(const PoolRef& target) {
    int d = target.die;
    switch (target.pool) {
      case P_C_REQ:
      case P_C_WD: {
        Req request;
        request.laddr = line_++;
        request.gmask = 0xf;
        request.op = target.pool == P_C_WD ? REQ_WR_LINE : REQ_RD_CUR;
        if (target.pool == P_C_WD) {
          request.mask = ~0ull;
          request.data = b.rng.line();
        }
        b.host.issue(request);
        break;
      }
      case P_C_SNP: b.mc.issue_snoop(SNP_SHARED, line_++, b.epoch); break;
      case P_C_RSP: (d == HOST ? b.host.srsp.show_rate : b.mc.cmp.show_rate) = 1.0; break;
      case P_C_DAT: (d == HOST ? b.host.sdat.show_rate : b.mc.rdat.show_rate) = 1.0; break;
      case P_A_REQ: axi.manager[d].ar_show = 1.0; break;
      case P_A_WD: axi.manager[d].w_show = 1.0; break;
      case P_A_RSP: axi.memory[d].b_show = 1.0; break;
      case P_A_DAT: axi.memory[d].r_show = 1.0; break;
      default: st.source[d].show = 1.0; break;
    }
  }
};

// After a retrain, one message of each pool taken at its port a chosen number of cycles from the delivery of the
// peer's CRD_INIT of that pool, over a window of offsets, so that some retrain lands a take in each pool's load
// cycle. A retrain lands the pools of one group, whose messages fit one flit, and the landed pools are then filled
// with their consumers held until each stalls.
inline void test_crdinit_take(Bench& b, const TestOptions& o) {
  CreditWatch watch(b);
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  b.mc.lat_min = 2;
  b.mc.lat_max = 10;
  Pressure pressure(b, axi, st, watch);
  TakeProbe probe(b);
  Landings landings(b, axi, st);
  clear_counters(b);

  // Check each CRD_INIT advertises the whole pool, since every receive queue is empty at each retrain
  int wrong_counts = 0;
  watch.on_delivered = [&](int to, uint32_t msg, uint64_t now) {
    if ((msg >> 28) != SB_CRD_INIT || (msg & 0xf) >= uint32_t(POOL_COUNT)) return;
    int p = int(msg & 0xf), count = int((msg >> 4) & 0x1ff), want = advertised(p, to == HOST);
    if (count != want && wrong_counts++ < 5)
      b.fail("%s advertised %d entries of %s at cycle %llu with its receive queues empty, the specification gives %d",
             die_name(1 - to), count, POOL_NAMES[p], (unsigned long long)now, want);
  };

  struct Group {
    std::vector<PoolRef> pools, ahead_held, ahead, back;
    Pressure::Requests ahead_requests, back_requests;
    bool snoop_data, writes_only;
  };
  const std::vector<Group> groups = {
      {{{HOST, P_C_REQ}, {HOST, P_C_RSP}, {HOST, P_A_REQ}, {HOST, P_A_RSP}, {HOST, P_S_DAT},
        {HOME, P_C_SNP}, {HOME, P_C_RSP}, {HOME, P_A_REQ}, {HOME, P_A_RSP}, {HOME, P_S_DAT}},
       {{HOST, P_C_REQ}, {HOME, P_C_SNP}, {HOST, P_A_REQ}, {HOME, P_A_REQ}, {HOST, P_S_DAT}, {HOME, P_S_DAT}},
       {{HOST, P_A_REQ}, {HOME, P_A_REQ}, {HOST, P_S_DAT}, {HOME, P_S_DAT}},
       {{HOST, P_C_RSP}, {HOME, P_C_RSP}, {HOST, P_A_RSP}, {HOME, P_A_RSP}},
       Pressure::REQ_MIXED, Pressure::REQ_RETIRE, false, false},
      {{{HOST, P_C_WD}, {HOST, P_C_DAT}, {HOME, P_C_DAT}},
       {{HOST, P_C_WD}},
       {},
       {{HOST, P_C_DAT}, {HOME, P_C_DAT}},
       Pressure::REQ_WRITES, Pressure::REQ_READS, true, false},
      {{{HOST, P_A_WD}, {HOST, P_A_DAT}, {HOME, P_A_WD}, {HOME, P_A_DAT}},
       {{HOST, P_A_REQ}, {HOST, P_A_WD}, {HOME, P_A_REQ}, {HOME, P_A_WD}},
       {{HOST, P_A_WD}, {HOME, P_A_WD}},
       {{HOST, P_A_DAT}, {HOME, P_A_DAT}},
       Pressure::REQ_MIXED, Pressure::REQ_MIXED, false, true},
  };

  const int FIRST = -4, LAST = 4;
  std::set<int> landed[2][POOL_COUNT];
  bool reached[2 * POOL_COUNT] = {};
  for (int offset = FIRST; offset <= LAST && b.errors <= b.max_errors; ++offset) {
    for (size_t g = 0; g < groups.size() && b.errors <= b.max_errors; ++g) {
      const Group& group = groups[g];

      // Drain, hold one message of each landed pool and retrain
      if (!pressure.drain()) return;
      if (!landings.stage(group.pools)) return;
      b.say("offset %d, group %zu: retrain with one message of each pool held, to be taken %d cycles from the "
            "delivery of its CRD_INIT",
            offset, g, offset);
      landings.offset = offset;
      landings.scheduling = true;
      probe.arm();
      uint64_t falls = b.phy.retrains;
      b.phy.force_retrain(b.now);
      bool back = wait_relinked(b, nullptr, falls, 40000, [&] { landings.tick(); });
      landings.scheduling = false;
      if (!back) return;

      // Report where each take fell against its load
      std::string text;
      for (const auto& landing : landings.list) {
        uint64_t taken = probe.at[landing.pool.die][landing.pool.pool];
        char part[80];
        if (!landing.planned || !taken) {
          snprintf(part, sizeof part, " %s not taken", pool_name(landing.pool).c_str());
        } else {
          int seen = int(int64_t(taken) - int64_t(landing.load));
          landed[landing.pool.die][landing.pool.pool].insert(seen);
          snprintf(part, sizeof part, " %s %+d", pool_name(landing.pool).c_str(), seen);
        }
        text += part;
      }
      b.say("  takes against their loads:%s", text.c_str());
      landings.reopen();

      // Fill the landed pools until each stalls
      pressure.requests = group.ahead_requests;
      pressure.snoop_data = group.snoop_data;
      pressure.axi_reads[HOST] = pressure.axi_reads[HOME] = !group.writes_only;
      if (!group.ahead_held.empty()) squeeze(b, pressure, group.ahead_held, group.ahead, 0, reached);
      pressure.axi_reads[HOST] = pressure.axi_reads[HOME] = true;
      pressure.requests = group.back_requests;
      squeeze(b, pressure, group.back, group.back, 0, reached);
    }
  }
  if (!pressure.drain()) return;

  // Check every offset of the window landed in every pool
  for (int d = 0; d < 2; ++d)
    for (int p = 0; p < POOL_COUNT; ++p) {
      if (!watch.pool[d][p].size) continue;
      std::string text;
      int missing = 0;
      for (int k = FIRST; k <= LAST; ++k) {
        if (!landed[d][p].count(k)) ++missing;
        text += landed[d][p].count(k) ? " " + std::to_string(k) : " -";
      }
      b.say("%s %s taken at offsets%s from its load", die_name(d), POOL_NAMES[p], text.c_str());
      if (missing) b.fail("%s %s missed %d offsets of the window", die_name(d), POOL_NAMES[p], missing);
    }
  watch.report("at the end");
  check_no_link_reset(b);
  axi_summary(b, axi, &st);
  b.drain(60000);
}

// Link resets or PHY retrains started in each of a run of consecutive cycles, counted from half 0 of a flit of one
// die, while every class of both dies is backlogged and the packers take in every cycle. A link reset starts at the
// peer, which finds a flit of the swept die with an invalid slot kind and a good CRC, and its ERROR is delivered to
// the swept die in the chosen cycle. A retrain drops the PHY in the chosen cycle.
inline void test_take_race(Bench& b, const TestOptions& o, bool reset, bool x8) {
  CreditWatch watch(b);
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  b.mc.lat_min = 2;
  b.mc.lat_max = 20;
  Pressure pressure(b, axi, st, watch);
  pressure.requests = Pressure::REQ_MIXED;
  if (x8 && !degrade_to_x8(b, [&] { pressure.tick(); })) return;
  clear_counters(b);
  const uint64_t period = x8 ? 4 : 2;

  // Note half 0 of each die's flits, and corrupt the chosen flit
  uint64_t last_half0[2] = {0, 0};
  std::deque<uint64_t> half0s[2];
  int fault_from = -1, next_seq = -1;
  bool faulted = false;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (half == 0) {
      last_half0[d] = now;
      half0s[d].push_back(now);
      if (half0s[d].size() > 64) half0s[d].pop_front();
    }
    if (half != 0 || d != fault_from) return;
    unsigned stream = data[0] & 3, seq = (data[0] >> 2) & 0xff;
    if (stream != 1) return;
    bool fresh = next_seq < 0 || seq == unsigned(next_seq);
    next_seq = int((seq + 1) & 0xff);
    uint32_t slot_map = uint32_t(get_bits(data, 19, 14));
    if (!fresh || (slot_map & 1) || get_bits(data, 64, 4) == 0) return;
    set_bits(data, 64, 4, 6);
    reseal(data);
    fault_from = -1;
    faulted = true;
  };

  // The first cycle at or after a given one in which the die completes half 0 of a flit
  auto next_half0 = [&](int d, uint64_t from) {
    uint64_t base = last_half0[d];
    return base + (from > base ? (from - base + period - 1) / period * period : 0);
  };
  auto from_half0 = [&](int d, uint64_t cycle) {
    uint64_t last = 0;
    for (uint64_t h : half0s[d])
      if (h <= cycle) last = h;
    return int64_t(cycle) - int64_t(last);
  };

  // Deliver the ERROR to the swept die in the chosen cycle, and note when it arrives
  int swept = -1, error_to = -1;
  int64_t offset = 0;
  uint64_t error_at = 0, delivered_at = 0;
  b.phy.sb_schedule = [&](int from, uint32_t msg, uint64_t due) {
    if (swept < 0 || from != 1 - swept || (msg >> 28) != SB_ERROR) return due;
    error_at = next_half0(swept, due) + uint64_t(offset);
    swept = -1;
    return error_at;
  };
  watch.on_delivered = [&](int to, uint32_t msg, uint64_t now) {
    if ((msg >> 28) == SB_ERROR && to == error_to) {
      delivered_at = now;
      error_to = -1;
    }
  };

  const int OFFSETS = 8;
  int events[2] = {0, 0};
  for (int event = 0; event < 2 * OFFSETS && b.errors <= b.max_errors; ++event) {
    int die = event % 2;
    offset = event / 2;
    pressure.run(uint64_t(1500 * o.scale) + b.rng.below(200));
    uint64_t completed = b.completed, beats = st.delivered_beats[0] + st.delivered_beats[1];
    uint64_t axi_done = axi.completed_txns;

    if (reset) {
      b.say("link reset %d: the %s finds an encoding error, its ERROR reaches the %s %lld cycles from half 0", event,
            die_name(1 - die), die_name(die), (long long)offset);
      fault_from = die;
      next_seq = -1;
      faulted = false;
      if (!pressure.run_until([&] { return faulted; }, 2000, "a flit to carry the fault")) return;
      watch.link_reset();
      b.open_window(1 - die);
      swept = error_to = die;
      error_at = delivered_at = 0;
      if (!pressure.run_until([&] { return delivered_at != 0; }, 3000, "the ERROR to reach the swept die")) return;
      int64_t seen = from_half0(die, delivered_at);
      b.say("  ERROR delivered to the %s at cycle %llu, %lld cycles from its half 0", die_name(die),
            (unsigned long long)delivered_at, (long long)seen);
      if (delivered_at != error_at || seen != offset % int64_t(period))
        b.fail("the ERROR reached the %s at cycle %llu, %lld cycles from half 0, not at cycle %llu", die_name(die),
               (unsigned long long)delivered_at, (long long)seen, (unsigned long long)error_at);
      if (!pressure.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
      swept = -1;
      ++events[die];
      unsigned want[2];
      want[die] = QD_FATAL_PEER_ERROR;
      want[1 - die] = QD_FATAL_ENCODING;
      for (int d = 0; d < 2; ++d) {
        unsigned cause = fatal_cause(link_status_now(b, d));
        if (cause != want[d]) b.fail("%s last link reset cause %u, expected %u", die_name(d), cause, want[d]);
      }
    } else {
      uint64_t at = next_half0(die, b.now + 2) + uint64_t(offset);
      while (b.now < at && b.errors <= b.max_errors) pressure.step();
      b.say("PHY retrain %d, %lld cycles from half 0 of the %s at cycle %llu", event, (long long)offset,
            die_name(die), (unsigned long long)(at - uint64_t(offset)));
      uint64_t falls = b.phy.retrains;
      b.phy.force_retrain(b.now);
      if (!wait_relinked(b, nullptr, falls, 40000, [&] { pressure.tick(); })) return;
      if (b.phy.width_x8 != x8) b.fail("the link came back at %s", b.phy.width_x8 ? "x8" : "x16");
    }

    // Check traffic resumes in every protocol
    pressure.run(uint64_t(1500 * o.scale));
    uint64_t beats_now = st.delivered_beats[0] + st.delivered_beats[1];
    b.say("  since the event: %llu requests completed, %llu AXI transactions, %llu stream beats",
          (unsigned long long)(b.completed - completed), (unsigned long long)(axi.completed_txns - axi_done),
          (unsigned long long)(beats_now - beats));
    if (b.completed == completed || axi.completed_txns == axi_done || beats_now == beats)
      b.fail("traffic did not resume in every protocol after the %s", reset ? "link reset" : "retrain");
  }
  b.phy.tamper = nullptr;
  b.phy.sb_schedule = nullptr;
  if (!pressure.drain()) return;
  watch.report("at the end");

  // Check each die counted every event, and nothing else reset the link
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    if (reset) {
      expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], uint64_t(events[0] + events[1]));
      expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], uint64_t(events[1 - d]));
    } else {
      expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
      expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
      expect_count(b, d, C_RETRAIN, c[C_RETRAIN], uint64_t(2 * OFFSETS));
    }
  }
  axi_summary(b, axi, &st);
  b.drain(60000);
}

}  // namespace qd
