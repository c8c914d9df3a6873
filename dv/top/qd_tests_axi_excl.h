// AXI exclusive pairs across link events

#pragma once

#include "qd_tests_axi_attr.h"

namespace qd {

// Responses seen at the subordinate port of each die, by ID
class ResponseLog : public BenchUnit {
 public:
  struct Seen {
    uint8_t resp;
    bool zero;
  };
  Bench& b;
  std::map<int, std::vector<Seen>> r[2], bresp[2];

  explicit ResponseLog(Bench& bench) : b(bench) { b.units.push_back(this); }
  ~ResponseLog() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  void clear(int die, int id) {
    r[die].erase(id);
    bresp[die].erase(id);
  }
  void drive(DieIo io[2], uint64_t now) override {
    (void)io;
    (void)now;
  }
  void sample(DieIo io[2], uint64_t now) override {
    (void)now;
    for (int d = 0; d < 2; ++d) {
      if (b.rst[d]) continue;
      const AxiPort& p = io[d].s_axi;
      if (p.r.valid && p.r.ready) r[d][p.r.id].push_back({p.r.resp, p.r.data == Beat{}});
      if (p.b.valid && p.b.ready) bresp[d][p.b.id].push_back({p.b.resp, true});
    }
  }
};

inline const char* resp_name(int resp) {
  static const char* names[4] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return resp >= 0 && resp < 4 ? names[resp] : "none";
}

// Where the link event meets the pair
enum PairCut {
  CUT_BETWEEN,
  CUT_READ_EARLY,
  CUT_READ_FAR,
  CUT_READ_HELD,
  CUT_WRITE_EARLY,
  CUT_WRITE_FAR,
  CUT_WRITE_HELD,
  CUTS
};

inline const char* cut_name(int cut) {
  static const char* names[CUTS] = {"between the read and the write",
                                    "just after the AR is taken",
                                    "while the far memory holds the read",
                                    "while the requester holds back the received R beats",
                                    "just after the write's W beats are taken",
                                    "while the far memory holds the write's B",
                                    "while the requester holds back the received B"};
  return names[cut];
}

// Exclusive pairs with a link reset or a retrain between and during the read and the write. The far memory's monitor
// decides every exclusive outcome, so the reference takes the reservation from what the far manager port issued
inline void test_axi_exclusive_link(Bench& b, const TestOptions& o, bool link_reset) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  ResponseLog log(b);
  int successes = 0, far_misses = 0, cut_writes = 0;

  for (int d = 0; d < 2; ++d) {
    int far = 1 - d;
    AxiManager& manager = axi.manager[d];
    AxiMemory& far_memory = axi.memory[far];
    AxiRef& ref = axi.ref[far];
    for (int cut = 0; cut < CUTS && b.errors <= b.max_errors; ++cut) {
      int actor = (cut + d) % 2 ? far : d;
      uint8_t id = uint8_t(10 + cut + 8 * d);
      uint64_t page = AXI_WINDOW[far] + (link_reset ? 0x680000 : 0x690000) + uint64_t(cut) * 4096;
      Burst bu{id, page + 0x80, 1, 4, BURST_INCR, 1, 0x3, 0x0, 0, 0};
      uint64_t laddr = bu.addr >> 6;
      ByteRange range = burst_range(bu);
      log.clear(d, id);
      if (link_reset)
        b.say("%s to %s: exclusive pair with a software link reset at the %s %s", die_name(d), die_name(far),
              die_name(actor), cut_name(cut));
      else if (actor == d)
        b.say("%s to %s: exclusive pair with a PHY retrain %s", die_name(d), die_name(far), cut_name(cut));
      else
        b.say("%s to %s: exclusive pair with a software retrain at the %s %s", die_name(d), die_name(far),
              die_name(actor), cut_name(cut));

      // Fire the link event and note what the far port had answered by then
      uint64_t far_r_at_event = 0, far_b_at_event = 0;
      bool fired = false;
      auto fire = [&] {
        fired = true;
        far_r_at_event = far_memory.r_beats;
        far_b_at_event = far_memory.b_count;
        if (!link_reset) {
          uint64_t falls = b.phy.retrains;
          if (actor == d) b.phy.force_retrain(b.now);
          else b.apb[actor].write(QD_REG_LINK_CTRL, QD_LINK_CTRL_RETRAIN);
          return wait_relinked(b, nullptr, falls);
        }
        b.apb[actor].write(QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
        b.open_window(actor);
        return wait_window(b, nullptr);
      };
      auto settle = [&] { return b.run_until([&] { return axi.idle(); }, 40000, "the exclusive pair to finish"); };
      auto hold_far = [&](bool hold) {
        far_memory.lat_min = hold ? 600 : 2;
        far_memory.lat_max = hold ? 700 : 30;
      };

      // Exclusive read
      uint64_t far_reads = far_memory.exclusive_reads, far_r_before = far_memory.r_beats, ar_before = manager.ar_count;
      hold_far(cut == CUT_READ_FAR);
      if (!axi.issue(d, make_txn(b.rng, false, bu))) {
        b.fail("the exclusive read conflicts with a transaction outstanding");
        return;
      }
      bool ok = true;
      if (cut == CUT_READ_HELD) {
        manager.r_ready = 0;
        ok = b.run_until([&] { return far_memory.r_beats >= far_r_before + 2; }, 2000, "the far read data") &&
             (b.run(200), fire());
        manager.r_ready = 1.0;
      }
      if (cut == CUT_READ_EARLY)
        ok = b.run_until([&] { return manager.ar_count > ar_before; }, 2000, "the exclusive AR") && fire();
      if (cut == CUT_READ_FAR)
        ok = b.run_until([&] { return far_memory.exclusive_reads > far_reads; }, 2000, "the far exclusive read") &&
             (b.run(20), fire());
      uint64_t far_reads_after_event = far_memory.exclusive_reads;
      if (!ok || !settle()) return;
      hold_far(false);

      // Read outcome: every beat carries one response
      const std::vector<ResponseLog::Seen>& beats = log.r[d][id];
      int read_resp = beats.empty() ? -1 : beats.front().resp;
      for (const auto& s : beats)
        if (s.resp != read_resp) b.fail("the exclusive read's beats carry different responses");
      uint64_t far_saw_read = far_memory.exclusive_reads - far_reads;
      bool read_during = fired;
      bool read_cut_required = link_reset && read_during && far_r_at_event == far_r_before;
      b.say("  exclusive read answered %s in %zu beats; the far port issued %llu exclusive reads", resp_name(read_resp),
            beats.size(), (unsigned long long)far_saw_read);
      if (beats.size() != size_t(beat_count(bu))) b.fail("the exclusive read got %zu beats", beats.size());
      if (far_saw_read > 1) b.fail("the far port issued the exclusive read %llu times", (unsigned long long)far_saw_read);
      if (!link_reset || !read_during) {
        if (read_resp != RESP_EXOKAY || far_saw_read != 1)
          b.fail("the exclusive read must be issued once at the far port and answered EXOKAY");
      } else {
        if (cut == CUT_READ_HELD && read_resp != RESP_EXOKAY)
          b.fail("the read data was received before the link reset, so it must be delivered EXOKAY");
        if (read_cut_required && read_resp != RESP_SLVERR)
          b.fail("the far memory had not answered the read when the link reset came, so it must end SLVERR");
        if (read_resp != RESP_SLVERR && !(read_resp == RESP_EXOKAY && far_saw_read == 1))
          b.fail("an exclusive read ended by a link reset may be answered only SLVERR, or EXOKAY from the far port");
        if (read_resp == RESP_SLVERR)
          for (const auto& s : beats)
            if (!s.zero) b.fail("an SLVERR beat of the cut read carries data");
        if (far_memory.exclusive_reads != far_reads_after_event)
          b.fail("the far port issued the exclusive read after the link came back");
      }

      // The far monitor holds a reservation only when the far port issued the read
      if (far_saw_read == 1) ref.monitor.held[id] = range;
      else ref.monitor.held.erase(id);
      far_misses += far_saw_read == 0;

      if (cut == CUT_BETWEEN && !fire()) return;

      // Exclusive write, whose reference outcome follows the far monitor
      Line old_line = ref.image.line(laddr);
      uint64_t far_writes = far_memory.exclusive_writes, far_done = far_memory.exokay_writes, far_w = far_memory.w_beats;
      uint64_t aw_before = manager.aw_count, w_before = manager.w_beats;
      fired = false;
      hold_far(cut == CUT_WRITE_FAR);
      if (!axi.issue(d, make_txn(b.rng, true, bu, 0))) {
        b.fail("the exclusive write conflicts with a transaction outstanding");
        return;
      }
      uint8_t predicted = manager.aw_queue.back().resp;
      Line new_line = ref.image.line(laddr);
      uint64_t far_b_before = far_memory.b_count;
      if (cut == CUT_WRITE_HELD) {
        manager.b_ready = 0;
        ok = b.run_until([&] { return far_memory.b_count > far_b_before; }, 2000, "the far write response") &&
             (b.run(200), fire());
        manager.b_ready = 1.0;
      }
      if (cut == CUT_WRITE_EARLY)
        ok = b.run_until([&] { return manager.aw_count > aw_before && manager.w_beats >= w_before + 2; }, 2000,
                         "the exclusive write's AW and W beats") &&
             fire();
      if (cut == CUT_WRITE_FAR)
        ok = b.run_until([&] { return far_memory.exclusive_writes > far_writes && far_memory.w_beats >= far_w + 2; }, 2000,
                         "the far exclusive write") &&
             (b.run(20), fire());
      uint64_t far_writes_after_event = far_memory.exclusive_writes;
      if (!ok || !settle()) return;
      hold_far(false);

      // Write outcome
      const std::vector<ResponseLog::Seen>& b_seen = log.bresp[d][id];
      int write_resp = b_seen.size() == 1 ? b_seen.front().resp : -1;
      uint64_t far_saw_write = far_memory.exclusive_writes - far_writes;
      uint64_t performed = far_memory.exokay_writes - far_done;
      bool write_during = fired;
      b.say("  exclusive write answered %s; the far port issued %llu exclusive writes and performed %llu",
            resp_name(write_resp), (unsigned long long)far_saw_write, (unsigned long long)performed);
      if (b_seen.size() != 1) b.fail("the exclusive write got %zu B responses", b_seen.size());
      if (far_saw_write > 1) b.fail("the far port issued the exclusive write %llu times", (unsigned long long)far_saw_write);
      if (write_resp == RESP_EXOKAY && (far_saw_read != 1 || performed != 1))
        b.fail("EXOKAY for an exclusive write that the far monitor did not perform");
      if (!link_reset || !write_during) {
        uint8_t want = far_saw_read == 1 ? RESP_EXOKAY : RESP_OKAY;
        if (predicted != want) b.fail("the reference predicts %s, the far monitor state %s", resp_name(predicted),
                                      resp_name(want));
        if (write_resp != want || far_saw_write != 1 || performed != (want == RESP_EXOKAY ? 1u : 0u))
          b.fail("the exclusive write must be issued once at the far port and answered %s", resp_name(want));
      } else {
        bool b_back = far_memory.b_count > far_b_before && far_b_at_event > far_b_before;
        if (cut == CUT_WRITE_HELD && write_resp != RESP_EXOKAY)
          b.fail("the write response was received before the link reset, so it must be delivered EXOKAY");
        if (!b_back && write_resp != RESP_SLVERR)
          b.fail("the far memory had not answered the write when the link reset came, so it must end SLVERR");
        if (write_resp != RESP_SLVERR && write_resp != RESP_EXOKAY)
          b.fail("an exclusive write ended by a link reset may be answered only SLVERR, or EXOKAY from the far port");
        if (far_memory.exclusive_writes != far_writes_after_event)
          b.fail("the far port issued the exclusive write after the link came back");
        cut_writes += write_resp == RESP_SLVERR;
      }
      successes += write_resp == RESP_EXOKAY;

      // A line request still expected from before the last link reset was discarded by it, since the pair is done
      for (auto* queue : {&ref.expect_reads, &ref.expect_writes})
        queue->erase(std::remove_if(queue->begin(), queue->end(), [&](const LineReq& r) { return r.epoch < b.epoch; }),
                     queue->end());

      // Memory holds the write exactly when the far monitor performed it
      ref.image.lines[laddr] = performed ? new_line : old_line;
      ref.poisoned.erase(laddr);
      Burst plain = bu;
      plain.lock = 0;
      if (!axi_one(b, axi, d, make_txn(b.rng, false, plain))) return;
      b.say("  read back %s", performed ? "the written data" : "the old data");
    }
  }
  b.say("%d exclusive writes succeeded, %d reads never reached the far port, %d writes ended SLVERR", successes,
        far_misses, cut_writes);
  if (!link_reset && successes != 2 * CUTS) b.fail("every pair across a retrain must succeed");
  axi_summary(b, axi, nullptr);
  b.drain(60000);
}

// A software link reset while the requester offers a new AR, or a new one-beat write, in every cycle, with the far
// memory holding every response past the link reset. The bursts taken before it are open when it starts, so the
// channel must not take a burst in the cycle after the start. Every burst taken before the first cycle without a
// handshake, the one taken in the start cycle included, therefore counts as taken before the link reset: it must
// end SLVERR and must never be issued at the far port once the link is back
inline void test_axi_reset_on_take(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  ResponseLog log(b);
  const int offered = 40;
  for (int d = 0; d < 2; ++d) {
    int far = 1 - d;
    AxiManager& manager = axi.manager[d];
    AxiMemory& far_memory = axi.memory[far];
    far_memory.keep_seen = true;
    for (bool write : {false, true}) {
      if (b.errors > b.max_errors) return;
      b.say("%s: a %s every cycle across a software link reset of the %s", die_name(d), write ? "new AW" : "new AR",
            die_name(d));
      far_memory.lat_min = 3000;
      far_memory.lat_max = 3200;
      if (!write) manager.r_ready = 0;
      uint64_t base = AXI_WINDOW[far] + 0x6a0000 + (write ? 0x40000 : 0) + uint64_t(d) * 0x80000;
      std::vector<Burst> bursts;
      for (int i = 0; i < offered; ++i) {
        Burst bu{uint8_t(i), base + uint64_t(i) * 4096, uint8_t(write ? 0 : 1), 5, BURST_INCR};
        log.clear(d, i);
        bursts.push_back(bu);
        axi.issue(d, make_txn(b.rng, write, bu, 0));
      }
      auto taken = [&] { return write ? manager.aw_count : manager.ar_count; };
      uint64_t first = taken();
      std::vector<uint64_t> cycles;
      auto watch = [&] {
        uint64_t before = taken();
        b.step();
        if (taken() != before) cycles.push_back(b.now - 1);
      };

      // Ask for the link reset once ten are taken, and note when the register write completes
      uint64_t start = b.now;
      while (taken() < first + 10 && b.now < start + 500 && b.errors <= b.max_errors) watch();
      uint64_t asked = b.now;
      b.apb[d].write(QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
      b.open_window(d);
      while (!b.apb[d].idle() && b.errors <= b.max_errors) watch();
      uint64_t written = b.now - 1;

      // Find the first cycle from the request on without a handshake
      while (!cycles.empty() && cycles.back() + 1 == b.now && b.errors <= b.max_errors) watch();
      std::set<uint64_t> handshakes(cycles.begin(), cycles.end());
      uint64_t gap = asked;
      while (handshakes.count(gap)) ++gap;
      size_t before_gap = 0;
      while (before_gap < cycles.size() && cycles[before_gap] < gap) ++before_gap;
      std::string pattern;
      for (size_t i = 0; i < before_gap; ++i) pattern += " " + std::to_string(int64_t(cycles[i]) - int64_t(asked));
      b.say("  %zu taken before the first cycle without a handshake, at cycles%s from the register request; the "
            "register write completed at %lld, the first gap is at %lld",
            before_gap, pattern.c_str(), (long long)(written - asked), (long long)(gap - asked));
      if (gap <= written) {
        b.fail("the channel stopped taking bursts before the link reset could start, so the start cycle was not "
               "reached");
        return;
      }
      if (before_gap >= size_t(offered)) {
        b.fail("the channel took every burst offered, so it never closed");
        return;
      }

      // Release the held channel once the link is back and let everything finish
      if (!b.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
      size_t far_seen_back = write ? far_memory.seen_aw.size() : far_memory.seen_ar.size();
      manager.r_ready = 1.0;
      far_memory.lat_min = 2;
      far_memory.lat_max = 30;
      if (!b.run_until([&] { return axi.idle(); }, 40000, "the bursts to finish")) return;

      // Bursts taken before the gap end SLVERR and never reach the far port once the link is back
      const std::vector<Burst>& seen = write ? far_memory.seen_aw : far_memory.seen_ar;
      size_t later_errors = 0;
      for (size_t i = 0; i < size_t(offered); ++i) {
        const auto& got = write ? log.bresp[d][int(i)] : log.r[d][int(i)];
        size_t want_count = write ? 1 : 2;
        bool all_err = got.size() == want_count;
        for (const auto& s : got) all_err = all_err && s.resp == RESP_SLVERR && s.zero;
        if (got.size() != want_count)
          b.fail("burst %zu got %zu responses, expected %zu", i, got.size(), want_count);
        if (i >= before_gap) {
          later_errors += all_err;
          continue;
        }
        if (!all_err)
          b.fail("burst %zu, taken at cycle %lld from the register request, before the first gap, was not answered "
                 "SLVERR",
                 i, (long long)(cycles[i] - asked));
        for (size_t k = far_seen_back; k < seen.size(); ++k)
          if (seen[k].addr == bursts[i].addr)
            b.fail("burst %zu, taken before the first gap, was issued at the far port after the link came back", i);
      }
      b.say("  the far port issued %zu of the bursts before the link came back; %zu bursts taken after the gap "
            "ended SLVERR",
            far_seen_back, later_errors);
      far_memory.seen_aw.clear();
      far_memory.seen_ar.clear();
    }
  }
  axi_summary(b, axi, nullptr);
  b.drain(60000);
}

inline bool axi_excl_test_known(const std::string& name) {
  return name == "axi_exclusive_link_reset" || name == "axi_exclusive_retrain" || name == "axi_reset_on_take";
}

inline void run_axi_excl_test(Bench& b, const TestOptions& o, const std::string& name) {
  if (name == "axi_exclusive_link_reset") test_axi_exclusive_link(b, o, true);
  if (name == "axi_exclusive_retrain") test_axi_exclusive_link(b, o, false);
  if (name == "axi_reset_on_take") test_axi_reset_on_take(b, o);
}

}  // namespace qd
