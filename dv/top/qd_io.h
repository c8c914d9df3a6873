// Port image of one die

#pragma once

#include <functional>

#include "qd_axi_io.h"
#include "qd_msg.h"

namespace qd {

using Report = std::function<void(const std::string&)>;

template <class T> struct Lanes {
  uint8_t valid = 0;
  bool ready = false;
  T msg[2];
};

struct One {
  bool valid = false;
  bool ready = false;
  Snp msg;
};

// Home tag-line port
struct TagLinePort {
  bool req_valid = false, req_ready = false, req_write = false;
  uint64_t req_addr = 0;
  uint32_t req_data[16] = {};
  bool rdata_valid = false, rdata_ready = false;
  uint32_t rdata[16] = {};
  bool wrsp_valid = false, wrsp_ready = false;
};

struct DieIo {
  // Straps and reset
  bool rst_n = false;
  bool role_home = false;

  // PHY and sideband
  uint32_t phy_tx_data[HALF_WORDS] = {};
  bool phy_tx_valid = false;
  uint32_t phy_rx_data[HALF_WORDS] = {};
  bool phy_rx_valid = false;
  bool phy_link_up = false;
  bool phy_width_x8 = false;
  bool phy_retrain_req = false;
  bool phy_retrain_ack = false;
  uint32_t sb_tx_msg = 0;
  bool sb_tx_valid = false;
  bool sb_tx_ready = false;
  uint32_t sb_rx_msg = 0;
  bool sb_rx_valid = false;

  // Host requester port
  Lanes<Req> rq_req;
  One rq_snp;
  Lanes<Rsp> rq_cmp;
  Lanes<Rsp> rq_srsp;
  Lanes<Dat> rq_rdat;
  Lanes<Dat> rq_sdat;

  // Home memory-controller port
  Lanes<Req> mc_req;
  One mc_snp;
  Lanes<Rsp> mc_cmp;
  Lanes<Rsp> mc_srsp;
  Lanes<Dat> mc_rdat;
  Lanes<Dat> mc_sdat;

  // AXI4 subordinate and manager, stream in and out
  AxiPort s_axi;
  AxiPort m_axi;
  StreamPort st_in;
  StreamPort st_out;
  // Tag-line port
  TagLinePort tl;

  // Registers
  bool apb_psel = false, apb_penable = false, apb_pwrite = false;
  uint32_t apb_paddr = 0, apb_pwdata = 0, apb_pstrb = 0xf;
  uint32_t apb_prdata = 0;
  bool apb_pready = false, apb_pslverr = false, irq = false;
};

// Device under test seen through port images
class Dut {
 public:
  virtual ~Dut() {}
  virtual void settle(DieIo io[2]) = 0;
  virtual void clock() = 0;
  virtual int assertion_errors() const { return 0; }

  // Flip one stored bit of a die's replay buffer row, false when the build has no way to reach it
  virtual bool flip_replay_bit(int die, int row, int bit) {
    (void)die;
    (void)row;
    (void)bit;
    return false;
  }

  // A 64-bit word of a macro model's memory, found by the end of its instance path; null when absent
  virtual uint64_t* memory_word(int die, const std::string& path_end, int row) {
    (void)die;
    (void)path_end;
    (void)row;
    return nullptr;
  }
};

}  // namespace qd
