// Checked-read miss and tag latency tests

#pragma once

#include <set>

#include "qd_tests_tag.h"

namespace qd {

// Marker in the first two words of every 16-byte chunk of a protected line, followed by the line address
constexpr uint32_t SECRET_MARK_LO = 0x9d3e61b7u;
constexpr uint32_t SECRET_MARK_HI = 0x52c4a8f1u;

inline Line secret_line(uint64_t laddr) {
  Line line{};
  for (int chunk = 0; chunk < 4; ++chunk) {
    uint32_t words[4] = {SECRET_MARK_LO, SECRET_MARK_HI, uint32_t(laddr),
                         uint32_t(laddr >> 32) | (uint32_t(chunk) << 28)};
    memcpy(line.data() + 16 * chunk, words, 16);
  }
  return line;
}

// Watch the home's transmitted halves for the marker, the host's read data and the tag-line fills
class SecretWatch : public BenchUnit {
 public:
  struct Delivery {
    Dat dat;
    uint64_t cycle;
  };

  Bench& b;
  uint64_t halves = 0;
  std::map<uint64_t, uint64_t> seen;                  // line address to halves that carried its marker
  std::map<int, std::vector<Delivery>> delivered;     // read data at rq_rdat by identifier, this round
  std::map<int, uint64_t> mc_data_at;                 // first mc_rdat cycle by identifier, this round
  std::map<uint64_t, std::vector<uint64_t>> fill_at;  // tag-line read data cycles by address

  explicit SecretWatch(Bench& bench) : b(bench) {
    b.units.push_back(this);
    b.tagmem.on_request = [this](uint64_t addr, bool write, uint64_t) {
      if (!write) reads_.push_back(addr);
    };
  }

  ~SecretWatch() {
    b.units.erase(std::remove(b.units.begin(), b.units.end(), this), b.units.end());
    b.tagmem.on_request = nullptr;
  }

  void drive(DieIo*, uint64_t) override {}

  void sample(DieIo io[2], uint64_t now) override {
    const DieIo& home = io[HOME];
    if (home.phy_tx_valid && !b.rst[HOME]) scan(home.phy_tx_data);
    if (b.rst[HOME] || b.rst[HOST]) return;
    for (int lane = 0; lane < 2; ++lane) {
      if ((home.mc_rdat.valid >> lane & 1) && home.mc_rdat.ready)
        mc_data_at.emplace(home.mc_rdat.msg[lane].id, now);
      const DieIo& host = io[HOST];
      if ((host.rq_rdat.valid >> lane & 1) && host.rq_rdat.ready)
        delivered[host.rq_rdat.msg[lane].id].push_back({host.rq_rdat.msg[lane], now});
    }
    if (home.tl.rdata_valid && home.tl.rdata_ready && !reads_.empty()) {
      fill_at[reads_.front()].push_back(now);
      reads_.pop_front();
    }
  }

  void die_reset(int) override { reads_.clear(); }

  void new_round() {
    delivered.clear();
    mc_data_at.clear();
  }

  // First fill of a tag line at or after a cycle, or zero when none came
  uint64_t fill_after(uint64_t addr, uint64_t from) const {
    auto found = fill_at.find(addr);
    if (found == fill_at.end()) return 0;
    for (uint64_t cycle : found->second)
      if (cycle >= from) return cycle;
    return 0;
  }

 private:
  std::deque<uint64_t> reads_;

  void scan(const uint32_t* words) {
    ++halves;
    for (int i = 0; i + 3 < HALF_WORDS; ++i)
      if (words[i] == SECRET_MARK_LO && words[i + 1] == SECRET_MARK_HI)
        ++seen[uint64_t(words[i + 2]) | (uint64_t(words[i + 3] & 0x0fffffffu) << 32)];
  }
};

// Sync or async checked reads whose tag lines come from a slow tag memory, so that the memory controller's data
// reaches the home before the tag result. Mismatching reads go to lines that carry the marker, which no other
// request reads.
inline void test_tag_checked_miss(Bench& b, const TestOptions& o, bool sync) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, sync)) return;
  SecretWatch watch(b);
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;

  struct Issued {
    int id;
    Req req;
    bool secret;
    uint64_t take_from;
  };
  std::set<uint64_t> secrets;
  uint64_t tlines = (b.tagref.cfg.limit - b.tagref.cfg.base) >> 11;
  uint64_t next_tline = b.rng.below(tlines / 2);
  uint64_t tline = next_tline;
  int rounds = int(64 * std::max(0.5, o.scale));
  uint64_t secret_reads = 0, data_first = 0, mismatch_answers = 0, checked_answers = 0, plain_answers = 0;

  for (int round = 0; round < rounds && b.errors <= b.max_errors; ++round) {
    // Pick a fresh tag line in most rounds, so the lookups miss
    bool reuse = round % 4 == 3;
    if (!reuse) tline = next_tline++;
    b.tagmem.lat_min = 120 + int(b.rng.below(60));
    b.tagmem.lat_max = b.tagmem.lat_min + int(b.rng.below(120));
    b.mc.lat_min = 2 + int(b.rng.below(6));
    b.mc.lat_max = b.mc.lat_min + int(b.rng.below(20));
    b.host.rdat_ready = round % 3 == 2 ? 0.6 : 1.0;

    // Choose six distinct chunks of the tag line, two of them protected lines
    std::vector<uint64_t> chunks;
    while (chunks.size() < 6) {
      uint64_t chunk = b.rng.below(32);
      uint64_t laddr = prot_line(b, tline, chunk);
      if (std::find(chunks.begin(), chunks.end(), chunk) == chunks.end() && !secrets.count(laddr))
        chunks.push_back(chunk);
    }
    uint64_t secret[2], open[4];
    for (int i = 0; i < 2; ++i) {
      secret[i] = prot_line(b, tline, chunks[size_t(i)]);
      secrets.insert(secret[i]);
      Line data = secret_line(secret[i]);
      b.mc.mem.at(secret[i]).data = data;
      b.ref.mem.at(secret[i]).data = data;
    }
    for (int i = 0; i < 4; ++i) open[i] = prot_line(b, tline, chunks[size_t(2 + i)]);

    // Build the round: mismatching checks of the protected lines, and plain reads, matching checks, a fetch and
    // a checked write of the others
    auto read_op = [&] { return uint8_t(b.rng.below(3)); };
    auto mismatch = [&](uint64_t laddr) {
      uint8_t gmask = uint8_t(1 + b.rng.below(15));
      int g = 0;
      while (!(gmask >> g & 1)) ++g;
      Req r = make_req(read_op(), laddr, TAGOP_CHECK, gmask);
      r.ptag = uint8_t(b.tagref.tag(laddr, g) ^ (1 + b.rng.below(15)));
      return r;
    };
    auto matching = [&](uint8_t op, uint64_t laddr) {
      int g = int(b.rng.below(4));
      uint8_t gmask = uint8_t(1 << g);
      for (int other = 0; other < 4; ++other)
        if (b.tagref.tag(laddr, other) == b.tagref.tag(laddr, g)) gmask = uint8_t(gmask | (1 << other));
      Req r = make_req(op, laddr, TAGOP_CHECK, gmask);
      r.ptag = b.tagref.tag(laddr, g);
      return r;
    };
    std::vector<std::pair<Req, bool>> plan;
    plan.push_back({make_req(REQ_RD_SHARED, open[0], TAGOP_NONE), false});
    plan.push_back({mismatch(secret[0]), true});
    plan.push_back({matching(read_op(), open[1]), false});
    plan.push_back({mismatch(secret[1]), true});
    plan.push_back({make_req(REQ_RD_CUR, open[2], TAGOP_FETCH), false});
    plan.push_back({make_req(REQ_RD_CUR, open[1], TAGOP_NONE), false});
    Req write = matching(REQ_WR_LINE, open[3]);
    write.data = b.rng.line();
    plan.push_back({write, false});
    plan.push_back({matching(read_op(), open[3]), false});
    for (size_t i = plan.size() - 1; i > 0; --i) std::swap(plan[i], plan[b.rng.below(i + 1)]);

    watch.new_round();
    std::vector<Issued> issued;
    for (auto& item : plan) {
      if (!b.host.issue(item.first)) {
        b.fail("no free request identifier in round %d", round);
        return;
      }
      issued.push_back({b.host.req.queue.back().msg.id, item.first, item.second, b.now});
    }
    if (!wait_quiet(b, 30000, "the checked reads of a round")) return;
    b.run(20);

    // Check every read was answered once, with zero data for a sync mismatch and the line otherwise
    std::set<int> ids;
    for (const Issued& item : issued) {
      ids.insert(item.id);
      auto found = watch.delivered.find(item.id);
      size_t count = found == watch.delivered.end() ? 0 : found->second.size();
      if (!is_read(item.req.op)) {
        if (count) b.fail("rq_rdat delivered read data for the write %s", str(item.req).c_str());
        continue;
      }
      if (count != 1) {
        b.fail("rq_rdat delivered %zu answers for %s", count, str(item.req).c_str());
        continue;
      }
      const Dat& dat = found->second[0].dat;
      if (item.secret) {
        ++secret_reads;
        bool zero = dat.data == Line{} && dat.atag == 0;
        bool ok = sync ? dat.status == ST_TAG_MISM && zero
                       : dat.status == ST_OK && dat.data == secret_line(item.req.laddr);
        if (dat.status == ST_TAG_MISM) ++mismatch_answers;
        if (!ok)
          b.fail("mismatching %s answered %s, expected %s", str(item.req).c_str(), str(dat).c_str(),
                 sync ? "ST_TAG_MISM with zero data" : "ST_OK with the line");

        // Note whether the memory controller's data came before the tag line
        auto data_at = watch.mc_data_at.find(item.id);
        uint64_t fill = watch.fill_after(b.tagref.tline_addr(item.req.laddr), item.take_from);
        if (data_at != watch.mc_data_at.end() && fill != 0 && data_at->second < fill) ++data_first;
      } else {
        if (dat.status != ST_OK) b.fail("%s answered %s, expected ST_OK", str(item.req).c_str(), str(dat).c_str());
        if (item.req.tagop == TAGOP_CHECK) ++checked_answers;
        else ++plain_answers;
      }
    }
    for (auto& entry : watch.delivered)
      if (!ids.count(entry.first))
        b.fail("rq_rdat delivered %s, which no read of the round sent", str(entry.second[0].dat).c_str());

    if (round % 8 == 7) {
      tb.pop_faults();
      b.say("round %d: %llu mismatching reads answered, %llu with the memory's data ahead of the tag line, %llu "
            "halves scanned", round + 1, (unsigned long long)secret_reads, (unsigned long long)data_first,
            (unsigned long long)watch.halves);
    }
  }

  // Check the marker of the protected lines never left the home in sync mode, and always did in async mode
  uint64_t leaked = 0, shown = 0;
  for (uint64_t laddr : secrets) {
    auto found = watch.seen.find(laddr);
    if (found == watch.seen.end()) continue;
    ++shown;
    if (sync && leaked++ < 3)
      b.fail("the home transmitted data of line 0x%llx, which only mismatching sync checks read, in %llu halves",
             (unsigned long long)laddr, (unsigned long long)found->second);
  }
  b.say("%llu protected lines, %llu of them seen on the home's transmit side in %llu halves",
        (unsigned long long)secrets.size(), (unsigned long long)shown, (unsigned long long)watch.halves);
  if (!sync && shown != secrets.size())
    b.fail("only %llu of %llu lines returned by async mismatching reads were found by the scan",
           (unsigned long long)shown, (unsigned long long)secrets.size());

  // Read one marked line plainly, so the scan shows it can see the marker in sync mode too
  uint64_t witness = prot_line(b, next_tline, 0);
  b.mc.mem.at(witness).data = secret_line(witness);
  b.ref.mem.at(witness).data = secret_line(witness);
  one_request(b, make_req(REQ_RD_SHARED, witness, TAGOP_NONE));
  b.run(100);
  if (!watch.seen.count(witness))
    b.fail("the scan never saw the plainly read line 0x%llx", (unsigned long long)witness);

  b.say("%llu mismatching reads answered (%llu ST_TAG_MISM), %llu of them with the memory's data ahead of their tag "
        "line; %llu matching checks, %llu plain reads and fetches",
        (unsigned long long)secret_reads, (unsigned long long)mismatch_answers, (unsigned long long)data_first,
        (unsigned long long)checked_answers, (unsigned long long)plain_answers);
  if (data_first == 0) b.fail("no mismatching read had its data at mc_rdat before its tag line arrived");
  tb.finish();
}


// Idle latency through the home's tag checker with the tag lines in the tag cache: read data of a checked read
// from mc_rdat to the PHY, and requests from their last received half to mc_req. With checked_write set, only a
// sync-mode checked write is measured.
inline void test_tag_latency(Bench& b, const TestOptions& o, Figures& read_data, Figures& requests,
                             bool checked_write = false) {
  (void)o;
  TagBench tb(b);
  tb.layout();
  tb.configure(true, true);
  tb.mark();
  set_backpressure(b, 1.0);
  b.mc.hold_completions = false;

  // Warm the tag cache with a fetch of each line measured
  uint64_t tline = b.rng.below(1024);
  for (uint64_t chunk = 0; chunk < 16; ++chunk)
    b.host.issue(make_req(REQ_RD_CUR, prot_line(b, tline, chunk), TAGOP_FETCH));
  if (!wait_quiet(b, 5000, "the fetches that warm the tag cache")) return;
  b.run(200);

  b.mc.hold_completions = true;
  b.host.req.show_rate = b.host.srsp.show_rate = b.host.sdat.show_rate = 0;
  b.mc.snp.show_rate = b.mc.cmp.show_rate = b.mc.rdat.show_rate = 0;

  // Release the held completion of the last request, measuring read data or letting a write's response go
  Figures plain_data;
  auto release = [&](bool read, bool checked, int phase, int id) {
    b.run(50);
    b.mc.hold_completions = false;
    b.mc.tick(b.now, b.rng, b.epoch, false);
    b.mc.hold_completions = true;
    if (read) {
      measure_latency(b, checked ? read_data : plain_data, checked ? "checked read data" : "plain read data", HOME,
                      Bench::CH_RDAT, MK_C_DAT, phase, b.mc.rdat.show_rate, id);
    } else {
      b.mc.cmp.show_rate = 1.0;
      b.run_until([&] { return b.host.idle(); }, 2000, "the write's completion");
      b.mc.cmp.show_rate = 0;
    }
  };

  uint64_t chunk = 0, tl_reads = b.tagmem.reads;
  std::vector<int> variants = checked_write ? std::vector<int>{3} : std::vector<int>{0, 1, 2};
  for (int phase = 0; phase < 2; ++phase) {
    for (int variant : variants) {
      uint64_t laddr = prot_line(b, tline, chunk++);
      bool write = variant >= 2, checked = variant % 2 == 1;
      Req r = make_req(write ? REQ_WR_LINE : REQ_RD_SHARED, laddr, checked ? TAGOP_CHECK : TAGOP_NONE, 0x1);
      if (checked) r.ptag = b.tagref.tag(laddr, 0);
      if (write) r.data = b.rng.line();
      const char* names[4] = {"plain read", "checked read", "plain write", "checked write"};
      b.host.issue(r);
      int id = b.host.req.queue.back().msg.id;
      measure_latency(b, requests, names[variant], HOST, Bench::CH_REQ, write ? MK_C_WREQ : MK_C_REQ, phase,
                      b.host.req.show_rate, id);
      release(!write, checked, phase, id);
      if (!write) b.run_until([&] { return b.host.idle(); }, 2000, "the read data");
    }
  }
  if (b.tagmem.reads != tl_reads)
    b.fail("%llu tag-line reads during the measurements, so a lookup missed the warmed tag line",
           (unsigned long long)(b.tagmem.reads - tl_reads));
  if (checked_write)
    b.say("latency of a sync-mode checked write: last half to mc_req %d cycles (target 8)", requests.worst_rx);
  else
    b.say("latency with tag checking: checked read data from mc_rdat to PHY %d cycles (target 6), last half to "
          "mc_req %d cycles (target 8)", read_data.worst_tx, requests.worst_rx);
  set_backpressure(b, 1.0);
  b.mc.hold_completions = false;
  tb.finish();
}

// Idle latency of a sync-mode checked write from its last received half to mc_req, with its tag line cached
inline void test_checked_write_latency(Bench& b, const TestOptions& o, Figures& requests) {
  if (!power_on(b, o)) return;
  b.phy.monitor[0].keep_log = b.phy.monitor[1].keep_log = true;
  set_backpressure(b, 1.0);
  b.run(500);

  Figures read_data;
  test_tag_latency(b, o, read_data, requests, true);
}

}  // namespace qd
