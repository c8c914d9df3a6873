// Port agents, memory-controller model and reference model

#pragma once

#include <algorithm>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "qd_io.h"

namespace qd {

class Rng {
 public:
  std::mt19937_64 engine;
  explicit Rng(uint64_t seed = 1) : engine(seed) {}
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && std::uniform_real_distribution<double>(0, 1)(engine) < p); }
  uint64_t below(uint64_t n) { return n ? engine() % n : 0; }
  uint64_t bits() { return engine(); }
  Line line() {
    Line l;
    for (auto& b : l) b = uint8_t(engine());
    return l;
  }
};

// Two-lane sender that holds what it shows until taken
template <class T> class LaneSender {
 public:
  struct Item {
    T msg;
    int64_t tag;
  };
  std::deque<Item> queue;
  double show_rate = 1.0;
  double pair_rate = 0.7;
  bool two_lanes = true;

  void push(const T& msg, int64_t tag = -1) { queue.push_back({msg, tag}); }
  bool busy() const { return shown_ != 0 || !queue.empty(); }
  int shown() const { return shown_; }
  void clear() {
    queue.clear();
    shown_ = 0;
  }

  void drive(Lanes<T>& port, Rng& rng) {
    if (shown_ == 0 && !queue.empty() && rng.chance(show_rate)) {
      lanes_[shown_++] = queue.front();
      queue.pop_front();
    }
    if (two_lanes && shown_ == 1 && !queue.empty() && rng.chance(pair_rate)) {
      lanes_[shown_++] = queue.front();
      queue.pop_front();
    }
    port.valid = uint8_t(shown_ == 2 ? 3 : shown_);
    for (int i = 0; i < shown_; ++i) port.msg[i] = lanes_[i].msg;
  }

  void drive(One& port, Rng& rng) {
    if (shown_ == 0 && !queue.empty() && rng.chance(show_rate)) {
      lanes_[shown_++] = queue.front();
      queue.pop_front();
    }
    port.valid = shown_ != 0;
    if (shown_) port.msg = lanes_[0].msg;
  }

  template <class Port> std::vector<Item> taken(const Port& port) {
    std::vector<Item> out;
    if (shown_ && port.ready) {
      for (int i = 0; i < shown_; ++i) out.push_back(lanes_[i]);
      shown_ = 0;
    }
    return out;
  }

  void idle(Lanes<T>& port) { port.valid = 0; }

 private:
  Item lanes_[2];
  int shown_ = 0;
};

template <class Port> std::vector<typename std::remove_reference<decltype(Port().msg[0])>::type> received(const Port& port) {
  std::vector<typename std::remove_reference<decltype(Port().msg[0])>::type> out;
  if (port.ready && (port.valid & 1)) out.push_back(port.msg[0]);
  if (port.ready && (port.valid & 2)) out.push_back(port.msg[1]);
  return out;
}

// Memory image shared by the model and the reference
struct MemLine {
  Line data;
  uint16_t tags;
};

class Memory {
 public:
  std::map<uint64_t, MemLine> lines;
  MemLine& at(uint64_t laddr) {
    auto found = lines.find(laddr);
    if (found != lines.end()) return found->second;
    return lines[laddr] = MemLine{initial_line(laddr), initial_tags(laddr)};
  }
};

// Outcome of one request at the memory side
struct Outcome {
  bool is_read = false;
  uint8_t opcodes = 0;  // bit per allowed opcode
  uint8_t status = ST_OK;
  uint16_t atag = 0;
  Line data{};
};

// Transaction-level reference of the memory side; the home's tag path is modelled in qd_tagref.h
class RefModel {
 public:
  Memory mem;

  Outcome execute(const Req& req) {
    Outcome out;
    MemLine& line = mem.at(req.laddr);
    switch (req.op) {
      case REQ_RD_SHARED:
      case REQ_RD_UNIQUE:
      case REQ_RD_CUR:
        out.is_read = true;
        out.opcodes = req.op == REQ_RD_SHARED ? (1 << DAT_RD_S) | (1 << DAT_RD_U)
                      : req.op == REQ_RD_UNIQUE ? (1 << DAT_RD_U)
                                                : (1 << DAT_RD_I);
        out.data = line.data;
        break;
      case REQ_WR_LINE:
        out.opcodes = 1 << RSP_CMP;
        for (int i = 0; i < 64; ++i)
          if ((req.mask >> i) & 1) line.data[i] = req.data[i];
        break;
      default:
        out.opcodes = 1 << RSP_CMP;
        break;
    }
    return out;
  }
};

// Memory controller on the home port
class McModel {
 public:
  struct Pending {
    uint64_t due;
    int64_t token;
    bool is_data;
    Rsp rsp;
    Dat dat;
  };
  struct OpenSnoop {
    Snp snp;
    int epoch;
  };

  Memory mem;
  LaneSender<Rsp> cmp;
  LaneSender<Dat> rdat;
  LaneSender<Snp> snp;
  double req_ready = 1.0, srsp_ready = 1.0, sdat_ready = 1.0;
  int lat_min = 20, lat_max = 20;
  double snoop_rate = 0.0;
  std::vector<uint64_t> snoop_lines;
  bool hold_completions = false;
  std::vector<Pending> pending;
  std::map<int, OpenSnoop> open_snoops;
  uint64_t executed = 0, snoops_sent = 0, snoops_answered = 0, unknown_answers = 0;
  struct Answer {
    uint8_t id, op;
    bool data;
    uint8_t status;
  };
  std::vector<Answer> answer_log;
  Report error;

  McModel() : cmp(), rdat(), snp() { snp.two_lanes = false; }

  // Execute a request on data only; the tag fields at mc_req are zero and the atag of mc_rdat is ignored
  void execute(const Req& req, int64_t token, uint64_t now, Rng& rng) {
    ++executed;
    MemLine& line = mem.at(req.laddr);
    Pending item{};
    item.token = token;
    item.due = now + lat_min + rng.below(uint64_t(lat_max - lat_min + 1));
    if (req.op <= REQ_RD_CUR) {
      item.is_data = true;
      item.dat.id = req.id;
      item.dat.op = req.op == REQ_RD_UNIQUE ? DAT_RD_U
                    : req.op == REQ_RD_CUR  ? DAT_RD_I
                                            : (rng.chance(0.5) ? DAT_RD_S : DAT_RD_U);
      item.dat.data = line.data;
      item.dat.atag = uint16_t(rng.bits());
    } else {
      item.rsp.id = req.id;
      item.rsp.op = RSP_CMP;
      item.rsp.status = ST_OK;
      if (req.op == REQ_WR_LINE) {
        for (int i = 0; i < 64; ++i)
          if (req.mask >> i & 1) line.data[i] = req.data[i];
      }
    }
    pending.push_back(item);
  }

  // Start a snoop of the model's own choosing
  bool issue_snoop(uint8_t op, uint64_t laddr, int epoch) {
    for (int id = 0; id < 64; ++id) {
      int pick = int((next_snoop_id_ + id) % 64);
      if (open_snoops.count(pick)) continue;
      next_snoop_id_ = pick + 1;
      Snp s;
      s.op = op;
      s.id = uint8_t(pick);
      s.laddr = laddr;
      open_snoops[pick] = {s, epoch};
      snp.push(s);
      ++snoops_sent;
      return true;
    }
    return false;
  }

  void tick(uint64_t now, Rng& rng, int epoch, bool allow_new_snoops) {
    // Release due completions, earliest first
    if (!hold_completions) {
      std::stable_sort(pending.begin(), pending.end(), [](const Pending& a, const Pending& b) { return a.due < b.due; });
      while (!pending.empty() && pending.front().due <= now) {
        Pending& item = pending.front();
        if (item.is_data) rdat.push(item.dat, item.token);
        else cmp.push(item.rsp, item.token);
        pending.erase(pending.begin());
      }
    }
    if (allow_new_snoops && !snoop_lines.empty() && snp.queue.size() < 2 && rng.chance(snoop_rate))
      issue_snoop(uint8_t(rng.below(3)), snoop_lines[rng.below(snoop_lines.size())], epoch);
  }

  // Check one answer against the snoop it closes
  void answer(uint8_t id, uint8_t op, bool data, uint8_t status, bool tolerant) {
    answer_log.push_back({id, op, data, status});
    auto found = open_snoops.find(id);
    if (found == open_snoops.end()) {
      fail("answer for snoop id " + std::to_string(id) + " that is not open");
      return;
    }
    const Snp& s = found->second.snp;
    if (status == ST_UNKNOWN) {
      if (data || op != RSP_CMP) fail("ST_UNKNOWN answer is not an SRSP RSP_CMP");
      if (!tolerant) fail("ST_UNKNOWN answer to snoop id " + std::to_string(id) + " without a link reset");
      ++unknown_answers;
    } else if (status != ST_OK) {
      fail("snoop answer with status " + std::to_string(status));
    } else if (data ? (op != DAT_SNP_I && op != DAT_SNP_S) : (op != RSP_SNP_I && op != RSP_SNP_S)) {
      fail("snoop answer opcode " + std::to_string(op) + " not legal for " + str(s));
    }
    ++snoops_answered;
    open_snoops.erase(found);
  }

  void cancel() {
    pending.clear();
    cmp.clear();
    rdat.clear();
    snp.clear();
    open_snoops.clear();
  }

  bool idle() const { return pending.empty() && !cmp.busy() && !rdat.busy() && !snp.busy() && open_snoops.empty(); }

 private:
  int next_snoop_id_ = 0;
  void fail(const std::string& text) {
    if (error) error("memory controller: " + text);
  }
};

// Requester on the host port with a small cache
class HostAgent {
 public:
  struct Cached {
    int state;  // 1 shared, 2 unique, 3 modified
    Line data;
    uint16_t tags;
  };

  LaneSender<Req> req;
  LaneSender<Rsp> srsp;
  LaneSender<Dat> sdat;
  double snp_ready = 1.0, cmp_ready = 1.0, rdat_ready = 1.0;
  std::map<int, int64_t> outstanding;  // id to token, from take to completion
  std::vector<bool> reserved = std::vector<bool>(256, false);
  std::map<uint64_t, Cached> cache;
  std::map<int, Req> queued;
  uint64_t answered = 0;

  int free_ids() const { return int(std::count(reserved.begin(), reserved.end(), false)); }

  // Queue a request with a free identifier
  bool issue(Req r) {
    for (int i = 0; i < 256; ++i) {
      int id = (next_id_ + i) & 0xff;
      if (reserved[id]) continue;
      next_id_ = id + 1;
      reserved[id] = true;
      r.id = uint8_t(id);
      req.push(r, id);
      return true;
    }
    return false;
  }

  void complete(int id) {
    outstanding.erase(id);
    reserved[id] = false;
  }

  // Answer a snoop from the cache, tagging the answer with the bench's record of the snoop
  void snoop(const Snp& s, int64_t tag) {
    auto found = cache.find(s.laddr);
    if (found == cache.end()) {
      srsp.push(Rsp{RSP_SNP_I, s.id, ST_OK}, tag);
      answered++;
      return;
    }
    Cached& line = found->second;
    bool with_data = line.state == 3 || s.op == SNP_CUR;
    if (with_data) {
      Dat d;
      d.op = s.op == SNP_INV ? DAT_SNP_I : DAT_SNP_S;
      d.id = s.id;
      d.atag = line.tags;
      d.data = line.data;
      sdat.push(d, tag);
    } else {
      srsp.push(Rsp{uint8_t(s.op == SNP_INV ? RSP_SNP_I : RSP_SNP_S), s.id, ST_OK}, tag);
    }
    if (s.op == SNP_INV) cache.erase(found);
    else if (s.op == SNP_SHARED) line.state = 1;
    answered++;
  }

  void reset() {
    req.clear();
    srsp.clear();
    sdat.clear();
    outstanding.clear();
    std::fill(reserved.begin(), reserved.end(), false);
    cache.clear();
  }

  bool idle() const { return !req.busy() && !srsp.busy() && !sdat.busy() && outstanding.empty(); }

 private:
  int next_id_ = 0;
};

}  // namespace qd
