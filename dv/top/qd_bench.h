// Two-die testbench with scoreboard

#pragma once

#include <cstdarg>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "qd_agents.h"
#include "qd_phy.h"
#include "qd_tagref.h"

namespace qd {

enum : int { HOST = 0, HOME = 1 };

// Register master on one die
class ApbMaster {
 public:
  struct Op {
    bool write;
    uint32_t addr, data;
    std::function<void(uint32_t, bool)> done;
  };
  std::deque<Op> ops;

  void read(uint32_t addr, std::function<void(uint32_t, bool)> done) { ops.push_back({false, addr, 0, done}); }
  void write(uint32_t addr, uint32_t data) { ops.push_back({true, addr, data, nullptr}); }
  bool idle() const { return ops.empty(); }
  void reset() {
    ops.clear();
    phase_ = 0;
  }

  void drive(DieIo& io) {
    if (phase_ == 0 && !ops.empty()) phase_ = 1;
    io.apb_psel = phase_ != 0;
    io.apb_penable = phase_ == 2;
    if (phase_) {
      io.apb_pwrite = ops.front().write;
      io.apb_paddr = ops.front().addr;
      io.apb_pwdata = ops.front().data;
      io.apb_pstrb = 0xf;
    }
  }

  void sample(const DieIo& io) {
    if (phase_ == 1) {
      phase_ = 2;
    } else if (phase_ == 2 && io.apb_pready) {
      Op op = ops.front();
      ops.pop_front();
      phase_ = 0;
      if (op.done) op.done(io.apb_prdata, io.apb_pslverr);
    }
  }

 private:
  int phase_ = 0;
};

// Agents of further ports, stepped beside the coherent ones
class BenchUnit {
 public:
  virtual ~BenchUnit() {}
  virtual void drive(DieIo io[2], uint64_t now) = 0;
  virtual void sample(DieIo io[2], uint64_t now) = 0;
  virtual void die_reset(int die) { (void)die; }
  virtual void link_back() {}
  virtual bool idle() const { return true; }
  virtual void check_end() {}
};

struct Token {
  Req req;
  int epoch = 0;
  uint64_t take = 0;
  bool executed = false, done = false, abandoned = false;
  Outcome expect;
  TagPlan tag;
};

template <class T> struct Expect {
  T msg;
  int64_t token;
  int epoch;
  uint64_t taken = 0;  // cycle the sending port took it
};

// Compare requests on the fields each opcode defines
inline bool req_match(const Req& a, const Req& b) {
  bool line = a.op == REQ_WR_LINE;
  return a.op == b.op && a.id == b.id && a.laddr == b.laddr && a.ptag == b.ptag && a.tagop == b.tagop &&
         a.gmask == b.gmask && a.atag == b.atag && (!line || (a.mask == b.mask && a.data == b.data));
}
template <class T> bool same(const T& a, const T& b) { return a == b; }
template <> inline bool same<Req>(const Req& a, const Req& b) { return req_match(a, b); }

class Bench {
 public:
  Dut& dut;
  uint64_t seed;
  Rng rng;
  DieIo io[2];
  Phy phy;
  HostAgent host;
  McModel mc;
  RefModel ref;
  TagMem tagmem;
  TagRef tagref;
  ApbMaster apb[2];
  uint64_t now = 0;
  int errors = 0;
  int max_errors = 20;
  bool verbose = false;

  bool rst[2] = {false, false};  // true while held in reset
  uint64_t release_at[2] = {5, 5};
  int link_state[2] = {-1, -1};
  uint32_t link_status[2] = {0, 0};
  uint64_t link_state_cycle[2] = {0, 0};
  bool poll = true;
  int poll_every = 32;
  int epoch = 0;
  bool window_open = false;
  bool window_left_active = false;
  int window_die = -1;
  uint64_t window_release = 0;
  uint64_t window_start = 0;
  std::vector<Token> tokens;
  uint64_t lost_messages = 0;
  std::vector<BenchUnit*> units;

  // Test hook that may change the port inputs last, after every agent, before the dies settle
  std::function<void(DieIo io[2], uint64_t now)> before_settle;

  // Per-channel counts of transfers at the ports
  uint64_t taken_rdat_lanes = 0;
  uint64_t completed = 0;

  // First cycle a message is valid at a receiving port, keyed by channel and id
  std::map<std::pair<int, int>, uint64_t> first_valid;
  std::map<std::pair<int, int>, uint64_t> take_cycle;
  enum Channel { CH_REQ, CH_SNP, CH_CMP, CH_SRSP, CH_RDAT, CH_SDAT };

  Bench(Dut& d, uint64_t s) : dut(d), seed(s), rng(s * 1000003 + 17) {
    io[HOST].role_home = false;
    io[HOME].role_home = true;
    Report err = [this](const std::string& text) { fail("%s", text.c_str()); };
    phy.error = err;
    phy.note = [this](const std::string& text) {
      if (verbose || text.find("ahead of the wire") != std::string::npos) say("%s", text.c_str());
    };
    phy.sb_note = [this](const std::string& text) {
      if (verbose || text.find(" ERROR ") != std::string::npos) say("%s", text.c_str());
    };
    mc.error = err;
    tagmem.error = err;
    rst[HOST] = rst[HOME] = true;
  }

  void start() { phy.start(seed); }

  void say(const char* fmt, ...) {
    va_list args;
    va_start(args, fmt);
    printf("[%8llu] ", (unsigned long long)now);
    vprintf(fmt, args);
    printf("\n");
    va_end(args);
    fflush(stdout);
  }

  void fail(const char* fmt, ...) {
    ++errors;
    if (errors > max_errors) return;
    va_list args;
    va_start(args, fmt);
    printf("[%8llu] ERROR: ", (unsigned long long)now);
    vprintf(fmt, args);
    printf("\n");
    va_end(args);
    fflush(stdout);
  }

  bool tolerant(int e) const { return window_open || e < epoch; }

  // Reset control
  void reset_die(int die, int hold) {
    rst[die] = true;
    release_at[die] = now + hold;
    link_state[die] = -1;
    apb[die].reset();
    window_left_active = true;
    if (die == HOST) {
      for (auto& entry : host.outstanding) {
        Token& t = tokens[entry.second];
        t.abandoned = true;
        tagref.lost(t.req, t.tag, entry.second);
      }
      host.reset();
    } else {
      mc.cancel();
      tagmem.reset();
      tagref.home_reset();
    }
    for (BenchUnit* unit : units) unit->die_reset(die);
    open_window(die);
  }

  void open_window(int die) {
    window_open = true;
    window_start = now;
    window_die = die;
    window_left_active = false;
    window_release = now;
    for (auto& m : phy.monitor) {
      m.restart();
      m.error = nullptr;
    }
  }

  void close_window() {
    window_open = false;
    ++epoch;
    for (auto& m : phy.monitor) {
      m.restart();
      m.error = phy.error;
    }
    say("link back after reset, epoch %d", epoch);
    for (BenchUnit* unit : units) unit->link_back();
  }

  // One clock cycle
  void step() {
    for (int d = 0; d < 2; ++d) {
      if (rst[d] && now >= release_at[d]) {
        rst[d] = false;
        window_release = now;
        if (verbose) say("%s released from reset", d ? "home" : "host");
      }
      io[d].rst_n = !rst[d];
    }
    phy.drive(io, now);
    drive_host(io[HOST]);
    drive_home(io[HOME]);
    for (BenchUnit* unit : units) unit->drive(io, now);
    for (int d = 0; d < 2; ++d) {
      if (poll && !rst[d] && now >= release_at[d] + 8 && apb[d].idle() && now % poll_every == uint64_t(d)) {
        apb[d].read(0x008, [this, d](uint32_t value, bool) {
          if (verbose && (value & 0xffff) != (link_status[d] & 0xffff))
            say("%s LINK_STATUS 0x%04x: state %u, epoch %u, last fatal cause %u", d ? "home" : "host", value & 0xffff,
                value & 0xf, (value >> 8) & 0xf, (value >> 12) & 0xf);
          link_status[d] = value;
          link_state[d] = int(value & 0xf);
          if (window_open && d == window_die && link_state[d] != LS_ACTIVE) window_left_active = true;
          link_state_cycle[d] = now;
        });
      }
      if (rst[d]) {
        io[d].apb_psel = io[d].apb_penable = false;
      } else {
        apb[d].drive(io[d]);
      }
    }
    if (before_settle) before_settle(io, now);
    dut.settle(io);
    for (int d = 0; d < 2; ++d) {
      if (rst[d] && now > 0) quiet_in_reset(d);
      else apb[d].sample(io[d]);
    }
    sample_host(io[HOST]);
    sample_home(io[HOME]);
    for (BenchUnit* unit : units) unit->sample(io, now);
    phy.sample(io, now);
    if (window_open && window_left_active && !rst[window_die] && link_state[window_die] == LS_ACTIVE &&
        link_state_cycle[window_die] > window_release && link_state[1 - window_die] == LS_ACTIVE)
      close_window();
    int assertion_errors = dut.assertion_errors();
    if (assertion_errors > reported_assertions_) {
      fail("%d assertion failure(s) in the port checker", assertion_errors - reported_assertions_);
      reported_assertions_ = assertion_errors;
    }
    dut.clock();
    ++now;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && errors <= max_errors; ++i) step();
  }

  bool run_until(std::function<bool()> done, uint64_t timeout, const char* what) {
    uint64_t end = now + timeout;
    while (!done()) {
      if (now >= end) {
        fail("timeout after %llu cycles waiting for %s", (unsigned long long)timeout, what);
        return false;
      }
      if (errors > max_errors) return false;
      step();
    }
    return true;
  }

  bool both_active() const { return link_state[0] == LS_ACTIVE && link_state[1] == LS_ACTIVE && !window_open; }

  bool wait_active(uint64_t timeout = 40000) { return run_until([this] { return both_active(); }, timeout, "both links active"); }

  // Pause new traffic while a link reset is open
  bool traffic_paused() const { return window_open; }

  // Quiesce and check that nothing is left
  bool drain(uint64_t timeout = 30000) {
    bool ok = run_until([this] { return host.idle() && mc.idle() && units_idle(); }, timeout, "outstanding traffic to drain");
    if (!ok) {
      say("outstanding at host: %zu requests, queued %zu; memory controller: %zu pending, %zu open snoops",
          host.outstanding.size(), host.req.queue.size(), mc.pending.size(), mc.open_snoops.size());
      int shown = 0;
      for (auto& entry : host.outstanding) {
        if (shown++ >= 5) break;
        const Token& t = tokens[entry.second];
        say("  waiting: %s taken at %llu, executed %d", str(t.req).c_str(), (unsigned long long)t.take, t.executed);
      }
      for (auto& entry : mc.open_snoops) {
        if (shown++ >= 10) break;
        say("  snoop waiting: %s", str(entry.second.snp).c_str());
      }
    }
    run(200);
    check_end();
    return ok;
  }

  bool units_idle() const {
    for (BenchUnit* unit : units)
      if (!unit->idle()) return false;
    return true;
  }

  void check_end() {
    for (BenchUnit* unit : units) unit->check_end();
    check_fifo(fifo_req_, "mc_req");
    check_fifo(fifo_snp_, "rq_snp");
    check_fifo(fifo_cmp_, "rq_cmp");
    check_fifo(fifo_rdat_, "rq_rdat");
    check_fifo(fifo_srsp_, "mc_srsp");
    check_fifo(fifo_sdat_, "mc_sdat");
    for (size_t i = 0; i < tokens.size(); ++i)
      if (!tokens[i].done && !tokens[i].abandoned) {
        fail("request never completed: %s", str(tokens[i].req).c_str());
        break;
      }

    // Compare memory and tags with the reference
    int diffs = 0;
    for (auto& entry : ref.mem.lines) {
      MemLine& model = mc.mem.at(entry.first);
      if (model.data != entry.second.data) {
        if (diffs++ < 3)
          fail("memory line 0x%llx holds data#%08x, reference data#%08x", (unsigned long long)entry.first,
               line_sum(model.data), line_sum(entry.second.data));
      }
    }
    for (auto& entry : mc.mem.lines)
      if (!ref.mem.lines.count(entry.first) && diffs++ < 3)
        fail("memory line 0x%llx touched but never executed by the reference", (unsigned long long)entry.first);
  }

  // Statistics for the result line
  void summary() {
    say("requests %zu, completed %llu, executed %llu, snoops %llu answered %llu (unknown %llu), lost in resets %llu",
        tokens.size(), (unsigned long long)completed, (unsigned long long)mc.executed,
        (unsigned long long)mc.snoops_sent, (unsigned long long)mc.snoops_answered,
        (unsigned long long)mc.unknown_answers, (unsigned long long)lost_messages);
    for (int d = 0; d < 2; ++d) {
      const FlitMonitor& m = phy.monitor[d];
      say("%s: %llu payload flits (%llu new, %llu replayed), %llu idle, %llu bad CRC, %llu messages, %llu lines, %llu injected errors",
          m.name.c_str(), (unsigned long long)m.payload_flits, (unsigned long long)m.new_flits,
          (unsigned long long)m.replayed_flits, (unsigned long long)m.idle_flits, (unsigned long long)m.bad_crc_flits,
          (unsigned long long)m.messages, (unsigned long long)m.lines, (unsigned long long)phy.injected[d]);
    }
    say("payload flits ahead of the wire after a link rise: host %llu, home %llu",
        (unsigned long long)phy.monitor[0].gaps_after_rise, (unsigned long long)phy.monitor[1].gaps_after_rise);
    say("LINK_STATUS host 0x%04x home 0x%04x", link_status[0] & 0xffff, link_status[1] & 0xffff);
    say("transmitted halves with a bad CRC: %llu, PHY retrains %llu", (unsigned long long)phy.crc_failures,
        (unsigned long long)phy.retrains);
  }

 private:
  std::deque<Expect<Req>> fifo_req_;
  std::deque<Expect<Snp>> fifo_snp_;
  std::deque<Expect<Rsp>> fifo_cmp_, fifo_srsp_;
  std::deque<Expect<Dat>> fifo_rdat_, fifo_sdat_;
  std::vector<Expect<Snp>> answered_;  // snoops delivered to the host, by the tag of their answers
  std::map<int, uint64_t> unknown_at_;  // last ST_UNKNOWN answer at mc_srsp, by identifier bits 5:0
  int reported_assertions_ = 0;

  template <class T> bool skippable(const Expect<T>& e) const {
    if (tolerant(e.epoch)) return true;
    return e.token >= 0 && (tokens[e.token].done || tokens[e.token].abandoned);
  }

  template <class T> void check_fifo(std::deque<Expect<T>>& fifo, const char* port) {
    for (auto& e : fifo)
      if (!skippable(e)) {
        fail("%s never delivered %s", port, str(e.msg).c_str());
        return;
      }
  }

  // Match a delivered message with the oldest one sent on its channel. A completion names the request it must belong
  // to, so that one cut by a link reset is not taken for a later one that looks the same.
  template <class T>
  bool match(std::deque<Expect<T>>& fifo, const T& seen, Expect<T>& out, const char* port, int64_t token = -1) {
    auto fits = [&](const Expect<T>& e) { return same(e.msg, seen) && (token < 0 || e.token < 0 || e.token == token); };
    while (!fifo.empty()) {
      Expect<T>& front = fifo.front();
      if (fits(front)) {
        out = front;
        fifo.pop_front();
        return true;
      }
      if (!skippable(front)) break;
      ++lost_messages;
      fifo.pop_front();
    }
    for (size_t i = 0; i < fifo.size() && i < 512; ++i)
      if (fits(fifo[i])) {
        fail("%s delivered %s out of order, expected %s first", port, str(seen).c_str(), str(fifo.front().msg).c_str());
        out = fifo[i];
        fifo.erase(fifo.begin() + i);
        return true;
      }
    if (fifo.empty()) {
      fail("%s delivered %s, nothing was sent", port, str(seen).c_str());
      return false;
    }
    fail("%s delivered %s, expected %s", port, str(seen).c_str(), str(fifo.front().msg).c_str());

    // Take the oldest message with the same identifier as the one meant, to avoid a cascade
    if (fifo.front().msg.id != seen.id) return false;
    out = fifo.front();
    fifo.pop_front();
    return true;
  }

  // The home answers ST_UNKNOWN only to a snoop whose answer it never received, so an answer the host gave before
  // the link reset is lost. It must not be matched with the answer to a later snoop that reuses the identifier.
  void drop_lost_answers(uint8_t id) {
    auto lost = [&](auto& fifo) {
      for (auto it = fifo.begin(); it != fifo.end();) {
        if ((it->msg.id & 0x3f) == (id & 0x3f) && tolerant(it->epoch)) {
          ++lost_messages;
          it = fifo.erase(it);
        } else {
          ++it;
        }
      }
    };
    lost(fifo_srsp_);
    lost(fifo_sdat_);
  }

  // An identifier is not reused before its answer is taken, so an ST_UNKNOWN for it after the snoop was taken at
  // mc_snp was the home's answer to that snoop
  bool answered_unknown(const Expect<Snp>& snoop) const {
    auto found = unknown_at_.find(snoop.msg.id & 0x3f);
    return found != unknown_at_.end() && found->second > snoop.taken;
  }

  // Fields that the memory controller must see as zero or all ones
  void check_mc_form(Req& req) {
    bool partial = req.op == REQ_WR_LINE && req.mask != ~0ull;
    bool data = req.op == REQ_WR_LINE;
    if ((req.ptag || req.tagop || req.gmask || req.atag) && form_reports_++ < 3)
      fail("mc_req %s carries tag fields, which must be zero", str(req).c_str());
    if (((!partial && req.mask != ~0ull) || (!data && req.data != Line{})) && form_reports_++ < 3)
      fail("mc_req %s has a mask other than all ones or data on a request without a line", str(req).c_str());
    req.ptag = req.tagop = req.gmask = 0;
    req.atag = 0;
  }
  int form_reports_ = 0;

  // Match a request at mc_req; order holds per line and is free across lines
  int64_t match_req(const Req& seen) {
    // Requests cut by a link reset may still be issued after their error completion, so only others are dropped
    while (!fifo_req_.empty() && fifo_req_.front().token >= 0 && !tolerant(fifo_req_.front().epoch) &&
           tokens[fifo_req_.front().token].done)
      fifo_req_.pop_front();
    size_t i = 0;
    while (i < fifo_req_.size() && !(fifo_req_[i].msg == seen)) ++i;
    if (i == fifo_req_.size()) {
      fail("mc_req delivered %s, which no request waiting at the home matches", str(seen).c_str());
      return -1;
    }
    int64_t token = fifo_req_[i].token;
    for (size_t j = 0; j < i;) {
      Expect<Req>& e = fifo_req_[j];
      if (e.msg.laddr != seen.laddr) {
        ++j;
        continue;
      }
      if (skippable(e)) {
        if (tolerant(e.epoch)) ++lost_messages;
        fifo_req_.erase(fifo_req_.begin() + long(j));
        --i;
        continue;
      }
      if (tokens[e.token].tag.mc == MC_MAYBE) {
        fifo_req_.erase(fifo_req_.begin() + long(j));
        --i;
        continue;
      }
      fail("mc_req delivered %s before the earlier request %s to the same line", str(seen).c_str(),
           str(e.msg).c_str());
      break;
    }
    fifo_req_.erase(fifo_req_.begin() + long(i));
    return token;
  }

  // A completion made by the adapter, or one whose tags are known only as a choice
  void check_by_id(Token& t, const Rsp* rsp, const Dat* dat, const std::string& text) {
    const TagPlan& p = t.tag;
    bool read = is_read(t.req.op);
    if (read != (dat != nullptr)) {
      fail("%s delivered for %s", text.c_str(), str(t.req).c_str());
      return;
    }
    if (rsp) {
      if (rsp->op != RSP_CMP || rsp->status != p.status)
        fail("rq_cmp delivered %s for %s, expected RSP_CMP with status %u", text.c_str(), str(t.req).c_str(),
             p.status);
      return;
    }
    bool from_mc = t.executed;
    bool op_ok = from_mc ? (t.expect.opcodes >> dat->op & 1) != 0 : dat->op == adapter_rdat_op(t.req.op);
    bool ok = op_ok;
    if (!p.loose) {
      ok = ok && dat->status == p.status && dat->atag == 0 && dat->data == Line{};
    } else if (dat->status == ST_OK) {
      ok = ok && from_mc && dat->data == t.expect.data;
      if (p.tagop == TAGOP_FETCH) ok = ok && tagref.settle_fetch(t.req.laddr, dat->atag);
      else ok = ok && dat->atag == 0;
    } else {
      ok = ok && dat->status == ST_TAG_MISM && tagref.cfg.sync && p.tagop == TAGOP_CHECK && dat->atag == 0 &&
           dat->data == Line{};
    }
    if (!ok)
      fail("rq_rdat delivered %s for %s, expected status %u%s from the %s", text.c_str(), str(t.req).c_str(), p.status,
           p.loose ? " or a choice after a lost store" : "", from_mc ? "memory controller" : "adapter");
  }

  // Name the outputs that are not low in reset
  void quiet_in_reset(int d) {
    const DieIo& p = io[d];
    std::string busy;
    auto add = [&](bool high, const char* name) {
      if (high) busy += std::string(" ") + name;
    };
    add(p.phy_tx_valid, "phy_tx_valid");
    add(p.sb_tx_valid, "sb_tx_valid");
    add(p.phy_retrain_req, "phy_retrain_req");
    add(p.rq_req.ready, "rq_req_ready");
    add(p.rq_snp.valid, "rq_snp_valid");
    add(p.rq_cmp.valid, "rq_cmp_valid");
    add(p.rq_srsp.ready, "rq_srsp_ready");
    add(p.rq_rdat.valid, "rq_rdat_valid");
    add(p.rq_sdat.ready, "rq_sdat_ready");
    add(p.mc_req.valid, "mc_req_valid");
    add(p.mc_snp.ready, "mc_snp_ready");
    add(p.mc_cmp.ready, "mc_cmp_ready");
    add(p.mc_srsp.valid, "mc_srsp_valid");
    add(p.mc_rdat.ready, "mc_rdat_ready");
    add(p.mc_sdat.valid, "mc_sdat_valid");
    add(p.apb_pready, "apb_pready");
    add(p.tl.req_valid, "tl_req_valid");
    add(p.tl.rdata_ready, "tl_rdata_ready");
    add(p.tl.wrsp_ready, "tl_wrsp_ready");
    if (!busy.empty() && quiet_reports_++ < 3) fail("%s in reset drives%s high", d ? "home" : "host", busy.c_str());
  }
  int quiet_reports_ = 0, idle_reports_ = 0;

  void watch(int channel, uint8_t valid, int id0, int id1) {
    if (valid & 1) first_valid.emplace(std::make_pair(channel, id0), now);
    if (valid & 2) first_valid.emplace(std::make_pair(channel, id1), now);
  }

  // Host die ports
  void drive_host(DieIo& p) {
    p.mc_req.ready = p.mc_snp.valid = false;
    p.mc_cmp.valid = p.mc_rdat.valid = 0;
    p.mc_srsp.ready = p.mc_sdat.ready = false;
    p.tl.req_ready = p.tl.rdata_valid = p.tl.wrsp_valid = false;
    if (rst[HOST]) {
      p.rq_req.valid = p.rq_srsp.valid = p.rq_sdat.valid = 0;
      p.rq_snp.ready = p.rq_cmp.ready = p.rq_rdat.ready = false;
      return;
    }
    host.req.drive(p.rq_req, rng);
    host.srsp.drive(p.rq_srsp, rng);
    host.sdat.drive(p.rq_sdat, rng);
    p.rq_snp.ready = rng.chance(host.snp_ready);
    p.rq_cmp.ready = rng.chance(host.cmp_ready);
    p.rq_rdat.ready = rng.chance(host.rdat_ready);
  }

  void sample_host(DieIo& p) {
    if (rst[HOST]) return;
    if ((p.tl.req_valid || p.tl.rdata_ready || p.tl.wrsp_ready) && idle_reports_++ < 3)
      fail("host drives its tag-line port, which it must hold idle");
    watch(CH_SNP, p.rq_snp.valid ? 1 : 0, p.rq_snp.msg.id, 0);
    watch(CH_CMP, p.rq_cmp.valid, p.rq_cmp.msg[0].id, p.rq_cmp.msg[1].id);
    watch(CH_RDAT, p.rq_rdat.valid, p.rq_rdat.msg[0].id, p.rq_rdat.msg[1].id);

    // Requests taken
    for (auto& item : host.req.taken(p.rq_req)) {
      Token t;
      t.req = item.msg;
      t.epoch = epoch;
      t.take = now;
      int64_t token = int64_t(tokens.size());
      t.tag = tagref.predict(item.msg, token);
      tokens.push_back(t);
      host.outstanding[item.msg.id] = token;
      if (t.tag.mc != MC_NEVER) fifo_req_.push_back({TagRef::mc_form(item.msg), token, epoch});
      take_cycle[{CH_REQ, item.msg.id}] = now;
      if (verbose) say("rq_req %s", str(item.msg).c_str());
    }

    // Snoop answers taken. An answer taken once a link reset is over, to a snoop from before it, is discarded by
    // the host and never reaches the home, and it may look exactly like the answer to a new snoop of its identifier.
    // So is an answer to a snoop that the home has already answered with ST_UNKNOWN, which happens when the home's
    // link reset starts before the host's.
    for (auto& item : host.srsp.taken(p.rq_srsp)) {
      const Expect<Snp>& snoop = answered_[size_t(item.tag)];
      if (!window_open && snoop.taken < window_start) continue;
      if (answered_unknown(snoop)) continue;
      fifo_srsp_.push_back({item.msg, -1, snoop.epoch});
      take_cycle[{CH_SRSP, item.msg.id}] = now;
    }
    for (auto& item : host.sdat.taken(p.rq_sdat)) {
      const Expect<Snp>& snoop = answered_[size_t(item.tag)];
      if (!window_open && snoop.taken < window_start) continue;
      if (answered_unknown(snoop)) continue;
      fifo_sdat_.push_back({item.msg, -1, snoop.epoch});
      take_cycle[{CH_SDAT, item.msg.id}] = now;
    }

    // Snoops delivered
    if (p.rq_snp.valid && p.rq_snp.ready) {
      Expect<Snp> e;
      if (match(fifo_snp_, p.rq_snp.msg, e, "rq_snp")) {
        answered_.push_back(e);
        host.snoop(p.rq_snp.msg, int64_t(answered_.size() - 1));
      }
    }

    // Completions delivered
    for (auto& rsp : received(p.rq_cmp)) completion(&rsp, nullptr);
    for (auto& dat : received(p.rq_rdat)) {
      ++taken_rdat_lanes;
      completion(nullptr, &dat);
    }
  }

  void completion(const Rsp* rsp, const Dat* dat) {
    uint8_t id = rsp ? rsp->id : dat->id;
    uint8_t status = rsp ? rsp->status : dat->status;
    const char* port = rsp ? "rq_cmp" : "rq_rdat";
    std::string text = rsp ? str(*rsp) : str(*dat);
    int64_t token = -1;
    if (status == ST_ERR) {
      auto found = host.outstanding.find(id);
      if (found == host.outstanding.end()) {
        fail("%s delivered %s for an identifier with nothing outstanding", port, text.c_str());
        return;
      }
      token = found->second;
      Token& t = tokens[token];
      if (!tolerant(t.epoch)) fail("%s delivered %s without a link reset", port, text.c_str());
      bool read = t.req.op <= REQ_RD_CUR;
      if (read != (dat != nullptr)) fail("%s delivered %s for %s", port, text.c_str(), str(t.req).c_str());
      if (dat) {
        Outcome allowed = RefModel().execute(t.req);
        if (!(allowed.opcodes >> dat->op & 1) || dat->atag != 0 || dat->data != Line{})
          fail("ST_ERR read data %s for %s is not zero data and tag with a read opcode", text.c_str(),
               str(t.req).c_str());
      } else if (rsp->op != RSP_CMP) {
        fail("ST_ERR completion %s is not RSP_CMP", text.c_str());
      }
      tagref.lost(t.req, t.tag, token);
    } else {
      auto found = host.outstanding.find(id);
      if (found == host.outstanding.end()) {
        fail("%s delivered %s for an identifier with nothing outstanding", port, text.c_str());
        return;
      }
      token = found->second;
      Token& t = tokens[token];
      bool by_id = t.tag.loose || t.tag.mc == MC_NEVER || (t.tag.mc == MC_MAYBE && !t.executed);
      if (by_id) {
        check_by_id(t, rsp, dat, text);
      } else {
        // Match with the oldest completion of the channel to check its order
        int64_t matched = -1;
        if (rsp) {
          Expect<Rsp> e;
          if (!match(fifo_cmp_, *rsp, e, port, token)) return;
          matched = e.token;
        } else {
          Expect<Dat> e;
          if (!match(fifo_rdat_, *dat, e, port, token)) return;
          matched = e.token;
        }
        if (matched != token) {
          fail("%s delivered %s, which belongs to no outstanding request with that identifier", port, text.c_str());
          return;
        }

        // Compare with the reference's prediction
        const Outcome& x = t.expect;
        bool read = t.req.op <= REQ_RD_CUR;
        if (!t.executed) fail("%s completion for a request never issued at mc_req", port);
        if (read != (dat != nullptr)) fail("%s delivered %s for %s", port, text.c_str(), str(t.req).c_str());
        uint8_t op = rsp ? rsp->op : dat->op;
        bool ok = (x.opcodes >> op & 1) && status == x.status;
        if (dat) ok = ok && dat->atag == x.atag && dat->data == x.data;
        if (!ok) {
          Dat want;
          want.id = id;
          want.status = x.status;
          want.atag = x.atag;
          want.data = x.data;
          fail("%s delivered %s for %s, reference predicts opcodes 0x%x %s", port, text.c_str(), str(t.req).c_str(),
               x.opcodes, str(want).c_str());
        }
      }

      // Keep what the requester now holds
      if (dat && status == ST_OK && t.req.op != REQ_RD_CUR) {
        HostAgent::Cached line{dat->op == DAT_RD_U ? 2 : 1, dat->data, dat->atag};
        host.cache[t.req.laddr] = line;
      }
    }
    tokens[token].done = true;
    host.complete(id);
    ++completed;
  }

  // Home die ports
  void drive_home(DieIo& p) {
    p.rq_req.valid = p.rq_srsp.valid = p.rq_sdat.valid = 0;
    p.rq_snp.ready = p.rq_cmp.ready = p.rq_rdat.ready = false;
    if (rst[HOME]) {
      p.mc_req.ready = p.mc_srsp.ready = p.mc_sdat.ready = false;
      p.mc_snp.valid = false;
      p.mc_cmp.valid = p.mc_rdat.valid = 0;
      p.tl.req_ready = p.tl.rdata_valid = p.tl.wrsp_valid = false;
      return;
    }
    tagmem.drive(p.tl, now, rng);
    mc.tick(now, rng, epoch, !traffic_paused());
    mc.snp.drive(p.mc_snp, rng);
    mc.cmp.drive(p.mc_cmp, rng);
    mc.rdat.drive(p.mc_rdat, rng);
    p.mc_req.ready = rng.chance(mc.req_ready);
    p.mc_srsp.ready = rng.chance(mc.srsp_ready);
    p.mc_sdat.ready = rng.chance(mc.sdat_ready);
  }

  void sample_home(DieIo& p) {
    if (rst[HOME]) return;
    tagmem.sample(p.tl, now, rng);
    watch(CH_REQ, p.mc_req.valid, p.mc_req.msg[0].id, p.mc_req.msg[1].id);
    watch(CH_SRSP, p.mc_srsp.valid, p.mc_srsp.msg[0].id, p.mc_srsp.msg[1].id);
    watch(CH_SDAT, p.mc_sdat.valid, p.mc_sdat.msg[0].id, p.mc_sdat.msg[1].id);

    // Snoops and completions taken
    for (auto& item : mc.snp.taken(p.mc_snp)) {
      fifo_snp_.push_back(
          {item.msg, -1, mc.open_snoops.count(item.msg.id) ? mc.open_snoops[item.msg.id].epoch : epoch, now});
      take_cycle[{CH_SNP, item.msg.id}] = now;
    }
    // A completion taken once a link reset is over, for a request from before it, is discarded by the home, and it
    // may look exactly like the completion of a new request that reuses its identifier
    auto discarded = [this](int64_t token) { return !window_open && token >= 0 && tokens[token].take < window_start; };
    for (auto& item : mc.cmp.taken(p.mc_cmp)) {
      if (discarded(item.tag)) continue;
      if (item.tag >= 0) item.msg.status = tokens[item.tag].expect.status;
      fifo_cmp_.push_back({item.msg, item.tag, item.tag >= 0 ? tokens[item.tag].epoch : epoch});
      take_cycle[{CH_CMP, item.msg.id}] = now;
    }
    for (auto& item : mc.rdat.taken(p.mc_rdat)) {
      if (discarded(item.tag)) continue;
      if (item.tag >= 0) {
        const Outcome& x = tokens[item.tag].expect;
        item.msg.status = x.status;
        item.msg.atag = x.atag;
        if (x.status != ST_OK) item.msg.data = Line{};
      }
      fifo_rdat_.push_back({item.msg, item.tag, item.tag >= 0 ? tokens[item.tag].epoch : epoch});
      take_cycle[{CH_RDAT, item.msg.id}] = now;
    }

    // Requests reaching the memory controller
    for (auto& req : received(p.mc_req)) {
      check_mc_form(req);
      int64_t token = match_req(req);
      if (token >= 0) {
        Token& t = tokens[token];
        if (t.executed) fail("mc_req issued %s twice", str(req).c_str());
        if (t.done && !tolerant(t.epoch)) fail("mc_req issued %s after its completion", str(req).c_str());
        t.executed = true;
        t.expect = ref.execute(TagRef::mc_form(t.req));
        t.expect.status = t.tag.status;
        t.expect.atag = t.tag.atag;
        if (t.tag.zero_data) t.expect.data = Line{};
      }
      if (verbose) say("mc_req %s", str(req).c_str());
      mc.execute(req, token, now, rng);
    }

    // Snoop answers reaching the memory controller
    for (auto& rsp : received(p.mc_srsp)) {
      auto open = mc.open_snoops.find(rsp.id);
      if (rsp.status == ST_UNKNOWN) {
        unknown_at_[rsp.id & 0x3f] = now;
        drop_lost_answers(rsp.id);
        mc.answer(rsp.id, rsp.op, false, rsp.status, open != mc.open_snoops.end() && tolerant(open->second.epoch));
        continue;
      }
      Expect<Rsp> e;
      if (match(fifo_srsp_, rsp, e, "mc_srsp")) mc.answer(rsp.id, rsp.op, false, rsp.status, false);
    }
    for (auto& dat : received(p.mc_sdat)) {
      Expect<Dat> e;
      if (match(fifo_sdat_, dat, e, "mc_sdat")) mc.answer(dat.id, dat.op, true, dat.status, false);
    }
  }
};

}  // namespace qd
