// =============================================================================
// axi_mem.h : AXI4 subordinate memory model
// =============================================================================

#ifndef AXI_MEM_H
#define AXI_MEM_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

// ---------------------------------------------------------------------------
// Pins
// ---------------------------------------------------------------------------
struct AxiManagerOut {
  bool     arvalid = false;
  uint32_t arid    = 0;
  uint32_t araddr  = 0;
  uint32_t arlen   = 0;
  uint32_t arsize  = 0;
  uint32_t arburst = 0;
  uint32_t arcache = 0;
  uint32_t arprot  = 0;
  bool     rready  = false;

  bool     awvalid = false;
  uint32_t awid    = 0;
  uint32_t awaddr  = 0;
  uint32_t awlen   = 0;
  uint32_t awsize  = 0;
  uint32_t awburst = 0;
  uint32_t awcache = 0;
  uint32_t awprot  = 0;
  bool     wvalid  = false;
  std::array<uint8_t, 16> wdata{};
  uint32_t wstrb   = 0;
  bool     wlast   = false;
  bool     bready  = false;
};

struct AxiManagerIn {
  bool     arready = false;
  bool     rvalid  = false;
  uint32_t rid     = 0;
  std::array<uint8_t, 16> rdata{};
  uint32_t rresp   = 0;
  bool     rlast   = false;

  bool     awready = false;
  bool     wready  = false;
  bool     bvalid  = false;
  uint32_t bid     = 0;
  uint32_t bresp   = 0;
};

enum : uint32_t { kRespOkay = 0, kRespExokay = 1, kRespSlverr = 2, kRespDecerr = 3 };

// Ready policies of the write address and data channels. AXI4 lets a
// subordinate hold AWREADY until it has seen write data, or WREADY until the
// address is accepted, and the manager must not wait for either.
enum class AwReady { Random, AfterWvalid, AfterWlast };
enum class WReady { Random, AfterAw };

// ---------------------------------------------------------------------------
// Memory model
// ---------------------------------------------------------------------------
class AxiMem {
 public:
  using Report = std::function<void(uint64_t cycle, const std::string& text)>;

  AxiMem(uint64_t seed, Report report);

  // settings
  void set_latency(int cycles) { latency_ = cycles; }
  void set_backpressure(int percent) { backpressure_ = percent; }
  void set_ar_backpressure(int percent) { ar_pressure_ = percent; }  // ARREADY only, -1 follows set_backpressure
  void inject(uint32_t addr, uint32_t resp) { inject_addr_ = addr; inject_resp_ = resp; inject_on_ = true; }
  void clear_inject() { inject_on_ = false; }

  // Error response on the nth read of one ARID counted from this call, on
  // every beat of it or on one beat only
  void inject_read(uint32_t id, uint64_t nth, uint32_t resp, int beat = kEveryBeat);
  bool read_inject_sent() const { return read_inject_sent_; }
  static constexpr int kEveryBeat = -1;
  void set_write_source(bool enabled) { write_source_ = enabled; }

  // write side: response latency from the last W beat, AW, W and B
  // backpressure in percent (-1 follows set_backpressure), a stall of AW and
  // W over cycles from..to-1, and one error response on a chosen burst
  void set_write_latency(int cycles) { write_latency_ = cycles; }
  void set_write_backpressure(int aw, int w, int b) { aw_pressure_ = aw; w_pressure_ = w; b_pressure_ = b; }
  void stall_writes(uint64_t from, uint64_t to) { stall_from_ = from; stall_to_ = to; }
  void inject_write(uint64_t burst, uint32_t resp) { werr_burst_ = burst; werr_resp_ = resp; werr_by_addr_ = false; werr_on_ = true; }
  void inject_write_at(uint32_t addr, uint32_t resp) { werr_addr_ = addr; werr_resp_ = resp; werr_by_addr_ = true; werr_on_ = true; }
  void set_write_pending(bool pending) { write_pending_ = pending; }
  void set_ready_policy(AwReady aw, WReady w) { aw_policy_ = aw; w_policy_ = w; }

  // Reads of the loader (ARID 0) are checked against the image lines
  void set_lines(uint32_t base, uint32_t length, uint32_t line, uint32_t stride);
  void watch(uint32_t addr) { watch_addr_ = addr; watch_cycle_ = 0; watch_seen_ = false; }

  // The read beat of addr waits until released, and is then presented in the
  // release cycle without backpressure, so its acceptance cycle is known
  void hold_beat(uint32_t addr) { hold_addr_ = addr; hold_on_ = true; hold_waiting_ = false; hold_release_ = UINT64_MAX; }
  void release_beat(uint64_t cycle) { hold_release_ = cycle; }
  bool beat_waiting() const { return hold_waiting_; }
  void clear_hold() { hold_on_ = false; hold_waiting_ = false; hold_release_ = UINT64_MAX; }

  // contents
  void write_bytes(uint32_t addr, const uint8_t* data, size_t size);
  void fill(uint32_t addr, size_t size, uint8_t value);
  uint8_t byte(uint32_t addr) const;
  std::vector<uint8_t> read_bytes(uint32_t addr, size_t size) const;

  // per cycle
  void drive(AxiManagerIn& pins, uint64_t cycle);
  void sample(const AxiManagerOut& pins, bool rst_n, bool rst_n_before, uint64_t cycle);
  void reset();

  // statistics since clear_stats()
  void clear_stats();
  uint64_t loader_beats() const { return loader_beats_; }
  uint64_t first_beat_cycle() const { return first_beat_cycle_; }
  // loader beat accepted at the pins in this cycle, after sample()
  bool loader_beat_in(uint64_t cycle) const { return loader_beat_seen_ && loader_beat_cycle_ == cycle; }
  uint32_t loader_beat_addr() const { return loader_beat_addr_; }
  uint32_t loader_beat_resp() const { return loader_beat_resp_; }
  uint64_t loader_requests() const { return loader_requests_; }
  const std::map<uint32_t, int>& loader_reads() const { return loader_reads_; }
  const std::vector<uint64_t>& loader_request_starts() const { return loader_request_starts_; }
  bool watch_seen() const { return watch_seen_; }
  uint64_t watch_cycle() const { return watch_cycle_; }
  bool error_sent() const { return error_sent_; }
  uint64_t error_cycle() const { return error_cycle_; }
  int outstanding_at_error() const { return outstanding_at_error_; }
  int max_outstanding() const { return max_outstanding_; }
  int outstanding() const { return static_cast<int>(reads_.size()); }
  int outstanding_of(uint32_t id) const {
    int count = 0;
    for (const Read& read : reads_) count += read.id == id ? 1 : 0;
    return count;
  }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t write_addresses() const { return aw_count_; }
  uint64_t write_beats() const { return w_count_; }
  bool write_error_sent() const { return werr_sent_; }
  uint64_t write_error_cycle() const { return werr_cycle_; }
  uint32_t write_error_addr() const { return werr_sent_addr_; }
  uint64_t leading_beats() const { return leading_beats_; }
  uint64_t leading_bursts() const { return leading_bursts_; }
  uint64_t trailing_beats() const { return trailing_beats_; }
  bool write_deadlock() const { return write_deadlock_; }

 private:
  struct Read {
    uint32_t id;
    uint32_t addr;
    uint32_t len;
    uint32_t sent;
    uint64_t ready_cycle;
    uint32_t error_resp = kRespOkay;
    int error_beat = kEveryBeat;
  };
  struct Write {
    uint32_t id;
    uint32_t addr;
    uint32_t len;
    uint32_t resp;
  };
  struct Response {
    uint32_t id;
    uint32_t resp;
    uint64_t ready_cycle;
  };

  bool chance(int percent);
  void check_read_request(const AxiManagerOut& pins, uint64_t cycle);
  void check_write_request(const AxiManagerOut& pins, uint64_t cycle);
  void check_attributes(const AxiManagerOut& pins, uint64_t cycle);
  void retire_writes(uint64_t cycle);
  bool write_chance(int percent);
  bool aw_allowed() const;
  bool w_allowed() const;

  Report report_;
  std::mt19937_64 rng_;
  int latency_ = 8;
  int backpressure_ = 0;
  int ar_pressure_ = -1;

  std::unordered_map<uint32_t, std::vector<uint8_t>> pages_;

  // read channel
  bool arready_ = false;
  std::deque<Read> reads_;
  bool rvalid_ = false;
  uint32_t rid_ = 0;
  uint32_t rresp_ = 0;
  bool rlast_ = false;
  uint32_t raddr_ = 0;
  std::array<uint8_t, 16> rdata_{};
  bool ar_pending_ = false;
  uint64_t ar_start_ = 0;
  AxiManagerOut ar_held_;

  // write channel
  bool awready_ = false;
  bool wready_ = false;
  std::deque<Write> writes_;
  struct Beat {
    std::array<uint8_t, 16> data;
    uint32_t strb;
    bool last;
  };
  std::deque<Beat> write_data_;
  uint32_t write_beat_ = 0;
  std::deque<Response> responses_;
  bool bvalid_ = false;
  uint32_t bid_ = 0;
  uint32_t bresp_ = 0;
  bool aw_pending_ = false;
  AxiManagerOut aw_held_;
  bool w_pending_ = false;
  AxiManagerOut w_held_;

  // error injection
  bool inject_on_ = false;
  uint32_t inject_addr_ = 0;
  uint32_t inject_resp_ = kRespOkay;
  bool read_inject_on_ = false;
  uint32_t read_inject_id_ = 0;
  uint64_t read_inject_nth_ = 0;
  uint64_t read_inject_count_ = 0;
  uint32_t read_inject_resp_ = kRespOkay;
  int read_inject_beat_ = kEveryBeat;
  bool read_inject_sent_ = false;

  // write source and fixed attributes
  bool write_source_ = false;
  bool write_pending_ = false;
  bool stray_write_ = false;
  uint32_t attribute_faults_ = 0;

  // write timing and faults
  std::mt19937_64 write_rng_;
  int write_latency_ = 2;
  int aw_pressure_ = -1;
  int w_pressure_ = -1;
  int b_pressure_ = -1;
  uint64_t stall_from_ = 0;
  uint64_t stall_to_ = 0;
  bool werr_on_ = false;
  bool werr_by_addr_ = false;
  uint64_t werr_burst_ = 0;
  uint32_t werr_addr_ = 0;
  uint32_t werr_resp_ = kRespOkay;
  bool werr_sent_ = false;
  uint64_t werr_cycle_ = 0;
  uint32_t werr_sent_addr_ = 0;
  uint64_t aw_count_ = 0;
  uint64_t w_count_ = 0;
  uint64_t aw_beats_ = 0;
  uint64_t w_beats_ = 0;

  // ready policies, counted since reset
  AwReady aw_policy_ = AwReady::Random;
  WReady w_policy_ = WReady::Random;
  uint64_t aw_bursts_ = 0;
  uint64_t w_lasts_ = 0;
  uint64_t w_offered_ = 0;  // W beats presented, the one on the pins included
  uint64_t aw_wait_ = 0;
  uint64_t w_wait_ = 0;
  bool write_deadlock_ = false;
  uint64_t leading_beats_ = 0;
  uint64_t leading_bursts_ = 0;
  uint64_t trailing_beats_ = 0;
  bool w_burst_start_ = true;

  // last loader beat
  bool loader_beat_seen_ = false;
  uint64_t loader_beat_cycle_ = 0;
  uint32_t loader_beat_addr_ = 0;
  uint32_t loader_beat_resp_ = kRespOkay;
  // loader image lines
  bool lines_on_ = false;
  uint32_t line_base_ = 0;
  uint32_t line_length_ = 0;
  uint32_t line_bytes_ = 0;
  uint32_t line_stride_ = 0;

  // held read beat
  bool hold_on_ = false;
  bool hold_waiting_ = false;
  uint32_t hold_addr_ = 0;
  uint64_t hold_release_ = 0;

  // statistics
  uint32_t watch_addr_ = 0xFFFFFFFFu;
  uint64_t watch_cycle_ = 0;
  bool watch_seen_ = false;
  uint64_t loader_beats_ = 0;
  uint64_t first_beat_cycle_ = 0;
  uint64_t loader_requests_ = 0;
  std::map<uint32_t, int> loader_reads_;
  std::vector<uint64_t> loader_request_starts_;
  bool error_sent_ = false;
  uint64_t error_cycle_ = 0;
  int outstanding_at_error_ = 0;
  int max_outstanding_ = 0;
  uint64_t write_bursts_ = 0;
  bool out_of_reset_ = false;
};

#endif  // AXI_MEM_H
