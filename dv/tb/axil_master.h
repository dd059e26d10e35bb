// =============================================================================
// axil_master.h : AXI4-Lite register driver
// =============================================================================

#ifndef AXIL_MASTER_H
#define AXIL_MASTER_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>

// ---------------------------------------------------------------------------
// Pins
// ---------------------------------------------------------------------------
struct AxilManagerOut {
  bool     awvalid = false;
  uint32_t awaddr  = 0;
  bool     wvalid  = false;
  uint32_t wdata   = 0;
  uint32_t wstrb   = 0;
  bool     bready  = false;
  bool     arvalid = false;
  uint32_t araddr  = 0;
  bool     rready  = false;
};

struct AxilManagerIn {
  bool     awready = false;
  bool     wready  = false;
  bool     bvalid  = false;
  uint32_t bresp   = 0;
  bool     arready = false;
  bool     rvalid  = false;
  uint32_t rdata   = 0;
  uint32_t rresp   = 0;
};

// ---------------------------------------------------------------------------
// Transfers
// ---------------------------------------------------------------------------
constexpr int kAxilRandom = -1;  // delay or hold drawn by the driver

struct AxilWrite {
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  int aw_delay = 0;  // cycles from the start of the transfer to AWVALID
  int w_delay = 0;   // cycles from the start of the transfer to WVALID
  int b_hold = 0;    // cycles BREADY stays low once BVALID is due

  uint64_t start_cycle = 0;
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t b_cycle = 0;
  uint32_t bresp = 0;
  bool started = false;
  bool aw_done = false;
  bool w_done = false;
  bool accepted = false;
  bool b_seen = false;
  bool done = false;
  bool aborted = false;

  // filled in by the testbench at the acceptance cycle
  uint32_t expected_resp = 0;
  uint64_t write_cycle = 0;  // cycle at whose end the write takes effect
};

struct AxilRead {
  uint32_t addr = 0;
  int delay = 0;
  int r_hold = 0;  // cycles RREADY stays low once RVALID is due

  uint64_t start_cycle = 0;
  uint64_t ar_cycle = 0;
  uint64_t r_cycle = 0;
  uint32_t rdata = 0;
  uint32_t rresp = 0;
  bool started = false;
  bool ar_done = false;
  bool r_seen = false;
  bool done = false;
  bool aborted = false;

  // filled in by the testbench at the AR handshake
  bool check = false;
  uint32_t expected = 0;
  uint32_t mask = 0xFFFFFFFFu;
  uint32_t expected_resp = 0;
};

using WriteHandle = std::shared_ptr<AxilWrite>;
using ReadHandle = std::shared_ptr<AxilRead>;

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------
class AxilMaster {
 public:
  using Report = std::function<void(uint64_t cycle, const std::string& text)>;
  using WriteEvent = std::function<void(AxilWrite& write, uint64_t cycle)>;
  using ReadEvent = std::function<void(AxilRead& read, uint64_t cycle)>;

  // BVALID must follow the handshake cycle of a write by b_delay cycles
  AxilMaster(uint64_t seed, int b_delay, Report report)
      : report_(std::move(report)), rng_(seed), b_delay_(static_cast<uint64_t>(b_delay)) {}

  void on_write_accept(WriteEvent event) { write_accept_ = std::move(event); }
  void on_read_accept(ReadEvent event) { read_accept_ = std::move(event); }
  void on_read_done(ReadEvent event) { read_done_ = std::move(event); }
  void on_write_done(WriteEvent event) { write_done_ = std::move(event); }

  // A delay of kAxilRandom skews AW and W at random: AW first by 0 to 3
  // cycles, W first by 0 to 3 cycles, or both together.
  WriteHandle write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, int aw_delay = kAxilRandom,
                    int w_delay = kAxilRandom);
  ReadHandle read(uint32_t addr, int delay = 0);
  bool idle() const { return writes_.empty() && reads_.empty(); }
  bool writes_idle() const { return writes_.empty(); }
  bool reads_idle() const { return reads_.empty(); }

  void drive(AxilManagerOut& pins, bool rst_n, uint64_t cycle);
  void sample(const AxilManagerIn& pins, bool rst_n, bool rst_n_before, uint64_t cycle);

 private:
  int draw(int limit) { return static_cast<int>(rng_() % static_cast<uint64_t>(limit + 1)); }
  void sample_write(const AxilManagerIn& pins, uint64_t cycle);
  void sample_read(const AxilManagerIn& pins, uint64_t cycle);

  Report report_;
  std::mt19937_64 rng_;
  uint64_t b_delay_;
  WriteEvent write_accept_;
  ReadEvent read_accept_;
  ReadEvent read_done_;
  WriteEvent write_done_;
  std::deque<WriteHandle> writes_;
  std::deque<ReadHandle> reads_;
  AxilManagerOut last_;
};

#endif  // AXIL_MASTER_H
