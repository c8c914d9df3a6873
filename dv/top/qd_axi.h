// AXI4 agents, memory model and reference

#pragma once

#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "qd_bench.h"

namespace qd {

// Burst arithmetic of the AXI4 specification
struct Burst {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 5;
  uint8_t burst = BURST_INCR;
};

inline int beat_count(const Burst& b) { return int(b.len) + 1; }
inline uint64_t beat_bytes(const Burst& b) { return 1ull << b.size; }

inline uint64_t beat_addr(const Burst& b, int beat) {
  uint64_t bytes = beat_bytes(b);
  uint64_t aligned = b.addr & ~(bytes - 1);
  if (b.burst == BURST_FIXED || beat == 0) return b.addr;
  if (b.burst == BURST_INCR) return aligned + uint64_t(beat) * bytes;
  uint64_t span = bytes * uint64_t(beat_count(b));
  uint64_t lower = b.addr & ~(span - 1);
  return lower + ((b.addr - lower + uint64_t(beat) * bytes) % span);
}

// Byte lanes a beat uses, as a strobe mask
inline uint32_t beat_lanes(const Burst& b, int beat) {
  uint64_t addr = beat_addr(b, beat);
  uint64_t bytes = beat_bytes(b);
  uint64_t aligned = addr & ~(bytes - 1);
  int low = int(addr % AXI_BYTES);
  int high = int((aligned + bytes - 1) % AXI_BYTES);
  uint32_t mask = 0;
  for (int i = low; i <= high; ++i) mask |= 1u << i;
  return mask;
}

inline std::string legal_burst(const Burst& b) {
  if (b.size > 5) return "size wider than the bus";
  if (b.burst == 3) return "reserved burst type";
  if (b.burst == BURST_WRAP) {
    if (b.len != 1 && b.len != 3 && b.len != 7 && b.len != 15) return "WRAP length not 2, 4, 8 or 16";
    if (b.addr & (beat_bytes(b) - 1)) return "WRAP start not aligned to the size";
  }
  if (b.burst == BURST_FIXED && b.len > 15) return "FIXED longer than 16 beats";
  if (b.burst == BURST_INCR) {
    uint64_t first = b.addr & ~(beat_bytes(b) - 1);
    uint64_t last = first + uint64_t(beat_count(b)) * beat_bytes(b) - 1;
    if ((b.addr >> 12) != (last >> 12)) return "INCR crosses a 4 KB boundary";
  }
  return "";
}

inline std::string str(const Burst& b) {
  static const char* kinds[4] = {"FIXED", "INCR", "WRAP", "RSVD"};
  char text[120];
  snprintf(text, sizeof text, "id %u addr 0x%llx len %u size %u %s", b.id, (unsigned long long)b.addr, b.len, b.size,
           kinds[b.burst & 3]);
  return text;
}

// Initial content of the memory behind a die's manager port
inline uint8_t initial_axi_byte(int die, uint64_t addr) {
  return uint8_t(mix64((addr >> 3) * 2 + uint64_t(die) + 0x3c1ull) >> (8 * (addr & 7)));
}

// Byte image of one die's AXI memory
class AxiImage {
 public:
  int die = 0;
  std::map<uint64_t, Line> lines;

  uint8_t read(uint64_t addr) {
    return line(addr >> 6)[addr & 63];
  }
  void write(uint64_t addr, uint8_t value) { line(addr >> 6)[addr & 63] = value; }

 private:
  Line& line(uint64_t laddr) {
    auto found = lines.find(laddr);
    if (found != lines.end()) return found->second;
    Line fresh;
    for (int i = 0; i < 64; ++i) fresh[i] = initial_axi_byte(die, laddr * 64 + uint64_t(i));
    return lines[laddr] = fresh;
  }
};

// Error pages of a memory, one response code for every access to the page
struct ErrorPages {
  std::map<uint64_t, uint8_t> pages;
  uint8_t resp(uint64_t addr) const {
    auto found = pages.find(addr >> 12);
    return found == pages.end() ? uint8_t(RESP_OKAY) : found->second;
  }
};

// One transaction at a subordinate port
struct AxiTxn {
  bool write = false;
  Burst burst;
  std::vector<Beat> data;
  std::vector<uint32_t> strb;
  std::vector<Beat> expect;
  std::vector<uint32_t> lanes;
  uint8_t resp = RESP_OKAY;
  bool resp_either = false;
  int epoch = 0;
  uint64_t issued = 0, taken = 0;
  int beats_done = 0;
  bool w_done = false;
  std::vector<uint64_t> line_list;
};

// Reference of the memory behind one die, with the claims that keep transactions apart
class AxiRef {
 public:
  AxiImage image;
  ErrorPages errors;

  // Bytes an outstanding write will store, and how many writes still may store them
  std::map<uint64_t, uint8_t> pending;
  std::set<uint64_t> late;
  std::map<uint64_t, int> readers;
  std::set<uint64_t> writers;
  std::set<uint64_t> poisoned;
  std::set<uint64_t> ever_read;

  bool free_for(const std::vector<uint64_t>& lines, bool write) const {
    for (uint64_t l : lines) {
      if (poisoned.count(l) || writers.count(l)) return false;
      if (write && readers.count(l)) return false;
    }
    return true;
  }

  void claim(const AxiTxn& t) {
    for (uint64_t l : t.line_list) {
      if (t.write) writers.insert(l);
      else {
        ++readers[l];
        ever_read.insert(l);
      }
    }
  }

  void release(const AxiTxn& t) {
    for (uint64_t l : t.line_list) {
      if (t.write) writers.erase(l);
      else if (--readers[l] <= 0) readers.erase(l);
    }
  }

  // Lines whose content is unknown after a reset stay claimed for good
  void poison(const AxiTxn& t) {
    for (uint64_t l : t.line_list) poisoned.insert(l);
    if (!t.write) return;
    for (int beat = 0; beat < beat_count(t.burst); ++beat) {
      uint64_t base = beat_addr(t.burst, beat) & ~uint64_t(AXI_BYTES - 1);
      for (int i = 0; i < AXI_BYTES; ++i)
        if (t.strb[beat] >> i & 1) late.insert(base + uint64_t(i));
    }
  }
};

inline std::vector<uint64_t> burst_lines(const Burst& b) {
  std::set<uint64_t> lines;
  for (int beat = 0; beat < beat_count(b); ++beat) {
    uint64_t addr = beat_addr(b, beat);
    uint64_t aligned = addr & ~(beat_bytes(b) - 1);
    lines.insert(addr >> 6);
    lines.insert((aligned + beat_bytes(b) - 1) >> 6);
  }
  return std::vector<uint64_t>(lines.begin(), lines.end());
}

// Build the expected beats of a transaction from the reference, and apply a write to it
inline void prepare(AxiTxn& t, AxiRef& ref) {
  int beats = beat_count(t.burst);
  t.lanes.resize(size_t(beats));
  for (int beat = 0; beat < beats; ++beat) t.lanes[beat] = beat_lanes(t.burst, beat);
  t.line_list = burst_lines(t.burst);
  t.resp = ref.errors.resp(t.burst.addr);
  if (!t.write) {
    t.expect.assign(size_t(beats), Beat{});
    for (int beat = 0; beat < beats; ++beat) {
      uint64_t base = beat_addr(t.burst, beat) & ~uint64_t(AXI_BYTES - 1);
      for (int i = 0; i < AXI_BYTES; ++i)
        if (t.lanes[beat] >> i & 1) t.expect[beat][i] = ref.image.read(base + uint64_t(i));
    }
    return;
  }

  // A write to an error page stores nothing
  bool any = false;
  for (int beat = 0; beat < beats; ++beat) {
    uint64_t base = beat_addr(t.burst, beat) & ~uint64_t(AXI_BYTES - 1);
    for (int i = 0; i < AXI_BYTES; ++i)
      if (t.strb[beat] >> i & 1) {
        any = true;
        if (t.resp != RESP_OKAY) continue;
        ref.image.write(base + uint64_t(i), t.data[beat][i]);
        ref.pending[base + uint64_t(i)] = t.data[beat][i];
      }
  }

  // A burst with no strobe set may never reach the memory, so its error is not certain
  if (!any && t.resp != RESP_OKAY) t.resp_either = true;
}

// Manager agent that drives the subordinate port of one die
class AxiManager {
 public:
  int die = 0;
  std::string name;
  double aw_show = 1.0, w_show = 1.0, ar_show = 1.0, b_ready = 1.0, r_ready = 1.0;
  bool w_before_aw = false;
  std::deque<AxiTxn> aw_queue, ar_queue;
  std::map<int, std::deque<AxiTxn>> writes, reads;
  uint64_t w_beats = 0, r_beats = 0, b_count = 0, r_count = 0, aw_count = 0, ar_count = 0;
  uint64_t error_completions = 0;
  uint64_t first_w_beat = 0, last_w_beat = 0, first_r_beat = 0, last_r_beat = 0;

  size_t outstanding() const {
    size_t n = aw_queue.size() + ar_queue.size();
    for (auto& e : writes) n += e.second.size();
    for (auto& e : reads) n += e.second.size();
    return n;
  }
  size_t in_flight(int id) const {
    size_t n = 0;
    auto w = writes.find(id);
    if (w != writes.end()) n += w->second.size();
    auto r = reads.find(id);
    if (r != reads.end()) n += r->second.size();
    return n;
  }
  bool idle() const { return outstanding() == 0; }

  // Drop everything on a reset of this die; the caller poisons what may still land
  std::vector<AxiTxn> abandon() {
    std::vector<AxiTxn> lost;
    for (auto& t : aw_queue) lost.push_back(t);
    for (auto& t : ar_queue) lost.push_back(t);
    for (auto& e : writes)
      for (auto& t : e.second) lost.push_back(t);
    for (auto& e : reads)
      for (auto& t : e.second) lost.push_back(t);
    aw_queue.clear();
    ar_queue.clear();
    writes.clear();
    reads.clear();
    w_order_.clear();
    aw_shown_ = ar_shown_ = w_shown_ = false;
    return lost;
  }

  void drive(AxiPort& p, Rng& rng, uint64_t now) {
    // Address channels hold what they show
    if (!aw_shown_ && !aw_queue.empty() && rng.chance(aw_show)) aw_shown_ = true;
    p.aw.valid = aw_shown_;
    if (aw_shown_) set_addr(p.aw, aw_queue.front().burst);
    if (!ar_shown_ && !ar_queue.empty() && rng.chance(ar_show)) ar_shown_ = true;
    p.ar.valid = ar_shown_;
    if (ar_shown_) set_addr(p.ar, ar_queue.front().burst);

    // Write data in address order
    const AxiTxn* wt = nullptr;
    int beat = 0;
    if (!w_order_.empty()) {
      wt = w_order_.front().first;
      beat = w_order_.front().second;
    } else if (w_before_aw && !aw_queue.empty() && w_lead_ < beat_count(aw_queue.front().burst)) {
      wt = &aw_queue.front();
      beat = w_lead_;
    }
    if (!w_shown_ && wt && rng.chance(w_show)) w_shown_ = true;
    p.w.valid = w_shown_ && wt;
    if (p.w.valid) {
      p.w.data = wt->data[beat];
      p.w.strb = wt->strb[beat];
      p.w.last = beat == beat_count(wt->burst) - 1;
    }
    p.b.ready = rng.chance(b_ready);
    p.r.ready = rng.chance(r_ready);
    (void)now;
  }

  // Take the handshakes of this cycle and check the responses
  void sample(const AxiPort& p, Bench& b) {
    uint64_t now = b.now;
    if (p.aw.valid && p.aw.ready) {
      AxiTxn t = aw_queue.front();
      aw_queue.pop_front();
      t.taken = now;
      int lead = w_lead_;
      w_lead_ = 0;
      auto& q = writes[t.burst.id];
      q.push_back(t);
      ++aw_count;
      if (lead < beat_count(t.burst)) w_order_.push_back({&q.back(), lead});
      else q.back().w_done = true;
      aw_shown_ = false;
    }
    if (p.w.valid && p.w.ready) {
      ++w_beats;
      if (!first_w_beat) first_w_beat = now;
      last_w_beat = now;
      w_shown_ = false;
      if (!w_order_.empty()) {
        auto& head = w_order_.front();
        if (++head.second == beat_count(head.first->burst)) {
          head.first->w_done = true;
          w_order_.pop_front();
        }
      } else {
        ++w_lead_;
      }
    }
    if (p.ar.valid && p.ar.ready) {
      AxiTxn t = ar_queue.front();
      ar_queue.pop_front();
      t.taken = now;
      reads[t.burst.id].push_back(t);
      ++ar_count;
      ar_shown_ = false;
    }
    if (p.b.valid && p.b.ready) take_b(p.b, b);
    if (p.r.valid && p.r.ready) take_r(p.r, b);
    check_stable(p, b);
  }

  std::function<void(const AxiTxn&, bool ok)> completed;

 private:
  std::deque<std::pair<AxiTxn*, int>> w_order_;
  bool aw_shown_ = false, ar_shown_ = false, w_shown_ = false;
  int w_lead_ = 0;
  AxiB last_b_;
  AxiR last_r_;
  bool b_waiting_ = false, r_waiting_ = false;

  static void set_addr(AxiAddr& a, const Burst& b) {
    a.id = b.id;
    a.addr = b.addr;
    a.len = b.len;
    a.size = b.size;
    a.burst = b.burst;
  }

  void check_stable(const AxiPort& p, Bench& b) {
    if (b_waiting_ && (!p.b.valid || p.b.id != last_b_.id || p.b.resp != last_b_.resp))
      b.fail("%s s_axi B changed or dropped while waiting for bready", name.c_str());
    if (r_waiting_ && (!p.r.valid || p.r.id != last_r_.id || p.r.resp != last_r_.resp || p.r.last != last_r_.last ||
                       p.r.data != last_r_.data))
      b.fail("%s s_axi R changed or dropped while waiting for rready", name.c_str());
    b_waiting_ = p.b.valid && !p.b.ready;
    r_waiting_ = p.r.valid && !p.r.ready;
    last_b_ = p.b;
    last_r_ = p.r;
  }

  void take_b(const AxiB& bb, Bench& b) {
    ++b_count;
    auto found = writes.find(bb.id);
    if (found == writes.end() || found->second.empty()) {
      b.fail("%s s_axi B id %u with no write outstanding", name.c_str(), bb.id);
      return;
    }
    AxiTxn t = found->second.front();
    if (!t.w_done) {
      b.fail("%s s_axi B for %s before its last W beat", name.c_str(), str(t.burst).c_str());
      AxiTxn* head = &found->second.front();
      w_order_.erase(std::remove_if(w_order_.begin(), w_order_.end(), [head](const std::pair<AxiTxn*, int>& e) {
                       return e.first == head;
                     }),
                     w_order_.end());
    }
    found->second.pop_front();
    if (found->second.empty()) writes.erase(found);
    bool tolerant = b.tolerant(t.epoch);
    bool ok = bb.resp == t.resp || (t.resp_either && bb.resp == RESP_OKAY);
    if (!ok && tolerant && (bb.resp == RESP_SLVERR || bb.resp == RESP_OKAY)) ok = true;
    if (!ok)
      b.fail("%s s_axi B for write %s has BRESP %u, reference predicts %u", name.c_str(), str(t.burst).c_str(), bb.resp,
             t.resp);
    if (bb.resp != RESP_OKAY) ++error_completions;
    if (completed) completed(t, !tolerant);
  }

  void take_r(const AxiR& rr, Bench& b) {
    ++r_beats;
    if (!first_r_beat) first_r_beat = b.now;
    last_r_beat = b.now;
    auto found = reads.find(rr.id);
    if (found == reads.end() || found->second.empty()) {
      b.fail("%s s_axi R id %u with no read outstanding", name.c_str(), rr.id);
      return;
    }
    AxiTxn& t = found->second.front();
    int beat = t.beats_done++;
    bool final_beat = t.beats_done == beat_count(t.burst);
    bool tolerant = b.tolerant(t.epoch);
    if (rr.last != final_beat)
      b.fail("%s s_axi R beat %d of %s has RLAST %d", name.c_str(), beat, str(t.burst).c_str(), rr.last);
    bool resp_ok = rr.resp == t.resp || (tolerant && rr.resp == RESP_SLVERR);
    if (!resp_ok)
      b.fail("%s s_axi R beat %d of %s has RRESP %u, reference predicts %u", name.c_str(), beat, str(t.burst).c_str(),
             rr.resp, t.resp);
    if (rr.resp == RESP_OKAY) {
      for (int i = 0; i < AXI_BYTES; ++i)
        if ((t.lanes[beat] >> i & 1) && rr.data[i] != t.expect[beat][i]) {
          b.fail("%s s_axi R beat %d of %s: byte lane %d is 0x%02x, reference 0x%02x", name.c_str(), beat,
                 str(t.burst).c_str(), i, rr.data[i], t.expect[beat][i]);
          break;
        }
    } else if (beat == 0) {
      ++error_completions;
    }
    if (final_beat || rr.last) {
      AxiTxn done = t;
      found->second.pop_front();
      if (found->second.empty()) reads.erase(found);
      if (completed) completed(done, !tolerant);
    }
  }
};

// Memory on the manager port of one die: random latency, reordering across identifiers and backpressure
class AxiMemory {
 public:
  int die = 0;
  std::string name;
  double aw_ready = 1.0, w_ready = 1.0, ar_ready = 1.0, b_show = 1.0, r_show = 1.0;
  int lat_min = 2, lat_max = 30;
  bool interleave = true;
  AxiImage image;
  ErrorPages* errors = nullptr;
  AxiRef* ref = nullptr;
  uint64_t aw_count = 0, ar_count = 0, w_beats = 0, r_beats = 0;
  std::vector<Burst> issued_writes, issued_reads;
  bool keep_log = false;

  bool idle() const {
    return aw_.empty() && pending_b_.empty() && pending_r_.empty() && !b_shown_ && !r_shown_ && w_.empty();
  }

  // A reset of this die cancels what is outstanding here, as the interface specification asks of the agents
  void cancel() {
    aw_.clear();
    w_.clear();
    pending_b_.clear();
    pending_r_.clear();
    b_shown_ = r_shown_ = false;
    r_current_ = -1;
    aw_wait_ = ar_wait_ = w_wait_ = false;
  }

  void drive(AxiPort& p, Rng& rng, uint64_t now) {
    p.aw.ready = rng.chance(aw_ready);
    p.w.ready = rng.chance(w_ready);
    p.ar.ready = rng.chance(ar_ready);

    // Write responses, oldest per identifier, any identifier first
    if (!b_shown_) {
      std::vector<size_t> due;
      std::set<int> seen;
      for (size_t i = 0; i < pending_b_.size(); ++i) {
        if (seen.count(pending_b_[i].id)) continue;
        seen.insert(pending_b_[i].id);
        if (pending_b_[i].due <= now) due.push_back(i);
      }
      if (!due.empty() && rng.chance(b_show)) {
        size_t pick = due[rng.below(due.size())];
        b_.id = uint8_t(pending_b_[pick].id);
        b_.resp = pending_b_[pick].resp;
        pending_b_.erase(pending_b_.begin() + long(pick));
        b_shown_ = true;
      }
    }
    p.b.valid = b_shown_;
    if (b_shown_) {
      p.b.id = b_.id;
      p.b.resp = b_.resp;
    }

    // Read data, one burst per identifier at a time, interleaved across identifiers
    if (!r_shown_) {
      if (r_current_ < 0 || interleave) pick_read(rng, now);
      if (r_current_ >= 0 && rng.chance(r_show)) {
        PendingR& pr = pending_r_[size_t(r_current_)];
        r_.id = pr.burst.id;
        r_.resp = pr.resp;
        r_.last = pr.beat == beat_count(pr.burst) - 1;
        r_.data = Beat{};
        uint64_t base = beat_addr(pr.burst, pr.beat) & ~uint64_t(AXI_BYTES - 1);
        uint32_t lanes = beat_lanes(pr.burst, pr.beat);
        for (int i = 0; i < AXI_BYTES; ++i)
          r_.data[i] = (lanes >> i & 1) ? image.read(base + uint64_t(i)) : uint8_t(rng.bits());
        r_shown_ = true;
      }
    }
    p.r.valid = r_shown_;
    if (r_shown_) {
      p.r.id = r_.id;
      p.r.resp = r_.resp;
      p.r.last = r_.last;
      p.r.data = r_.data;
    }
  }

  void sample(const AxiPort& p, Bench& b) {
    uint64_t now = b.now;
    check_stable(p, b);
    if (p.aw.valid && p.aw.ready) {
      Burst bu = burst_of(p.aw);
      std::string why = legal_burst(bu);
      if (!why.empty()) b.fail("%s m_axi AW %s: %s", name.c_str(), str(bu).c_str(), why.c_str());
      aw_.push_back({bu, 0, false, RESP_OKAY});
      ++aw_count;
      if (keep_log) issued_writes.push_back(bu);
    }
    if (p.w.valid && p.w.ready) {
      ++w_beats;
      w_.push_back({p.w.data, p.w.strb, p.w.last});
    }

    // Apply write beats once their address is known
    while (!w_.empty()) {
      PendingW* head = nullptr;
      for (auto& a : aw_)
        if (!a.data_done) {
          head = &a;
          break;
        }
      if (!head) break;
      WBeat wb = w_.front();
      w_.pop_front();
      apply(*head, wb, b);
      if (head->data_done) {
        pending_b_.push_back({head->burst.id, head->resp, now + lat(b.rng)});
        aw_.erase(std::find_if(aw_.begin(), aw_.end(), [](const PendingW& x) { return x.data_done; }));
      }
    }
    if (p.ar.valid && p.ar.ready) {
      Burst bu = burst_of(p.ar);
      std::string why = legal_burst(bu);
      if (!why.empty()) b.fail("%s m_axi AR %s: %s", name.c_str(), str(bu).c_str(), why.c_str());
      if (ref)
        for (uint64_t l : burst_lines(bu))
          if (!ref->ever_read.count(l)) {
            b.fail("%s m_axi AR %s reads line 0x%llx that no subordinate read asked for", name.c_str(), str(bu).c_str(),
                   (unsigned long long)l);
            break;
          }
      pending_r_.push_back({bu, 0, errors ? errors->resp(bu.addr) : uint8_t(RESP_OKAY), now + lat(b.rng)});
      ++ar_count;
      if (keep_log) issued_reads.push_back(bu);
    }
    if (b_shown_ && p.b.ready) b_shown_ = false;
    if (r_shown_ && p.r.ready) {
      ++r_beats;
      r_shown_ = false;
      PendingR& pr = pending_r_[size_t(r_current_)];
      if (++pr.beat == beat_count(pr.burst)) {
        pending_r_.erase(pending_r_.begin() + r_current_);
        r_current_ = -1;
      }
    }
  }

 private:
  struct PendingW {
    Burst burst;
    int beat;
    bool data_done;
    uint8_t resp;
  };
  struct WBeat {
    Beat data;
    uint32_t strb;
    bool last;
  };
  struct PendingB {
    int id;
    uint8_t resp;
    uint64_t due;
  };
  struct PendingR {
    Burst burst;
    int beat;
    uint8_t resp;
    uint64_t due;
  };
  std::deque<PendingW> aw_;
  std::deque<WBeat> w_;
  std::vector<PendingB> pending_b_;
  std::vector<PendingR> pending_r_;
  AxiB b_;
  AxiR r_;
  bool b_shown_ = false, r_shown_ = false;
  int r_current_ = -1;
  bool aw_wait_ = false, ar_wait_ = false, w_wait_ = false;
  AxiAddr last_aw_, last_ar_;
  AxiW last_w_;

  int lat(Rng& rng) const { return lat_min + int(rng.below(uint64_t(lat_max - lat_min + 1))); }

  static Burst burst_of(const AxiAddr& a) {
    Burst b;
    b.id = a.id;
    b.addr = a.addr;
    b.len = a.len;
    b.size = a.size;
    b.burst = a.burst;
    return b;
  }

  static bool same_addr(const AxiAddr& a, const AxiAddr& b) {
    return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst;
  }

  void check_stable(const AxiPort& p, Bench& b) {
    if (aw_wait_ && (!p.aw.valid || !same_addr(p.aw, last_aw_)))
      b.fail("%s m_axi AW changed or dropped while waiting for awready", name.c_str());
    if (ar_wait_ && (!p.ar.valid || !same_addr(p.ar, last_ar_)))
      b.fail("%s m_axi AR changed or dropped while waiting for arready", name.c_str());
    if (w_wait_ && (!p.w.valid || p.w.data != last_w_.data || p.w.strb != last_w_.strb || p.w.last != last_w_.last))
      b.fail("%s m_axi W changed or dropped while waiting for wready", name.c_str());
    aw_wait_ = p.aw.valid && !p.aw.ready;
    ar_wait_ = p.ar.valid && !p.ar.ready;
    w_wait_ = p.w.valid && !p.w.ready;
    last_aw_ = p.aw;
    last_ar_ = p.ar;
    last_w_ = p.w;
  }

  void pick_read(Rng& rng, uint64_t now) {
    std::vector<int> due;
    std::set<int> seen;
    for (size_t i = 0; i < pending_r_.size(); ++i) {
      int id = pending_r_[i].burst.id;
      if (seen.count(id)) continue;
      seen.insert(id);
      if (pending_r_[i].due <= now) due.push_back(int(i));
    }
    if (r_current_ >= 0 && pending_r_[size_t(r_current_)].beat > 0 && !rng.chance(0.3)) return;
    if (!due.empty()) r_current_ = due[rng.below(due.size())];
  }

  void apply(PendingW& w, const WBeat& wb, Bench& b) {
    int beat = w.beat++;
    bool final_beat = w.beat == beat_count(w.burst);
    if (wb.last != final_beat)
      b.fail("%s m_axi W beat %d of %s has WLAST %d", name.c_str(), beat, str(w.burst).c_str(), wb.last);
    uint32_t lanes = beat_lanes(w.burst, beat);
    if (wb.strb & ~lanes)
      b.fail("%s m_axi W beat %d of %s strobes lanes 0x%08x outside its lanes 0x%08x", name.c_str(), beat,
             str(w.burst).c_str(), wb.strb, lanes);
    uint8_t resp = errors ? errors->resp(w.burst.addr) : uint8_t(RESP_OKAY);
    w.resp = resp;
    uint64_t base = beat_addr(w.burst, beat) & ~uint64_t(AXI_BYTES - 1);
    int reported = 0;
    for (int i = 0; i < AXI_BYTES; ++i) {
      if (!(wb.strb >> i & 1)) continue;
      uint64_t addr = base + uint64_t(i);
      if (ref) {
        auto found = ref->pending.find(addr);
        bool late = ref->late.count(addr) != 0;
        if (found == ref->pending.end() && !late && resp == RESP_OKAY) {
          if (reported++ == 0)
            b.fail("%s m_axi W beat %d of %s writes byte 0x%llx that no subordinate write asked for", name.c_str(),
                   beat, str(w.burst).c_str(), (unsigned long long)addr);
        } else if (found != ref->pending.end()) {
          if (found->second != wb.data[i] && reported++ == 0)
            b.fail("%s m_axi W beat %d of %s writes 0x%02x to byte 0x%llx, the subordinate write gave 0x%02x",
                   name.c_str(), beat, str(w.burst).c_str(), wb.data[i], (unsigned long long)addr, found->second);
          ref->pending.erase(found);
        }
      }
      if (resp == RESP_OKAY) image.write(addr, wb.data[i]);
    }
    if (final_beat || wb.last) w.data_done = true;
  }
};

// AXI traffic both ways: the manager on each die's subordinate port reaches the memory of the other die
class AxiUnit : public BenchUnit {
 public:
  Bench& b;
  AxiManager manager[2];
  AxiMemory memory[2];
  AxiRef ref[2];  // by the die that holds the memory
  uint64_t completed_txns = 0, checked_txns = 0;

  explicit AxiUnit(Bench& bench) : b(bench) {
    for (int d = 0; d < 2; ++d) {
      manager[d].die = memory[d].die = ref[d].image.die = memory[d].image.die = d;
      manager[d].name = d ? "home" : "host";
      memory[d].name = d ? "home" : "host";
      memory[d].errors = &ref[d].errors;
      memory[d].ref = &ref[d];
      manager[d].completed = [this, d](const AxiTxn& t, bool strict) { complete(1 - d, t, strict); };
    }
    b.units.push_back(this);
  }
  ~AxiUnit() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  // Queue a transaction from a die to the memory of the other die; false when its lines are busy
  bool issue(int die, AxiTxn t) {
    AxiRef& r = ref[1 - die];
    t.line_list = burst_lines(t.burst);
    if (!r.free_for(t.line_list, t.write)) return false;
    t.epoch = b.epoch;
    t.issued = b.now;
    prepare(t, r);
    r.claim(t);
    if (t.write) manager[die].aw_queue.push_back(t);
    else manager[die].ar_queue.push_back(t);
    return true;
  }

  bool idle() const override {
    for (int d = 0; d < 2; ++d)
      if (!manager[d].idle() || !memory[d].idle()) return false;
    return true;
  }

  void drive(DieIo io[2], uint64_t now) override {
    for (int d = 0; d < 2; ++d) {
      if (b.rst[d]) {
        io[d].s_axi = AxiPort{};
        io[d].m_axi = AxiPort{};
        continue;
      }
      manager[d].drive(io[d].s_axi, b.rng, now);
      memory[d].drive(io[d].m_axi, b.rng, now);
    }
  }

  void sample(DieIo io[2], uint64_t now) override {
    for (int d = 0; d < 2; ++d) {
      if (b.rst[d]) {
        if (now > 0) quiet_in_reset(d, io[d]);
        continue;
      }
      manager[d].sample(io[d].s_axi, b);
      memory[d].sample(io[d].m_axi, b);
    }
  }

  // A reset of a die ends its manager's transactions and what its memory holds outstanding
  void die_reset(int die) override {
    for (AxiTxn& t : manager[die].abandon()) {
      ref[1 - die].poison(t);
      ref[1 - die].release(t);
    }
    memory[die].cancel();
  }

  void check_end() override {
    for (int d = 0; d < 2; ++d) {
      int diffs = 0;
      for (auto& entry : ref[d].image.lines) {
        if (ref[d].poisoned.count(entry.first)) continue;
        for (int i = 0; i < 64; ++i) {
          uint64_t addr = entry.first * 64 + uint64_t(i);
          if (memory[d].image.read(addr) != entry.second[i]) {
            if (diffs++ < 3)
              b.fail("%s AXI memory byte 0x%llx holds 0x%02x, reference 0x%02x", d ? "home" : "host",
                     (unsigned long long)addr, memory[d].image.read(addr), entry.second[i]);
            break;
          }
        }
      }
      for (auto& entry : ref[d].pending)
        if (!ref[d].poisoned.count(entry.first >> 6) && !ref[d].late.count(entry.first)) {
          b.fail("%s AXI memory byte 0x%llx was never written", d ? "home" : "host", (unsigned long long)entry.first);
          break;
        }
    }
  }

 private:
  int quiet_reports_ = 0;

  void complete(int target, const AxiTxn& t, bool strict) {
    AxiRef& r = ref[target];
    ++completed_txns;
    if (!strict) {
      r.poison(t);
    } else {
      ++checked_txns;

      // Every byte of a completed write has reached the memory
      if (t.write && t.resp == RESP_OKAY)
        for (uint64_t l : t.line_list)
          for (int i = 0; i < 64; ++i)
            if (r.pending.count(l * 64 + uint64_t(i))) {
              b.fail("s_axi B for write %s before byte 0x%llx reached the memory", str(t.burst).c_str(),
                     (unsigned long long)(l * 64 + uint64_t(i)));
              r.pending.erase(l * 64 + uint64_t(i));
            }
    }
    r.release(t);
  }

  void quiet_in_reset(int d, const DieIo& p) {
    bool busy = p.s_axi.aw.ready || p.s_axi.w.ready || p.s_axi.ar.ready || p.s_axi.b.valid || p.s_axi.r.valid ||
                p.m_axi.aw.valid || p.m_axi.w.valid || p.m_axi.ar.valid || p.m_axi.b.ready || p.m_axi.r.ready;
    if (busy && quiet_reports_++ < 3) b.fail("%s in reset drives an AXI ready or valid high", d ? "home" : "host");
  }
};

}  // namespace qd
