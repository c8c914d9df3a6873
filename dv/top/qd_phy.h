// PHY, sideband and flit monitor models

#pragma once

#include <zlib.h>

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "qd_io.h"

namespace qd {

// CRC of one half as zlib computes it
inline uint32_t half_crc(const uint32_t* words) {
  uint8_t bytes[128];
  memcpy(bytes, words, 128);
  return uint32_t(crc32(0L, bytes, 124));
}

inline bool half_crc_ok(const uint32_t* words) { return half_crc(words) == words[31]; }

// Pool counts advertised at initialization, by role
inline int advertised(int pool, bool home) {
  static const int host_counts[10] = {0, 0, 64, 256, 256, 128, 128, 128, 128, 256};
  static const int home_counts[10] = {256, 256, 0, 64, 64, 128, 128, 128, 128, 256};
  return home ? home_counts[pool] : host_counts[pool];
}

// One message seen in a transmitted flit
struct FlitMsg {
  uint8_t kind = 0, op = 0, id = 0, status = 0;
  uint64_t laddr = 0;
  uint64_t announce_cycle = 0;  // half 0 of the flit with the header
  uint64_t complete_cycle = 0;  // half 0 of the flit with the last data slot
  bool complete = false;
  Line data{};
  uint16_t tags = 0;
};

// Decoder and rule checker for the flits one die transmits
class FlitMonitor {
 public:
  std::string name;
  Report error;
  uint64_t idle_flits = 0, payload_flits = 0, new_flits = 0, replayed_flits = 0, bad_crc_flits = 0;
  uint64_t messages = 0, lines = 0;
  uint64_t gaps_after_rise = 0;
  uint64_t replay_starts = 0;
  uint64_t kinds[16] = {};
  Report note;
  std::vector<FlitMsg> log;
  bool keep_log = false;

  // Per accepted new flit: messages by pool and half-slots in use, with the half-slots charged to each protocol
  // (coherent, AXI, stream) in proto_halves. A data slot counts two for the protocol of its line, and the mask of a
  // partial write two, as the arbiter charges them
  std::function<void(const int* pool_count, int halves, uint64_t cycle)> on_flit;
  int proto_halves[3] = {0, 0, 0};

  // Per accepted new flit: the credits it spends in each pool, its header's credit returns and its sequence number
  std::function<void(const int* debits, uint32_t returns, unsigned seq, uint64_t cycle)> on_credit;

  // Forget the session, but keep the framing, which only a link rise sets
  void restart() {
    have_seq_ = false;
    fresh_ = true;
    in_replay_ = false;
    pending_.clear();
    stored_.clear();
  }

  void link_down() {
    half_ = 0;
    after_rise_ = true;
    gap_run_ = 0;
    in_replay_ = false;
  }

  void half(uint64_t cycle, const uint32_t* words) {
    if (half_ == 0) {
      memcpy(h0_, words, 128);
      h0_cycle_ = cycle;
      half_ = 1;
      return;
    }
    half_ = 0;
    flit(h0_, words, h0_cycle_);
  }

 private:
  int half_ = 0;
  uint32_t h0_[HALF_WORDS];
  uint64_t h0_cycle_ = 0;
  bool have_seq_ = false;
  bool after_rise_ = true;
  int gap_run_ = 0;
  uint8_t next_seq_ = 0;
  bool in_replay_ = false;
  bool fresh_ = false;
  uint8_t last_seq_ = 0;
  std::deque<size_t> pending_;  // log index of each line still missing data slots
  std::map<uint8_t, std::vector<uint32_t>> stored_;
  std::vector<int> slot_count_;
  int flit_classes_[16] = {};  // messages of the last decoded flit by class

  void fail(const std::string& text) {
    if (error) error(name + ": " + text);
  }

  static uint64_t slot_bits(const uint32_t* h0, const uint32_t* h1, int slot, int lsb, int width) {
    if (slot < 7) return get_bits(h0, 64 + 128 * slot + lsb, width);
    return get_bits(h1, 128 * (slot - 7) + lsb, width);
  }

  void flit(const uint32_t* h0, const uint32_t* h1, uint64_t cycle) {
    if (!half_crc_ok(h0) || !half_crc_ok(h1)) {
      ++bad_crc_flits;
      return;
    }
    uint64_t hdr = get_bits(h0, 0, 64);
    unsigned stream = hdr & 3;
    unsigned seq = (hdr >> 2) & 0xff;
    uint32_t slot_map = (hdr >> 19) & 0x3fff;
    uint64_t crd = (hdr >> 33) & ((1ull << 30) - 1);
    if (stream >= 2) {
      fail("reserved stream code " + std::to_string(stream));
      return;
    }

    // Check idle flits are empty
    if (stream == 0) {
      ++idle_flits;
      bool dirty = seq != 0 || slot_map != 0 || crd != 0 || (hdr >> 63) != 0;
      for (int w = 2; w < 31 && !dirty; ++w) dirty = h0[w] != 0;
      for (int w = 0; w < 31 && !dirty; ++w) dirty = h1[w] != 0;
      if (dirty) fail("idle flit with a non-zero field");
      return;
    }
    ++payload_flits;
    if ((hdr >> 63) != 0) fail("reserved header bit set");

    // Compare replays with the first copy, ack, nak and CRCs aside
    std::vector<uint32_t> image(h0, h0 + 31);
    image.insert(image.end(), h1, h1 + 31);
    image[0] &= ~(0x1ffu << 10);
    if (have_seq_ && seq != next_seq_) {
      uint8_t behind = uint8_t(next_seq_ - seq);
      if (behind >= 1 && behind <= 64) {
        ++replayed_flits;
        after_rise_ = false;

        // Count a replay start where the replayed sequence does not continue
        if (!in_replay_ || uint8_t(seq) != uint8_t(last_seq_ + 1)) ++replay_starts;
        in_replay_ = true;
        last_seq_ = uint8_t(seq);
        auto found = stored_.find(uint8_t(seq));
        if (found != stored_.end() && found->second != image)
          fail("replayed flit " + std::to_string(seq) + " differs from its first copy");
        return;
      }
      std::string text = "payload flit sequence " + std::to_string(seq) + " where " + std::to_string(next_seq_) +
                         " or a replay was expected";
      // Skip a flit that ran ahead of the wire after a link rise, the receiver drops it and its replay follows
      if (after_rise_) {
        ++gaps_after_rise;
        if (++gap_run_ > 16) fail("more than 16 payload flits ahead of the wire after a link rise");
        if (note && gaps_after_rise <= 5) note(name + ": payload flit ahead of the wire after a link rise: " + text);
        return;
      }
      fail(text);
    }
    after_rise_ = false;
    have_seq_ = true;
    in_replay_ = false;
    last_seq_ = uint8_t(seq);
    next_seq_ = uint8_t(seq + 1);
    stored_.erase(uint8_t(seq - 64));
    stored_[uint8_t(seq)] = image;
    ++new_flits;
    uint64_t writes[2] = {kinds[MK_C_WREQ], kinds[MK_A_WREQ]};
    decode(h0, h1, slot_map, cycle, seq);
    if (on_credit) {
      int debits[10];
      for (int p = 0; p < 10; ++p) debits[p] = flit_classes_[p];

      // Writes also spend C_WD and A_WD
      debits[1] = int(kinds[MK_C_WREQ] - writes[0]);
      debits[6] = int(kinds[MK_A_WREQ] - writes[1]);
      on_credit(debits, uint32_t(crd), seq, cycle);
    }
  }

  size_t record(const FlitMsg& msg) {
    log.push_back(msg);
    ++messages;
    ++kinds[msg.kind & 15];
    return log.size() - 1;
  }

  void decode(const uint32_t* h0, const uint32_t* h1, uint32_t slot_map, uint64_t cycle, unsigned seq) {
    int class_count[16] = {};
    std::string where = " in flit " + std::to_string(seq);

    // Reserved bits of the tag slot
    if (get_bits(h0, 960 + 28, 4) != 0 || get_bits(h1, 896 + 28, 64) != 0 || get_bits(h1, 896 + 92, 4) != 0)
      fail("tag slot reserved bits set" + where);

    // Check a straddled line continues at slot 0
    if (!pending_.empty()) {
      int remaining = 4 - slot_count_[pending_.front()];
      for (int s = 0; s < remaining; ++s)
        if (!((slot_map >> s) & 1)) {
          fail("missing straddle continuation at slot " + std::to_string(s) + where);
          break;
        }
    }

    // Skip the continuation of a line announced before a restart
    int first_slot = 0;
    if (fresh_ && pending_.empty())
      while (first_slot < 14 && ((slot_map >> first_slot) & 1)) ++first_slot;
    fresh_ = false;

    bool mask_next = false;
    int data_halves[3] = {0, 0, 0}, mask_halves = 0;
    for (int s = first_slot; s < 14; ++s) {
      bool data_slot = (slot_map >> s) & 1;
      unsigned tag = s < 7 ? unsigned(get_bits(h0, 960 + 4 * s, 4)) : unsigned(get_bits(h1, 896 + 4 * (s - 7), 4));
      if (mask_next) {
        mask_next = false;
        if (data_slot) {
          fail("mask slot " + std::to_string(s) + " is a data slot" + where);
          continue;
        }
        mask_halves += 2;
        half_message(h0, h1, s, 1, cycle, class_count, where);
        continue;
      }
      if (data_slot) {
        if (pending_.empty()) {
          fail("data slot " + std::to_string(s) + " with no announced line" + where);
          continue;
        }
        FlitMsg& line = log[pending_.front()];
        int done = slot_count_[pending_.front()];
        data_halves[line.kind == MK_S_DAT ? 2 : line.kind == MK_A_WREQ || line.kind == MK_A_DAT ? 1 : 0] += 2;
        for (int b = 0; b < 16; ++b) line.data[16 * done + b] = uint8_t(slot_bits(h0, h1, s, 8 * b, 8));
        line.tags |= uint16_t(tag << (4 * done));
        ++slot_count_[pending_.front()];
        if (done + 1 == 4) {
          if (line.tags != 0 && line.kind != MK_C_WREQ && line.kind != MK_C_DAT && line.kind != MK_A_WREQ)
            fail("AXI read data or stream line with a non-zero allocation tag" + where);
          line.complete = true;
          line.complete_cycle = cycle;
          ++lines;
          pending_.pop_front();
        }
        continue;
      }

      unsigned kind = unsigned(slot_bits(h0, h1, s, 0, 4));
      if (kind == MK_C_REQ || kind == MK_C_WREQ) {
        FlitMsg msg;
        msg.kind = uint8_t(kind);
        msg.op = uint8_t(slot_bits(h0, h1, s, 4, 4));
        msg.id = uint8_t(slot_bits(h0, h1, s, 8, 8));
        msg.laddr = slot_bits(h0, h1, s, 16, 42);
        msg.announce_cycle = cycle;
        bool partial = slot_bits(h0, h1, s, 68, 1);
        uint64_t atag = slot_bits(h0, h1, s, 69, 16);
        if (slot_bits(h0, h1, s, 85, 43) != 0) fail("request slot reserved bits set" + where);
        if (atag != 0 && msg.op != REQ_WR_TAGS) fail("request slot atag set for opcode " + std::to_string(msg.op) + where);
        if (kind == MK_C_REQ && partial) fail("partial bit on a request without a line" + where);
        if (kind == MK_C_WREQ) {
          if (partial) {
            if (s == 13) fail("mask slot outside the flit" + where);
            mask_next = true;
          }
          announce(msg);
        } else {
          msg.complete = true;
          msg.complete_cycle = cycle;
          record(msg);
        }
        ++class_count[0];
        continue;
      }
      if (kind == MK_C_SNP) {
        FlitMsg msg;
        msg.kind = MK_C_SNP;
        msg.op = uint8_t(slot_bits(h0, h1, s, 4, 4));
        msg.id = uint8_t(slot_bits(h0, h1, s, 8, 6));
        msg.laddr = slot_bits(h0, h1, s, 16, 42);
        msg.announce_cycle = msg.complete_cycle = cycle;
        msg.complete = true;
        if (slot_bits(h0, h1, s, 14, 2) != 0 || slot_bits(h0, h1, s, 58, 64) != 0 || slot_bits(h0, h1, s, 122, 6) != 0)
          fail("snoop slot reserved bits set" + where);
        record(msg);
        ++class_count[2];
        continue;
      }
      if (kind == MK_A_RREQ || kind == MK_A_WREQ) {
        FlitMsg msg;
        msg.kind = uint8_t(kind);
        msg.id = uint8_t(slot_bits(h0, h1, s, 4, 6));
        msg.laddr = slot_bits(h0, h1, s, 10, 42);
        msg.announce_cycle = cycle;
        unsigned offset = unsigned(slot_bits(h0, h1, s, 52, 6));
        unsigned size = unsigned(slot_bits(h0, h1, s, 58, 3));
        unsigned shape = unsigned(slot_bits(h0, h1, s, 61, 3));
        if (size > 5) fail("AXI request with AxSIZE " + std::to_string(size) + where);
        if (shape >= 4 && (offset & ((1u << size) - 1)) != 0) fail("AXI WRAP request not aligned to its size" + where);
        if (kind == MK_A_RREQ) {
          unsigned stop = unsigned(slot_bits(h0, h1, s, 80, 6));
          if (slot_bits(h0, h1, s, 86, 42) != 0) fail("AXI read request reserved bits set" + where);
          if ((stop != 0) != (shape == 0 || shape == 2)) fail("AXI read request stop does not match its shape" + where);
        }
        if (kind == MK_A_WREQ) {
          announce(msg);
        } else {
          msg.complete = true;
          msg.complete_cycle = cycle;
          record(msg);
          slot_count_.resize(log.size(), 0);
        }
        ++class_count[5];
        continue;
      }
      if (kind != 0 && kind < 8) {
        fail("invalid full-slot kind " + std::to_string(kind) + where);
        continue;
      }
      half_message(h0, h1, s, 0, cycle, class_count, where);
      half_message(h0, h1, s, 1, cycle, class_count, where);
    }
    std::copy(class_count, class_count + 16, flit_classes_);
    const int* c = class_count;
    proto_halves[0] = 2 * c[0] + 2 * c[2] + c[3] + c[4] + mask_halves + data_halves[0];
    proto_halves[1] = 2 * c[5] + c[7] + c[8] + data_halves[1];
    proto_halves[2] = c[9] + data_halves[2];
    if (on_flit) {
      int halves = 0;
      for (int s = 0; s < 14; ++s) {
        bool data_slot = (slot_map >> s) & 1;
        halves += int(data_slot || slot_bits(h0, h1, s, 0, 64) != 0);
        halves += int(data_slot || slot_bits(h0, h1, s, 64, 64) != 0);
      }
      on_flit(class_count, halves, cycle);
    }
    if (mask_next) fail("mask slot outside the flit" + where);
    if (pending_.size() > 1) fail("more than one incomplete line at the end of the flit" + where);
    for (int c = 0; c < 16; ++c)
      if (class_count[c] > 4) fail("more than four messages of class " + std::to_string(c) + where);
  }

  void announce(FlitMsg& msg) {
    size_t index = record(msg);
    slot_count_.resize(log.size(), 0);
    pending_.push_back(index);
  }

  void half_message(const uint32_t* h0, const uint32_t* h1, int s, int upper, uint64_t cycle, int* class_count,
                    const std::string& where) {
    int base = 64 * upper;
    unsigned kind = unsigned(slot_bits(h0, h1, s, base, 4));
    if (kind == MK_NONE) {
      if (slot_bits(h0, h1, s, base, 64) != 0) fail("empty half-slot with bits set" + where);
      return;
    }
    if (kind == MK_A_RSP || kind == MK_A_DAT || kind == MK_S_DAT) {
      FlitMsg msg;
      msg.kind = uint8_t(kind);
      msg.announce_cycle = cycle;
      if (kind == MK_S_DAT) {
        msg.op = uint8_t(slot_bits(h0, h1, s, base + 4, 1));
        msg.status = uint8_t(slot_bits(h0, h1, s, base + 5, 7));
      } else {
        msg.id = uint8_t(slot_bits(h0, h1, s, base + 4, 6));
        msg.status = uint8_t(slot_bits(h0, h1, s, base + 10, 2));
      }
      int used = kind == MK_A_DAT ? 15 : 12;
      if (slot_bits(h0, h1, s, base + used, 64 - used) != 0) fail("AXI or stream half-slot reserved bits set" + where);
      int pool = kind == MK_A_RSP ? 7 : kind == MK_A_DAT ? 8 : 9;
      ++class_count[pool];
      if (kind == MK_A_RSP) {
        msg.complete = true;
        msg.complete_cycle = cycle;
        record(msg);
        slot_count_.resize(log.size(), 0);
      } else {
        announce(msg);
      }
      return;
    }
    if (kind != MK_C_RSP && kind != MK_C_DAT) {
      fail("invalid half-slot kind " + std::to_string(kind) + where);
      return;
    }
    FlitMsg msg;
    msg.kind = uint8_t(kind);
    msg.op = uint8_t(slot_bits(h0, h1, s, base + 4, 4));
    msg.id = uint8_t(slot_bits(h0, h1, s, base + 8, 8));
    msg.status = uint8_t(slot_bits(h0, h1, s, base + 16, 3));
    msg.announce_cycle = cycle;
    if (slot_bits(h0, h1, s, base + 19, 45) != 0) fail("half-slot reserved bits set" + where);
    if (kind == MK_C_DAT) {
      announce(msg);
      ++class_count[4];
    } else {
      msg.complete = true;
      msg.complete_cycle = cycle;
      record(msg);
      slot_count_.resize(log.size(), 0);
      ++class_count[3];
    }
  }
};

struct PhyConfig {
  int latency = 30;
  int sb_latency = 20;
  uint64_t first_up = 20;
  int down_cycles = 300;
  double flit_error_rate[2] = {0.0, 0.0};
  std::set<uint64_t> error_flits[2];
  double sb_ready_rate = 0.8;
  // When not zero, take a sideband message only in every sb_ready_period-th cycle instead of at random
  int sb_ready_period = 0;
  // Serve a retrain request by retraining only the die that asked, as a PHY may while the peer is idle
  bool retrain_alone = false;
};

// Lossless PHY with fixed latency, retrain handshake, lane degrade, error injection and a sideband
class Phy {
 public:
  PhyConfig cfg;
  Report error;
  Report note;
  Report sb_note;
  FlitMonitor monitor[2];
  uint64_t crc_failures = 0;
  uint64_t injected[2] = {0, 0};
  uint64_t flits[2] = {0, 0};
  uint64_t retrains = 0;
  uint64_t last_fall = 0;
  uint64_t one_die_drops[2] = {0, 0};
  uint64_t halves_tx[2] = {0, 0};
  bool link_up = false;
  bool width_x8 = false;

  // Wire counts by receiving die: bad halves by half, NAKs in a good half 0; NAKs by sending die
  uint64_t rx_bad[2][2] = {{0, 0}, {0, 0}};
  uint64_t rx_nak[2] = {0, 0};
  uint64_t tx_nak[2] = {0, 0};

  // Test hook that may change a transmitted half after the monitor has seen it
  std::function<void(int die, int half, uint32_t* data, uint64_t now)> tamper;

  // Test hooks that may hold a sideband message past its due cycle, and that see each one delivered
  std::function<uint64_t(int from, uint32_t msg, uint64_t due)> sb_schedule;
  std::function<void(int to, uint32_t msg, uint64_t now)> sb_delivered;
  std::vector<std::pair<uint64_t, uint32_t>> sb_log[2];

  void start(uint64_t seed) {
    rng_.seed(seed * 7919 + 11);
    for (int d = 0; d < 2; ++d) {
      ring_[d].assign(cfg.latency, Stage{});
      monitor[d].name = d == 0 ? "host tx" : "home tx";
      monitor[d].error = error;
      monitor[d].note = note;
      sb_queue_[d].clear();
    }
    up_at_ = cfg.first_up;
  }

  int next_half(int d) const { return half_phase_[d]; }

  // True while the die sees its link up
  bool die_up(int d) const { return link_up && !die_down_[d]; }

  // Drop the link now, as a PHY does when it retrains on its own
  void force_retrain(uint64_t now) { take_down(now); }

  // Drop the link at the start of a later cycle, which the dies then see with phy_link_up low
  void fall_at(uint64_t cycle) { fall_at_ = cycle; }

  // Retrain into a new width, which the dies sample at the next rise
  void degrade(uint64_t now, bool x8) {
    next_x8_ = x8;
    take_down(now);
  }

  // Drop the link at one die only, at the next flit boundary of its transmit side, while the other
  // die stays up and keeps its framing
  void drop_one(int die, int cycles) {
    drop_pending_[die] = true;
    drop_cycles_[die] = cycles;
  }

  void drive(DieIo io[2], uint64_t now) {
    // Link state and retrain handshake
    bool ack[2] = {false, false};
    if (!link_up && now >= up_at_) {
      link_up = true;
      width_x8 = next_x8_;
      for (int d = 0; d < 2; ++d) {
        monitor[d].link_down();
        die_down_[d] = false;
        rx_wait_[d] = false;
      }
      if (note) note(std::string("phy link up at ") + (width_x8 ? "x8" : "x16"));
    }
    if (link_up && fall_at_ != 0 && now >= fall_at_) take_down(now);
    for (int d = 0; d < 2; ++d) {
      if (link_up && drop_pending_[d] && !die_down_[d] && half_phase_[d] == 0 && beat_[d] == 0) {
        drop_pending_[d] = false;
        die_down_[d] = true;
        die_up_at_[d] = now + uint64_t(drop_cycles_[d]);
        ++one_die_drops[d];
        monitor[d].link_down();
        if (note) note(std::string(d ? "home" : "host") + " alone retrains until cycle " + std::to_string(die_up_at_[d]));
      } else if (die_down_[d] && now >= die_up_at_[d]) {
        die_down_[d] = false;
        rx_wait_[d] = true;
        monitor[d].link_down();
        if (note) note(std::string(d ? "home" : "host") + " link up again alone");
      }
    }
    for (int d = 0; d < 2; ++d) {
      if (!req_seen_[d]) acked_[d] = false;
      if (req_seen_[d] && !acked_[d]) {
        if (!link_up) {
          ack[d] = true;
          acked_[d] = true;
        } else if (cfg.retrain_alone) {
          ack[d] = true;
          acked_[d] = true;
          drop_one(d, cfg.down_cycles + int(rng_() % 100));
        } else if (retrain_at_ == 0) {
          retrain_at_ = now + 3 + rng_() % 4;
        }
      }
    }
    if (link_up && retrain_at_ != 0 && now >= retrain_at_) {
      retrain_at_ = 0;
      for (int d = 0; d < 2; ++d)
        if (req_seen_[d] && !acked_[d]) {
          ack[d] = true;
          acked_[d] = true;
        }
      take_down(now);
    }

    // Main band. A die that comes up alone takes the peer's beats from the next flit start on.
    for (int d = 0; d < 2; ++d) {
      Stage& stage = ring_[1 - d][now % cfg.latency];
      bool up = die_up(d);
      if (up && rx_wait_[d] && stage.valid && stage.flit_start) rx_wait_[d] = false;
      bool valid = up && stage.valid && !rx_wait_[d];
      io[d].phy_link_up = up;
      io[d].phy_width_x8 = width_x8;
      io[d].phy_retrain_ack = ack[d];
      io[d].phy_rx_valid = valid;
      memcpy(io[d].phy_rx_data, stage.data, sizeof stage.data);
      if (valid && stage.half_end) {
        if (stage.bad) ++rx_bad[d][stage.half];
        else if (stage.nak) ++rx_nak[d];
      }
    }

    // Sideband
    for (int d = 0; d < 2; ++d) {
      auto& queue = sb_queue_[1 - d];
      io[d].sb_rx_valid = false;
      if (!queue.empty() && queue.front().first <= now) {
        io[d].sb_rx_valid = true;
        io[d].sb_rx_msg = queue.front().second;
        queue.pop_front();
        if (sb_delivered) sb_delivered(d, io[d].sb_rx_msg, now);
      }
      if (cfg.sb_ready_period > 0)
        io[d].sb_tx_ready = now % uint64_t(cfg.sb_ready_period) == 0;
      else
        io[d].sb_tx_ready = std::uniform_real_distribution<double>(0, 1)(rng_) < cfg.sb_ready_rate;
    }
  }

  void sample(DieIo io[2], uint64_t now) {
    for (int d = 0; d < 2; ++d) {
      bool req = io[d].phy_retrain_req && io[d].rst_n;
      if (req && !req_seen_[d] && note) note(std::string(d ? "home" : "host") + " asks the PHY to retrain");
      req_seen_[d] = req;
      Stage& stage = ring_[d][now % cfg.latency];
      stage.valid = die_up(d) && io[d].phy_tx_valid;
      stage.half_end = false;
      stage.flit_start = false;
      stage.bad = false;
      stage.nak = false;
      memcpy(stage.data, io[d].phy_tx_data, sizeof stage.data);
      if (!stage.valid) continue;
      stage.flit_start = half_phase_[d] == 0 && beat_[d] == 0;
      if (!width_x8) {
        finish_half(d, stage, stage.data, now);
        continue;
      }

      // Gather the two beats of a half at x8, then write the checked half back into both
      for (int w = HALF_WORDS / 2; w < HALF_WORDS; ++w)
        if (stage.data[w] != 0 && error && x8_errors_++ < 5)
          error(std::string(d ? "home" : "host") + " drove lanes 8 to 15 at x8 at cycle " + std::to_string(now));
      if (beat_[d] == 0) {
        memcpy(gather_[d], stage.data, sizeof(uint32_t) * HALF_WORDS / 2);
        first_beat_[d] = int(now % cfg.latency);
        beat_[d] = 1;
        continue;
      }
      uint32_t half[HALF_WORDS];
      memcpy(half, gather_[d], sizeof(uint32_t) * HALF_WORDS / 2);
      memcpy(half + HALF_WORDS / 2, stage.data, sizeof(uint32_t) * HALF_WORDS / 2);
      finish_half(d, stage, half, now);
      memcpy(ring_[d][first_beat_[d]].data, half, sizeof(uint32_t) * HALF_WORDS / 2);
      memcpy(stage.data, half + HALF_WORDS / 2, sizeof(uint32_t) * HALF_WORDS / 2);
      beat_[d] = 0;
    }

    // Sideband
    for (int d = 0; d < 2; ++d) {
      if (io[d].sb_tx_valid && io[d].sb_tx_ready && io[d].rst_n) {
        uint64_t due = now + uint64_t(cfg.sb_latency);
        if (sb_schedule) due = std::max(due, sb_schedule(d, io[d].sb_tx_msg, due));
        sb_queue_[d].push_back({due, io[d].sb_tx_msg});
        sb_log[d].push_back({now, io[d].sb_tx_msg});
        if (sb_note) {
          static const char* names[16] = {"NONE", "PARAM", "SEQ_SYNC", "DRAINED", "CRD_INIT", "CRD_DONE", "LP_REQ",
                                          "LP_ACK", "LP_NAK", "ERROR", "T10", "T11", "T12", "T13", "T14", "T15"};
          uint32_t m = io[d].sb_tx_msg;
          char text[120];
          snprintf(text, sizeof text, "%s sideband %s epoch %u payload 0x%06x", d ? "home" : "host", names[m >> 28],
                   (m >> 24) & 0xf, m & 0xffffff);
          sb_note(text);
        }
      }
    }
  }

 private:
  struct Stage {
    bool valid = false;
    bool half_end = false;
    bool flit_start = false;
    bool bad = false;
    bool nak = false;
    int half = 0;
    uint32_t data[HALF_WORDS] = {};
  };
  std::vector<Stage> ring_[2];
  std::deque<std::pair<uint64_t, uint32_t>> sb_queue_[2];
  std::mt19937_64 rng_;
  uint64_t up_at_ = 0, retrain_at_ = 0, fall_at_ = 0;
  bool req_seen_[2] = {false, false};
  bool acked_[2] = {false, false};
  int half_phase_[2] = {0, 0};
  int corrupt_half_[2] = {-1, -1};
  bool next_x8_ = false;
  int beat_[2] = {0, 0};
  int first_beat_[2] = {0, 0};
  uint32_t gather_[2][HALF_WORDS] = {};
  int x8_errors_ = 0;
  bool drop_pending_[2] = {false, false};
  bool die_down_[2] = {false, false};
  bool rx_wait_[2] = {false, false};
  int drop_cycles_[2] = {0, 0};
  uint64_t die_up_at_[2] = {0, 0};

  // Check, monitor, corrupt and mark one whole transmitted half
  void finish_half(int d, Stage& stage, uint32_t* half, uint64_t now) {
    ++halves_tx[d];
    if (!half_crc_ok(half)) {
      ++crc_failures;
      if (error && crc_failures <= 5)
        error(std::string(d ? "home" : "host") + " transmitted a half with a bad CRC at cycle " + std::to_string(now));
    }
    monitor[d].half(now, half);
    if (half_phase_[d] == 0 && ((half[0] >> 18) & 1)) ++tx_nak[d];
    stage.half = half_phase_[d];
    stage.half_end = true;
    inject(d, half);
    if (tamper) tamper(d, stage.half, half, now);
    stage.bad = !half_crc_ok(half);
    stage.nak = stage.half == 0 && ((half[0] >> 18) & 1);
  }

  void take_down(uint64_t now) {
    link_up = false;
    ++retrains;
    last_fall = now;
    fall_at_ = 0;
    up_at_ = now + cfg.down_cycles + rng_() % 100;
    for (int d = 0; d < 2; ++d) {
      for (Stage& stage : ring_[d]) stage.valid = false;
      monitor[d].link_down();
      half_phase_[d] = 0;
      beat_[d] = 0;
      die_down_[d] = false;
      drop_pending_[d] = false;
    }
    if (note) note("phy retrain, link down until cycle " + std::to_string(up_at_));
  }

  void inject(int d, uint32_t* half) {
    if (half_phase_[d] == 0) {
      bool hit = cfg.error_flits[d].count(flits[d]) != 0;
      if (cfg.flit_error_rate[d] > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < cfg.flit_error_rate[d])
        hit = true;
      corrupt_half_[d] = hit ? int(rng_() % 2) : -1;
      ++flits[d];
      if (hit) ++injected[d];
    }
    if (corrupt_half_[d] == half_phase_[d]) {
      int flips = 1 + int(rng_() % 3);
      for (int i = 0; i < flips; ++i) {
        int bit = int(rng_() % 1024);
        half[bit >> 5] ^= 1u << (bit & 31);
      }
    }
    half_phase_[d] ^= 1;
  }
};

}  // namespace qd
