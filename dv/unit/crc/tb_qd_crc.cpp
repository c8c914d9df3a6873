// CRC unit testbench

#include <zlib.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>

#include "Vqd_crc.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

namespace {

constexpr int kHalfBytes = 128;
constexpr int kMsgBytes = 124;
constexpr int kAckBit = 10;
constexpr int kNakBit = 18;
constexpr int kCyclesPerSeed = 6000;
constexpr uint32_t kSeeds[] = {1, 7, 2024, 90210};

struct Half {
  bool valid = false;
  bool half1 = false;
  uint8_t bytes[kHalfBytes] = {};
};

struct Tally {
  long passed = 0;
  long failed = 0;
  void check(bool ok, const char* what, uint32_t seed, long cycle) {
    if (ok) {
      passed++;
    } else {
      failed++;
      if (failed <= 20) {
        std::printf("FAIL seed %u cycle %ld: %s\n", seed, cycle, what);
      }
    }
  }
};

uint32_t zlib_crc(const uint8_t* bytes) {
  return static_cast<uint32_t>(crc32(0L, bytes, kMsgBytes));
}

uint32_t field(const uint8_t* bytes) {
  return static_cast<uint32_t>(bytes[124]) | static_cast<uint32_t>(bytes[125]) << 8 |
         static_cast<uint32_t>(bytes[126]) << 16 | static_cast<uint32_t>(bytes[127]) << 24;
}

void set_bit(uint8_t* bytes, int pos, bool value) {
  uint8_t mask = static_cast<uint8_t>(1u << (pos % 8));
  if (value) {
    bytes[pos / 8] |= mask;
  } else {
    bytes[pos / 8] &= static_cast<uint8_t>(~mask);
  }
}

template <typename W>
void to_wide(const uint8_t* bytes, W& wide) {
  for (int w = 0; w < kHalfBytes / 4; w++) {
    wide[w] = static_cast<uint32_t>(bytes[4 * w]) | static_cast<uint32_t>(bytes[4 * w + 1]) << 8 |
              static_cast<uint32_t>(bytes[4 * w + 2]) << 16 |
              static_cast<uint32_t>(bytes[4 * w + 3]) << 24;
  }
}

template <typename W>
void from_wide(const W& wide, uint8_t* bytes) {
  for (int w = 0; w < kHalfBytes / 4; w++) {
    for (int b = 0; b < 4; b++) {
      bytes[4 * w + b] = static_cast<uint8_t>(wide[w] >> (8 * b));
    }
  }
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed, Tally& tally)
      : dut_(new Vqd_crc{context}), rng_(seed), seed_(seed), tally_(tally) {}

  void run() {
    reset(3);
    long reset_at = kCyclesPerSeed / 3 + static_cast<long>(rng_() % 1000);
    for (cycle_ = 0; cycle_ < kCyclesPerSeed; cycle_++) {
      if (cycle_ == reset_at) {
        reset(2 + static_cast<int>(rng_() % 3));
      }
      step();
    }
    std::printf("seed %u: %ld transmit halves, %ld receive halves (%ld corrupted)\n", seed_,
                tx_checked_, rx_checked_, rx_corrupted_);
  }

#if VM_COVERAGE
  ~Bench() { qd_coverage_write(dut_->contextp()); }
#endif

 private:
  std::unique_ptr<Vqd_crc> dut_;
  std::mt19937 rng_;
  uint32_t seed_;
  Tally& tally_;
  long cycle_ = 0;
  long tx_checked_ = 0;
  long rx_checked_ = 0;
  long rx_corrupted_ = 0;

  // Transmit model: stage 1 register and output register
  Half tx_stage_;
  Half tx_out_;

  // Receive model: the result seen after the next edge
  struct RxResult {
    bool valid;
    bool half1;
    bool good;
  };
  std::deque<RxResult> rx_pipe_;

  bool chance(unsigned percent) { return rng_() % 100 < percent; }

  void random_message(uint8_t* bytes) {
    for (int i = 0; i < kHalfBytes; i++) {
      bytes[i] = static_cast<uint8_t>(rng_());
    }
  }

  void edge() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  // Assert reset between edges, check that every valid output drops at once, hold it a few edges
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->lsm_cc_tx_adv = 1;
    dut_->rp_cc_valid_s3 = 0;
    dut_->lsm_cc_rx_valid_r1 = 0;
    dut_->eval();
    tally_.check(!dut_->cc_lsm_valid_s5 && !dut_->cc_rx_valid_r3, "valid low at reset", seed_,
                 cycle_);
    for (int i = 0; i < cycles; i++) {
      edge();
    }
    dut_->rst_n = 1;
    dut_->eval();
    tx_stage_ = Half{};
    tx_out_ = Half{};
    rx_pipe_.assign(1, RxResult{false, false, false});
  }

  void step() {
    // Drive transmit inputs, fresh values even while stalled
    bool adv = chance(70);
    Half tx_in;
    tx_in.valid = chance(80);
    tx_in.half1 = chance(50);
    random_message(tx_in.bytes);
    // The replay stage leaves the replaced fields zero; leave junk there at times to see them replaced
    if (chance(70)) {
      std::memset(tx_in.bytes + kMsgBytes, 0, kHalfBytes - kMsgBytes);
      if (!tx_in.half1) {
        for (int b = kAckBit; b <= kNakBit; b++) {
          set_bit(tx_in.bytes, b, false);
        }
      }
    }
    uint8_t ack = static_cast<uint8_t>(rng_());
    bool nak = chance(50);
    dut_->lsm_cc_tx_adv = adv;
    dut_->rp_cc_valid_s3 = tx_in.valid;
    dut_->rp_cc_half1_s3 = tx_in.half1;
    to_wide(tx_in.bytes, dut_->rp_cc_data_s3);
    dut_->rp_cc_ack_s4 = ack;
    dut_->rp_cc_nak_s4 = nak;

    // Drive receive inputs: good halves and halves with one to three flipped bits
    Half rx_in;
    rx_in.valid = chance(85);
    rx_in.half1 = chance(50);
    random_message(rx_in.bytes);
    uint32_t crc = zlib_crc(rx_in.bytes);
    for (int b = 0; b < 4; b++) {
      rx_in.bytes[kMsgBytes + b] = static_cast<uint8_t>(crc >> (8 * b));
    }
    int flips = chance(50) ? 1 + static_cast<int>(rng_() % 3) : 0;
    int flipped[3] = {-1, -1, -1};
    for (int f = 0; f < flips; f++) {
      int pos;
      do {
        pos = static_cast<int>(rng_() % (8 * kHalfBytes));
      } while (pos == flipped[0] || pos == flipped[1] || pos == flipped[2]);
      flipped[f] = pos;
      rx_in.bytes[pos / 8] ^= static_cast<uint8_t>(1u << (pos % 8));
    }
    bool rx_expect_good = zlib_crc(rx_in.bytes) == field(rx_in.bytes);
    if (flips > 0 && rx_expect_good) {
      tally_.check(false, "reference: a flip of three bits or fewer went unseen", seed_, cycle_);
    }
    dut_->lsm_cc_rx_valid_r1 = rx_in.valid;
    dut_->lsm_cc_rx_half1_r1 = rx_in.half1;
    to_wide(rx_in.bytes, dut_->lsm_cc_rx_data_r1);
    dut_->eval();

    // Advance the models
    if (adv) {
      tx_out_ = tx_stage_;
      if (tx_out_.valid && !tx_out_.half1) {
        for (int b = 0; b < 8; b++) {
          set_bit(tx_out_.bytes, kAckBit + b, (ack >> b) & 1);
        }
        set_bit(tx_out_.bytes, kNakBit, nak);
      }
      tx_stage_ = tx_in;
    }
    rx_pipe_.push_back(RxResult{rx_in.valid, rx_in.half1, rx_expect_good});
    RxResult rx_expect = rx_pipe_.front();
    rx_pipe_.pop_front();
    if (rx_in.valid && flips > 0) {
      rx_corrupted_++;
    }

    edge();

    // Check the transmit output
    bool tx_valid = dut_->cc_lsm_valid_s5;
    tally_.check(tx_valid == tx_out_.valid, "transmit valid", seed_, cycle_);
    if (tx_valid && tx_out_.valid) {
      uint8_t out[kHalfBytes];
      from_wide(dut_->cc_lsm_data_s5, out);
      tally_.check(dut_->cc_lsm_half1_s5 == tx_out_.half1, "transmit half1", seed_, cycle_);
      tally_.check(std::memcmp(out, tx_out_.bytes, kMsgBytes) == 0,
                   "transmit bytes 0 to 123 with ack and nak", seed_, cycle_);
      tally_.check(field(out) == zlib_crc(tx_out_.bytes), "transmit CRC against zlib", seed_,
                   cycle_);
      if (adv) {
        tx_checked_++;
      }
    }

    // Check the receive result
    tally_.check(dut_->cc_rx_valid_r3 == rx_expect.valid, "receive valid", seed_, cycle_);
    if (dut_->cc_rx_valid_r3 && rx_expect.valid) {
      tally_.check(dut_->cc_rx_half1_r3 == rx_expect.half1, "receive half1", seed_, cycle_);
      tally_.check(dut_->cc_rx_good_r3 == rx_expect.good,
                   rx_expect.good ? "receive good half rejected" : "receive bad half accepted",
                   seed_, cycle_);
      rx_checked_++;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Tally tally;
  for (uint32_t seed : kSeeds) {
    Bench bench(context.get(), seed, tally);
    bench.run();
    std::printf("after seed %u: %ld passed, %ld failed so far\n", seed, tally.passed,
                tally.failed);
  }
  std::printf("%ld passed, %ld failed\n", tally.passed, tally.failed);
  return tally.failed == 0 && tally.passed > 0 ? 0 : 1;
}
