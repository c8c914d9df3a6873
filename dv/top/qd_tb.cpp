// Two-die testbench on the Verilated adapter

#include <memory>

#include "Vqd_top.h"
#include "Vqd_top__Dpi.h"
#include "qd_axi_ports.h"
#include "qd_tests_chk.h"
#include "qd_tests_axi.h"
#include "qd_tests_axi_link.h"
#include "qd_tests_credit.h"
#include "qd_tests_lp.h"
#include "qd_tests_nak_fall.h"
#include "qd_tests_nak_grant.h"
#include "qd_tests_nak_reset.h"
#include "qd_tests_phy.h"
#include "qd_tests_reset_cut.h"
#include "qd_tests_rx_window.h"
#include "qd_tests_tag.h"
#include "qd_tests_tag_miss.h"
#include "svdpi.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

// Take the scope table only where the build provides it; without it the tag error injection fails its test
#if __has_include("verilated_syms.h")
#include "verilated_syms.h"
#define QD_SCOPE_TABLE 1
#else
#define QD_SCOPE_TABLE 0
#endif
#if VM_TRACE
#include "verilated_fst_c.h"
#endif

using namespace qd;

namespace {

// Copy packed words to and from Verilated ports
template <std::size_t N> void to_port(VlWide<N>& port, const uint32_t* w) {
  for (std::size_t i = 0; i < N; ++i) port[i] = w[i];
}
inline void to_port(QData& port, const uint32_t* w) { port = uint64_t(w[0]) | (uint64_t(w[1]) << 32); }
inline void to_port(IData& port, const uint32_t* w) { port = w[0]; }
template <std::size_t N> void from_port(const VlWide<N>& port, uint32_t* w) {
  for (std::size_t i = 0; i < N; ++i) w[i] = port[i];
}
inline void from_port(QData port, uint32_t* w) {
  w[0] = uint32_t(port);
  w[1] = uint32_t(port >> 32);
}
inline void from_port(IData port, uint32_t* w) { w[0] = port; }

template <class P, class T> void put(P& port, const Lanes<T>& lanes) {
  uint32_t w[48] = {};
  pack(w, 0, lanes.msg[0]);
  pack(w, bits_of<T>(), lanes.msg[1]);
  to_port(port, w);
}

template <class P, class T> void get(const P& port, Lanes<T>& lanes) {
  uint32_t w[48] = {};
  from_port(port, w);
  unpack(w, 0, lanes.msg[0]);
  unpack(w, bits_of<T>(), lanes.msg[1]);
}

class VlDut : public Dut {
 public:
  VlDut(VerilatedContext* context, bool trace) : ctx_(context) {
    top_[0] = std::make_unique<Vqd_top>(ctx_, "host");
    top_[1] = std::make_unique<Vqd_top>(ctx_, "home");

    // Give the asynchronous reset a falling edge, as at power-on
    for (auto& t : top_) {
      t->clk = 0;
      t->rst_n = 1;
      t->eval();
      t->rst_n = 0;
      t->eval();
    }
#if VM_TRACE
    if (trace) {
      ctx_->traceEverOn(true);
      for (int d = 0; d < 2; ++d) {
        trace_[d] = std::make_unique<VerilatedFstC>();
        top_[d]->trace(trace_[d].get(), 99);
        trace_[d]->open(d ? "home.fst" : "host.fst");
      }
    }
#else
    (void)trace;
#endif
  }

  ~VlDut() override {
#if VM_TRACE
    for (auto& t : trace_)
      if (t) t->close();
#endif
  }

  void settle(DieIo io[2]) override {
    for (int d = 0; d < 2; ++d) {
      Vqd_top& t = *top_[d];
      DieIo& p = io[d];
      t.clk = 0;
      t.rst_n = p.rst_n;
      t.role_home = p.role_home;

      // PHY and sideband
      to_port(t.phy_rx_data, p.phy_rx_data);
      t.phy_rx_valid = p.phy_rx_valid;
      t.phy_link_up = p.phy_link_up;
      t.phy_width_x8 = p.phy_width_x8;
      t.phy_retrain_ack = p.phy_retrain_ack;
      t.sb_tx_ready = p.sb_tx_ready;
      t.sb_rx_msg = p.sb_rx_msg;
      t.sb_rx_valid = p.sb_rx_valid;

      // Requester port inputs
      t.rq_req_valid = p.rq_req.valid;
      put(t.rq_req, p.rq_req);
      t.rq_snp_ready = p.rq_snp.ready;
      t.rq_cmp_ready = p.rq_cmp.ready;
      t.rq_srsp_valid = p.rq_srsp.valid;
      put(t.rq_srsp, p.rq_srsp);
      t.rq_rdat_ready = p.rq_rdat.ready;
      t.rq_sdat_valid = p.rq_sdat.valid;
      put(t.rq_sdat, p.rq_sdat);

      // Memory-controller port inputs
      t.mc_req_ready = p.mc_req.ready;
      t.mc_snp_valid = p.mc_snp.valid;
      uint32_t w[2] = {};
      pack(w, 0, p.mc_snp.msg);
      to_port(t.mc_snp, w);
      t.mc_cmp_valid = p.mc_cmp.valid;
      put(t.mc_cmp, p.mc_cmp);
      t.mc_srsp_ready = p.mc_srsp.ready;
      t.mc_rdat_valid = p.mc_rdat.valid;
      put(t.mc_rdat, p.mc_rdat);
      t.mc_sdat_ready = p.mc_sdat.ready;

      // Registers
      t.apb_psel = p.apb_psel;
      t.apb_penable = p.apb_penable;
      t.apb_pwrite = p.apb_pwrite;
      t.apb_paddr = p.apb_paddr;
      t.apb_pwdata = p.apb_pwdata;
      t.apb_pstrb = p.apb_pstrb;
      t.apb_pprot = 0;

      // Tag-line port
      t.tl_req_ready = p.tl.req_ready;
      t.tl_rdata_valid = p.tl.rdata_valid;
      to_port(t.tl_rdata, p.tl.rdata);
      t.tl_wrsp_valid = p.tl.wrsp_valid;

      // AXI4 and stream
      axi_inputs(t, p);

      t.eval();

      // Outputs
      from_port(t.phy_tx_data, p.phy_tx_data);
      p.phy_tx_valid = t.phy_tx_valid;
      p.phy_retrain_req = t.phy_retrain_req;
      p.sb_tx_msg = t.sb_tx_msg;
      p.sb_tx_valid = t.sb_tx_valid;
      p.rq_req.ready = t.rq_req_ready;
      p.rq_snp.valid = t.rq_snp_valid;
      from_port(t.rq_snp, w);
      unpack(w, 0, p.rq_snp.msg);
      p.rq_cmp.valid = t.rq_cmp_valid;
      get(t.rq_cmp, p.rq_cmp);
      p.rq_srsp.ready = t.rq_srsp_ready;
      p.rq_rdat.valid = t.rq_rdat_valid;
      get(t.rq_rdat, p.rq_rdat);
      p.rq_sdat.ready = t.rq_sdat_ready;
      p.mc_req.valid = t.mc_req_valid;
      get(t.mc_req, p.mc_req);
      p.mc_snp.ready = t.mc_snp_ready;
      p.mc_cmp.ready = t.mc_cmp_ready;
      p.mc_srsp.valid = t.mc_srsp_valid;
      get(t.mc_srsp, p.mc_srsp);
      p.mc_rdat.ready = t.mc_rdat_ready;
      p.mc_sdat.valid = t.mc_sdat_valid;
      get(t.mc_sdat, p.mc_sdat);
      p.tl.req_valid = t.tl_req_valid;
      p.tl.req_write = t.tl_req_write;
      p.tl.req_addr = t.tl_req_addr;
      from_port(t.tl_req_data, p.tl.req_data);
      p.tl.rdata_ready = t.tl_rdata_ready;
      p.tl.wrsp_ready = t.tl_wrsp_ready;
      p.apb_prdata = t.apb_prdata;
      p.apb_pready = t.apb_pready;
      p.apb_pslverr = t.apb_pslverr;
      p.irq = t.irq;
      axi_outputs(t, p);
    }
    ctx_->timeInc(1);
  }

  void clock() override {
    dump();
    for (auto& t : top_) {
      t->clk = 1;
      t->eval();
    }
    ctx_->timeInc(1);
    dump();
  }

  int assertion_errors() const override { return ctx_->errorCount(); }

  // Reach the replay buffer's macro model through its exported function. Bit b of a row sits in macro
  // column b / 256.
  bool flip_replay_bit(int die, int row, int bit) override {
    char name[200];
    snprintf(name, sizeof name, "%s.qd_top.u_rply.u_rb.u_ram.g_macro.g_row[0].g_col[%d].g_256x256.u_macro",
             die ? "home" : "host", bit / 256);
    svScope scope = svGetScopeFromName(name);
    if (!scope) return false;
    svSetScope(scope);
    fakeram7_256x256_flip(row, bit % 256);
    return true;
  }

  uint64_t* memory_word(int die, const std::string& path_end, int row) override {
#if QD_SCOPE_TABLE
    std::string start = die ? "home." : "host.";
    for (auto& entry : *ctx_->scopeNameMap()) {
      std::string name = entry.first;
      if (name.rfind(start, 0) != 0 || name.size() < path_end.size() ||
          name.compare(name.size() - path_end.size(), path_end.size(), path_end) != 0)
        continue;
      const VerilatedVar* var = entry.second->varFind("mem_q");
      if (!var || row < 0 || row >= var->elements(1)) return nullptr;
      return static_cast<uint64_t*>(var->datap()) + row;
    }
#else
    (void)die;
    (void)path_end;
    (void)row;
#endif
    return nullptr;
  }

 private:
  VerilatedContext* ctx_;
  std::unique_ptr<Vqd_top> top_[2];
#if VM_TRACE
  std::unique_ptr<VerilatedFstC> trace_[2];
  void dump() {
    for (auto& t : trace_)
      if (t) t->dump(ctx_->time());
  }
#else
  void dump() {}
#endif
};

struct Args {
  std::string test = "link_up";
  uint64_t seed = 1;
  double scale = 1.0;
  bool verbose = false;
  bool trace = false;
  int sb_latency = 20;
};

// Run one bench on a fresh pair of models
template <class Body> int run_bench(const Args& a, int argc, char** argv, Body body) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);
  VlDut dut(context.get(), a.trace);
  Bench bench(dut, a.seed);
  bench.verbose = a.verbose;
  bench.phy.cfg.sb_latency = a.sb_latency;
  body(bench);
  bench.summary();
#if VM_COVERAGE
  qd_coverage_write(context.get());
#endif
  return bench.errors;
}

}  // namespace

int main(int argc, char** argv) {
  Args a;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) a.test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) a.seed = std::stoull(arg.substr(6));
    if (arg.rfind("+scale=", 0) == 0) a.scale = std::stod(arg.substr(7));
    if (arg == "+verbose") a.verbose = true;
    if (arg == "+trace") a.trace = true;
    if (arg.rfind("+sb_latency=", 0) == 0) a.sb_latency = std::stoi(arg.substr(12));
  }
  printf("test %s seed %llu\n", a.test.c_str(), (unsigned long long)a.seed);
  TestOptions o;
  o.scale = a.scale;
  int errors = 0;
  bool known = true;
  std::string note;
  char text[200];

  if (a.test == "link_up") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_link_up(b, o, -1); });
  } else if (a.test == "link_up_skew_host") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_link_up(b, o, HOST); });
  } else if (a.test == "link_up_skew_home") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_link_up(b, o, HOME); });
  } else if (a.test == "directed_coherent") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_directed(b, o); });
  } else if (a.test == "random_coherent") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_random(b, o); });
  } else if (a.test == "latency" || a.test == "targets_latency") {
    Figures fig, read_data, requests;
    bool tags = a.test == "targets_latency";
    errors = run_bench(a, argc, argv, [&](Bench& b) {
      fig = test_latency(b, o);
      if (tags) test_tag_latency(b, o, read_data, requests);
    });
    if (tags) {
      snprintf(text, sizeof text, "TARGET latency: worst port to PHY %d (at most 6), last half to port %d (at most 8)",
               fig.worst_tx, fig.worst_rx);
      note = text;
      snprintf(text, sizeof text,
               "\nTARGET checked read latency: mc_rdat to PHY %d (at most 6) with the tag line cached",
               read_data.worst_tx);
      note += text;
      snprintf(text, sizeof text,
               "\nTARGET home receive latency: last half to mc_req %d (at most 8) through the tag checker, plain "
               "read, checked read and plain write",
               requests.worst_rx);
      note += text;
      if (fig.worst_tx < 0 || fig.worst_rx < 0 || fig.worst_tx > 6 || fig.worst_rx > 8) ++errors;
      if (read_data.worst_tx < 0 || read_data.worst_tx > 6 || requests.worst_rx < 0 || requests.worst_rx > 8) ++errors;
    }
  } else if (a.test == "targets_latency_checked_write") {
    Figures requests;
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_checked_write_latency(b, o, requests); });
    snprintf(text, sizeof text,
             "TARGET checked write latency: last half to mc_req %d (at most 8) in sync mode with the tag line cached",
             requests.worst_rx);
    note = text;
    if (requests.worst_rx < 0 || requests.worst_rx > 8) ++errors;
  } else if (a.test == "throughput" || a.test == "targets_throughput") {
    Figures fig;
    errors = run_bench(a, argc, argv, [&](Bench& b) { fig = test_throughput(b, o, 0.0); });
    if (a.test == "targets_throughput") {
      snprintf(text, sizeof text, "TARGET throughput: %.3f lines per flit (at least 2.85)", fig.lines_per_flit);
      note = text;
      if (fig.lines_per_flit < 2.85) ++errors;
    }
  } else if (a.test == "targets_goodput") {

    // Measure over a long window, since about one flit in 500 is lost
    o.scale = std::max(o.scale, 5.0);
    Figures clean, lossy;
    errors = run_bench(a, argc, argv, [&](Bench& b) { clean = test_throughput(b, o, 0.0); });
    errors += run_bench(a, argc, argv, [&](Bench& b) { lossy = test_throughput(b, o, 1e-3); });
    double ratio = clean.lines_per_flit > 0 ? lossy.lines_per_flit / clean.lines_per_flit : 0;
    snprintf(text, sizeof text, "TARGET goodput: %.3f of the error-free run (%.3f against %.3f lines per flit, at least 0.95)",
             ratio, lossy.lines_per_flit, clean.lines_per_flit);
    note = text;
    if (ratio < 0.95) ++errors;
  } else if (a.test == "reset_host") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_reset(b, o, HOST); });
  } else if (a.test == "reset_home") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_reset(b, o, HOME); });
  } else if (a.test == "first_cycle") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_first_cycle(b, o); });
  } else if (a.test == "retrain") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_retrain(b, o, 20); });
  } else if (a.test == "retrain_slow_sideband") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_retrain(b, o, 150); });
  } else if (a.test == "errors") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_errors(b, o, 1e-3); });
  } else if (a.test == "errors_heavy") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_errors(b, o, 1e-2); });
  } else if (a.test == "stall") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_stall(b, o); });
  } else if (a.test == "link_reset") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_link_reset(b, o); });
  } else if (a.test == "counters") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_counters(b, o); });
  } else if (a.test == "full_buffer_ack") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_full_buffer(b, o, false); });
  } else if (a.test == "full_buffer_timer") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_full_buffer(b, o, true); });
  } else if (a.test == "seq_wrap") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_seq_wrap(b, o); });
  } else if (a.test == "retrain_credits") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_retrain_credits(b, o); });
  } else if (a.test == "retrain_nested") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_retrain_nested(b, o); });
  } else if (a.test == "fatal_encoding") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_fatal(b, o, FATAL_ENCODING_CASE); });
  } else if (a.test == "fatal_credit") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_fatal(b, o, FATAL_CREDIT_CASE); });
  } else if (a.test == "fatal_retrain") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_fatal(b, o, FATAL_RETRAIN_CASE); });
  } else if (a.test == "fatal_retrain_oneway") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_fatal(b, o, FATAL_RETRAIN_ONEWAY_CASE); });
  } else if (a.test == "fatal_peer") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_fatal(b, o, FATAL_PEER_CASE); });
  } else if (a.test == "r1_straddle") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_r1_straddle(b, o); });
  } else if (a.test == "r2_snoop_unknown") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_r2_snoop_unknown(b, o); });
  } else if (a.test == "r4_skew_host") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_r4_skew(b, o, HOST); });
  } else if (a.test == "r4_skew_home") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_r4_skew(b, o, HOME); });
  } else if (a.test == "late_seq_sync") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_late_seq_sync(b, o); });
  } else if (a.test == "resync_sideband_limits" || a.test == "resync_sideband_limits_x8") {
    bool x8 = a.test == "resync_sideband_limits_x8";
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_resync_sideband_limits(b, o, x8); });
  } else if (a.test == "degrade_retrain_credits" || a.test == "degrade_retrain_in_resync") {
    double x16 = 0, x8 = 0;
    bool nested = a.test == "degrade_retrain_in_resync";
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_degrade(b, o, nested, x16, x8); });
    double ratio = x16 > 0 ? x8 / x16 : 0;
    snprintf(text, sizeof text, "TARGET x8 throughput: %.3f lines per cycle at x8 against %.3f at x16 (%.2f, about 0.5)",
             x8, x16, ratio);
    note = text;
    if (ratio < 0.45 || ratio > 0.55) ++errors;
  } else if (a.test == "rb_corrected") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_rb_error(b, o, false); });
  } else if (a.test == "rb_uncorrectable") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_rb_error(b, o, true); });
  } else if (a.test == "lp_entry_exit") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_entry_exit(b, o); });
  } else if (a.test == "lp_both") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_both(b, o); });
  } else if (a.test == "lp_peer_streams") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_peer_streams(b, o); });
  } else if (a.test == "lp_port_at_drain_end") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_port_at_drain_end(b, o); });
  } else if (a.test == "lp_port_at_drain_start") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_port_at_drain_start(b, o); });
  } else if (a.test == "lp_drain_faults") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_drain_faults(b, o); });
  } else if (a.test == "lp_reset") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_reset(b, o); });
  } else if (a.test == "lp_wake_one_sided") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_wake_one_sided(b, o); });
  } else if (a.test == "credit_edges") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_credit_edges(b, o); });
  } else if (a.test == "crdinit_take") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_crdinit_take(b, o); });
  } else if (a.test == "take_reset_x16" || a.test == "take_reset_x8" || a.test == "take_retrain_x16" ||
             a.test == "take_retrain_x8") {
    bool reset = a.test.find("reset") != std::string::npos, x8 = a.test.find("x8") != std::string::npos;
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_take_race(b, o, reset, x8); });
  } else if (a.test == "tag_checked_miss_sync" || a.test == "tag_checked_miss_async") {
    bool sync = a.test == "tag_checked_miss_sync";
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_tag_checked_miss(b, o, sync); });
  } else if (a.test == "rx_commit_window_x16" || a.test == "rx_commit_window_x8") {
    bool x8 = a.test == "rx_commit_window_x8";
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_rx_commit_window(b, o, x8); });
  } else if (a.test == "errors_long") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_errors_long(b, o); });
  } else if (a.test == "lp_nak_at_quiet") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_lp_nak_at_quiet(b, o); });
  } else if (a.test == "replay_timeout_lowered") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_replay_timeout_lowered(b, o); });
  } else if (a.test == "nak_at_grant") {
    errors = run_bench(a, argc, argv, [&](Bench& b) { test_nak_at_grant(b, o); });
  } else if (axi_test_known(a.test)) {
    AxiOutcome outcome;
    errors = run_bench(a, argc, argv, [&](Bench& b) { outcome = run_axi_test(b, o, a.test); });
    errors += outcome.missed;
    note = outcome.note;
  } else if (axi_link_test_known(a.test)) {
    AxiOutcome outcome;
    errors = run_bench(a, argc, argv, [&](Bench& b) { outcome = run_axi_link_test(b, o, a.test); });
    errors += outcome.missed;
    note = outcome.note;
  } else if (reset_cut_test_known(a.test)) {
    errors = run_bench(a, argc, argv, [&](Bench& b) { run_reset_cut_test(b, o, a.test); });
  } else if (nak_reset_test_known(a.test)) {
    errors = run_bench(a, argc, argv, [&](Bench& b) { run_nak_reset_test(b, o, a.test); });
  } else if (nak_fall_test_known(a.test)) {
    errors = run_bench(a, argc, argv, [&](Bench& b) { run_nak_fall_test(b, o, a.test); });
  } else if (is_tag_test(a.test)) {
    TagResult r;
    errors = run_bench(a, argc, argv, [&](Bench& b) { r = tag_test(a.test, b, o); });
    errors += r.missed;
    note = r.note;
  } else {
    known = false;
  }

  if (!known) {
    printf("RESULT %s seed=%llu: FAIL (no such test)\n", a.test.c_str(), (unsigned long long)a.seed);
    return 1;
  }
  if (!note.empty()) printf("%s\n", note.c_str());
  printf("RESULT %s seed=%llu: %s (%d errors)\n", a.test.c_str(), (unsigned long long)a.seed, errors ? "FAIL" : "PASS",
         errors);
  return errors ? 1 : 0;
}
