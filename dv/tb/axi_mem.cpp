// =============================================================================
// axi_mem.cpp : AXI4 subordinate memory model
// =============================================================================

#include "axi_mem.h"

#include <algorithm>
#include <cstdio>

namespace {

constexpr uint32_t kPage        = 4096;
constexpr uint32_t kBeat        = 16;
constexpr uint32_t kMaxLen      = 15;
constexpr uint32_t kSize16      = 4;
constexpr uint32_t kBurstIncr   = 1;
constexpr uint32_t kCacheMod    = 3;
constexpr int      kMaxReads    = 16;
constexpr uint32_t kIdLoader    = 0;
constexpr uint32_t kIdPlay      = 1;
constexpr uint32_t kIdSpy       = 2;
constexpr uint64_t kWriteWait   = 2000;  // cycles a held request may wait on the other channel

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

bool same_request(const AxiManagerOut& a, const AxiManagerOut& b, bool read) {
  if (read)
    return a.arid == b.arid && a.araddr == b.araddr && a.arlen == b.arlen && a.arsize == b.arsize &&
           a.arburst == b.arburst && a.arcache == b.arcache && a.arprot == b.arprot;
  return a.awid == b.awid && a.awaddr == b.awaddr && a.awlen == b.awlen && a.awsize == b.awsize &&
         a.awburst == b.awburst && a.awcache == b.awcache && a.awprot == b.awprot;
}

}  // namespace

AxiMem::AxiMem(uint64_t seed, Report report)
    : report_(std::move(report)), rng_(seed), write_rng_(seed * 6364136223846793005ull + 1442695040888963407ull) {}

bool AxiMem::chance(int percent) {
  if (percent <= 0) return false;
  return static_cast<int>(rng_() % 100) < percent;
}

bool AxiMem::write_chance(int percent) {
  if (percent < 0) percent = backpressure_;
  if (percent <= 0) return false;
  return static_cast<int>(write_rng_() % 100) < percent;
}

// ---------------------------------------------------------------------------
// Contents
// ---------------------------------------------------------------------------
void AxiMem::write_bytes(uint32_t addr, const uint8_t* data, size_t size) {
  for (size_t i = 0; i < size; ++i) {
    uint32_t at = addr + static_cast<uint32_t>(i);
    auto& page = pages_[at / kPage];
    if (page.empty()) page.assign(kPage, 0);
    page[at % kPage] = data[i];
  }
}

void AxiMem::fill(uint32_t addr, size_t size, uint8_t value) {
  std::vector<uint8_t> bytes(size, value);
  write_bytes(addr, bytes.data(), size);
}

uint8_t AxiMem::byte(uint32_t addr) const {
  auto it = pages_.find(addr / kPage);
  if (it == pages_.end()) return 0;
  return it->second[addr % kPage];
}

std::vector<uint8_t> AxiMem::read_bytes(uint32_t addr, size_t size) const {
  std::vector<uint8_t> bytes(size);
  for (size_t i = 0; i < size; ++i) bytes[i] = byte(addr + static_cast<uint32_t>(i));
  return bytes;
}

void AxiMem::inject_read(uint32_t id, uint64_t nth, uint32_t resp, int beat) {
  read_inject_on_ = true;
  read_inject_id_ = id;
  read_inject_nth_ = nth;
  read_inject_count_ = 0;
  read_inject_resp_ = resp;
  read_inject_beat_ = beat;
  read_inject_sent_ = false;
}

void AxiMem::set_lines(uint32_t base, uint32_t length, uint32_t line, uint32_t stride) {
  lines_on_ = true;
  line_base_ = base;
  line_length_ = length;
  line_bytes_ = line;
  line_stride_ = stride;
}

// ---------------------------------------------------------------------------
// Statistics
// ---------------------------------------------------------------------------
void AxiMem::clear_stats() {
  loader_beats_ = 0;
  loader_requests_ = 0;
  loader_reads_.clear();
  loader_request_starts_.clear();
  error_sent_ = false;
  error_cycle_ = 0;
  outstanding_at_error_ = 0;
  max_outstanding_ = 0;
  watch_seen_ = false;
  watch_cycle_ = 0;
}

void AxiMem::reset() {
  reads_.clear();
  writes_.clear();
  write_data_.clear();
  responses_.clear();
  write_beat_ = 0;
  arready_ = awready_ = wready_ = false;
  rvalid_ = bvalid_ = false;
  ar_pending_ = aw_pending_ = w_pending_ = false;
  out_of_reset_ = false;
  stray_write_ = false;
  aw_beats_ = 0;
  w_beats_ = 0;
  aw_bursts_ = 0;
  w_lasts_ = 0;
  w_offered_ = 0;
  aw_wait_ = 0;
  w_wait_ = 0;
  w_burst_start_ = true;
}

// ---------------------------------------------------------------------------
// Drive, start of a cycle
// ---------------------------------------------------------------------------
void AxiMem::drive(AxiManagerIn& pins, uint64_t cycle) {
  if (!out_of_reset_) {
    pins = AxiManagerIn{};
    return;
  }

  arready_ = !chance(ar_pressure_ < 0 ? backpressure_ : ar_pressure_);
  bool stalled = cycle >= stall_from_ && cycle < stall_to_;
  bool aw_pressed = write_chance(aw_pressure_);
  bool w_pressed = write_chance(w_pressure_);
  awready_ = aw_allowed() && !aw_pressed && !stalled;
  wready_ = w_allowed() && !w_pressed && !stalled;

  bool held = false;
  if (hold_on_ && !rvalid_ && !reads_.empty() && cycle >= reads_.front().ready_cycle)
    held = reads_.front().addr + reads_.front().sent * kBeat == hold_addr_;
  hold_waiting_ = held && cycle < hold_release_;
  if (held && cycle > hold_release_) report_(cycle, "AXI read: held beat released for a cycle already past");
  if (!rvalid_ && !reads_.empty() && cycle >= reads_.front().ready_cycle &&
      (held ? cycle >= hold_release_ : !chance(backpressure_))) {
    if (held) hold_on_ = false;
    const Read& head = reads_.front();
    raddr_ = head.addr + head.sent * kBeat;
    rid_ = head.id;
    rlast_ = head.sent == head.len;
    rresp_ = kRespOkay;
    if (inject_on_ && inject_addr_ >= raddr_ && inject_addr_ < raddr_ + kBeat) rresp_ = inject_resp_;
    bool marked = head.error_beat == kEveryBeat || head.error_beat == static_cast<int>(head.sent);
    if (head.error_resp != kRespOkay && marked) rresp_ = head.error_resp;
    for (uint32_t i = 0; i < kBeat; ++i) rdata_[i] = byte(raddr_ + i);
    rvalid_ = true;
  }

  if (!bvalid_ && !responses_.empty() && cycle >= responses_.front().ready_cycle &&
      !write_chance(b_pressure_)) {
    bid_ = responses_.front().id;
    bresp_ = responses_.front().resp;
    responses_.pop_front();
    bvalid_ = true;
  }

  pins.arready = arready_;
  pins.rvalid = rvalid_;
  pins.rid = rid_;
  pins.rdata = rdata_;
  pins.rresp = rresp_;
  pins.rlast = rlast_;
  pins.awready = awready_;
  pins.wready = wready_;
  pins.bvalid = bvalid_;
  pins.bid = bid_;
  pins.bresp = bresp_;
}

// AWREADY after write data of the burst was presented or, for AfterWlast,
// its last beat accepted. WREADY only for beats of an accepted AW.
bool AxiMem::aw_allowed() const {
  switch (aw_policy_) {
    case AwReady::AfterWvalid: return w_offered_ > aw_beats_;
    case AwReady::AfterWlast: return w_lasts_ > aw_bursts_;
    default: return true;
  }
}

bool AxiMem::w_allowed() const { return w_policy_ != WReady::AfterAw || aw_beats_ > w_beats_; }

// ---------------------------------------------------------------------------
// Request checks
// ---------------------------------------------------------------------------
void AxiMem::check_read_request(const AxiManagerOut& pins, uint64_t cycle) {
  uint32_t bytes = (pins.arlen + 1) * kBeat;
  if (pins.arlen > kMaxLen) report_(cycle, "AXI read: ARLEN " + std::to_string(pins.arlen) + " above 15");
  if (pins.araddr % kBeat) report_(cycle, "AXI read: ARADDR " + hex(pins.araddr) + " not 16-byte aligned");
  if ((pins.araddr % kPage) + bytes > kPage)
    report_(cycle, "AXI read: burst at " + hex(pins.araddr) + " of " + std::to_string(pins.arlen + 1) +
                       " beats crosses 4 KB");
  if (pins.arid != kIdLoader && pins.arid != kIdPlay)
    report_(cycle, "AXI read: ARID " + std::to_string(pins.arid) + " of no source");

  if (lines_on_ && pins.arid == kIdLoader) {
    bool inside = false;
    if (pins.araddr >= line_base_ && line_stride_ != 0) {
      uint32_t offset = pins.araddr - line_base_;
      uint32_t line = offset / line_stride_;
      uint32_t within = offset % line_stride_;
      uint64_t start = static_cast<uint64_t>(line) * line_bytes_;
      if (start < line_length_) {
        uint64_t held = std::min<uint64_t>(line_bytes_, line_length_ - start);
        inside = within + bytes <= held;
      }
    }
    if (!inside)
      report_(cycle, "AXI read: loader burst at " + hex(pins.araddr) + " of " +
                         std::to_string(pins.arlen + 1) + " beats leaves the image lines");
  }
}

void AxiMem::check_write_request(const AxiManagerOut& pins, uint64_t cycle) {
  uint32_t bytes = (pins.awlen + 1) * kBeat;
  if (pins.awlen > kMaxLen) report_(cycle, "AXI write: AWLEN " + std::to_string(pins.awlen) + " above 15");
  if (pins.awid != kIdSpy) report_(cycle, "AXI write: AWID " + std::to_string(pins.awid) + ", not 2");
  if (pins.awaddr % kBeat) report_(cycle, "AXI write: AWADDR " + hex(pins.awaddr) + " not aligned");
  if ((pins.awaddr % kPage) + bytes > kPage)
    report_(cycle, "AXI write: burst at " + hex(pins.awaddr) + " crosses 4 KB");
}

// The port drives fixed AxSIZE, AxBURST, AxCACHE and AxPROT values, so they
// are checked in every cycle out of reset and not only while valid. A fault
// is reported once for each field and run, to keep the log readable.
void AxiMem::check_attributes(const AxiManagerOut& pins, uint64_t cycle) {
  const struct {
    const char* name;
    uint32_t seen;
    uint32_t expected;
  } fields[] = {
      {"ARSIZE",  pins.arsize,  kSize16},   {"ARBURST", pins.arburst, kBurstIncr},
      {"ARCACHE", pins.arcache, kCacheMod}, {"ARPROT",  pins.arprot,  0},
      {"AWSIZE",  pins.awsize,  kSize16},   {"AWBURST", pins.awburst, kBurstIncr},
      {"AWCACHE", pins.awcache, kCacheMod}, {"AWPROT",  pins.awprot,  0},
  };
  uint32_t bit = 1;
  for (const auto& field : fields) {
    if (field.seen != field.expected && !(attribute_faults_ & bit)) {
      attribute_faults_ |= bit;
      report_(cycle, std::string("AXI: ") + field.name + " " + hex(field.seen) + ", expected " + hex(field.expected));
    }
    bit <<= 1;
  }
}

void AxiMem::retire_writes(uint64_t cycle) {
  while (!writes_.empty() && !write_data_.empty()) {
    Write& head = writes_.front();
    Beat beat = write_data_.front();
    write_data_.pop_front();
    if (beat.strb != 0xFFFFu) report_(cycle, "AXI write: WSTRB " + hex(beat.strb) + ", not all set");
    if (beat.last != (write_beat_ == head.len))
      report_(cycle, "AXI write: WLAST on beat " + std::to_string(write_beat_) + " of a " +
                         std::to_string(head.len + 1) + "-beat burst");
    uint32_t addr = head.addr + write_beat_ * kBeat;
    for (uint32_t i = 0; i < kBeat; ++i)
      if (beat.strb & (1u << i)) write_bytes(addr + i, &beat.data[i], 1);
    if (write_beat_ == head.len) {
      responses_.push_back({head.id, head.resp, cycle + static_cast<uint64_t>(std::max(write_latency_, 1))});
      writes_.pop_front();
      write_beat_ = 0;
      ++write_bursts_;
    } else {
      ++write_beat_;
    }
  }
}

// ---------------------------------------------------------------------------
// Sample, end of a cycle
// ---------------------------------------------------------------------------
void AxiMem::sample(const AxiManagerOut& pins, bool rst_n, bool rst_n_before, uint64_t cycle) {
  if (!rst_n) {
    if (!rst_n_before && (pins.arvalid || pins.awvalid || pins.wvalid))
      report_(cycle, "AXI: ARVALID, AWVALID or WVALID high in reset");
    reset();
    return;
  }
  out_of_reset_ = true;

  check_attributes(pins, cycle);
  if (!pins.rready) report_(cycle, "AXI: RREADY low outside reset");
  if (!pins.bready) report_(cycle, "AXI: BREADY low outside reset");

  // read address
  if (ar_pending_ && (!pins.arvalid || !same_request(pins, ar_held_, true)))
    report_(cycle, "AXI read: AR request changed or dropped before ARREADY");
  if (pins.arvalid && !ar_pending_) ar_start_ = cycle;
  if (pins.arvalid && arready_) {
    check_read_request(pins, cycle);
    reads_.push_back({pins.arid, pins.araddr, pins.arlen & 0xFFu, 0, cycle + static_cast<uint64_t>(latency_)});
    if (read_inject_on_ && pins.arid == read_inject_id_ && ++read_inject_count_ == read_inject_nth_) {
      reads_.back().error_resp = read_inject_resp_;
      reads_.back().error_beat = read_inject_beat_;
      read_inject_on_ = false;
    }
    if (static_cast<int>(reads_.size()) > max_outstanding_) max_outstanding_ = static_cast<int>(reads_.size());
    if (static_cast<int>(reads_.size()) > kMaxReads)
      report_(cycle, "AXI read: " + std::to_string(reads_.size()) + " reads outstanding, limit 16");
    if (pins.arid == kIdLoader) {
      ++loader_requests_;
      loader_request_starts_.push_back(ar_start_);
    }
  }
  ar_pending_ = pins.arvalid && !arready_;
  ar_held_ = pins;

  // read data
  if (rvalid_ && pins.rready) {
    Read& head = reads_.front();
    if (rid_ == kIdLoader) {
      if (!loader_beats_) first_beat_cycle_ = cycle;
      ++loader_beats_;
      loader_beat_seen_ = true;
      loader_beat_cycle_ = cycle;
      loader_beat_addr_ = raddr_;
      loader_beat_resp_ = rresp_;
      ++loader_reads_[raddr_];
      if (raddr_ == watch_addr_) {
        watch_seen_ = true;
        watch_cycle_ = cycle;
      }
    }
    if (head.error_resp != kRespOkay && rresp_ == head.error_resp) read_inject_sent_ = true;
    if (rresp_ != kRespOkay && !error_sent_) {
      error_sent_ = true;
      error_cycle_ = cycle;
      outstanding_at_error_ = static_cast<int>(reads_.size()) - 1;
    }
    ++head.sent;
    if (rlast_) reads_.pop_front();
    rvalid_ = false;
  }

  // A frame finishes after SPY_EN is cleared, so writes are allowed while
  // the testbench still expects some
  bool stray = !write_source_ && !write_pending_ && (pins.awvalid || pins.wvalid);
  if (stray && !stray_write_)
    report_(cycle, std::string("AXI write: ") + (pins.awvalid ? "AWVALID" : "WVALID") +
                       " high with CTRL.SPY_EN clear and no spy write pending");
  stray_write_ = stray;

  // write address
  if (aw_pending_ && (!pins.awvalid || !same_request(pins, aw_held_, false)))
    report_(cycle, "AXI write: AW request changed or dropped before AWREADY");
  if (pins.awvalid && awready_) {
    check_write_request(pins, cycle);
    uint32_t resp = kRespOkay;
    if (werr_on_ && (werr_by_addr_ ? pins.awaddr == werr_addr_ : aw_count_ == werr_burst_)) {
      resp = werr_resp_;
      werr_on_ = false;
      werr_sent_addr_ = pins.awaddr;
    }
    writes_.push_back({pins.awid, pins.awaddr, pins.awlen & 0xFFu, resp});
    aw_beats_ += (pins.awlen & 0xFFu) + 1;
    ++aw_bursts_;
    ++aw_count_;
  }
  aw_pending_ = pins.awvalid && !awready_;
  aw_held_ = pins;

  // write data
  if (w_pending_ && (!pins.wvalid || pins.wdata != w_held_.wdata || pins.wstrb != w_held_.wstrb ||
                     pins.wlast != w_held_.wlast))
    report_(cycle, "AXI write: W beat changed or dropped before WREADY");
  if (pins.wvalid && wready_) {
    if (w_beats_ >= aw_beats_) {
      ++leading_beats_;
      if (w_burst_start_) ++leading_bursts_;
    } else {
      ++trailing_beats_;
    }
    w_burst_start_ = pins.wlast;
    write_data_.push_back({pins.wdata, pins.wstrb, pins.wlast});
    ++w_beats_;
    ++w_count_;
    if (pins.wlast) ++w_lasts_;
  }
  w_pending_ = pins.wvalid && !wready_;
  w_held_ = pins;
  w_offered_ = w_beats_ + (w_pending_ ? 1 : 0);
  retire_writes(cycle);

  // A request held only because the other channel never starts is a
  // deadlock of the manager, reported once
  aw_wait_ = aw_pending_ && !aw_allowed() ? aw_wait_ + 1 : 0;
  w_wait_ = w_pending_ && !w_allowed() ? w_wait_ + 1 : 0;
  if (!write_deadlock_ && (aw_wait_ > kWriteWait || w_wait_ > kWriteWait)) {
    write_deadlock_ = true;
    report_(cycle, aw_wait_ > kWriteWait
                       ? "AXI write: AWVALID held " + std::to_string(aw_wait_) +
                             " cycles with no write data presented for its burst, while AWREADY waits for it"
                       : "AXI write: WVALID held " + std::to_string(w_wait_) +
                             " cycles with no AW presented for its burst, while WREADY waits for it");
  }

  // write response
  if (bvalid_ && pins.bready) {
    bvalid_ = false;
    if (bresp_ != kRespOkay) {
      werr_sent_ = true;
      werr_cycle_ = cycle;
    }
  }
}
