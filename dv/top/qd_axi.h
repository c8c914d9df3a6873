// AXI4 agents, memory model and reference

#pragma once

#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "qd_bench.h"

namespace qd {

// Burst arithmetic of the AXI4 rules
struct Burst {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 5;
  uint8_t burst = BURST_INCR;
  uint8_t lock = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
  uint8_t qos = 0;
  uint8_t region = 0;
};

inline bool same_burst(const Burst& a, const Burst& b) {
  return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst &&
         a.lock == b.lock && a.cache == b.cache && a.prot == b.prot && a.qos == b.qos && a.region == b.region;
}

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

// Byte lanes a beat touches, as a strobe mask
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

// Why the subordinate port does not support a burst, empty when it does
inline std::string unsupported(const Burst& b) {
  if (b.size > 5) return "size wider than the bus";
  if (b.burst == 3) return "reserved burst type";
  if (b.burst == BURST_WRAP) {
    if (b.len != 1 && b.len != 3 && b.len != 7 && b.len != 15) return "WRAP length not 2, 4, 8 or 16";
    if (b.addr & (beat_bytes(b) - 1)) return "WRAP start not aligned to the size";
  }
  if (b.burst == BURST_INCR) {
    uint64_t first = b.addr & ~(beat_bytes(b) - 1);
    uint64_t last = first + uint64_t(beat_count(b)) * beat_bytes(b) - 1;
    if ((b.addr >> 12) != (last >> 12)) return "INCR crosses a 4 KB boundary";
  }
  return "";
}

inline std::string str(const Burst& b) {
  static const char* kinds[4] = {"FIXED", "INCR", "WRAP", "RSVD"};
  char text[200];
  snprintf(text, sizeof text, "id %u addr 0x%llx len %u size %u %s lock %u cache 0x%x prot %u qos %u region %u", b.id,
           (unsigned long long)b.addr, b.len, b.size, kinds[b.burst & 3], b.lock, b.cache, b.prot, b.qos, b.region);
  return text;
}

// Beats that one line request carries: a run of beats in one line, or up to 64 bytes of FIXED beats
inline int fixed_beats_per_line(const Burst& b) { return b.size <= 6 ? 64 >> b.size : 1; }

inline std::vector<int> run_starts(const Burst& b) {
  std::vector<int> starts;
  for (int beat = 0; beat < beat_count(b); ++beat) {
    bool start = beat == 0;
    if (b.burst == BURST_FIXED) start = beat % fixed_beats_per_line(b) == 0;
    else if (beat > 0) start = (beat_addr(b, beat) >> 6) != (beat_addr(b, beat - 1) >> 6);
    if (start) starts.push_back(beat);
  }
  return starts;
}

// Transaction at the far manager port for the beats first to first + count - 1 of a burst. A WRAP burst split over
// lines goes as INCR parts, since the beats inside one line never wrap
inline Burst far_burst(const Burst& b, int first, int count) {
  Burst f = b;
  f.addr = beat_addr(b, first);
  f.len = uint8_t(count - 1);
  if (b.burst == BURST_WRAP && count != beat_count(b)) f.burst = BURST_INCR;
  return f;
}

// Lowest and highest byte a burst touches
struct ByteRange {
  uint64_t first = 0, last = 0;
  bool overlaps(const ByteRange& r) const { return first <= r.last && r.first <= last; }
  bool operator==(const ByteRange& r) const { return first == r.first && last == r.last; }
};

inline ByteRange burst_range(const Burst& b) {
  ByteRange r{~0ull, 0};
  for (int beat = 0; beat < beat_count(b); ++beat) {
    uint64_t addr = beat_addr(b, beat);
    uint64_t end = (addr & ~(beat_bytes(b) - 1)) + beat_bytes(b) - 1;
    r.first = std::min(r.first, addr);
    r.last = std::max(r.last, end);
  }
  return r;
}

// Initial content of the memory behind a die's manager port
inline uint8_t initial_axi_byte(int die, uint64_t addr) {
  return uint8_t(mix64((addr >> 3) * 2 + uint64_t(die) + 0x3c1ull) >> (8 * (addr & 7)));
}

// Byte image of one die's AXI memory. A byte of a counter page goes up by one each time a beat reads it, as a
// device register would, so a byte read twice or a beat lost shows in the data
class AxiImage {
 public:
  int die = 0;
  std::map<uint64_t, Line> lines;
  std::set<uint64_t> counter_pages;

  uint8_t read(uint64_t addr) { return line(addr >> 6)[addr & 63]; }
  void write(uint64_t addr, uint8_t value) { line(addr >> 6)[addr & 63] = value; }
  Line& line(uint64_t laddr) {
    auto found = lines.find(laddr);
    if (found != lines.end()) return found->second;
    Line fresh;
    for (int i = 0; i < 64; ++i) fresh[i] = initial_axi_byte(die, laddr * 64 + uint64_t(i));
    return lines[laddr] = fresh;
  }

  // Read the aligned 32 bytes that hold a beat
  Beat read_beat(const Burst& b, int beat) {
    uint64_t base = beat_addr(b, beat) & ~uint64_t(AXI_BYTES - 1);
    Beat data;
    for (int i = 0; i < AXI_BYTES; ++i) data[size_t(i)] = read(base + uint64_t(i));
    if (counter_pages.count(base >> 12)) {
      uint32_t lanes = beat_lanes(b, beat);
      for (int i = 0; i < AXI_BYTES; ++i)
        if (lanes >> i & 1) write(base + uint64_t(i), uint8_t(data[size_t(i)] + 1));
    }
    return data;
  }

  // Write the strobed lanes of a beat
  void write_beat(const Burst& b, int beat, const Beat& data, uint32_t strb) {
    uint64_t base = beat_addr(b, beat) & ~uint64_t(AXI_BYTES - 1);
    for (int i = 0; i < AXI_BYTES; ++i)
      if (strb >> i & 1) write(base + uint64_t(i), data[size_t(i)]);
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

// Exclusive monitor of a memory, one reservation an ID. An exclusive write succeeds when its ID holds a reservation
// of exactly its bytes, and any performed write ends the reservations it overlaps. It can be told to fail exclusive
// reads (answered OKAY, nothing reserved) or writes (answered OKAY, not performed)
struct ExclusiveMonitor {
  std::map<int, ByteRange> held;
  int fail_reads = 0, fail_writes = 0;

  bool read(int id, const ByteRange& r) {
    if (fail_reads > 0) {
      --fail_reads;
      held.erase(id);
      return false;
    }
    held[id] = r;
    return true;
  }

  bool write(int id, const ByteRange& r) {
    auto found = held.find(id);
    bool ok = found != held.end() && found->second == r;
    if (fail_writes > 0) {
      --fail_writes;
      ok = false;
    }
    held.erase(id);
    if (ok) written(r);
    return ok;
  }

  void written(const ByteRange& r) {
    for (auto it = held.begin(); it != held.end();)
      it = it->second.overlaps(r) ? held.erase(it) : std::next(it);
  }
};

// One transaction as the manager port of the far die must issue it, with its W beats. WDATA is given on the lanes
// each beat touches (lanes), zero where the strobe is clear
struct LineReq {
  bool write = false;
  Burst far;
  uint64_t laddr = 0;
  std::vector<Beat> data;
  std::vector<uint32_t> strb, lanes;
  int epoch = 0;
};

// One transaction at a subordinate port
struct AxiTxn {
  bool write = false;
  Burst burst;
  std::string unsupported;
  std::vector<Beat> data;
  std::vector<uint32_t> strb;
  std::vector<Beat> expect;
  std::vector<int> run_length;  // beats that must stay consecutive at s_axi_r, at the first of them, zero elsewhere
  uint8_t resp = RESP_OKAY;
  bool exclusive = false;  // passes through as one exclusive transaction
  bool refused = false;  // exclusive and larger than a line, so answered OKAY
  int epoch = 0;
  uint64_t issued = 0, taken = 0;
  int beats_done = 0;
  int last_run = 0;  // first beat of the last read-data message
  bool error_run = false;  // the SLVERR beats that end a burst have started
  bool w_done = false;
  bool before_reset = false;  // taken before a link reset known to have happened
  uint64_t generation = 0;
  std::vector<uint64_t> line_list;
  std::vector<LineReq> requests;
};

// Reference of the memory behind one die, with the claims that keep transactions apart
class AxiRef {
 public:
  AxiImage image;
  ErrorPages errors;
  ExclusiveMonitor monitor;
  std::deque<LineReq> expect_reads, expect_writes;
  std::map<uint64_t, int> readers;
  std::set<uint64_t> writers;
  std::set<uint64_t> poisoned;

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
      else ++readers[l];
    }
  }

  void release(const AxiTxn& t) {
    for (uint64_t l : t.line_list) {
      if (t.write) writers.erase(l);
      else if (--readers[l] <= 0) readers.erase(l);
    }
  }

  // Lines a write may or may not have changed stay claimed for good
  void poison(const AxiTxn& t) {
    if (t.write)
      for (uint64_t l : t.line_list) poisoned.insert(l);
  }
};

inline std::vector<uint64_t> burst_lines(const Burst& b) {
  std::set<uint64_t> lines;
  if (!unsupported(b).empty()) return {};
  for (int beat = 0; beat < beat_count(b); ++beat) lines.insert(beat_addr(b, beat) >> 6);
  return std::vector<uint64_t>(lines.begin(), lines.end());
}

// Build the expected beats, far transactions and response of a transaction, and apply it to the reference
inline void prepare(AxiTxn& t, AxiRef& ref) {
  int beats = beat_count(t.burst);
  t.unsupported = unsupported(t.burst);
  t.line_list = burst_lines(t.burst);
  t.run_length.assign(size_t(beats), 0);
  t.expect.assign(size_t(beats), Beat{});
  t.requests.clear();
  if (!t.unsupported.empty()) {
    t.resp = RESP_SLVERR;
    return;
  }
  std::vector<int> starts = run_starts(t.burst);
  t.exclusive = t.burst.lock && starts.size() == 1;
  t.refused = t.burst.lock && starts.size() > 1;

  // One far transaction for each line request, with the original size, type and attributes. Its R beats come back
  // two to a message, so each pair stays together at s_axi_r
  for (size_t r = 0; r < starts.size(); ++r) {
    int first = starts[r];
    int end = r + 1 < starts.size() ? starts[r + 1] : beats;
    for (int beat = first; beat < end; beat += 2) {
      t.run_length[size_t(beat)] = std::min(2, end - beat);
      t.last_run = beat;
    }
    LineReq req;
    req.write = t.write;
    req.laddr = beat_addr(t.burst, first) >> 6;
    req.far = far_burst(t.burst, first, end - first);
    if (t.refused) req.far.lock = 0;
    if (t.write)
      for (int beat = first; beat < end; ++beat) {
        uint32_t lanes = beat_lanes(t.burst, beat);
        uint32_t strb = t.strb[size_t(beat)] & lanes;
        Beat data{};
        for (int i = 0; i < AXI_BYTES; ++i)
          if (strb >> i & 1) data[size_t(i)] = t.data[size_t(beat)][size_t(i)];
        req.data.push_back(data);
        req.strb.push_back(strb);
        req.lanes.push_back(lanes);
      }
    if (!(t.refused && t.write)) t.requests.push_back(req);
  }

  // Response: OKAY for a refused exclusive write, which sends nothing, else the page's error, else the exclusive
  // outcome, else OKAY
  ByteRange range = burst_range(t.burst);
  t.resp = t.refused && t.write ? uint8_t(RESP_OKAY) : ref.errors.resp(t.burst.addr);
  bool performed = t.resp == RESP_OKAY && !(t.refused && t.write);
  if (t.resp == RESP_OKAY && t.exclusive) {
    bool ok = t.write ? ref.monitor.write(t.burst.id, range) : ref.monitor.read(t.burst.id, range);
    t.resp = ok ? RESP_EXOKAY : RESP_OKAY;
    performed = ok || !t.write;
  }
  if (!t.write) {
    for (int beat = 0; beat < beats; ++beat) t.expect[size_t(beat)] = ref.image.read_beat(t.burst, beat);
    return;
  }

  // Apply the beats in order, so that a later beat to the same byte wins
  if (!performed) return;
  if (!t.exclusive) ref.monitor.written(range);
  for (int beat = 0; beat < beats; ++beat)
    ref.image.write_beat(t.burst, beat, t.data[size_t(beat)], t.strb[size_t(beat)] & beat_lanes(t.burst, beat));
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
  size_t open_reads = 0, open_writes = 0, peak_reads = 0, peak_writes = 0;
  std::function<void(const AxiTxn&, bool strict)> completed;
  std::function<void(const AxiTxn&)> address_taken;

  size_t outstanding() const { return aw_queue.size() + ar_queue.size() + open_reads + open_writes; }

  // An exclusive burst of this ID is queued or open
  bool exclusive_open(int id) const {
    for (const auto* queue : {&aw_queue, &ar_queue})
      for (const AxiTxn& t : *queue)
        if (t.burst.lock && t.burst.id == id) return true;
    for (const auto* open : {&writes, &reads}) {
      auto found = open->find(id);
      if (found == open->end()) continue;
      for (const AxiTxn& t : found->second)
        if (t.burst.lock) return true;
    }
    return false;
  }
  bool idle() const { return outstanding() == 0; }

  // Drop everything on a reset of this die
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
    open_reads = open_writes = 0;
    ++generation_;
    aw_shown_ = ar_shown_ = w_shown_ = false;
    w_lead_ = 0;
    run_left_ = 0;
    b_waiting_ = r_waiting_ = false;
    return lost;
  }

  void drive(AxiPort& p, Rng& rng) {
    // Address channels hold what they show
    if (!aw_shown_ && !aw_queue.empty() && rng.chance(aw_show)) aw_shown_ = true;
    p.aw.valid = aw_shown_;
    if (aw_shown_) set_addr(p.aw, aw_queue.front().burst);
    if (!ar_shown_ && !ar_queue.empty() && rng.chance(ar_show)) ar_shown_ = true;
    p.ar.valid = ar_shown_;
    if (ar_shown_) set_addr(p.ar, ar_queue.front().burst);

    // Write data in address order, WLAST on the last beat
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
      p.w.data = wt->data[size_t(beat)];
      p.w.strb = wt->strb[size_t(beat)];
      p.w.last = beat == beat_count(wt->burst) - 1;
    }
    p.b.ready = rng.chance(b_ready);
    p.r.ready = rng.chance(r_ready);
  }

  // Take the handshakes of this cycle and check the responses
  void sample(const AxiPort& p, Bench& b) {
    uint64_t now = b.now;
    check_stable(p, b);
    follow_window(b);

    // Responses first, so that a burst answered in this cycle counts as answered
    if (p.b.valid && p.b.ready) take_b(p.b, b);
    if (p.r.valid && p.r.ready) take_r(p.r, b);
    if (p.aw.valid && p.aw.ready) {
      AxiTxn t = aw_queue.front();
      aw_queue.pop_front();
      t.taken = now;
      t.epoch = b.epoch;
      t.generation = generation_;
      check_reopen_aw(t, b);
      int lead = w_lead_;
      w_lead_ = 0;
      auto& q = writes[t.burst.id];
      q.push_back(t);
      ++aw_count;
      ++open_writes;
      peak_writes = std::max(peak_writes, open_writes);
      if (lead < beat_count(t.burst)) w_order_.push_back({&q.back(), lead});
      else q.back().w_done = true;
      aw_shown_ = false;
      if (address_taken) address_taken(t);
    }
    if (p.w.valid && p.w.ready) {
      ++w_beats;
      w_shown_ = false;
      if (!w_order_.empty()) {
        auto& head = w_order_.front();
        if (++head.second == beat_count(head.first->burst)) {
          head.first->w_done = true;
          w_order_.pop_front();
        }
      } else {
        ++w_lead_;
        if (early_w_reports_++ < 3) b.fail("%s s_axi took a W beat before the AW of its burst", name.c_str());
      }
    }
    if (p.ar.valid && p.ar.ready) {
      AxiTxn t = ar_queue.front();
      ar_queue.pop_front();
      t.taken = now;
      t.epoch = b.epoch;
      t.generation = generation_;
      check_reopen_ar(t, b);
      reads[t.burst.id].push_back(t);
      ++ar_count;
      ++open_reads;
      peak_reads = std::max(peak_reads, open_reads);

      // Count the reads still open
      size_t counted = 0;
      for (auto& entry : reads)
        for (const AxiTxn& r : entry.second)
          if (read_open(r)) ++counted;
      if (counted > 64 && limit_reports_++ < 3)
        b.fail("%s s_axi took AR %s with %zu read bursts open", name.c_str(), str(t.burst).c_str(), counted);
      ar_shown_ = false;
      if (address_taken) address_taken(t);
    }
  }

 private:
  std::deque<std::pair<AxiTxn*, int>> w_order_;
  bool aw_shown_ = false, ar_shown_ = false, w_shown_ = false;
  int w_lead_ = 0;
  AxiB last_b_;
  AxiR last_r_;
  bool b_waiting_ = false, r_waiting_ = false;
  int run_left_ = 0, run_id_ = -1;

  // A link reset cuts the reads of one generation per ID, and the first cut starts the next generation
  uint64_t generation_ = 0;
  struct Cut {
    uint64_t generation, cycle, taken;
  };
  std::map<int, Cut> cut_reads_;

  bool window_seen_ = false, reset_pending_ = false;
  uint64_t window_start_ = 0;
  int limit_reports_ = 0, early_w_reports_ = 0;
  int ar_reopen_reports_ = 0, aw_reopen_reports_ = 0;

  // A read is open until the first beat of its last line, or the first of the SLVERR beats that end it, is taken
  static bool read_open(const AxiTxn& t) { return t.beats_done <= t.last_run && !t.error_run; }

  // Note where a link reset window starts. Bursts taken before it are marked once the reset is known to have
  // happened, from a cut of a burst taken since the last link reset or from the link coming back
  void follow_window(const Bench& b) {
    if (b.window_open && !window_seen_) {
      window_start_ = b.now;
      reset_pending_ = true;
    }
    if (!b.window_open && reset_pending_) mark_before_reset();
    window_seen_ = b.window_open;
  }

  void mark_before_reset() {
    reset_pending_ = false;
    for (auto& entry : reads)
      for (AxiTxn& t : entry.second)
        if (t.taken < window_start_) t.before_reset = true;
    for (auto& entry : writes)
      for (AxiTxn& t : entry.second)
        if (t.taken < window_start_) t.before_reset = true;
  }

  // Mark the reads of the generation that a cut ends. AR stays closed from the link reset until the cut read's first
  // SLVERR beat, so none of them was taken after the reset
  void read_cut(const AxiTxn& t, const Bench& b) {
    if (reset_pending_ && t.epoch == b.epoch) mark_before_reset();
    if (t.generation != generation_) return;
    for (auto& entry : reads)
      for (AxiTxn& r : entry.second)
        if (r.generation == generation_) r.before_reset = true;
    ++generation_;
  }

  // Check AR against the reads taken before a link reset
  void check_reopen_ar(const AxiTxn& t, Bench& b) {
    const AxiTxn* oldest = nullptr;
    size_t open = 0;
    for (auto& entry : reads)
      for (const AxiTxn& r : entry.second)
        if (r.before_reset && read_open(r)) {
          ++open;
          if (!oldest || r.taken < oldest->taken) oldest = &r;
        }
    if (oldest && ar_reopen_reports_++ < 3)
      b.fail("%s s_axi took AR %s after a link reset while %zu read bursts taken before it are open, the oldest %s "
             "taken at cycle %llu",
             name.c_str(), str(t.burst).c_str(), open, str(oldest->burst).c_str(), (unsigned long long)oldest->taken);
  }

  // Check AW against the writes taken before a link reset. Such a write is open until its B is queued inside the
  // bridge, which the port does not show, so only a write still waiting for W beats is certainly open
  void check_reopen_aw(const AxiTxn& t, Bench& b) {
    const AxiTxn* oldest = nullptr;
    size_t open = 0;
    for (auto& entry : writes)
      for (const AxiTxn& w : entry.second)
        if (w.before_reset && !w.w_done) {
          ++open;
          if (!oldest || w.taken < oldest->taken) oldest = &w;
        }
    if (oldest && aw_reopen_reports_++ < 3)
      b.fail("%s s_axi took AW %s after a link reset while %zu write bursts taken before it wait for W beats, the "
             "oldest %s taken at cycle %llu",
             name.c_str(), str(t.burst).c_str(), open, str(oldest->burst).c_str(), (unsigned long long)oldest->taken);
  }

  bool was_cut(const std::map<int, Cut>& cuts, const AxiTxn& t) const {
    auto found = cuts.find(t.burst.id);
    return found != cuts.end() && found->second.generation == t.generation;
  }

  std::string cut_text(const std::map<int, Cut>& cuts, const AxiTxn& t) const {
    const Cut& c = cuts.at(t.burst.id);
    char text[200];
    snprintf(text, sizeof text, " (this burst taken at cycle %llu, the SLVERR at cycle %llu ended one taken at %llu)",
             (unsigned long long)t.taken, (unsigned long long)c.cycle, (unsigned long long)c.taken);
    return text;
  }

  static void set_addr(AxiAddr& a, const Burst& b) {
    a.id = b.id;
    a.addr = b.addr;
    a.len = b.len;
    a.size = b.size;
    a.burst = b.burst;
    a.lock = b.lock;
    a.cache = b.cache;
    a.prot = b.prot;
    a.qos = b.qos;
    a.region = b.region;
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
      w_order_.erase(std::remove_if(w_order_.begin(), w_order_.end(),
                                    [head](const std::pair<AxiTxn*, int>& e) { return e.first == head; }),
                     w_order_.end());
    }
    found->second.pop_front();
    if (found->second.empty()) writes.erase(found);
    --open_writes;
    bool tolerant = b.tolerant(t.epoch);

    // A link reset answers the writes it ends with SLVERR, but an exclusive write the bridge refuses still gets OKAY.
    // A write taken after it may already be open when the older B leaves, so the order of normal and SLVERR answers of
    // one ID is not checked for writes
    bool ok = bb.resp == t.resp;
    if (tolerant && !ok && bb.resp == RESP_SLVERR && !t.refused) {
      if (reset_pending_ && t.epoch == b.epoch) mark_before_reset();
      ok = true;
    }
    if (!ok)
      b.fail("%s s_axi B for write %s%s has BRESP %u, reference predicts %u", name.c_str(), str(t.burst).c_str(),
             t.unsupported.empty() ? "" : (" (" + t.unsupported + ")").c_str(), bb.resp, t.resp);
    if (bb.resp != RESP_OKAY) ++error_completions;
    if (completed) completed(t, !tolerant && bb.resp == t.resp);
  }

  void take_r(const AxiR& rr, Bench& b) {
    ++r_beats;
    auto found = reads.find(rr.id);
    if (found == reads.end() || found->second.empty()) {
      b.fail("%s s_axi R id %u with no read outstanding", name.c_str(), rr.id);
      return;
    }
    AxiTxn& t = found->second.front();
    int beat = t.beats_done++;
    bool final_beat = t.beats_done == beat_count(t.burst);
    bool tolerant = b.tolerant(t.epoch);
    std::string what = "beat " + std::to_string(beat) + " of " + str(t.burst) +
                       (t.unsupported.empty() ? "" : " (" + t.unsupported + ")");
    if (rr.last != final_beat) b.fail("%s s_axi R %s has RLAST %d", name.c_str(), what.c_str(), rr.last);

    // The two beats of one read-data message are consecutive
    if (run_left_ > 0 && rr.id != run_id_ && !tolerant)
      b.fail("%s s_axi R %s cuts into a pair of beats of ID %d", name.c_str(), what.c_str(), run_id_);
    if (run_left_ == 0 || rr.id != run_id_) {
      run_left_ = t.run_length[size_t(beat)];
      run_id_ = rr.id;
    }
    if (run_left_ > 0) --run_left_;

    // Data and response, with the cut a link reset makes: SLVERR and zero data
    bool cut = tolerant && t.unsupported.empty() && rr.resp == RESP_SLVERR && rr.data == Beat{};
    if (cut || !t.unsupported.empty()) t.error_run = true;
    if (cut) {
      if (!was_cut(cut_reads_, t)) cut_reads_[rr.id] = Cut{t.generation, b.now, t.taken};
      read_cut(t, b);
    } else if (tolerant && was_cut(cut_reads_, t) && t.unsupported.empty()) {
      b.fail("%s s_axi R %s answered normally after an SLVERR of the same ID ended by a link reset%s", name.c_str(),
             what.c_str(), cut_text(cut_reads_, t).c_str());
    } else if (rr.resp != t.resp) {
      b.fail("%s s_axi R %s has RRESP %u, reference predicts %u", name.c_str(), what.c_str(), rr.resp, t.resp);
    }
    Beat want = cut || !t.unsupported.empty() ? Beat{} : t.expect[size_t(beat)];
    if (rr.data != want) {
      int lane = 0;
      while (lane < AXI_BYTES && rr.data[size_t(lane)] == want[size_t(lane)]) ++lane;
      b.fail("%s s_axi R %s: byte lane %d is 0x%02x, reference 0x%02x", name.c_str(), what.c_str(), lane,
             rr.data[size_t(lane)], want[size_t(lane)]);
    }
    if (rr.resp != RESP_OKAY && beat == 0) ++error_completions;
    if (final_beat || rr.last) {
      AxiTxn done = t;
      found->second.pop_front();
      if (found->second.empty()) reads.erase(found);
      --open_reads;
      ++r_count;
      if (completed) completed(done, !tolerant);
    }
  }
};

// Memory on the manager port of one die: random latency, reordering across IDs, backpressure and an exclusive
// monitor. Every transaction is checked against the next one the reference expects from the other die
class AxiMemory {
 public:
  int die = 0;
  std::string name;
  double aw_ready = 1.0, w_ready = 1.0, ar_ready = 1.0, b_show = 1.0, r_show = 1.0;
  int lat_min = 2, lat_max = 30;
  bool interleave = true;
  AxiImage image;
  ExclusiveMonitor monitor;
  AxiRef* ref = nullptr;
  Bench* bench = nullptr;
  uint64_t aw_count = 0, ar_count = 0, w_beats = 0, r_beats = 0, b_count = 0;
  uint64_t exclusive_reads = 0, exclusive_writes = 0, exokay_writes = 0;
  size_t open_reads = 0, open_writes = 0, peak_reads = 0, peak_writes = 0;
  uint64_t first_valid_aw = 0, first_valid_ar = 0;
  std::vector<Burst> seen_aw, seen_ar;
  std::vector<Beat> seen_wdata;
  std::vector<uint32_t> seen_wstrb;
  bool keep_seen = false;

  bool idle() const { return aw_.empty() && pending_b_.empty() && pending_r_.empty() && !b_shown_ && !r_shown_; }

  // A reset of this die cancels what is outstanding here
  void cancel() {
    aw_.clear();
    w_.clear();
    pending_b_.clear();
    pending_r_.clear();
    b_shown_ = r_shown_ = false;
    r_current_ = -1;
    aw_wait_ = ar_wait_ = w_wait_ = false;
    open_reads = open_writes = 0;
  }

  void drive(AxiPort& p, Rng& rng, uint64_t now) {
    p.aw.ready = rng.chance(aw_ready);
    p.w.ready = rng.chance(w_ready);
    p.ar.ready = rng.chance(ar_ready);

    // Write responses, oldest of each ID, any ID first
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

    // Read data, one burst of each ID at a time, interleaved across IDs
    if (!r_shown_) {
      if (r_current_ < 0 || interleave) pick_read(rng, now);
      if (r_current_ >= 0 && rng.chance(r_show)) {
        PendingR& pr = pending_r_[size_t(r_current_)];
        r_.id = pr.burst.id;
        r_.resp = pr.resp;
        r_.last = pr.beat == beat_count(pr.burst) - 1;
        r_.data = image.read_beat(pr.burst, pr.beat);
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
    if (p.aw.valid && !first_valid_aw) first_valid_aw = now;
    if (p.ar.valid && !first_valid_ar) first_valid_ar = now;
    if (p.aw.valid && p.aw.ready) {
      Burst bu = burst_of(p.aw);
      if (keep_seen) seen_aw.push_back(bu);
      check_legal(bu, "AW", b);
      PendingW w;
      w.burst = bu;
      w.known = ref && match(ref->expect_writes, bu, w.expect, "AW", b);
      w.resp = ref ? ref->errors.resp(bu.addr) : uint8_t(RESP_OKAY);
      w.perform = w.resp == RESP_OKAY;

      // An exclusive write is performed only when its reservation holds; any other write ends the ones it meets
      if (w.perform && bu.lock) {
        ++exclusive_writes;
        w.perform = monitor.write(bu.id, burst_range(bu));
        if (w.perform) ++exokay_writes;
        w.resp = w.perform ? RESP_EXOKAY : RESP_OKAY;
      } else if (w.perform) {
        monitor.written(burst_range(bu));
      }
      aw_.push_back(w);
      ++aw_count;
      if (++open_writes > 256) b.fail("%s m_axi has more than 256 writes outstanding", name.c_str());
      peak_writes = std::max(peak_writes, open_writes);
    }
    if (p.w.valid && p.w.ready) {
      ++w_beats;
      if (keep_seen) {
        seen_wdata.push_back(p.w.data);
        seen_wstrb.push_back(p.w.strb);
      }
      w_.push_back({p.w.data, p.w.strb, p.w.last});
    }

    // Apply write beats once their address is known
    while (!w_.empty()) {
      auto head = std::find_if(aw_.begin(), aw_.end(), [](const PendingW& x) { return !x.data_done; });
      if (head == aw_.end()) break;
      WBeat wb = w_.front();
      w_.pop_front();
      apply(*head, wb, b);
      if (head->data_done) {
        pending_b_.push_back({head->burst.id, head->resp, now + lat(b.rng)});
        aw_.erase(head);
      }
    }
    if (p.ar.valid && p.ar.ready) {
      Burst bu = burst_of(p.ar);
      if (keep_seen) seen_ar.push_back(bu);
      check_legal(bu, "AR", b);
      LineReq expect;
      if (ref) match(ref->expect_reads, bu, expect, "AR", b);
      uint8_t resp = ref ? ref->errors.resp(bu.addr) : uint8_t(RESP_OKAY);
      if (resp == RESP_OKAY && bu.lock) {
        ++exclusive_reads;
        resp = monitor.read(bu.id, burst_range(bu)) ? RESP_EXOKAY : RESP_OKAY;
      }
      pending_r_.push_back({bu, 0, resp, now + lat(b.rng)});
      ++ar_count;
      if (++open_reads > 256) b.fail("%s m_axi has more than 256 reads outstanding", name.c_str());
      peak_reads = std::max(peak_reads, open_reads);
    }
    if (b_shown_ && p.b.ready) {
      b_shown_ = false;
      ++b_count;
      if (open_writes) --open_writes;
    }
    if (r_shown_ && p.r.ready) {
      ++r_beats;
      r_shown_ = false;
      PendingR& pr = pending_r_[size_t(r_current_)];
      if (++pr.beat == beat_count(pr.burst)) {
        pending_r_.erase(pending_r_.begin() + r_current_);
        r_current_ = -1;
        if (open_reads) --open_reads;
      }
    }
  }

 private:
  struct PendingW {
    Burst burst;
    int beat = 0;
    bool data_done = false;
    uint8_t resp = RESP_OKAY;
    bool perform = true;
    LineReq expect;
    bool known = false;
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
  int form_reports_ = 0;

  int lat(Rng& rng) const { return lat_min + int(rng.below(uint64_t(lat_max - lat_min + 1))); }

  static Burst burst_of(const AxiAddr& a) {
    Burst b;
    b.id = a.id;
    b.addr = a.addr;
    b.len = a.len;
    b.size = a.size;
    b.burst = a.burst;
    b.lock = a.lock;
    b.cache = a.cache;
    b.prot = a.prot;
    b.qos = a.qos;
    b.region = a.region;
    return b;
  }

  static bool same_addr(const AxiAddr& a, const AxiAddr& b) { return same_burst(burst_of(a), burst_of(b)); }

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

  // A manager-port transaction is a legal AXI4 burst that stays inside one line
  void check_legal(const Burst& bu, const char* channel, Bench& b) {
    std::string why = unsupported(bu);
    std::vector<uint64_t> lines = burst_lines(bu);
    if (why.empty() && lines.size() != 1) why = "touches more than one line";
    if (!why.empty() && form_reports_++ < 3)
      b.fail("%s m_axi %s %s is not a legal one-line transaction: %s", name.c_str(), channel, str(bu).c_str(),
             why.c_str());
  }

  // The next transaction expected from the other die, skipping those a link reset may have dropped
  bool match(std::deque<LineReq>& queue, const Burst& bu, LineReq& out, const char* channel, Bench& b) {
    while (!queue.empty()) {
      const LineReq& front = queue.front();
      if (front.far.id == bu.id && front.laddr == (bu.addr >> 6)) {
        out = front;
        queue.pop_front();
        if (!same_burst(out.far, bu))
          b.fail("%s m_axi %s %s, reference expects %s", name.c_str(), channel, str(bu).c_str(), str(out.far).c_str());
        return true;
      }
      if (!b.tolerant(front.epoch)) break;
      queue.pop_front();
    }
    if (queue.empty())
      b.fail("%s m_axi %s %s, no line request was sent", name.c_str(), channel, str(bu).c_str());
    else
      b.fail("%s m_axi %s %s, reference expects %s", name.c_str(), channel, str(bu).c_str(),
             str(queue.front().far).c_str());
    return false;
  }

  void pick_read(Rng& rng, uint64_t now) {
    if (r_current_ >= 0 && pending_r_[size_t(r_current_)].beat > 0 && !rng.chance(0.3)) return;
    std::vector<int> due;
    std::set<int> seen;
    for (size_t i = 0; i < pending_r_.size(); ++i) {
      int id = pending_r_[i].burst.id;
      if (seen.count(id)) continue;
      seen.insert(id);
      if (pending_r_[i].due <= now) due.push_back(int(i));
    }
    if (!due.empty()) r_current_ = due[rng.below(due.size())];
  }

  // Check a W beat against the one the reference expects, and store its strobed bytes
  void apply(PendingW& w, const WBeat& wb, Bench& b) {
    int beat = w.beat++;
    bool final_beat = w.beat == beat_count(w.burst);
    if (wb.last != final_beat)
      b.fail("%s m_axi W beat %d of %s has WLAST %d", name.c_str(), beat, str(w.burst).c_str(), wb.last);
    if (w.known && size_t(beat) < w.expect.strb.size()) {
      uint32_t strb = w.expect.strb[size_t(beat)];
      uint32_t lanes = w.expect.lanes[size_t(beat)];
      const Beat& data = w.expect.data[size_t(beat)];
      int lane = 0;
      while (lane < AXI_BYTES && (!(lanes >> lane & 1) || wb.data[size_t(lane)] == data[size_t(lane)])) ++lane;
      if (wb.strb != strb || lane < AXI_BYTES)
        b.fail("%s m_axi W beat %d of %s has WSTRB 0x%08x, the reference 0x%08x%s", name.c_str(), beat,
               str(w.burst).c_str(), wb.strb, strb,
               lane < AXI_BYTES ? ", and a byte on a lane the beat touches differs" : "");
    }
    if (w.perform) image.write_beat(w.burst, beat, wb.data, wb.strb);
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
      memory[d].ref = &ref[d];
      manager[d].completed = [this, d](const AxiTxn& t, bool strict) { complete(1 - d, t, strict); };

      // Line requests leave in AR order, and in W order, which is AW order
      manager[d].address_taken = [this, d](const AxiTxn& t) {
        AxiRef& r = ref[1 - d];
        for (LineReq req : t.requests) {
          req.epoch = b.epoch;
          (t.write ? r.expect_writes : r.expect_reads).push_back(req);
        }
      };
    }
    b.units.push_back(this);
  }
  ~AxiUnit() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  // Queue a transaction from a die to the memory of the other die, or return false when its lines are busy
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

  // Tell the exclusive monitor of a die's memory, and its reference, to fail the next exclusive reads or writes
  void fail_exclusive(int die, int reads, int writes) {
    for (ExclusiveMonitor* m : {&memory[die].monitor, &ref[die].monitor}) {
      m->fail_reads += reads;
      m->fail_writes += writes;
    }
  }

  // Make a page of a die's memory count up on every read of a byte
  void counter_page(int die, uint64_t addr) {
    memory[die].image.counter_pages.insert(addr >> 12);
    ref[die].image.counter_pages.insert(addr >> 12);
  }

  void drive(DieIo io[2], uint64_t now) override {
    for (int d = 0; d < 2; ++d) {
      if (b.rst[d]) {
        io[d].s_axi = AxiPort{};
        io[d].m_axi = AxiPort{};
        continue;
      }
      manager[d].drive(io[d].s_axi, b.rng);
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
        Line& seen = memory[d].image.line(entry.first);
        if (seen != entry.second && diffs++ < 3) {
          int i = 0;
          while (seen[size_t(i)] == entry.second[size_t(i)]) ++i;
          b.fail("%s AXI memory byte 0x%llx holds 0x%02x, reference 0x%02x", d ? "home" : "host",
                 (unsigned long long)(entry.first * 64 + uint64_t(i)), seen[size_t(i)], entry.second[size_t(i)]);
        }
      }
      for (auto* queue : {&ref[d].expect_reads, &ref[d].expect_writes})
        for (const LineReq& req : *queue)
          if (!b.tolerant(req.epoch)) {
            b.fail("%s m_axi never issued the %s %s", d ? "home" : "host", req.write ? "write" : "read",
                   str(req.far).c_str());
            break;
          }
    }
  }

 private:
  int quiet_reports_ = 0;

  void complete(int target, const AxiTxn& t, bool strict) {
    AxiRef& r = ref[target];
    ++completed_txns;
    if (strict) ++checked_txns;
    else r.poison(t);
    r.release(t);
  }

  void quiet_in_reset(int d, const DieIo& p) {
    bool busy = p.s_axi.aw.ready || p.s_axi.w.ready || p.s_axi.ar.ready || p.s_axi.b.valid || p.s_axi.r.valid ||
                p.m_axi.aw.valid || p.m_axi.w.valid || p.m_axi.ar.valid || p.m_axi.b.ready || p.m_axi.r.ready;
    if (busy && quiet_reports_++ < 3) b.fail("%s in reset drives an AXI ready or valid high", d ? "home" : "host");
  }
};

}  // namespace qd
