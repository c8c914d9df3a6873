// Coherent port unit testbench

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <initializer_list>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vqd_cport_tb.h"
#include "verilated.h"

namespace {

// Codes from the interface specification
constexpr unsigned kMkReq = 1, kMkWreq = 2, kMkSnp = 3, kMkRsp = 8, kMkDat = 9;
constexpr int kPoolReq = 0, kPoolWd = 1, kPoolSnp = 2, kPoolRsp = 3, kPoolDat = 4;
constexpr int kPools = 10;
constexpr int kSrcReq = 0, kSrcSnp = 1, kSrcRsp = 2, kSrcDat = 3;
constexpr int kSrcs = 4;
constexpr int kViews = 4;
constexpr int kFitW = 2;
constexpr int kSrcPool[kSrcs] = {kPoolReq, kPoolSnp, kPoolRsp, kPoolDat};
constexpr unsigned kRdShared = 0, kRdUnique = 1, kRdCur = 2, kWrLine = 4, kWrTags = 5, kEvict = 6;
constexpr unsigned kRspCmp = 0, kRspSnpI = 1, kRspSnpS = 2;
constexpr unsigned kDatRdS = 0, kDatRdU = 1, kDatRdI = 2, kDatSnpI = 3, kDatSnpS = 4;
constexpr unsigned kStOk = 0, kStErr = 1, kStTagMism = 2, kStUnknown = 3;
constexpr int kCrdW = 9;
constexpr int kHost = 0, kHome = 1;

// Receive entries advertised, per pool, by the host and by the home
constexpr int kAdvertised[2][kPools] = {{0, 0, 64, 256, 256, 0, 0, 0, 0, 0},
                                        {256, 256, 0, 64, 64, 0, 0, 0, 0, 0}};

using Vec = std::vector<uint32_t>;
using Line = std::array<uint64_t, 8>;

uint64_t get(const Vec& v, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((v[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void put(Vec& v, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      v[bit / 32] |= mask;
    } else {
      v[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
Vec load(const VlWide<N>& port) {
  Vec v(N);
  for (std::size_t i = 0; i < N; i++) v[i] = port[i];
  return v;
}

template <class T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
Vec load(T port) {
  uint64_t value = static_cast<uint64_t>(port);
  return Vec{static_cast<uint32_t>(value), static_cast<uint32_t>(value >> 32)};
}

template <std::size_t N>
void store(VlWide<N>& port, const Vec& v) {
  for (std::size_t i = 0; i < N; i++) port[i] = v[i];
}

template <class T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void store(T& port, const Vec& v) {
  port = static_cast<T>(static_cast<uint64_t>(v[0]) | static_cast<uint64_t>(v[1]) << 32);
}

Vec zeros(int bits) { return Vec(std::max(2, (bits + 31) / 32), 0u); }

// Struct layouts of qd_pkg, fields listed most significant first
class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char*, int>> fields) {
    for (const auto& field : fields) width_ += field.second;
    int pos = width_;
    for (const auto& field : fields) {
      pos -= field.second;
      lsb_[field.first] = pos;
    }
  }
  int lsb(const char* name) const { return lsb_.at(name); }
  int width() const { return width_; }

 private:
  std::map<std::string, int> lsb_;
  int width_ = 0;
};

const Layout kReqL({{"opcode", 4}, {"id", 8}, {"laddr", 42}, {"ptag", 4}, {"tagop", 2},
                    {"gmask", 4}, {"mask", 64}, {"atag", 16}, {"data", 512}});
const Layout kSnpL({{"opcode", 4}, {"id", 6}, {"laddr", 42}});
const Layout kRspL({{"opcode", 4}, {"id", 8}, {"status", 3}});
const Layout kDatL({{"opcode", 4}, {"id", 8}, {"status", 3}, {"atag", 16}, {"data", 512}});
const Layout kTxL({{"full", 1}, {"line", 1}, {"ext", 1}, {"head", 128}, {"mask", 64},
                   {"atag", 16}, {"data", 512}});
const Layout kRxL({{"head", 128}, {"mask", 64}, {"atag", 16}, {"data", 512}});

// Port messages
struct Req {
  unsigned op = 0, id = 0, ptag = 0, tagop = 0, gmask = 0, atag = 0;
  uint64_t laddr = 0, mask = 0;
  Line data{};
  bool operator==(const Req& o) const {
    return op == o.op && id == o.id && ptag == o.ptag && tagop == o.tagop && gmask == o.gmask &&
           atag == o.atag && laddr == o.laddr && mask == o.mask && data == o.data;
  }
};

struct Snp {
  unsigned op = 0, id = 0;
  uint64_t laddr = 0;
  bool operator==(const Snp& o) const { return op == o.op && id == o.id && laddr == o.laddr; }
};

struct Rsp {
  unsigned op = 0, id = 0, status = 0;
  bool operator==(const Rsp& o) const { return op == o.op && id == o.id && status == o.status; }
};

struct Dat {
  unsigned op = 0, id = 0, status = 0, atag = 0;
  Line data{};
  bool operator==(const Dat& o) const {
    return op == o.op && id == o.id && status == o.status && atag == o.atag && data == o.data;
  }
};

void pack(Vec& v, int base, const Req& r) {
  put(v, base + kReqL.lsb("opcode"), 4, r.op);
  put(v, base + kReqL.lsb("id"), 8, r.id);
  put(v, base + kReqL.lsb("laddr"), 42, r.laddr);
  put(v, base + kReqL.lsb("ptag"), 4, r.ptag);
  put(v, base + kReqL.lsb("tagop"), 2, r.tagop);
  put(v, base + kReqL.lsb("gmask"), 4, r.gmask);
  put(v, base + kReqL.lsb("mask"), 64, r.mask);
  put(v, base + kReqL.lsb("atag"), 16, r.atag);
  for (int i = 0; i < 8; i++) put(v, base + kReqL.lsb("data") + 64 * i, 64, r.data[i]);
}

Req unpack_req(const Vec& v, int base) {
  Req r;
  r.op = get(v, base + kReqL.lsb("opcode"), 4);
  r.id = get(v, base + kReqL.lsb("id"), 8);
  r.laddr = get(v, base + kReqL.lsb("laddr"), 42);
  r.ptag = get(v, base + kReqL.lsb("ptag"), 4);
  r.tagop = get(v, base + kReqL.lsb("tagop"), 2);
  r.gmask = get(v, base + kReqL.lsb("gmask"), 4);
  r.mask = get(v, base + kReqL.lsb("mask"), 64);
  r.atag = get(v, base + kReqL.lsb("atag"), 16);
  for (int i = 0; i < 8; i++) r.data[i] = get(v, base + kReqL.lsb("data") + 64 * i, 64);
  return r;
}

void pack(Vec& v, int base, const Snp& s) {
  put(v, base + kSnpL.lsb("opcode"), 4, s.op);
  put(v, base + kSnpL.lsb("id"), 6, s.id);
  put(v, base + kSnpL.lsb("laddr"), 42, s.laddr);
}

Snp unpack_snp(const Vec& v, int base) {
  Snp s;
  s.op = get(v, base + kSnpL.lsb("opcode"), 4);
  s.id = get(v, base + kSnpL.lsb("id"), 6);
  s.laddr = get(v, base + kSnpL.lsb("laddr"), 42);
  return s;
}

void pack(Vec& v, int base, const Rsp& r) {
  put(v, base + kRspL.lsb("opcode"), 4, r.op);
  put(v, base + kRspL.lsb("id"), 8, r.id);
  put(v, base + kRspL.lsb("status"), 3, r.status);
}

Rsp unpack_rsp(const Vec& v, int base) {
  Rsp r;
  r.op = get(v, base + kRspL.lsb("opcode"), 4);
  r.id = get(v, base + kRspL.lsb("id"), 8);
  r.status = get(v, base + kRspL.lsb("status"), 3);
  return r;
}

void pack(Vec& v, int base, const Dat& d) {
  put(v, base + kDatL.lsb("opcode"), 4, d.op);
  put(v, base + kDatL.lsb("id"), 8, d.id);
  put(v, base + kDatL.lsb("status"), 3, d.status);
  put(v, base + kDatL.lsb("atag"), 16, d.atag);
  for (int i = 0; i < 8; i++) put(v, base + kDatL.lsb("data") + 64 * i, 64, d.data[i]);
}

Dat unpack_dat(const Vec& v, int base) {
  Dat d;
  d.op = get(v, base + kDatL.lsb("opcode"), 4);
  d.id = get(v, base + kDatL.lsb("id"), 8);
  d.status = get(v, base + kDatL.lsb("status"), 3);
  d.atag = get(v, base + kDatL.lsb("atag"), 16);
  for (int i = 0; i < 8; i++) d.data[i] = get(v, base + kDatL.lsb("data") + 64 * i, 64);
  return d;
}

// Link images
struct TxMsg {
  bool full = false, line = false, ext = false;
  uint64_t head[2] = {0, 0};
  uint64_t mask = 0;
  unsigned atag = 0;
  Line data{};
};

struct RxEnt {
  uint64_t head[2] = {0, 0};
  uint64_t mask = 0;
  unsigned atag = 0;
  Line data{};
};

TxMsg unpack_tx(const Vec& v, int base) {
  TxMsg m;
  m.full = get(v, base + kTxL.lsb("full"), 1);
  m.line = get(v, base + kTxL.lsb("line"), 1);
  m.ext = get(v, base + kTxL.lsb("ext"), 1);
  m.head[0] = get(v, base + kTxL.lsb("head"), 64);
  m.head[1] = get(v, base + kTxL.lsb("head") + 64, 64);
  m.mask = get(v, base + kTxL.lsb("mask"), 64);
  m.atag = get(v, base + kTxL.lsb("atag"), 16);
  for (int i = 0; i < 8; i++) m.data[i] = get(v, base + kTxL.lsb("data") + 64 * i, 64);
  return m;
}

void pack(Vec& v, int base, const RxEnt& e) {
  put(v, base + kRxL.lsb("head"), 64, e.head[0]);
  put(v, base + kRxL.lsb("head") + 64, 64, e.head[1]);
  put(v, base + kRxL.lsb("mask"), 64, e.mask);
  put(v, base + kRxL.lsb("atag"), 16, e.atag);
  for (int i = 0; i < 8; i++) put(v, base + kRxL.lsb("data") + 64 * i, 64, e.data[i]);
}

uint64_t bits(uint64_t word, int lsb, int width) {
  return (word >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}

class Rng {
 public:
  explicit Rng(uint64_t seed) : gen_(seed) {}
  uint64_t u64() { return gen_(); }
  int range(int lo, int hi) { return lo + static_cast<int>(gen_() % static_cast<uint64_t>(hi - lo + 1)); }
  bool chance(double p) { return (gen_() % 1000000) < static_cast<uint64_t>(p * 1000000); }
  Line line() {
    Line l;
    for (auto& word : l) word = gen_();
    return l;
  }

 private:
  std::mt19937_64 gen_;
};

struct Tally {
  long passed = 0;
  long failed = 0;
  long cycle = 0;
  bool check(bool ok, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    if (ok) {
      passed++;
      return true;
    }
    failed++;
    if (failed <= 30) {
      char text[512];
      va_list args;
      va_start(args, fmt);
      std::vsnprintf(text, sizeof(text), fmt, args);
      va_end(args);
      std::printf("FAIL cycle %ld: %s\n", cycle, text);
    }
    return false;
  }
};

// Two-lane offer held until taken
template <class T>
struct Offer {
  int lanes = 0;
  T msg[2];
  uint64_t serial[2] = {0, 0};
};

// Records shared by the agents
// The link may lose what was taken before an episode started, and a die loses what its own link
// reset flushes
struct SentReq {
  uint64_t serial;
  Req req;
  int host_resets;
  int episodes;
  bool entry_in = false;
  bool line_in = false;
  int home_dies = 0;
};

struct SentSnp {
  uint64_t serial;
  Snp snp;
  int home_resets;
  int episodes;
};

struct McAnswer {
  bool dat = false;
  Rsp rsp;
  Dat line;
};

struct Completion {
  bool dat = false;
  Rsp rsp;
  Dat line;
};

// Read lines taken by the home, with the outcome that the tag checker gives them a cycle later
struct Judged {
  int lanes = 0;
  Dat line[2];
  bool pass[2] = {true, true};
  bool zero[2] = {false, false};
  unsigned status[2] = {0, 0};
  unsigned atag[2] = {0, 0};
};

struct Pending {
  long ready;
  RxEnt ent;
  long sent = -1;
  bool line = false;
};

struct Return {
  long due;
  int pool;
  int count;
};

enum class Phase { kInit, kLatency, kRandom, kDrain };

class Bench {
 public:
  Bench(uint64_t seed, bool overflow_mode, long random_cycles)
      : rng_(seed), seed_(seed), overflow_mode_(overflow_mode), random_cycles_(random_cycles) {
    verbose_ = std::getenv("QD_CPORT_VERBOSE") != nullptr;
    top_ = std::make_unique<Vqd_cport_tb>();
    h_req_ = zeros(2 * kReqL.width());
    h_sdat_ = zeros(2 * kDatL.width());
    h_srsp_ = zeros(2 * kRspL.width());
    m_cmp_ = zeros(2 * kRspL.width());
    m_rdat_ = zeros(2 * kDatL.width());
    m_snp_ = zeros(kSnpL.width());
    for (int die = 0; die < 2; die++) rx_ent_[die] = zeros(kPools * 2 * kRxL.width());
    for (unsigned id = 0; id < 256; id++) host_free_ids_.push_back(id);
    for (unsigned id = 0; id < 64; id++) mc_free_sids_.push_back(id);
  }

  int run();

 private:
  // Simulation
  void step();
  void drive();
  void sample();
  void eval_low();

  // Agents
  void host_drive();
  void host_sample();
  void mc_drive();
  void mc_sample();
  void link_drive();
  void link_sample();
  void episode_tick();

  // Helpers
  Req random_req(unsigned id);
  Req expected_mc(const Req& r) const;
  bool convert(int src, const TxMsg& m, int& pool, RxEnt& ent, RxEnt& line_ent, std::string& why);
  void host_die_reset();
  void home_die_reset();
  void snap();
  bool quiet() const;
  void start_episode(int kind, int skew = -1);
  void overflow_test();
  void latency_test();

  std::unique_ptr<Vqd_cport_tb> top_;
  Rng rng_;
  uint64_t seed_;
  bool overflow_mode_;
  long random_cycles_;
  Tally t_;
  long now_ = 0;
  Phase phase_ = Phase::kInit;
  uint64_t next_serial_ = 1;

  // Input images
  Vec h_req_, h_sdat_, h_srsp_, m_cmp_, m_rdat_, m_snp_;
  Vec rx_ent_[2];
  uint32_t rx_valid_[2] = {0, 0};
  uint8_t pop_[2] = {0, 0};

  // What each lane of the last take was taken as, to check its payload against
  struct Take {
    int pool = 0;
    bool wd = false;
    bool line = false;
    bool ext = false;
    long ready = 0;
  };
  Take take_[2][kSrcs][2];

  // Reset and link state
  bool rst_n_[2] = {false, false};
  bool link_up_ = false;
  bool deliver_ok_ = false;
  bool pulse_[2] = {false, false};
  int resets_[2] = {0, 0};
  long pulse_at_[2] = {-1, -1};
  long reset_until_[2] = {-1, -1};
  long snap_at_ = -1;
  long deliver_until_ = -1;
  bool first_snap_ = true;
  long release_at_[2] = {-1, -1};
  int episodes_ = 0;
  int die_resets_ = 0;

  // Link: direction d carries die d's queues to die 1 - d
  int credit_[2][kPools] = {};
  std::deque<Pending> flight_[2][kPools];
  std::deque<Return> returns_[2];
  long popped_[2] = {0, 0};

  // Host agent
  std::vector<unsigned> host_free_ids_;
  struct Outstanding {
    uint64_t serial;
    Req req;
    int host_resets;
  };
  std::map<unsigned, Outstanding> host_out_;
  Offer<Req> req_offer_;
  struct HostAnswer {
    long ready;
    uint64_t serial;
    McAnswer answer;
  };
  std::deque<HostAnswer> host_answers_;
  Offer<Rsp> srsp_offer_;
  Offer<Dat> sdat_offer_;
  bool cmp_ready_ = false, rdat_ready_ = false, snp_ready_ = false;
  long host_done_ = 0, host_errors_ = 0;

  // Memory-controller agent
  std::deque<SentReq> sent_reqs_;
  std::size_t sent_ptr_ = 0;
  std::size_t pop_ptr_ = 0;
  std::map<uint64_t, Completion> mc_resp_;
  std::map<unsigned, uint64_t> mc_flight_;
  struct McPending {
    long ready;
    Completion c;
  };
  std::deque<McPending> mc_pending_;
  Offer<Rsp> cmp_offer_;
  Offer<Dat> rdat_offer_;
  Judged judged_;
  double refuse_rate_ = 0.0;
  long refused_ = 0, zeroed_ = 0;
  void judge_drive();
  void judge_sample();
  std::vector<unsigned> mc_free_sids_;
  std::deque<SentSnp> sent_snps_;
  std::size_t snp_ptr_ = 0;
  std::map<unsigned, SentSnp> mc_open_;
  bool snp_offered_ = false;
  SentSnp snp_offer_{};
  std::map<uint64_t, McAnswer> answers_;
  bool req_ready_ = false, srsp_ready_ = false, sdat_ready_ = false;
  long mc_reqs_ = 0, snoops_done_ = 0, unknowns_ = 0;

  // Rates
  double req_rate_ = 0.5, snp_rate_ = 0.15, ready_rate_ = 0.7;
  bool issue_ = false;
  int link_delay_max_ = 12;

  // Latency probes
  long lat_tx_worst_ = 0, lat_rx_worst_ = 0, tx_count_ = 0, rx_count_ = 0;
  bool single_ = false;
  int force_id_ = -1;
  int force_sid_ = -1;
  std::deque<long> answer_delays_;
  void reuse_test();
  long stall_until_[6] = {};
  bool ready(int channel);
  bool verbose_ = false;
  int home_dies_ = 0;
  bool mc_reset_since(const SentReq& e) const { return home_dies_ > e.home_dies; }
  long rx_push_at_[2][kPools] = {};
  long tx_take_at_[2][kSrcs] = {};
  void rx_latency(int die, int pool);
};

Req Bench::random_req(unsigned id) {
  static const unsigned ops[] = {kRdShared, kRdUnique, kRdCur, kWrLine, kWrLine, kWrTags, kEvict};
  Req r;
  r.op = ops[rng_.range(0, 6)];
  r.id = id;
  r.laddr = rng_.u64() & ((1ull << 42) - 1);
  r.ptag = rng_.range(0, 15);
  r.tagop = rng_.range(0, 3);
  r.gmask = rng_.range(0, 15);
  r.mask = rng_.chance(0.5) ? ~0ull : rng_.u64();
  r.atag = (r.op == kWrLine || r.op == kWrTags) ? rng_.range(0, 65535) : 0;
  r.data = rng_.line();
  return r;
}

// The memory controller sees the requester's fields; ignored ones arrive as no mask and no data
Req Bench::expected_mc(const Req& r) const {
  Req e = r;
  if (r.op != kWrLine) {
    e.mask = ~0ull;
    e.data = Line{};
  }
  if (r.op != kWrLine && r.op != kWrTags) e.atag = 0;
  return e;
}

// Convert a transmitted message into receive entries, checking the slot rules
bool Bench::convert(int src, const TxMsg& m, int& pool, RxEnt& ent, RxEnt& line_ent,
                    std::string& why) {
  unsigned kind = bits(m.head[0], 0, 4);
  ent = RxEnt{};
  line_ent = RxEnt{};
  ent.head[0] = m.head[0];
  ent.head[1] = m.head[1];
  switch (src) {
    case kSrcReq: {
      if (kind != kMkReq && kind != kMkWreq) return why = "request kind", false;
      if (!m.full || m.line != (kind == kMkWreq)) return why = "request flags", false;
      bool partial = bits(m.head[1], 4, 1);
      if (m.ext != partial || (m.ext && kind != kMkWreq)) return why = "partial bit", false;
      if (bits(m.head[1], 21, 43) != 0) return why = "request reserved bits", false;
      unsigned op = bits(m.head[0], 4, 4);
      if (op != kWrTags && bits(m.head[1], 5, 16) != 0) return why = "request tag field", false;
      pool = kPoolReq;
      ent.mask = m.ext ? m.mask : ~0ull;
      if (kind == kMkWreq) {
        line_ent.atag = m.atag;
        line_ent.data = m.data;
      }
      return true;
    }
    case kSrcSnp:
      if (kind != kMkSnp || !m.full || m.line || m.ext) return why = "snoop flags", false;
      if (bits(m.head[0], 14, 2) != 0 || bits(m.head[0], 58, 6) != 0 || m.head[1] != 0)
        return why = "snoop reserved bits", false;
      pool = kPoolSnp;
      return true;
    case kSrcRsp:
      if (kind != kMkRsp || m.full || m.line || m.ext) return why = "response flags", false;
      if (bits(m.head[0], 19, 45) != 0 || m.head[1] != 0) return why = "response reserved bits", false;
      pool = kPoolRsp;
      return true;
    default:
      if (kind != kMkDat || m.full || !m.line || m.ext) return why = "data flags", false;
      if (bits(m.head[0], 19, 45) != 0 || m.head[1] != 0) return why = "data reserved bits", false;
      pool = kPoolDat;
      ent.atag = m.atag;
      ent.data = m.data;
      return true;
  }
}

void Bench::host_die_reset() {
  host_out_.clear();
  host_free_ids_.clear();
  for (unsigned id = 0; id < 256; id++) host_free_ids_.push_back(id);
  req_offer_ = Offer<Req>{};
  host_answers_.clear();
  srsp_offer_ = Offer<Rsp>{};
  sdat_offer_ = Offer<Dat>{};
}

void Bench::home_die_reset() {
  mc_flight_.clear();
  mc_pending_.clear();
  cmp_offer_ = Offer<Rsp>{};
  rdat_offer_ = Offer<Dat>{};
  judged_ = Judged{};
  mc_open_.clear();
  mc_free_sids_.clear();
  for (unsigned id = 0; id < 64; id++) mc_free_sids_.push_back(id);
  snp_offered_ = false;
}

// Load the credits from the advertised free entries, as the credit exchange does
void Bench::snap() {
  Vec avail[2] = {load(top_->h_cp_crd_avail), load(top_->m_cp_crd_avail)};
  for (int die = 0; die < 2; die++) {
    for (int pool = 0; pool < kPools; pool++) {
      int count = get(avail[die], pool * kCrdW, kCrdW);
      if (first_snap_) {
        t_.check(count == kAdvertised[die][pool], "die %d pool %d advertises %d, expected %d", die,
                 pool, count, kAdvertised[die][pool]);
      } else {
        t_.check(count <= kAdvertised[die][pool], "die %d pool %d advertises %d over %d", die, pool,
                 count, kAdvertised[die][pool]);
      }
      credit_[1 - die][pool] = count;
    }
    returns_[1 - die].clear();
  }
  first_snap_ = false;
  link_up_ = true;
  deliver_ok_ = true;
}

// Kinds: 0 link reset of both dies, 1 host die reset, 2 home die reset
void Bench::start_episode(int kind, int fixed_skew) {
  episodes_++;
  link_up_ = false;
  long last = now_;
  if (kind == 0) {
    int skew = (fixed_skew >= 0) ? fixed_skew : rng_.range(0, 25);
    int first = rng_.range(0, 1);
    pulse_at_[first] = now_;
    pulse_at_[1 - first] = now_ + skew;
    // The last entries that commit are written in the cycle of the first pulse and commit in the next
    deliver_until_ = now_;
    last = now_ + skew;
  } else {
    int die = (kind == 1) ? kHost : kHome;
    die_resets_++;
    int length = rng_.range(2, 8);
    reset_until_[die] = now_ + length;
    pulse_at_[1 - die] = now_ + length + rng_.range(1, 20);
    pulse_at_[die] = -1;
    deliver_until_ = now_ - 1;
    last = pulse_at_[1 - die];
    // The requester or memory controller is reset with its adapter
    if (die == kHost) {
      host_die_reset();
    } else {
      home_die_reset();
      home_dies_++;
    }
    resets_[die]++;
  }
  snap_at_ = last + rng_.range(5, 60);

  // Hold old snoops and requests at the ports across the link reset now and then
  if (rng_.chance(0.5)) stall_until_[2] = now_ + rng_.range(50, 300);
  if (rng_.chance(0.5)) stall_until_[3] = now_ + rng_.range(50, 300);
  if (verbose_) {
    std::printf("episode %d at cycle %ld: kind %d, pulses %ld %ld, snap %ld\n", episodes_, now_, kind,
                pulse_at_[0], pulse_at_[1], snap_at_);
  }
}

void Bench::episode_tick() {
  // Drop what the link holds once the unpacker can no longer commit
  if (deliver_ok_ && !link_up_ && now_ > deliver_until_) {
    deliver_ok_ = false;
    for (int d = 0; d < 2; d++) {
      for (auto& q : flight_[d]) q.clear();
    }
  }
  for (int die = 0; die < 2; die++) {
    pulse_[die] = (pulse_at_[die] == now_);
    bool in_reset = now_ < reset_until_[die];
    if (rst_n_[die] == in_reset) {
      if (!in_reset) release_at_[die] = now_;
      rst_n_[die] = !in_reset;
    }
  }
  if (snap_at_ == now_) snap();
}

// An agent sometimes stops taking a channel for a while
bool Bench::ready(int channel) {
  if (phase_ == Phase::kRandom && rng_.chance(0.002)) stall_until_[channel] = now_ + rng_.range(20, 200);
  return now_ >= stall_until_[channel] && rng_.chance(ready_rate_);
}

void Bench::host_drive() {
  // Requests
  if (req_offer_.lanes == 0 && issue_ && rst_n_[kHost] && rng_.chance(req_rate_)) {
    int lanes = (single_ || rng_.chance(0.5)) ? 1 : 2;
    for (int lane = 0; lane < lanes && !host_free_ids_.empty(); lane++) {
      // Reuse the identifier freed last half of the time
      std::size_t pick = rng_.chance(0.5)
                             ? host_free_ids_.size() - 1
                             : rng_.range(0, static_cast<int>(host_free_ids_.size()) - 1);
      if (force_id_ >= 0) {
        auto it = std::find(host_free_ids_.begin(), host_free_ids_.end(),
                            static_cast<unsigned>(force_id_));
        if (it == host_free_ids_.end()) break;
        pick = static_cast<std::size_t>(it - host_free_ids_.begin());
      }
      unsigned id = host_free_ids_[pick];
      host_free_ids_.erase(host_free_ids_.begin() + pick);
      req_offer_.msg[lane] = random_req(id);
      req_offer_.serial[lane] = next_serial_++;
      req_offer_.lanes = lane + 1;
    }
  }
  for (int lane = 0; lane < 2; lane++) pack(h_req_, lane * kReqL.width(), req_offer_.msg[lane]);
  store(top_->h_rq_req, h_req_);
  top_->h_rq_req_valid = (1u << req_offer_.lanes) - 1;

  // Snoop answers
  // Fill empty offers from answers that are due, keeping each channel in order
  for (int pass = 0; pass < 2; pass++) {
    bool want_dat = pass == 1;
    bool empty = want_dat ? sdat_offer_.lanes == 0 : srsp_offer_.lanes == 0;
    if (!empty || !rst_n_[kHost]) continue;
    int lanes = 0;
    for (auto it = host_answers_.begin(); it != host_answers_.end() && lanes < 2;) {
      if (it->ready > now_ || it->answer.dat != want_dat) {
        ++it;
        continue;
      }
      if (want_dat) {
        sdat_offer_.msg[lanes] = it->answer.line;
        sdat_offer_.serial[lanes] = it->serial;
      } else {
        srsp_offer_.msg[lanes] = it->answer.rsp;
        srsp_offer_.serial[lanes] = it->serial;
      }
      lanes++;
      it = host_answers_.erase(it);
    }
    if (want_dat) {
      sdat_offer_.lanes = lanes;
    } else {
      srsp_offer_.lanes = lanes;
    }
  }
  for (int lane = 0; lane < 2; lane++) {
    pack(h_srsp_, lane * kRspL.width(), srsp_offer_.msg[lane]);
    pack(h_sdat_, lane * kDatL.width(), sdat_offer_.msg[lane]);
  }
  store(top_->h_rq_srsp, h_srsp_);
  store(top_->h_rq_sdat, h_sdat_);
  top_->h_rq_srsp_valid = (1u << srsp_offer_.lanes) - 1;
  top_->h_rq_sdat_valid = (1u << sdat_offer_.lanes) - 1;

  // Readies
  cmp_ready_ = ready(0);
  rdat_ready_ = ready(1);
  snp_ready_ = ready(2);
  top_->h_rq_cmp_ready = cmp_ready_;
  top_->h_rq_rdat_ready = rdat_ready_;
  top_->h_rq_snp_ready = snp_ready_;
}

void Bench::mc_drive() {
  // Form a new offer from completions that are due; a waiting offer keeps its lanes
  bool cmp_empty = cmp_offer_.lanes == 0;
  bool rdat_empty = rdat_offer_.lanes == 0;
  for (auto it = mc_pending_.begin(); it != mc_pending_.end() && rst_n_[kHome];) {
    bool place = it->ready <= now_ && (it->c.dat ? (rdat_empty && rdat_offer_.lanes < 2)
                                                  : (cmp_empty && cmp_offer_.lanes < 2));
    if (!place) {
      ++it;
      continue;
    }
    if (it->c.dat) {
      rdat_offer_.msg[rdat_offer_.lanes++] = it->c.line;
    } else {
      cmp_offer_.msg[cmp_offer_.lanes++] = it->c.rsp;
    }
    it = mc_pending_.erase(it);
  }
  for (int lane = 0; lane < 2; lane++) {
    pack(m_cmp_, lane * kRspL.width(), cmp_offer_.msg[lane]);
    pack(m_rdat_, lane * kDatL.width(), rdat_offer_.msg[lane]);
  }
  store(top_->m_mc_cmp, m_cmp_);
  store(top_->m_mc_rdat, m_rdat_);
  top_->m_mc_cmp_valid = (1u << cmp_offer_.lanes) - 1;
  top_->m_mc_rdat_valid = (1u << rdat_offer_.lanes) - 1;
  judge_drive();

  // Snoops, with identifiers not open at the memory controller
  if (!snp_offered_ && issue_ && rst_n_[kHome] && !mc_free_sids_.empty() &&
      rng_.chance(snp_rate_)) {
    // Reuse the identifier freed last half of the time
    std::size_t pick = rng_.chance(0.5) ? mc_free_sids_.size() - 1
                                        : rng_.range(0, static_cast<int>(mc_free_sids_.size()) - 1);
    if (force_sid_ >= 0) {
      auto it = std::find(mc_free_sids_.begin(), mc_free_sids_.end(),
                          static_cast<unsigned>(force_sid_));
      pick = (it == mc_free_sids_.end()) ? mc_free_sids_.size()
                                         : static_cast<std::size_t>(it - mc_free_sids_.begin());
    }
    if (pick < mc_free_sids_.size()) {
      snp_offer_.snp.id = mc_free_sids_[pick];
      mc_free_sids_.erase(mc_free_sids_.begin() + pick);
      snp_offer_.snp.op = rng_.range(0, 2);
      snp_offer_.snp.laddr = rng_.u64() & ((1ull << 42) - 1);
      snp_offer_.serial = next_serial_++;
      snp_offered_ = true;
    }
  }
  pack(m_snp_, 0, snp_offer_.snp);
  store(top_->m_mc_snp, m_snp_);
  top_->m_mc_snp_valid = snp_offered_;

  req_ready_ = ready(3);
  srsp_ready_ = ready(4);
  sdat_ready_ = ready(5);
  top_->m_mc_req_ready = req_ready_;
  top_->m_mc_srsp_ready = srsp_ready_;
  top_->m_mc_sdat_ready = sdat_ready_;
}

void Bench::link_drive() {
  // Pop what was taken in the last cycle, as the packer does from its register. The heads are the entries
  // behind that pop, and the payload of the last take is read now from the two oldest entries.
  for (int d = 0; d < 2; d++) {
    if (!rst_n_[d]) pop_[d] = 0;
  }
  top_->h_pk_cp_pop = pop_[kHost];
  top_->m_pk_cp_pop = pop_[kHome];
  top_->eval();
  Vec valid[2] = {load(top_->h_cp_pk_valid), load(top_->m_cp_pk_valid)};
  Vec fits[2] = {load(top_->h_cp_pk_fit), load(top_->m_cp_pk_fit)};
  Vec msgs[2] = {load(top_->h_cp_pk_msg), load(top_->m_cp_pk_msg)};
  auto popped = [&](int d, int src) { return static_cast<int>((pop_[d] >> (src * 2)) & 1) +
                                             static_cast<int>((pop_[d] >> (src * 2 + 1)) & 1); };
  for (int d = 0; d < 2; d++) {
    for (int src = 0; src < kSrcs; src++) {
      if (phase_ != Phase::kLatency || tx_take_at_[d][src] != now_ - 1) continue;
      bool head = get(valid[d], src * kViews + popped(d, src), 1);
      t_.check(head, "die %d source %d: message taken last cycle is not at the queue head", d, src);
      if (head) lat_tx_worst_ = std::max(lat_tx_worst_, 1L);
      tx_count_++;
    }
  }

  // Read the payload of the last take. A take whose payload cycle resets the die is thrown away with it, and so
  // is one that the link model has dropped since its take.
  for (int d = 0; d < 2; d++) {
    for (int src = 0; src < kSrcs; src++) {
      for (int lane = 0; lane < 2; lane++) {
        if (!((pop_[d] >> (src * 2 + lane)) & 1) || !rst_n_[d] || pulse_[d] || !deliver_ok_) continue;
        const Take& k = take_[d][src][lane];
        TxMsg m = unpack_tx(msgs[d], (src * 2 + lane) * kTxL.width());
        int pool = 0;
        RxEnt ent, line_ent;
        std::string why;
        if (!t_.check(convert(src, m, pool, ent, line_ent, why), "die %d source %d: %s", d, src,
                      why.c_str())) {
          continue;
        }
        bool wd = (src == kSrcReq) && m.line;
        t_.check(pool == k.pool && wd == k.wd && m.line == k.line && m.ext == k.ext,
                 "die %d source %d lane %d: payload does not match the fit fields it was taken by", d, src, lane);

        // Find the request in the requester's order; a link reset may have flushed earlier ones
        long sent = -1;
        if (src == kSrcReq) {
          unsigned id = bits(m.head[0], 8, 8);
          uint64_t laddr = bits(m.head[0], 16, 42);
          while (pop_ptr_ < sent_reqs_.size()) {
            const SentReq& e = sent_reqs_[pop_ptr_++];
            if (e.req.id == id && e.req.laddr == laddr) {
              sent = static_cast<long>(pop_ptr_ - 1);
              break;
            }
          }
          t_.check(sent >= 0, "request id %u leaves the host out of order", id);
        }

        // Keep each pool in order; a write line may land a little before or after its request
        long ready = k.ready;
        if (!flight_[1 - d][pool].empty()) ready = std::max(ready, flight_[1 - d][pool].back().ready);
        flight_[1 - d][pool].push_back({ready, ent, sent, false});
        if (wd) {
          long line_ready = (phase_ == Phase::kLatency) ? ready : ready + rng_.range(-2, 6);
          if (!flight_[1 - d][kPoolWd].empty())
            line_ready = std::max(line_ready, flight_[1 - d][kPoolWd].back().ready);
          flight_[1 - d][kPoolWd].push_back({line_ready, line_ent, sent, true});
        }
      }
    }
  }

  // Take the heads by their fit fields, lane 1 only with lane 0, when their pools have credit
  for (int d = 0; d < 2; d++) {
    uint8_t take = 0;
    if (link_up_ && rst_n_[d] && rst_n_[1 - d] && !pulse_[d]) {
      for (int src = 0; src < kSrcs; src++) {
        int base = src * kViews + popped(d, src);
        int lanes = get(valid[d], base, 2);
        int count = (lanes == 3) ? 2 : (lanes & 1);
        int limit = rng_.chance(0.2) ? rng_.range(0, count) : count;
        for (int lane = 0; lane < limit; lane++) {
          int fit = get(fits[d], (base + lane) * kFitW, kFitW);
          Take& k = take_[d][src][lane];
          k.line = (fit >> 1) & 1;
          k.ext = fit & 1;
          k.pool = kSrcPool[src];
          k.wd = (src == kSrcReq) && k.line;
          if (credit_[d][k.pool] == 0 || (k.wd && credit_[d][kPoolWd] == 0)) break;
          credit_[d][k.pool]--;
          if (k.wd) credit_[d][kPoolWd]--;
          take |= 1u << (src * 2 + lane);
          popped_[d]++;
          k.ready = now_ + ((phase_ == Phase::kLatency) ? 1 : rng_.range(2, link_delay_max_));
        }
      }
    }
    pop_[d] = take;
  }

  // Deliver into each die, two a pool a cycle at most
  for (int die = 0; die < 2; die++) {
    rx_valid_[die] = 0;
    if (!deliver_ok_ || !rst_n_[die]) continue;
    for (int pool = 0; pool < kPools; pool++) {
      auto& q = flight_[die][pool];
      int limit = rng_.chance(0.2) ? 1 : 2;
      for (int lane = 0; lane < limit && !q.empty() && q.front().ready <= now_; lane++) {
        pack(rx_ent_[die], (pool * 2 + lane) * kRxL.width(), q.front().ent);
        rx_valid_[die] |= 1u << (pool * 2 + lane);
        if (q.front().sent >= 0) {
          SentReq& e = sent_reqs_[q.front().sent];
          (q.front().line ? e.line_in : e.entry_in) = true;
          e.home_dies = home_dies_;
        }
        if (phase_ == Phase::kLatency) rx_push_at_[die][pool] = now_;
        q.pop_front();
      }
    }
  }
  store(top_->h_up_rx_ent, rx_ent_[kHost]);
  store(top_->m_up_rx_ent, rx_ent_[kHome]);
  top_->h_up_rx_valid = rx_valid_[kHost];
  top_->m_up_rx_valid = rx_valid_[kHome];
  top_->h_lsm_cp_active = link_up_;
  top_->m_lsm_cp_active = link_up_;
  top_->h_lsm_cp_link_reset = pulse_[kHost];
  top_->m_lsm_cp_link_reset = pulse_[kHome];
}

void Bench::drive() {
  episode_tick();
  top_->h_rst_n = rst_n_[kHost];
  top_->m_rst_n = rst_n_[kHome];
  host_drive();
  mc_drive();
  link_drive();
}

void Bench::host_sample() {
  // Requests taken
  if (top_->h_rq_req_ready && req_offer_.lanes) {
    for (int lane = 0; lane < req_offer_.lanes; lane++) {
      const Req& r = req_offer_.msg[lane];
      host_out_[r.id] = {req_offer_.serial[lane], r, resets_[kHost]};
      sent_reqs_.push_back({req_offer_.serial[lane], r, resets_[kHost], episodes_});
      if (phase_ == Phase::kLatency) tx_take_at_[kHost][kSrcReq] = now_;
    }
    req_offer_.lanes = 0;
  }

  // Completions
  if (cmp_ready_) {
    Vec v = load(top_->h_rq_cmp);
    for (int lane = 0; lane < 2; lane++) {
      if (!((top_->h_rq_cmp_valid >> lane) & 1)) continue;
      Rsp c = unpack_rsp(v, lane * kRspL.width());
      if (phase_ == Phase::kLatency) rx_latency(kHost, kPoolRsp);
      auto it = host_out_.find(c.id);
      if (!t_.check(it != host_out_.end(), "CMP for id %u with no request outstanding", c.id)) continue;
      const Outstanding& o = it->second;
      bool read = o.req.op == kRdShared || o.req.op == kRdUnique || o.req.op == kRdCur;
      t_.check(!read, "CMP for read id %u", c.id);
      if (c.status == kStErr) {
        t_.check(o.host_resets < resets_[kHost], "error CMP for id %u with no link reset", c.id);
        t_.check(c.op == kRspCmp, "error CMP opcode %u", c.op);
        host_errors_++;
      } else {
        auto r = mc_resp_.find(o.serial);
        if (t_.check(r != mc_resp_.end() && !r->second.dat,
                     "CMP for id %u that the memory controller never sent", c.id)) {
          t_.check(r->second.rsp == c, "CMP id %u fields differ", c.id);
        }
      }
      host_out_.erase(it);
      host_free_ids_.push_back(c.id);
      host_done_++;
    }
  }
  if (rdat_ready_) {
    Vec v = load(top_->h_rq_rdat);
    for (int lane = 0; lane < 2; lane++) {
      if (!((top_->h_rq_rdat_valid >> lane) & 1)) continue;
      Dat c = unpack_dat(v, lane * kDatL.width());
      if (phase_ == Phase::kLatency) rx_latency(kHost, kPoolDat);
      auto it = host_out_.find(c.id);
      if (!t_.check(it != host_out_.end(), "RDAT for id %u with no request outstanding", c.id)) continue;
      const Outstanding& o = it->second;
      bool read = o.req.op == kRdShared || o.req.op == kRdUnique || o.req.op == kRdCur;
      t_.check(read, "RDAT for non-read id %u", c.id);
      if (c.status == kStErr) {
        static const unsigned error_op[] = {kDatRdS, kDatRdU, kDatRdI};
        t_.check(o.host_resets < resets_[kHost], "error RDAT for id %u with no link reset", c.id);
        t_.check(read && c.op == error_op[o.req.op], "error RDAT opcode %u for request %u", c.op,
                 o.req.op);
        t_.check(c.atag == 0 && c.data == Line{}, "error RDAT id %u carries data", c.id);
        host_errors_++;
      } else {
        auto r = mc_resp_.find(o.serial);
        if (t_.check(r != mc_resp_.end() && r->second.dat,
                     "RDAT for id %u that the memory controller never sent", c.id)) {
          t_.check(r->second.line == c, "RDAT id %u fields differ", c.id);
        }
      }
      host_out_.erase(it);
      host_free_ids_.push_back(c.id);
      host_done_++;
    }
  }

  // Snoops, in the memory controller's order; a link reset may lose some
  if (snp_ready_ && top_->h_rq_snp_valid) {
    Snp s = unpack_snp(load(top_->h_rq_snp), 0);
    if (phase_ == Phase::kLatency) rx_latency(kHost, kPoolSnp);
    bool found = false;
    while (snp_ptr_ < sent_snps_.size()) {
      const SentSnp& e = sent_snps_[snp_ptr_++];
      if (e.snp == s) {
        found = true;
        HostAnswer a;
        // A slow answer can outlive a link reset and meet a new snoop of the same identifier
        long delay = rng_.chance(0.1) ? rng_.range(100, 400) : rng_.range(0, 20);
        if (!answer_delays_.empty()) {
          delay = answer_delays_.front();
          answer_delays_.pop_front();
        }
        a.ready = now_ + ((phase_ == Phase::kLatency) ? 0 : delay);
        a.serial = e.serial;
        a.answer.dat = rng_.chance(0.4);
        if (a.answer.dat) {
          a.answer.line.op = rng_.chance(0.5) ? kDatSnpI : kDatSnpS;
          a.answer.line.id = s.id;
          a.answer.line.status = kStOk;
          a.answer.line.atag = rng_.range(0, 65535);
          a.answer.line.data = rng_.line();
        } else {
          a.answer.rsp.op = rng_.chance(0.5) ? kRspSnpI : kRspSnpS;
          a.answer.rsp.id = s.id;
          a.answer.rsp.status = kStOk;
        }
        answers_[e.serial] = a.answer;
        host_answers_.push_back(a);
        break;
      }
      t_.check(e.home_resets < resets_[kHome] || e.episodes < episodes_, "snoop serial %lu skipped without a link reset",
               static_cast<unsigned long>(e.serial));
    }
    t_.check(found, "snoop id %u delivered that the memory controller did not send", s.id);
  }

  // Snoop answers taken
  if (top_->h_rq_srsp_ready && srsp_offer_.lanes) {
    if (phase_ == Phase::kLatency) tx_take_at_[kHost][kSrcRsp] = now_;
    srsp_offer_.lanes = 0;
  }
  if (top_->h_rq_sdat_ready && sdat_offer_.lanes) {
    if (phase_ == Phase::kLatency) tx_take_at_[kHost][kSrcDat] = now_;
    sdat_offer_.lanes = 0;
  }
}

void Bench::mc_sample() {
  // Requests, in the requester's order; a link reset may lose some
  if (req_ready_) {
    Vec v = load(top_->m_mc_req);
    for (int lane = 0; lane < 2; lane++) {
      if (!((top_->m_mc_req_valid >> lane) & 1)) continue;
      Req r = unpack_req(v, lane * kReqL.width());
      bool found = false;
      while (sent_ptr_ < sent_reqs_.size()) {
        const SentReq& e = sent_reqs_[sent_ptr_++];
        if (e.req.id == r.id && e.req.op == r.op && e.req.laddr == r.laddr) {
          found = true;
          Req x = expected_mc(e.req);
          t_.check(x == r,
                   "request id %u op %u differs at the memory controller:%s%s%s%s", r.id, r.op,
                   x.mask != r.mask ? " mask" : "", x.atag != r.atag ? " atag" : "",
                   x.data != r.data ? " data" : "",
                   (x.ptag != r.ptag || x.tagop != r.tagop || x.gmask != r.gmask) ? " tags" : "");
          t_.check(mc_flight_.count(r.id) == 0, "second request with id %u at the memory controller",
                   r.id);
          mc_flight_[r.id] = e.serial;
          mc_reqs_++;
          if (phase_ == Phase::kLatency) rx_latency(kHome, kPoolReq);
          Completion c;
          bool read = r.op == kRdShared || r.op == kRdUnique || r.op == kRdCur;
          unsigned status = rng_.chance(0.1) ? kStTagMism : kStOk;
          if (read) {
            c.dat = true;
            c.line.op = (r.op == kRdShared) ? (rng_.chance(0.5) ? kDatRdS : kDatRdU)
                                            : (r.op == kRdUnique ? kDatRdU : kDatRdI);
            c.line.id = r.id;
            c.line.status = status;
            c.line.atag = rng_.range(0, 65535);
            if (status == kStOk) c.line.data = rng_.line();
          } else {
            c.rsp.op = kRspCmp;
            c.rsp.id = r.id;
            c.rsp.status = status;
          }
          mc_resp_[e.serial] = c;
          long latency = (phase_ == Phase::kLatency) ? 0 : rng_.range(1, 40);
          mc_pending_.push_back({now_ + latency, c});
          break;
        }
        t_.check(e.host_resets < resets_[kHost] || e.episodes < episodes_,
                 "request id %u skipped at the memory controller without a link reset", e.req.id);
        bool complete = e.entry_in && (e.req.op != kWrLine || e.line_in);
        t_.check(!complete || mc_reset_since(e), "request id %u received by the home but never issued",
                 e.req.id);
      }
      t_.check(found, "request id %u at the memory controller that the requester did not send",
               r.id);
    }
  }

  // Completions taken by the adapter
  if (top_->m_mc_cmp_ready && cmp_offer_.lanes) {
    for (int lane = 0; lane < cmp_offer_.lanes; lane++) mc_flight_.erase(cmp_offer_.msg[lane].id);
    if (phase_ == Phase::kLatency) tx_take_at_[kHome][kSrcRsp] = now_;
    cmp_offer_.lanes = 0;
  }
  judge_sample();
  if (top_->m_mc_rdat_ready && rdat_offer_.lanes) {
    // Decide now what the tag checker will say of these lines in the next cycle. A refused lane 0
    // refuses lane 1 too, as the checker keeps its lines in order.
    judged_.lanes = rdat_offer_.lanes;
    for (int lane = 0; lane < rdat_offer_.lanes; lane++) {
      const Dat& d = rdat_offer_.msg[lane];
      judged_.line[lane] = d;
      judged_.pass[lane] = !(lane == 1 && !judged_.pass[0]) && !rng_.chance(refuse_rate_);
      judged_.zero[lane] = refuse_rate_ > 0.0 && rng_.chance(0.15);
      judged_.status[lane] = judged_.zero[lane] ? kStTagMism : d.status;
      judged_.atag[lane] = rng_.range(0, 65535);
    }
    if (phase_ == Phase::kLatency) tx_take_at_[kHome][kSrcDat] = now_;
    rdat_offer_.lanes = 0;
  }

  // Snoops taken
  if (snp_offered_ && top_->m_mc_snp_ready) {
    snp_offer_.home_resets = resets_[kHome];
    snp_offer_.episodes = episodes_;
    sent_snps_.push_back(snp_offer_);
    mc_open_[snp_offer_.snp.id] = snp_offer_;
    snp_offered_ = false;
    if (phase_ == Phase::kLatency) tx_take_at_[kHome][kSrcSnp] = now_;
  }

  // Snoop answers delivered
  for (int dat = 0; dat < 2; dat++) {
    bool ready = dat ? sdat_ready_ : srsp_ready_;
    uint8_t valid = dat ? top_->m_mc_sdat_valid : top_->m_mc_srsp_valid;
    if (!ready) continue;
    Vec v = dat ? load(top_->m_mc_sdat) : load(top_->m_mc_srsp);
    for (int lane = 0; lane < 2; lane++) {
      if (!((valid >> lane) & 1)) continue;
      McAnswer got;
      got.dat = dat;
      unsigned id;
      if (dat) {
        got.line = unpack_dat(v, lane * kDatL.width());
        id = got.line.id;
      } else {
        got.rsp = unpack_rsp(v, lane * kRspL.width());
        id = got.rsp.id;
      }
      if (phase_ == Phase::kLatency) rx_latency(kHome, dat ? kPoolDat : kPoolRsp);
      auto it = mc_open_.find(id & 63);
      if (!t_.check(id < 64 && it != mc_open_.end(), "answer for snoop id %u that is not open", id)) {
        continue;
      }
      const SentSnp& s = it->second;
      if (!dat && got.rsp.op == kRspCmp && got.rsp.status == kStUnknown) {
        t_.check(s.home_resets < resets_[kHome], "unknown answer for snoop id %u with no link reset",
                 id);
        unknowns_++;
      } else {
        auto a = answers_.find(s.serial);
        if (t_.check(a != answers_.end() && a->second.dat == got.dat,
                     "answer for snoop id %u that the requester did not give", id)) {
          bool same = dat ? a->second.line == got.line : a->second.rsp == got.rsp;
          t_.check(same, "answer for snoop id %u fields differ", id);
        }
      }
      mc_open_.erase(it);
      mc_free_sids_.push_back(id & 63);
      snoops_done_++;
    }
  }
}

void Bench::link_sample() {
  // Returns of freed entries reach the sender later
  Vec freed[2] = {load(top_->h_cp_crd_free), load(top_->m_cp_crd_free)};
  for (int die = 0; die < 2; die++) {
    if (!rst_n_[die]) continue;
    for (int pool = 0; pool < kPools; pool++) {
      int count = get(freed[die], pool * 2, 2);
      t_.check(count <= 2, "die %d frees %d entries of pool %d", die, count, pool);
      if (count) returns_[1 - die].push_back({now_ + rng_.range(2, 10), pool, count});
    }
  }
  for (int d = 0; d < 2; d++) {
    while (!returns_[d].empty() && returns_[d].front().due <= now_) {
      // Returns are not ordered by due cycle, which does not matter for a count
      credit_[d][returns_[d].front().pool] += returns_[d].front().count;
      returns_[d].pop_front();
    }
  }
  if (!overflow_mode_) {
    t_.check(!(rst_n_[kHost] && top_->h_cp_lsm_overflow) && !(rst_n_[kHome] && top_->m_cp_lsm_overflow),
             "receive queue overflow");
  }
  if (rst_n_[kHost] && rst_n_[kHome]) {
    t_.check(!top_->idle_fault, "a port of the other role is not idle");
  }

  // Readiness in the first cycles after a reset
  for (int die = 0; die < 2; die++) {
    if (release_at_[die] < 0) continue;
    bool ready = die == kHost ? top_->h_rq_req_ready : top_->m_mc_snp_ready;
    if (now_ == release_at_[die]) {
      t_.check(!ready, "die %d ready in the cycle its reset ends", die);
    } else if (now_ == release_at_[die] + 1) {
      t_.check(ready, "die %d not ready one cycle after its reset ends", die);
      release_at_[die] = -1;
    }
  }
}

// Drive the outcome of the read lines taken in the previous cycle
void Bench::judge_drive() {
  uint8_t pass = 3, zero = 0;
  uint32_t status = 0, atag = 0;
  for (int lane = 0; lane < judged_.lanes; lane++) {
    if (!judged_.pass[lane]) pass &= ~(1u << lane);
    if (judged_.zero[lane]) zero |= 1u << lane;
    status |= judged_.status[lane] << (3 * lane);
    atag |= judged_.atag[lane] << (16 * lane);
  }
  top_->m_mc_rdat_pass = pass;
  top_->m_mc_rdat_zero = zero;
  top_->m_mc_rdat_status = status;
  top_->m_mc_rdat_atag = atag;
}

// A refused line is offered again later; a passing one is done at the memory controller and must
// reach the requester with its outcome applied
void Bench::judge_sample() {
  for (int lane = 0; lane < judged_.lanes; lane++) {
    Dat d = judged_.line[lane];
    if (!judged_.pass[lane]) {
      Completion c;
      c.dat = true;
      c.line = d;
      mc_pending_.push_back({now_ + rng_.range(2, 30), c});
      refused_++;
      continue;
    }
    auto it = mc_flight_.find(d.id);
    if (it != mc_flight_.end()) {
      d.status = judged_.status[lane];
      d.atag = judged_.atag[lane];
      if (judged_.zero[lane]) {
        d.data = Line{};
        zeroed_++;
      }
      mc_resp_[it->second].line = d;
      mc_flight_.erase(it);
    }
  }
  judged_.lanes = 0;
}

void Bench::sample() {
  t_.cycle = now_;
  if (rst_n_[kHost]) host_sample();
  if (rst_n_[kHome]) mc_sample();
  link_sample();
  for (int die = 0; die < 2; die++) {
    if (pulse_[die]) resets_[die]++;
  }
}

void Bench::eval_low() {
  top_->clk = 0;
  top_->eval();
}

void Bench::step() {
  drive();
  eval_low();
  sample();
  top_->clk = 1;
  top_->eval();
  now_++;
}

bool Bench::quiet() const {
  if (!host_out_.empty() || !mc_open_.empty() || !mc_pending_.empty() || req_offer_.lanes ||
      srsp_offer_.lanes || sdat_offer_.lanes || cmp_offer_.lanes || rdat_offer_.lanes ||
      snp_offered_ || !host_answers_.empty())
    return false;
  for (int d = 0; d < 2; d++) {
    if (!returns_[d].empty()) return false;
    for (const auto& q : flight_[d]) {
      if (!q.empty()) return false;
    }
  }
  return true;
}

void Bench::rx_latency(int die, int pool) {
  long latency = now_ - rx_push_at_[die][pool];
  t_.check(latency >= 1 && latency <= 2, "die %d pool %d: %ld cycles from push to port", die, pool,
           latency);
  lat_rx_worst_ = std::max(lat_rx_worst_, latency);
  rx_count_++;
}

// One message at a time on an idle link, all ports ready
void Bench::latency_test() {
  std::printf("latency: one message at a time\n");
  phase_ = Phase::kLatency;
  ready_rate_ = 1.0;
  single_ = true;
  issue_ = true;
  for (int round = 0; round < 24; round++) {
    bool request = round % 2 == 0;
    std::size_t before = request ? sent_reqs_.size() : sent_snps_.size();
    req_rate_ = request ? 1.0 : 0.0;
    snp_rate_ = request ? 0.0 : 1.0;
    long start = now_;
    while (now_ - start < 200) {
      step();
      std::size_t count = request ? sent_reqs_.size() : sent_snps_.size();
      if (count > before) {
        req_rate_ = 0.0;
        snp_rate_ = 0.0;
      }
      if (req_rate_ == 0.0 && snp_rate_ == 0.0 && quiet()) break;
    }
    t_.check(quiet(), "latency round %d did not finish", round);
  }
  single_ = false;
  std::printf("latency: %ld transmit and %ld receive probes, port to queue head %ld cycle, "
              "receive push to port at most %ld cycles\n",
              tx_count_, rx_count_, lat_tx_worst_, lat_rx_worst_);
  t_.check(tx_count_ > 0 && rx_count_ > 0, "latency probes did not run");
}

// A request and a snoop wait at stalled ports across a link reset, and their identifiers come
// back at once behind them
void Bench::reuse_test() {
  std::printf("reuse: identifiers reused across a link reset behind stalled ports\n");
  phase_ = Phase::kRandom;
  issue_ = false;
  ready_rate_ = 1.0;
  for (int i = 0; i < 3000 && !(link_up_ && quiet()); i++) step();
  for (int round = 0; round < 8; round++) {
    long far = now_ + 100000;
    stall_until_[2] = far;
    stall_until_[3] = far;
    force_id_ = 16 + round;
    force_sid_ = 8 + round;
    single_ = true;
    issue_ = true;
    req_rate_ = 1.0;
    snp_rate_ = 1.0;
    std::size_t reqs = sent_reqs_.size();
    std::size_t snps = sent_snps_.size();
    long start = now_;
    while ((sent_reqs_.size() == reqs || sent_snps_.size() == snps) && now_ - start < 2000) {
      step();
      if (sent_reqs_.size() > reqs) req_rate_ = 0.0;
      if (sent_snps_.size() > snps) snp_rate_ = 0.0;
    }

    // Stop the test when the ports never took the request and the snoop
    if (!t_.check(sent_reqs_.size() > reqs && sent_snps_.size() > snps,
                  "reuse round %d: request or snoop not taken in 2000 cycles", round)) {
      return;
    }
    for (int i = 0; i < 40; i++) step();

    // The old snoop is answered last, after the new one with the same identifier
    answer_delays_ = {80, 0};
    start_episode(0, round % 3);
    req_rate_ = 1.0;
    snp_rate_ = 1.0;
    for (int i = 0; i < 200; i++) {
      step();
      if (sent_reqs_.size() > reqs + 1) req_rate_ = 0.0;
      if (sent_snps_.size() > snps + 1) snp_rate_ = 0.0;
    }
    stall_until_[2] = now_;
    stall_until_[3] = now_;
    issue_ = false;
    force_id_ = -1;
    force_sid_ = -1;
    single_ = false;
    for (int i = 0; i < 3000 && !(link_up_ && quiet()); i++) step();
    t_.check(quiet(), "reuse round %d did not finish", round);
    answer_delays_.clear();
  }
}

void Bench::overflow_test() {
  std::printf("overflow: stray push into the host and too many answers at the home\n");
  issue_ = false;
  ready_rate_ = 1.0;
  for (int i = 0; i < 50 && !quiet(); i++) step();
  link_up_ = false;
  deliver_ok_ = false;

  // A pool the host does not take
  drive();
  RxEnt e;
  e.head[0] = kMkReq;
  pack(rx_ent_[kHost], (kPoolReq * 2) * kRxL.width(), e);
  store(top_->h_up_rx_ent, rx_ent_[kHost]);
  top_->h_up_rx_valid = 1u << (kPoolReq * 2);
  eval_low();
  t_.cycle = now_;
  top_->clk = 1;
  top_->eval();
  now_++;

  // The written entry commits in the next cycle, and the overflow flag leaves a second register after the
  // commit, so it shows three cycles after the push
  drive();
  eval_low();
  t_.check(!top_->h_cp_lsm_overflow, "overflow shown one cycle after the push");
  top_->clk = 1;
  top_->eval();
  now_++;
  drive();
  eval_low();
  t_.check(!top_->h_cp_lsm_overflow, "overflow shown two cycles after the push");
  top_->clk = 1;
  top_->eval();
  now_++;
  drive();
  eval_low();
  t_.check(top_->h_cp_lsm_overflow, "no overflow after a push into a pool the host does not take");
  top_->clk = 1;
  top_->eval();
  now_++;

  // The home advertises 64 response entries. Each answer commits in the cycle after it is written, and the flag
  // shows two cycles after the commit of the 65th.
  for (int n = 0; n < 68; n++) {
    drive();
    top_->m_mc_srsp_ready = 0;
    srsp_ready_ = false;
    RxEnt a;
    a.head[0] = kMkRsp | (static_cast<uint64_t>(kRspSnpI) << 4) | (static_cast<uint64_t>(n & 63) << 8);
    pack(rx_ent_[kHome], (kPoolRsp * 2) * kRxL.width(), a);
    store(top_->m_up_rx_ent, rx_ent_[kHome]);
    top_->m_up_rx_valid = 1u << (kPoolRsp * 2);
    eval_low();
    t_.cycle = now_;
    bool over = top_->m_cp_lsm_overflow;
    if (n <= 66) {
      t_.check(!over, "home overflow after %d answers", n);
    } else {
      t_.check(over, "no home overflow after %d answers", n);
    }
    top_->clk = 1;
    top_->eval();
    now_++;
  }
}

int Bench::run() {
  std::printf("seed %lu: reset\n", static_cast<unsigned long>(seed_));
  rst_n_[kHost] = rst_n_[kHome] = false;
  reset_until_[kHost] = reset_until_[kHome] = 5;
  for (int i = 0; i < 5; i++) step();
  snap_at_ = now_ + 4;
  for (int i = 0; i < 8; i++) step();

  if (overflow_mode_) {
    overflow_test();
  } else {
    latency_test();

    std::printf("random: %ld cycles with link resets and die resets, a fifth of the read lines "
                "refused by the tag checker a cycle late\n", random_cycles_);
    phase_ = Phase::kRandom;
    refuse_rate_ = 0.2;
    req_rate_ = 0.5;
    snp_rate_ = 0.15;
    long end = now_ + random_cycles_;
    long next_episode = now_ + rng_.range(1500, 3000);
    while (now_ < end) {
      if (now_ % 1000 == 0) ready_rate_ = rng_.chance(0.3) ? 0.3 : 0.8;
      if (now_ >= next_episode && link_up_) {
        int kind = rng_.chance(0.5) ? 0 : rng_.range(1, 2);
        start_episode(kind);
        next_episode = now_ + rng_.range(800, 3000);
      }
      step();
      if (now_ % 5000 == 0) {
        std::printf("cycle %ld: %ld completions (%ld errors), %ld requests at the controller, "
                    "%ld snoop answers (%ld unknown), %d episodes, %ld passed, %ld failed\n",
                    now_, host_done_, host_errors_, mc_reqs_, snoops_done_, unknowns_, episodes_,
                    t_.passed, t_.failed);
      }
    }

    reuse_test();

    std::printf("drain\n");
    phase_ = Phase::kDrain;
    issue_ = false;
    ready_rate_ = 0.9;
    long limit = now_ + 20000;
    while (now_ < limit && !(link_up_ && quiet())) step();
    for (int i = 0; i < 20; i++) step();
    t_.check(quiet(), "traffic did not drain: %zu requests and %zu snoops open", host_out_.size(),
             mc_open_.size());
    for (int d = 0; d < 2; d++) {
      for (int pool = 0; pool < kPools; pool++) {
        t_.check(credit_[d][pool] == kAdvertised[1 - d][pool],
                 "direction %d pool %d ends with %d credits, expected %d", d, pool,
                 credit_[d][pool], kAdvertised[1 - d][pool]);
      }
    }
    std::printf("seed %lu: %ld completions (%ld errors), %ld snoop answers (%ld unknown), "
                "%d episodes (%d die resets), %ld messages over the link, %ld read lines refused "
                "a cycle late and %ld zeroed\n",
                static_cast<unsigned long>(seed_), host_done_, host_errors_, snoops_done_,
                unknowns_, episodes_, die_resets_, popped_[0] + popped_[1], refused_, zeroed_);
    t_.check(refused_ > 0 && zeroed_ > 0, "no read line was refused or zeroed");
  }
  top_->final();
#if VM_COVERAGE
  // Write the counts while the model that owns them still exists
  const char* file = Verilated::commandArgsPlusMatch("coverage_file=");
  Verilated::threadContextp()->coveragep()->write(
      (file && *file) ? file + std::strlen("+coverage_file=") : "coverage.dat");
#endif
  std::printf("%ld passed, %ld failed\n", t_.passed, t_.failed);
  return t_.failed == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool overflow_mode = false;
  long cycles = 40000;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+cycles=", 8) == 0) cycles = std::strtol(argv[i] + 8, nullptr, 0);
    if (std::strcmp(argv[i], "+overflow") == 0) overflow_mode = true;
  }
  Bench bench(seed, overflow_mode, cycles);
  return bench.run();
}
