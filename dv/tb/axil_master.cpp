// =============================================================================
// axil_master.cpp : AXI4-Lite register driver
// =============================================================================

#include "axil_master.h"

WriteHandle AxilMaster::write(uint32_t addr, uint32_t data, uint32_t strb, int aw_delay, int w_delay) {
  auto handle = std::make_shared<AxilWrite>();
  handle->addr = addr;
  handle->data = data;
  handle->strb = strb;
  handle->aw_delay = aw_delay;
  handle->w_delay = w_delay;
  writes_.push_back(handle);
  return handle;
}

ReadHandle AxilMaster::read(uint32_t addr, int delay) {
  auto handle = std::make_shared<AxilRead>();
  handle->addr = addr;
  handle->delay = delay;
  reads_.push_back(handle);
  return handle;
}

// ---------------------------------------------------------------------------
// Drive, start of a cycle
// ---------------------------------------------------------------------------
void AxilMaster::drive(AxilManagerOut& pins, bool rst_n, uint64_t cycle) {
  pins = AxilManagerOut{};
  if (!rst_n) return;
  pins.bready = true;
  pins.rready = true;

  if (!writes_.empty()) {
    AxilWrite& write = *writes_.front();
    if (!write.started) {
      write.started = true;
      write.start_cycle = cycle;
    }
    uint64_t age = cycle - write.start_cycle;
    pins.awaddr = write.addr;
    pins.wdata = write.data;
    pins.wstrb = write.strb;
    pins.awvalid = !write.aw_done && age >= static_cast<uint64_t>(write.aw_delay);
    pins.wvalid = !write.w_done && age >= static_cast<uint64_t>(write.w_delay);
  }

  if (!reads_.empty()) {
    AxilRead& read = *reads_.front();
    if (!read.started) {
      read.started = true;
      read.start_cycle = cycle;
    }
    pins.araddr = read.addr;
    pins.arvalid = !read.ar_done && cycle - read.start_cycle >= static_cast<uint64_t>(read.delay);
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

  // write
  if (!writes_.empty() && writes_.front()->started) {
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
    if (pins.bvalid) {
      if (!accepted_before) {
        report_(cycle, "AXI4-Lite: BVALID before the write was accepted");
      } else {
        if (cycle != write.accept_cycle + 1)
          report_(cycle, "AXI4-Lite: BVALID " + std::to_string(cycle - write.accept_cycle) +
                             " cycles after the acceptance cycle, expected 1");
        write.bresp = pins.bresp;
        write.b_cycle = cycle;
        write.done = true;
      }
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
  } else if (pins.bvalid) {
    report_(cycle, "AXI4-Lite: BVALID with no write outstanding");
  }

  // read
  if (!reads_.empty() && reads_.front()->started) {
    AxilRead& read = *reads_.front();
    bool ar_before = read.ar_done;
    if (pins.rvalid) {
      if (!ar_before) {
        report_(cycle, "AXI4-Lite: RVALID before the AR handshake");
      } else {
        if (cycle != read.ar_cycle + 1)
          report_(cycle, "AXI4-Lite: RVALID " + std::to_string(cycle - read.ar_cycle) +
                             " cycles after the AR handshake, expected 1");
        read.rdata = pins.rdata;
        read.rresp = pins.rresp;
        read.r_cycle = cycle;
        read.done = true;
      }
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
  } else if (pins.rvalid) {
    report_(cycle, "AXI4-Lite: RVALID with no read outstanding");
  }
}
