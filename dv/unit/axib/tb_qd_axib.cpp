// AXI bridge unit testbench: an AXI manager on s_axi, a memory on m_axi, the link looped back

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vqd_axib_tb.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

namespace {

constexpr int kFixed = 0;
constexpr int kIncr = 1;
constexpr int kWrap = 2;
constexpr int kOkay = 0;
constexpr int kExOkay = 1;
constexpr int kSlvErr = 2;
constexpr int kDecErr = 3;
constexpr uint64_t kWritePages = uint64_t{1} << 47;

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// Contents of memory never written, and the response of each line
uint8_t fill_byte(uint64_t addr) { return static_cast<uint8_t>(mix(addr) >> 17); }

int line_resp(uint64_t line) {
  uint64_t h = mix(line * 7 + 3) % 32;
  if (h == 0) return kSlvErr;
  if (h == 1) return kDecErr;
  return kOkay;
}

// Response of a transaction at the far subordinate: an exclusive one succeeds unless its line fails
int far_resp(uint64_t addr, bool lock) {
  int resp = line_resp(addr >> 6);
  return (lock && resp == kOkay) ? kExOkay : resp;
}

struct Attr {
  int lock = 0;
  int cache = 0;
  int prot = 0;
  int qos = 0;
  int region = 0;
  bool operator==(const Attr& o) const {
    return lock == o.lock && cache == o.cache && prot == o.prot && qos == o.qos && region == o.region;
  }
};

// A burst given by a directed test
struct Shape {
  bool write = false;
  int type = kIncr;
  int size = 5;
  int len = 0;
  uint64_t offset = 0;
  int lock = 0;
  int cache = 2;
};

struct Config {
  std::string name;
  uint32_t seed = 1;
  int bursts = 400;
  int ids = 8;
  int max_size = 5;
  int long_chance = 20;
  int bad_chance = 3;
  int lock_chance = 5;
  int master_gap = 20;
  int r_ready = 80;
  int b_ready = 80;
  int m_ready = 80;
  int m_resp = 60;
  int link_send = 200;
  int wd_late = 40;
  int reset_every = 0;
  bool reset_on_take = false;
  int write_share = 50;
  int fixed_len = -1;
  double min_rate = 0;
  bool fill_table = false;
  bool read_feeds_w = false;
  std::vector<Shape> directed;
};

struct Beat {
  uint64_t addr = 0;
  uint32_t lanes = 0;
  int group = 0;
  int index = 0;
};

// Transaction expected at the far manager port for one line request
struct Txn {
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int type = kIncr;
  Attr attr;
  int first = 0;
  struct Burst* burst = nullptr;
};

struct FarBeat {
  bool seen = false;
  std::array<uint8_t, 32> data{};
  int resp = kOkay;
};

struct Burst {
  bool write = false;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int type = kIncr;
  Attr attr;
  bool bad = false;
  bool unpaired = false;
  std::vector<Beat> beats;
  std::vector<Txn> txns;
  std::vector<std::array<uint8_t, 32>> wdata;
  std::vector<uint32_t> wstrb;
  std::vector<FarBeat> far;
  int next = 0;
  int expect_resp = kOkay;
  bool w_done = false;
  bool answered = false;
  bool reset_hit = false;
  bool taken_in_reset = false;
  bool aw_taken = false;
  bool cut = false;
  int last_start = 0;
  long taken = 0;
};

// Split a burst into line requests and their far transactions, the way the specification reads
void plan_burst(Burst& b) {
  uint64_t bytes = uint64_t{1} << b.size;
  uint64_t aligned = b.addr & ~(bytes - 1);
  uint64_t last_byte = aligned + uint64_t(b.len) * bytes + bytes - 1;
  b.bad = (b.type == 3) || (b.size > 5);
  if (b.type == kWrap) {
    bool len_ok = b.len == 1 || b.len == 3 || b.len == 7 || b.len == 15;
    if (!len_ok || (b.addr & (bytes - 1)) != 0) b.bad = true;
  }
  if (b.type == kIncr && (last_byte >> 12) != (b.addr >> 12)) b.bad = true;
  if (b.bad) {
    b.expect_resp = kSlvErr;
    return;
  }
  uint64_t window = uint64_t(b.len + 1) * bytes;
  uint64_t base = b.addr & ~(window - 1);
  bool small_wrap = b.type == kWrap && window <= 64;
  int per_fixed = static_cast<int>(64 / bytes);
  for (int i = 0; i <= b.len; i++) {
    Beat beat;
    if (b.type == kFixed) {
      beat.addr = b.addr;
    } else if (b.type == kIncr) {
      beat.addr = (i == 0) ? b.addr : aligned + uint64_t(i) * bytes;
    } else {
      beat.addr = base + ((b.addr - base + uint64_t(i) * bytes) % window);
    }
    uint64_t end = beat.addr | (bytes - 1);
    for (uint64_t a = beat.addr; a <= end; a++) beat.lanes |= 1u << (a % 32);
    bool new_group = i == 0;
    if (b.type == kFixed) {
      new_group = new_group || (b.beats.back().index + 1 == per_fixed);
    } else if (!small_wrap && i > 0) {
      new_group = (beat.addr >> 6) != (b.beats.back().addr >> 6);
    }
    if (new_group) {
      Txn t;
      t.addr = beat.addr;
      t.size = b.size;
      t.type = b.type == kWrap ? (small_wrap ? kWrap : kIncr) : b.type;
      t.first = i;
      b.txns.push_back(t);
      beat.index = 0;
    } else {
      beat.index = b.beats.back().index + 1;
    }
    beat.group = static_cast<int>(b.txns.size()) - 1;
    b.txns.back().len = beat.index;
    b.beats.push_back(beat);
  }
  bool one = b.txns.size() == 1;
  b.unpaired = b.attr.lock && !one && b.write;
  b.expect_resp = kOkay;
  for (Txn& t : b.txns) {
    t.attr = b.attr;
    t.attr.lock = b.attr.lock && one;
    t.burst = &b;
    b.expect_resp = std::max(b.expect_resp, far_resp(t.addr, t.attr.lock));
  }
  if (b.unpaired) {
    b.txns.clear();
    b.expect_resp = kOkay;
  }
  b.far.resize(b.beats.size());

  // The last read-data message starts at an even beat of the last transaction
  const Txn& last = b.txns.empty() ? Txn() : b.txns.back();
  b.last_start = last.first + 2 * (last.len / 2);
}

struct MRead {
  Txn txn;
  int beat = 0;
};

struct MResp {
  int id;
  int resp;
  long ready;
};

// Address of beat k of a transaction at the far port, by the AXI rules
uint64_t txn_beat_addr(const Txn& t, int k) {
  uint64_t bytes = uint64_t{1} << t.size;
  uint64_t aligned = t.addr & ~(bytes - 1);
  if (t.type == kFixed) return t.addr;
  if (t.type == kIncr) return k == 0 ? t.addr : aligned + uint64_t(k) * bytes;
  uint64_t window = uint64_t(t.len + 1) * bytes;
  uint64_t base = t.addr & ~(window - 1);
  return base + ((t.addr - base + uint64_t(k) * bytes) % window);
}

uint32_t beat_lanes(uint64_t addr, int size) {
  uint64_t end = addr | ((uint64_t{1} << size) - 1);
  uint32_t lanes = 0;
  for (uint64_t a = addr; a <= end; a++) lanes |= 1u << (a % 32);
  return lanes;
}

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed), dut_(new Vqd_axib_tb) {}

  int run();

#if VM_COVERAGE
  ~Bench() { qd_coverage_write(dut_->contextp()); }
#endif

 private:
  int chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  void fail(const char* what, int id = -1) {
    if (errors_ < 10) std::printf("  cycle %ld: %s (id %d)\n", cycle_, what, id);
    errors_++;
  }
  uint8_t mem(uint64_t a) const {
    auto it = mem_.find(a);
    return it == mem_.end() ? fill_byte(a) : it->second;
  }
  Burst make_burst(bool read_only = false);
  int open_reads() const;
  bool match_txn(std::deque<Txn>& q, const Txn& got, Txn& found, int id);
  void tick();
  void drive();
  void sample();

  Config cfg_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vqd_axib_tb> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  uint64_t page_ = 0;
  size_t directed_next_ = 0;

  std::vector<std::unique_ptr<Burst>> all_;
  std::deque<Burst*> ar_queue_, aw_queue_, w_queue_;
  std::map<int, std::deque<Burst*>> r_expect_, b_expect_;
  std::map<int, std::deque<Txn>> rd_txns_, wr_txns_;
  int w_beat_ = 0;
  bool ar_hold_ = false, aw_hold_ = false, w_hold_ = false;
  int issued_ = 0;

  // The first beat of a read-data pair, whose partner must follow at once
  bool r_open_ = false;
  int r_open_id_ = 0;

  // Memory side
  std::unordered_map<uint64_t, uint8_t> mem_;
  std::map<int, std::deque<MRead>> m_reads_;
  std::deque<Txn> m_aw_;
  struct MWBeat {
    std::array<uint8_t, 32> data;
    uint32_t strb;
    bool last;
  };
  std::deque<MWBeat> m_w_;
  int m_w_beat_ = 0;
  std::vector<std::deque<MResp>> m_b_ = std::vector<std::deque<MResp>>(64);
  bool m_r_hold_ = false, m_b_hold_ = false;
  int m_r_id_ = 0, m_b_id_ = 0;
  uint64_t m_r_serial_ = 0;
  std::array<uint8_t, 32> m_r_data_{};
  long reset_at_ = 0;
  int resets_ = 0;
  int taken_in_reset_ = 0;
  size_t peak_open_ = 0;
  bool w_gate_ = false;
  long gate_cycle_ = 0;
  int gates_ = 0;
  long txns_read_ = 0, txns_written_ = 0, beats_r_ = 0, beats_w_ = 0, exokay_ = 0, unpaired_ = 0;
};

Burst Bench::make_burst(bool read_only) {
  Burst b;
  b.id = static_cast<int>(rng_() % cfg_.ids);
  b.attr.lock = chance(cfg_.lock_chance);
  b.attr.cache = static_cast<int>(rng_() % 16);
  b.attr.prot = static_cast<int>(rng_() % 8);
  b.attr.qos = static_cast<int>(rng_() % 16);
  b.attr.region = static_cast<int>(rng_() % 16);
  uint64_t page = (mix(++page_ + cfg_.seed * 1000003ull) & 0x7FFFFFFull) << 12;

  // Directed bursts in their listed order
  if (!cfg_.directed.empty() && !read_only) {
    const Shape& sh = cfg_.directed[directed_next_++ % cfg_.directed.size()];
    b.write = sh.write;
    b.type = sh.type;
    b.size = sh.size;
    b.len = sh.len;
    b.attr.lock = sh.lock;
    b.attr.cache = sh.cache;
    if (b.write) page |= kWritePages;
    b.addr = page + sh.offset;
  } else {
    b.write = chance(cfg_.write_share) && !read_only;
    int pick = static_cast<int>(rng_() % 100);
    b.type = pick < 15 ? kFixed : (pick < 80 ? kIncr : kWrap);
    if (cfg_.fixed_len >= 0) b.type = kIncr;
    b.size = static_cast<int>(rng_() % (cfg_.max_size + 1));
    if (chance(50)) b.size = cfg_.max_size;
    if (b.type == kWrap) {
      static const int lens[] = {1, 3, 7, 15};
      b.len = lens[rng_() % 4];
    } else if (b.type == kFixed) {
      b.len = chance(20) ? static_cast<int>(rng_() % 256) : static_cast<int>(rng_() % 16);
    } else if (cfg_.fixed_len >= 0) {
      b.len = cfg_.fixed_len;
    } else if (chance(cfg_.long_chance)) {
      b.len = static_cast<int>(rng_() % 256);
    } else {
      b.len = static_cast<int>(rng_() % 8);
    }
    uint64_t bytes = uint64_t{1} << b.size;
    if (b.write) page |= kWritePages;
    uint64_t span = uint64_t(b.len + 1) * bytes;
    uint64_t offset = span >= 4096 ? 0 : rng_() % (4096 - span + 1);
    if (b.type == kWrap) offset &= ~(bytes - 1);
    if (chance(50)) offset &= ~uint64_t{63};
    if (cfg_.fixed_len >= 0) {
      b.size = 5;
      offset = 0;
      b.attr.lock = 0;
    }
    b.addr = page + offset;

    // Unsupported bursts of every kind
    if (chance(cfg_.bad_chance)) {
      switch (rng_() % 4) {
        case 0: b.type = 3; break;
        case 1: b.size = 6 + static_cast<int>(rng_() % 2); break;
        case 2: b.type = kWrap; b.len = 2; break;
        default: b.type = kIncr; b.addr = page + 4096 - bytes; b.len = 1 + static_cast<int>(rng_() % 8); break;
      }
    }
  }
  plan_burst(b);
  if (b.write) {
    for (int i = 0; i <= b.len; i++) {
      std::array<uint8_t, 32> data;
      for (auto& byte : data) byte = static_cast<uint8_t>(rng_());
      b.wdata.push_back(data);
      uint32_t strb = static_cast<uint32_t>(rng_());
      if (chance(50)) strb = 0xFFFFFFFFu;
      if (chance(5)) strb = 0;
      b.wstrb.push_back(strb);
    }
  }
  return b;
}

int Bench::open_reads() const {
  int open = 0;
  for (auto& [id, q] : r_expect_) {
    for (const Burst* b : q) {
      if (b->next <= b->last_start && !b->cut) open++;
    }
  }
  return open;
}

// Find the transaction at the head of its ID's queue. After a link reset, line requests that were never sent
// are skipped.
bool Bench::match_txn(std::deque<Txn>& q, const Txn& got, Txn& found, int id) {
  auto same = [&](const Txn& t) {
    return t.addr == got.addr && t.len == got.len && t.size == got.size && t.type == got.type &&
           t.attr == got.attr;
  };
  if (cfg_.reset_every) {
    while (!q.empty() && !same(q.front())) q.pop_front();
  }
  if (q.empty() || !same(q.front())) {
    fail("manager transaction unexpected, out of order, or with the wrong shape or attributes", id);
    return false;
  }
  found = q.front();
  q.pop_front();
  return true;
}

void Bench::drive() {
  auto* d = dut_.get();

  // New bursts
  while (issued_ < cfg_.bursts && ar_queue_.size() + aw_queue_.size() < 4) {
    all_.push_back(std::make_unique<Burst>(make_burst()));
    Burst* b = all_.back().get();
    for (Txn& t : b->txns) t.burst = b;
    (b->write ? aw_queue_ : ar_queue_).push_back(b);
    if (b->write) w_queue_.push_back(b);
    issued_++;
  }

  // Keep a read waiting while W is held for one
  if (w_gate_ && ar_queue_.empty()) {
    all_.push_back(std::make_unique<Burst>(make_burst(true)));
    Burst* b = all_.back().get();
    for (Txn& t : b->txns) t.burst = b;
    ar_queue_.push_back(b);
    issued_++;
  }

  // Link reset pulses. A burst made in this cycle can still be taken in it, together with the link reset,
  // so it may be cut as well.
  d->link_reset = 0;
  bool w_open = !w_queue_.empty() && w_queue_.front()->aw_taken;
  // A link reset may be timed to meet an address handshake, whose ready is known from the last evaluation
  bool meet = !cfg_.reset_on_take || (ar_hold_ && d->s_axi_arready) || (aw_hold_ && d->s_axi_awready);
  if (cfg_.reset_every && cycle_ >= reset_at_ && issued_ < cfg_.bursts && (w_open || !cfg_.read_feeds_w) && meet) {
    d->link_reset = 1;
    resets_++;
    reset_at_ = cycle_ + cfg_.reset_every / 2 + static_cast<long>(rng_() % cfg_.reset_every);
    for (auto& b : all_) {
      if (!b->answered) b->reset_hit = true;
    }

    // Hold new W beats until a read taken after the link reset is answered
    if (cfg_.read_feeds_w && !w_gate_) {
      w_gate_ = true;
      gate_cycle_ = cycle_;
      gates_++;
    }
  }

  // AR, AW and W with gaps
  if (!ar_hold_ && !ar_queue_.empty() && !chance(cfg_.master_gap)) ar_hold_ = true;
  d->s_axi_arvalid = ar_hold_;
  if (ar_hold_) {
    Burst* b = ar_queue_.front();
    d->s_axi_arid = b->id;
    d->s_axi_araddr = b->addr;
    d->s_axi_arlen = b->len;
    d->s_axi_arsize = b->size;
    d->s_axi_arburst = b->type;
    d->s_axi_arlock = b->attr.lock;
    d->s_axi_arcache = b->attr.cache;
    d->s_axi_arprot = b->attr.prot;
    d->s_axi_arqos = b->attr.qos;
    d->s_axi_arregion = b->attr.region;
  }
  if (!aw_hold_ && !aw_queue_.empty() && !chance(cfg_.master_gap)) aw_hold_ = true;
  d->s_axi_awvalid = aw_hold_;
  if (aw_hold_) {
    Burst* b = aw_queue_.front();
    d->s_axi_awid = b->id;
    d->s_axi_awaddr = b->addr;
    d->s_axi_awlen = b->len;
    d->s_axi_awsize = b->size;
    d->s_axi_awburst = b->type;
    d->s_axi_awlock = b->attr.lock;
    d->s_axi_awcache = b->attr.cache;
    d->s_axi_awprot = b->attr.prot;
    d->s_axi_awqos = b->attr.qos;
    d->s_axi_awregion = b->attr.region;
  }
  if (!w_hold_ && !w_queue_.empty() && !w_gate_ && !chance(cfg_.master_gap)) w_hold_ = true;
  d->s_axi_wvalid = w_hold_;
  if (w_hold_) {
    Burst* b = w_queue_.front();
    for (int word = 0; word < 8; word++) {
      uint32_t v = 0;
      for (int k = 0; k < 4; k++) v |= uint32_t(b->wdata[w_beat_][word * 4 + k]) << (8 * k);
      d->s_axi_wdata[word] = v;
    }
    d->s_axi_wstrb = b->wstrb[w_beat_];
    d->s_axi_wlast = (w_beat_ == b->len);
  }
  d->s_axi_rready = chance(cfg_.r_ready);
  d->s_axi_bready = chance(cfg_.b_ready);

  // Memory side: ready and responses. Every R beat carries fresh data on all lanes, as a device FIFO would.
  d->m_axi_arready = chance(cfg_.m_ready);
  d->m_axi_awready = chance(cfg_.m_ready);
  d->m_axi_wready = chance(cfg_.m_ready);
  if (!m_r_hold_ && chance(cfg_.m_resp)) {
    std::vector<int> ids;
    for (auto& [id, q] : m_reads_) {
      if (!q.empty()) ids.push_back(id);
    }
    if (!ids.empty()) {
      m_r_id_ = ids[rng_() % ids.size()];
      m_r_hold_ = true;
      uint64_t serial = mix(++m_r_serial_ + cfg_.seed);
      for (int lane = 0; lane < 32; lane++) m_r_data_[lane] = static_cast<uint8_t>(mix(serial + lane));
    }
  }
  d->m_axi_rvalid = m_r_hold_;
  if (m_r_hold_) {
    MRead& r = m_reads_[m_r_id_].front();
    for (int word = 0; word < 8; word++) {
      uint32_t v = 0;
      for (int k = 0; k < 4; k++) v |= uint32_t(m_r_data_[word * 4 + k]) << (8 * k);
      d->m_axi_rdata[word] = v;
    }
    d->m_axi_rid = m_r_id_;
    d->m_axi_rresp = far_resp(txn_beat_addr(r.txn, r.beat), r.txn.attr.lock);
    d->m_axi_rlast = r.beat == r.txn.len;
  }
  if (!m_b_hold_ && chance(cfg_.m_resp)) {
    std::vector<int> ids;
    for (int id = 0; id < 64; id++) {
      if (!m_b_[id].empty() && m_b_[id].front().ready <= cycle_) ids.push_back(id);
    }
    if (!ids.empty()) {
      m_b_id_ = ids[rng_() % ids.size()];
      m_b_hold_ = true;
    }
  }
  d->m_axi_bvalid = m_b_hold_;
  if (m_b_hold_) {
    d->m_axi_bid = m_b_id_;
    d->m_axi_bresp = m_b_[m_b_id_].front().resp;
  }
}

// Take the handshakes of this cycle before the clock edge
void Bench::sample() {
  auto* d = dut_.get();

  if (d->overflow) fail("receive queue overflow");
  if (d->credit_error) fail("credit above the pool size");

  if (d->s_axi_arvalid && d->s_axi_arready) {
    Burst* b = ar_queue_.front();
    ar_queue_.pop_front();
    ar_hold_ = false;
    r_expect_[b->id].push_back(b);
    b->taken = cycle_;
    b->taken_in_reset = d->link_reset;
    taken_in_reset_ += d->link_reset;
    for (const Txn& t : b->txns) rd_txns_[b->id].push_back(t);
  }
  if (d->s_axi_awvalid && d->s_axi_awready) {
    Burst* b = aw_queue_.front();
    aw_queue_.pop_front();
    aw_hold_ = false;
    b_expect_[b->id].push_back(b);
    b->aw_taken = true;
    b->taken_in_reset = d->link_reset;
    taken_in_reset_ += d->link_reset;
    for (const Txn& t : b->txns) wr_txns_[b->id].push_back(t);
  }
  if (d->s_axi_wvalid && d->s_axi_wready) {
    Burst* b = w_queue_.front();
    beats_w_++;
    w_hold_ = false;
    if (++w_beat_ > b->len) {
      w_beat_ = 0;
      b->w_done = true;
      w_queue_.pop_front();
    }
  }

  // R beats against the head burst of their ID: each is the far beat unchanged
  if (d->s_axi_rvalid && d->s_axi_rready) {
    int id = d->s_axi_rid;
    beats_r_++;
    if (r_open_ && id != r_open_id_) fail("R beats of one read-data pair are split", id);
    auto& q = r_expect_[id];
    if (q.empty()) {
      fail("R beat with no open burst", id);
    } else {
      Burst* b = q.front();
      int i = b->next++;
      bool last = (i == b->len);
      if (bool(d->s_axi_rlast) != last) fail("RLAST wrong", id);
      bool zero = true;
      bool match = !b->bad && b->far[i].seen;
      for (int word = 0; word < 8; word++) {
        uint32_t got = d->s_axi_rdata[word];
        if (got != 0) zero = false;
        if (match) {
          uint32_t want = 0;
          for (int k = 0; k < 4; k++) want |= uint32_t(b->far[i].data[word * 4 + k]) << (8 * k);
          if (got != want) match = false;
        }
      }
      int resp = d->s_axi_rresp;
      bool normal = b->bad ? (resp == kSlvErr && zero) : (match && resp == b->far[i].resp);
      bool reset_err = b->reset_hit && resp == kSlvErr && zero;
      if (!normal && !reset_err) fail("R beat data or response is not the far beat", id);
      if (b->taken_in_reset && !b->bad && !reset_err) fail("read taken in the link reset cycle answered normally", id);
      if (resp == kExOkay) exokay_++;
      if (!normal && reset_err) b->cut = true;
      r_open_ = false;
      if (!last && !b->bad && !reset_err) {
        const Beat& beat = b->beats[i];
        r_open_ = (beat.index % 2 == 0) && (b->beats[i + 1].group == beat.group);
      }
      r_open_id_ = id;
      if (last) {
        b->answered = true;
        q.pop_front();
        if (w_gate_ && b->taken > gate_cycle_) w_gate_ = false;
      }
    }
  }

  // A read is open from its AR until the first beat of its last read-data message, or of the SLVERR beats that
  // cut it, is taken. A beat taken in this cycle already counts.
  if (d->s_axi_arvalid && d->s_axi_arready) {
    size_t open = static_cast<size_t>(open_reads());
    peak_open_ = std::max(peak_open_, open);
    if (open > 64) fail("AR taken with more than 64 read bursts open", d->s_axi_arid);
  }

  // B against the head burst of its ID
  if (d->s_axi_bvalid && d->s_axi_bready) {
    int id = d->s_axi_bid;
    auto& q = b_expect_[id];
    if (q.empty()) {
      fail("B with no open burst", id);
    } else {
      Burst* b = q.front();
      q.pop_front();
      if (!b->w_done) fail("B before the last W beat", id);
      int resp = d->s_axi_bresp;
      bool reset_ok = b->reset_hit && !b->unpaired && resp == kSlvErr;
      if (resp != b->expect_resp && !reset_ok) fail("BRESP wrong", id);
      if (b->taken_in_reset && !b->bad && !b->unpaired && resp != kSlvErr)
        fail("write taken in the link reset cycle answered normally", id);
      if (resp == kExOkay) exokay_++;
      if (b->unpaired) unpaired_++;
      b->answered = true;
      if (resp != b->expect_resp) b->reset_hit = true;
    }
  }

  // Memory side handshakes, each against the transaction the specification gives
  if (d->m_axi_arvalid && d->m_axi_arready) {
    Txn got;
    int id = d->m_axi_arid;
    got.addr = d->m_axi_araddr;
    got.len = d->m_axi_arlen;
    got.size = d->m_axi_arsize;
    got.type = d->m_axi_arburst;
    got.attr = {d->m_axi_arlock, d->m_axi_arcache, d->m_axi_arprot, d->m_axi_arqos, d->m_axi_arregion};
    txns_read_++;
    Txn found;
    if (match_txn(rd_txns_[id], got, found, id)) m_reads_[id].push_back({found, 0});
  }
  if (d->m_axi_awvalid && d->m_axi_awready) {
    Txn got;
    int id = d->m_axi_awid;
    got.addr = d->m_axi_awaddr;
    got.len = d->m_axi_awlen;
    got.size = d->m_axi_awsize;
    got.type = d->m_axi_awburst;
    got.attr = {d->m_axi_awlock, d->m_axi_awcache, d->m_axi_awprot, d->m_axi_awqos, d->m_axi_awregion};
    txns_written_++;
    Txn found;
    if (match_txn(wr_txns_[id], got, found, id)) {
      m_aw_.push_back(found);
    } else {
      m_aw_.push_back(got);
    }
  }
  if (d->m_axi_wvalid && d->m_axi_wready) {
    std::array<uint8_t, 32> data;
    for (int word = 0; word < 8; word++) {
      for (int k = 0; k < 4; k++) data[word * 4 + k] = static_cast<uint8_t>(d->m_axi_wdata[word] >> (8 * k));
    }
    m_w_.push_back({data, static_cast<uint32_t>(d->m_axi_wstrb), bool(d->m_axi_wlast)});
  }

  // Perform each write beat once its AW is known, and compare it with the burst's own beat
  while (!m_aw_.empty() && !m_w_.empty()) {
    Txn& t = m_aw_.front();
    const auto& [data, strb, wlast] = m_w_.front();
    int beat_in_txn = m_w_beat_;
    if (wlast != (beat_in_txn == t.len)) fail("manager WLAST wrong");
    uint64_t addr = txn_beat_addr(t, beat_in_txn);
    uint32_t lanes = beat_lanes(addr, t.size);
    if (strb & ~lanes) fail("manager WSTRB outside the lanes of its beat");

    // A touched byte whose strobe is clear is zero in the line request, and so on the W channel
    for (int lane = 0; lane < 32; lane++) {
      if ((lanes & ~strb & (1u << lane)) && data[lane] != 0) {
        fail("manager W byte with a clear strobe is not zero");
        break;
      }
    }
    uint64_t half = addr & ~uint64_t{31};
    for (int lane = 0; lane < 32; lane++) {
      if (strb & (1u << lane)) mem_[half + lane] = data[lane];
    }
    if (t.burst) {
      int i = t.first + beat_in_txn;
      uint32_t want = t.burst->wstrb[i] & t.burst->beats[i].lanes;
      bool same = (strb == want) && (t.burst->beats[i].addr == addr);
      for (int lane = 0; lane < 32; lane++) {
        if ((want & (1u << lane)) && data[lane] != t.burst->wdata[i][lane]) same = false;
      }
      if (!same) fail("manager W beat differs from the burst's beat", t.burst->id);
    }
    m_w_.pop_front();
    if (beat_in_txn == t.len) {
      m_w_beat_ = 0;
      long delay = 1 + static_cast<long>(rng_() % 20);
      int id = t.burst ? t.burst->id : 0;
      m_b_[id].push_back({id, far_resp(t.addr, t.attr.lock), cycle_ + delay});
      m_aw_.pop_front();
    } else {
      m_w_beat_++;
    }
  }
  if (d->m_axi_rvalid && d->m_axi_rready) {
    MRead& r = m_reads_[m_r_id_].front();
    m_r_hold_ = false;
    if (r.txn.burst) {
      FarBeat& fb = r.txn.burst->far[r.txn.first + r.beat];
      fb.seen = true;
      fb.data = m_r_data_;
      fb.resp = int(d->m_axi_rresp);
    }
    if (r.beat++ == r.txn.len) m_reads_[m_r_id_].pop_front();
  }
  if (d->m_axi_bvalid && d->m_axi_bready) {
    m_b_[m_b_id_].pop_front();
    m_b_hold_ = false;
  }
}

void Bench::tick() {
  dut_->clk = 0;
  dut_->eval();
  drive();
  dut_->eval();
  sample();
  dut_->clk = 1;
  dut_->eval();
  cycle_++;
}

int Bench::run() {
  auto* d = dut_.get();
  d->link_send_chance = cfg_.link_send;
  d->link_wd_late_chance = cfg_.wd_late;
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  for (int i = 0; i < 4; i++) {
    d->clk = 1;
    d->eval();
    d->clk = 0;
    d->eval();
    if (d->s_axi_arready || d->s_axi_awready || d->s_axi_wready || d->s_axi_rvalid || d->s_axi_bvalid ||
        d->m_axi_arvalid || d->m_axi_awvalid || d->m_axi_wvalid || d->m_axi_rready || d->m_axi_bready)
      fail("port open during reset");
  }
  d->rst_n = 1;
  reset_at_ = cfg_.reset_every;

  long limit = 2000 + static_cast<long>(cfg_.bursts) * 600;
  long last_report = 0;
  while (cycle_ < limit) {
    tick();
    bool done = issued_ >= cfg_.bursts && ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty();
    for (auto& b : all_) done = done && b->answered;
    if (done) break;
    if (w_gate_ && cycle_ - gate_cycle_ > 20000) {
      fail("W held for a read after a link reset, and no such read was answered");
      break;
    }
    if (cycle_ - last_report >= 20000) {
      last_report = cycle_;
      std::printf("  cycle %ld: %d bursts issued\n", cycle_, issued_);
    }
  }
  for (auto& b : all_) {
    if (!b->answered) {
      fail("burst never answered", b->id);
      break;
    }
  }

  // Transactions not issued at the manager port
  if (!cfg_.reset_every) {
    for (auto& [id, q] : rd_txns_) {
      if (!q.empty()) fail("read transactions missing at the manager port", id);
    }
    for (auto& [id, q] : wr_txns_) {
      if (!q.empty()) fail("write transactions missing at the manager port", id);
    }
  }

  // Memory image of every write answered normally
  long checked = 0;
  for (auto& b : all_) {
    if (!b->write || b->bad || b->reset_hit) continue;
    std::unordered_map<uint64_t, uint8_t> want;
    for (int i = 0; i <= b->len && !b->unpaired; i++) {
      const Beat& beat = b->beats[i];
      uint64_t half = beat.addr & ~uint64_t{31};
      for (int lane = 0; lane < 32; lane++) {
        if ((beat.lanes & b->wstrb[i] & (1u << lane)) != 0) want[half + lane] = b->wdata[i][lane];
      }
    }
    uint64_t page = b->addr & ~uint64_t{4095};
    for (uint64_t a = page; a < page + 4096; a++) {
      auto it = want.find(a);
      uint8_t expect = it == want.end() ? fill_byte(a) : it->second;
      if (mem(a) != expect) {
        fail("memory byte wrong after a write", b->id);
        break;
      }
    }
    checked++;
  }

  // The runs meant to reach the limits must reach them
  if (cfg_.fill_table && peak_open_ < 64) fail("the read table never filled");
  if (cfg_.read_feeds_w && gates_ == 0) fail("no link reset found a write waiting for W beats");

  // One beat a cycle on R or W once traffic runs
  double rate = double(beats_r_ + beats_w_) / double(cycle_);
  if (rate < cfg_.min_rate) fail("beats a cycle below the rate");

  std::printf("  %.3f beats a cycle\n", rate);
  std::printf("  %ld cycles, %d bursts, %ld R beats, %ld W beats, %ld reads and %ld writes at the manager port, "
              "%ld writes checked in memory, %d link resets\n",
              cycle_, issued_, beats_r_, beats_w_, txns_read_, txns_written_, checked, resets_);
  std::printf("  %ld EXOKAY responses, %ld exclusive writes answered without the link, %d bursts taken in a link "
              "reset cycle\n", exokay_, unpaired_, taken_in_reset_);
  if (cfg_.reset_on_take && taken_in_reset_ == 0) fail("no burst was taken in a link reset cycle");
  std::printf("  at most %zu read bursts open at an AR, %d link resets held W for a read\n", peak_open_, gates_);
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Config> tests;
  auto add = [&](const char* name, uint32_t seed, auto tweak) {
    Config c;
    c.name = name;
    c.seed = seed;
    tweak(c);
    tests.push_back(c);
  };
  add("random_few_ids", 1, [](Config&) {});
  add("random_all_ids", 2, [](Config& c) { c.ids = 64; });
  add("one_id", 3, [](Config& c) { c.ids = 1; });
  add("narrow", 4, [](Config& c) { c.max_size = 2; c.long_chance = 40; });
  add("long_bursts", 5, [](Config& c) { c.long_chance = 90; c.bursts = 150; });
  add("backpressure", 6, [](Config& c) { c.r_ready = 25; c.b_ready = 25; c.m_ready = 30; c.link_send = 60; });
  add("full_rate", 7, [](Config& c) { c.master_gap = 0; c.r_ready = 100; c.b_ready = 100; c.m_ready = 100;
                                      c.m_resp = 100; c.link_send = 255; c.wd_late = 0; });
  add("read_rate", 11, [](Config& c) { c.write_share = 0; c.fixed_len = 15; c.bad_chance = 0; c.master_gap = 0;
                                      c.r_ready = 100; c.m_ready = 100; c.m_resp = 100; c.link_send = 255;
                                      c.bursts = 200; c.min_rate = 0.95; });
  add("write_rate", 12, [](Config& c) { c.write_share = 100; c.fixed_len = 15; c.bad_chance = 0; c.master_gap = 0;
                                       c.b_ready = 100; c.m_ready = 100; c.m_resp = 100; c.link_send = 255;
                                       c.wd_late = 0; c.bursts = 200; c.min_rate = 0.95; });
  add("unsupported", 8, [](Config& c) { c.bad_chance = 40; });
  add("link_reset", 9, [](Config& c) { c.reset_every = 3000; c.bursts = 600; });
  add("link_reset_busy", 10, [](Config& c) { c.reset_every = 800; c.bursts = 600; c.r_ready = 40; });
  add("read_table_full", 13, [](Config& c) { c.write_share = 0; c.ids = 64; c.long_chance = 0; c.master_gap = 0;
                                            c.r_ready = 5; c.m_ready = 100; c.m_resp = 100; c.link_send = 255;
                                            c.bursts = 600; c.fill_table = true; });
  add("read_feeds_w", 14, [](Config& c) { c.reset_every = 1500; c.bursts = 400; c.fill_table = false;
                                         c.read_feeds_w = true; });

  // Directed bursts: each list is issued in order, with the checks of every other test
  auto directed = [&](const char* name, uint32_t seed, std::vector<Shape> list, int repeat) {
    add(name, seed, [&](Config& c) {
      c.directed = list;
      c.bursts = static_cast<int>(list.size()) * repeat;
      c.bad_chance = 0;
    });
  };
  auto both = [](Shape s) {
    Shape w = s;
    w.write = true;
    return std::vector<Shape>{s, w};
  };
  auto join = [](std::vector<std::vector<Shape>> parts) {
    std::vector<Shape> all;
    for (auto& p : parts) all.insert(all.end(), p.begin(), p.end());
    return all;
  };
  directed("fixed_fifo", 15,
           join({both({false, kFixed, 2, 15, 0x40}), both({false, kFixed, 5, 15, 0x80}),
                 both({false, kFixed, 2, 15, 0x13C}), both({false, kFixed, 0, 255, 0x7}),
                 both({false, kFixed, 3, 8, 0x1F8})}),
           6);
  directed("device_access", 16,
           join({both({false, kIncr, 0, 0, 0x11, 0, 0}), both({false, kIncr, 1, 0, 0x22, 0, 0}),
                 both({false, kIncr, 2, 0, 0x104, 0, 0}), both({false, kIncr, 2, 0, 0x3F, 0, 0}),
                 both({false, kIncr, 1, 0, 0x3F, 0, 0}), both({false, kIncr, 2, 3, 0x20, 0, 1}),
                 both({false, kFixed, 2, 0, 0x8, 0, 0})}),
           8);
  directed("nonmodifiable_line_cross", 17,
           join({both({false, kIncr, 2, 7, 0x30, 0, 0}), both({false, kIncr, 5, 3, 0x20, 0, 0}),
                 both({false, kIncr, 0, 99, 0x3B, 0, 0}), both({false, kIncr, 3, 31, 0xFC8, 0, 2})}),
           6);
  directed("nonmodifiable_wrap", 18,
           join({both({false, kWrap, 5, 1, 0x20, 0, 0}), both({false, kWrap, 2, 15, 0x34, 0, 0}),
                 both({false, kWrap, 3, 3, 0x18, 0, 0}), both({false, kWrap, 5, 3, 0x60, 0, 0}),
                 both({false, kWrap, 4, 15, 0x150, 0, 0}), both({false, kWrap, 0, 1, 0x9, 0, 0})}),
           6);
  directed("exclusive", 19,
           join({both({false, kIncr, 3, 0, 0x48, 1, 3}), both({false, kIncr, 5, 1, 0x80, 1, 3}),
                 both({false, kIncr, 4, 3, 0x40, 1, 3}), both({false, kWrap, 3, 7, 0x10, 1, 3}),
                 both({false, kIncr, 5, 3, 0x40, 1, 3}), both({false, kIncr, 2, 1, 0x3C, 1, 3}),
                 both({false, kFixed, 5, 3, 0x20, 1, 3}), both({false, kWrap, 5, 3, 0x20, 1, 3})}),
           6);
  add("random_attributes", 20, [](Config& c) { c.lock_chance = 30; c.bursts = 500; });
  add("reset_on_take", 21, [](Config& c) { c.reset_every = 400; c.reset_on_take = true; c.bursts = 500; });

  const char* only = std::getenv("AXIB_TEST");
  int passed = 0, failed = 0;
  for (auto& cfg : tests) {
    if (only && cfg.name != only) continue;
    std::printf("axib: %s, seed %u\n", cfg.name.c_str(), cfg.seed);
    Bench bench(cfg);
    int errors = bench.run();
    std::printf("axib: %s %s\n", cfg.name.c_str(), errors ? "FAILED" : "passed");
    (errors ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
