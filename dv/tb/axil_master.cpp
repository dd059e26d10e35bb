// =============================================================================
// axil_master.cpp : AXI4-Lite register driver
// =============================================================================

#include "axil_master.h"

namespace {

constexpr int      kMaxSkew = 3;
constexpr int      kMaxHold = 3;
constexpr uint32_t kAddrMask = 0xFFFu;

}  // namespace

WriteHandle AxilMaster::write(uint32_t addr, uint32_t data, uint32_t strb, int aw_delay, int w_delay) {
  auto handle = std::make_shared<AxilWrite>();
  handle->addr = addr;
  handle->data = data;
  handle->strb = strb;
  if (aw_delay == kAxilRandom || w_delay == kAxilRandom) {
    int order = draw(2);
    aw_delay = order == 1 ? draw(kMaxSkew) : 0;
    w_delay = order == 0 ? draw(kMaxSkew) : 0;
  }
  handle->aw_delay = aw_delay;
  handle->w_delay = w_delay;
  handle->b_hold = draw(kMaxHold);
  writes_.push_back(handle);
  return handle;
}

ReadHandle AxilMaster::read(uint32_t addr, int delay) {
  auto handle = std::make_shared<AxilRead>();
  handle->addr = addr;
  handle->delay = delay;
  handle->r_hold = draw(kMaxHold);
  reads_.push_back(handle);
  return handle;
}

// ---------------------------------------------------------------------------
// Drive, start of a cycle
// ---------------------------------------------------------------------------
void AxilMaster::drive(AxilManagerOut& pins, bool rst_n, uint64_t cycle) {
  pins = AxilManagerOut{};
  if (!rst_n) {
    last_ = pins;
    return;
  }

  // Address and data lanes carry noise while their VALID is low, so a
  // subordinate that samples them outside the handshake is caught.
  pins.awaddr = static_cast<uint32_t>(rng_()) & kAddrMask;
  pins.wdata = static_cast<uint32_t>(rng_());
  pins.wstrb = static_cast<uint32_t>(rng_()) & 0xFu;
  pins.araddr = static_cast<uint32_t>(rng_()) & kAddrMask;

  if (!writes_.empty()) {
    AxilWrite& write = *writes_.front();
    if (!write.started) {
      write.started = true;
      write.start_cycle = cycle;
    }
    uint64_t age = cycle - write.start_cycle;
    pins.awvalid = !write.aw_done && age >= static_cast<uint64_t>(write.aw_delay);
    pins.wvalid = !write.w_done && age >= static_cast<uint64_t>(write.w_delay);
    if (pins.awvalid) pins.awaddr = write.addr;
    if (pins.wvalid) {
      pins.wdata = write.data;
      pins.wstrb = write.strb;
    }
    pins.bready = write.accepted && cycle >= write.accept_cycle + b_delay_ + static_cast<uint64_t>(write.b_hold);
  }

  if (!reads_.empty()) {
    AxilRead& read = *reads_.front();
    if (!read.started) {
      read.started = true;
      read.start_cycle = cycle;
    }
    pins.arvalid = !read.ar_done && cycle - read.start_cycle >= static_cast<uint64_t>(read.delay);
    if (pins.arvalid) pins.araddr = read.addr;
    pins.rready = read.ar_done && cycle > read.ar_cycle + static_cast<uint64_t>(read.r_hold);
  }
  last_ = pins;
}

// ---------------------------------------------------------------------------
// Sample, end of a cycle
// ---------------------------------------------------------------------------
void AxilMaster::sample(const AxilManagerIn& pins, bool rst_n, bool rst_n_before, uint64_t cycle) {
  if (!rst_n) {
    if (!rst_n_before && (pins.awready || pins.wready || pins.arready || pins.bvalid || pins.rvalid))
      report_(cycle, "AXI4-Lite: a READY or VALID of the subordinate high in reset");
    for (auto& write : writes_)
      if (write->started) write->aborted = write->done = true;
    for (auto& read : reads_)
      if (read->started) read->aborted = read->done = true;
    while (!writes_.empty() && writes_.front()->done) writes_.pop_front();
    while (!reads_.empty() && reads_.front()->done) reads_.pop_front();
    return;
  }
  sample_write(pins, cycle);
  sample_read(pins, cycle);
}

void AxilMaster::sample_write(const AxilManagerIn& pins, uint64_t cycle) {
  if (writes_.empty() || !writes_.front()->started) {
    if (pins.bvalid) report_(cycle, "AXI4-Lite: BVALID with no write outstanding");
    return;
  }
  AxilWrite& write = *writes_.front();
  bool accepted_before = write.accepted;
  if (last_.awvalid && pins.awready) {
    write.aw_done = true;
    write.aw_cycle = cycle;
  }
  if (last_.wvalid && pins.wready) {
    write.w_done = true;
    write.w_cycle = cycle;
  }

  // response, held by BVALID until BREADY
  if (pins.bvalid && !accepted_before) {
    report_(cycle, "AXI4-Lite: BVALID before the write was accepted");
  } else if (pins.bvalid) {
    if (!write.b_seen) {
      write.b_seen = true;
      write.bresp = pins.bresp;
      if (cycle != write.accept_cycle + b_delay_)
        report_(cycle, "AXI4-Lite: BVALID " + std::to_string(cycle - write.accept_cycle) +
                           " cycles after the handshake cycle, expected " + std::to_string(b_delay_));
    } else if (pins.bresp != write.bresp) {
      report_(cycle, "AXI4-Lite: BRESP changed while BVALID waited for BREADY");
    }
    if (last_.bready) {
      write.b_cycle = cycle;
      write.done = true;
    }
  } else if (write.b_seen) {
    report_(cycle, "AXI4-Lite: BVALID dropped before BREADY");
    write.done = true;
  }

  if (write.aw_done && write.w_done && !write.accepted) {
    write.accepted = true;
    write.accept_cycle = cycle;
    if (write_accept_) write_accept_(write, cycle);
  }
  if (write.done) {
    if (write_done_) write_done_(write, cycle);
    writes_.pop_front();
  }
}

void AxilMaster::sample_read(const AxilManagerIn& pins, uint64_t cycle) {
  if (reads_.empty() || !reads_.front()->started) {
    if (pins.rvalid) report_(cycle, "AXI4-Lite: RVALID with no read outstanding");
    return;
  }
  AxilRead& read = *reads_.front();

  // data, held by RVALID until RREADY
  if (pins.rvalid && !read.ar_done) {
    report_(cycle, "AXI4-Lite: RVALID before the AR handshake");
  } else if (pins.rvalid) {
    if (!read.r_seen) {
      read.r_seen = true;
      read.rdata = pins.rdata;
      read.rresp = pins.rresp;
      if (cycle != read.ar_cycle + 1)
        report_(cycle, "AXI4-Lite: RVALID " + std::to_string(cycle - read.ar_cycle) +
                           " cycles after the AR handshake, expected 1");
    } else if (pins.rdata != read.rdata || pins.rresp != read.rresp) {
      report_(cycle, "AXI4-Lite: RDATA or RRESP changed while RVALID waited for RREADY");
    }
    if (last_.rready) {
      read.r_cycle = cycle;
      read.done = true;
    }
  } else if (read.r_seen) {
    report_(cycle, "AXI4-Lite: RVALID dropped before RREADY");
    read.done = true;
  }

  if (last_.arvalid && pins.arready && !read.ar_done) {
    read.ar_done = true;
    read.ar_cycle = cycle;
    if (read_accept_) read_accept_(read, cycle);
  }
  if (read.done) {
    if (read_done_) read_done_(read, cycle);
    reads_.pop_front();
  }
}
