// Port-level stand-in for the adapter pair

#pragma once

#include <deque>

#include "qd_io.h"

namespace qd {

class IdealDut : public Dut {
 public:
  int latency = 40;
  int64_t corrupt_rdat = -1;  // flip a data bit in this read data, counted from zero
  int64_t drop_cmp = -1;      // lose this completion

  void settle(DieIo io[2]) override {
    io_ = io;
    DieIo& h = io[0];
    DieIo& m = io[1];
    show(req_, m.mc_req, 2);
    show(cmp_, h.rq_cmp, 2);
    show(rdat_, h.rq_rdat, 2);
    show(srsp_, m.mc_srsp, 2);
    show(sdat_, m.mc_sdat, 2);
    Lanes<Snp> snp;
    show(snp_, snp, 1);
    h.rq_snp.valid = snp.valid & 1;
    h.rq_snp.msg = snp.msg[0];
    h.rq_req.ready = h.rst_n;
    h.rq_srsp.ready = h.rst_n;
    h.rq_sdat.ready = h.rst_n;
    m.mc_snp.ready = m.rst_n;
    m.mc_cmp.ready = m.rst_n;
    m.mc_rdat.ready = m.rst_n;
    for (int d = 0; d < 2; ++d) {
      io[d].phy_tx_valid = false;
      io[d].sb_tx_valid = false;
      io[d].apb_pready = io[d].apb_psel && io[d].apb_penable;
      io[d].apb_pslverr = false;
      io[d].apb_prdata = io[d].apb_paddr == 0x008 ? 0x13u : (0x0D2D0100u | uint32_t(d));
    }
  }

  void clock() override {
    DieIo& h = io_[0];
    DieIo& m = io_[1];
    take(h.rq_req, req_);
    home_tags_off();
    take(m.mc_cmp, cmp_);
    size_t before = rdat_.size();
    take(m.mc_rdat, rdat_);
    for (size_t i = before; i < rdat_.size(); ++i) {
      rdat_[i].second.atag = 0;
      if (rdat_count_++ == corrupt_rdat) rdat_[i].second.data[5] ^= 0x10;
    }
    if (m.mc_cmp.ready && m.mc_cmp.valid) {
      int lanes = m.mc_cmp.valid == 3 ? 2 : 1;
      for (int i = 0; i < lanes; ++i)
        if (cmp_count_++ == drop_cmp) cmp_.erase(cmp_.end() - lanes + i);
    }
    take(h.rq_srsp, srsp_);
    take(h.rq_sdat, sdat_);
    if (m.mc_snp.valid && m.mc_snp.ready) snp_.push_back({now_ + latency, m.mc_snp.msg});
    size_t before_pop = req_.size();
    pop(m.mc_req, req_);
    seen_req_ -= before_pop - req_.size();
    pop(h.rq_cmp, cmp_);
    pop(h.rq_rdat, rdat_);
    pop(m.mc_srsp, srsp_);
    pop(m.mc_sdat, sdat_);
    if (h.rq_snp.valid && h.rq_snp.ready) snp_.pop_front();
    ++now_;
  }

 private:
  template <class T> using Queue = std::deque<std::pair<uint64_t, T>>;
  DieIo* io_ = nullptr;
  uint64_t now_ = 0;
  int64_t rdat_count_ = 0, cmp_count_ = 0;
  Queue<Req> req_;
  Queue<Rsp> cmp_, srsp_;
  Queue<Dat> rdat_, sdat_;
  Queue<Snp> snp_;

  size_t seen_req_ = 0;

  // Act as the home with tag checking off: tag fields cleared, tag stores completed at once
  void home_tags_off() {
    for (size_t i = seen_req_; i < req_.size();) {
      Req& r = req_[i].second;
      if (r.op == REQ_WR_TAGS) {
        cmp_.push_back({req_[i].first + uint64_t(latency), Rsp{RSP_CMP, r.id, ST_OK}});
        req_.erase(req_.begin() + long(i));
        continue;
      }
      r.ptag = r.tagop = r.gmask = 0;
      r.atag = 0;
      if (r.op != REQ_WR_LINE) {
        r.mask = ~0ull;
        r.data = Line{};
      }
      ++i;
    }
    seen_req_ = req_.size();
  }

  template <class T> void show(Queue<T>& q, Lanes<T>& port, int width) {
    port.valid = 0;
    for (int i = 0; i < width && i < int(q.size()); ++i) {
      if (q[i].first > now_) break;
      port.msg[i] = q[i].second;
      port.valid |= uint8_t(1 << i);
    }
  }

  template <class T> void take(const Lanes<T>& port, Queue<T>& q) {
    if (!port.ready) return;
    for (int i = 0; i < 2; ++i)
      if (port.valid >> i & 1) q.push_back({now_ + latency, port.msg[i]});
  }

  template <class T> void pop(const Lanes<T>& port, Queue<T>& q) {
    if (!port.ready) return;
    for (int i = 0; i < 2; ++i)
      if (port.valid >> i & 1) q.pop_front();
  }
};

}  // namespace qd
