// =============================================================================
// etna_sim.cpp : Etna-BDT top-level testbench
// =============================================================================


#include "bench.h"
#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>

#include "verilated_cov.h"
#endif

namespace etna_tb {

Bench::Bench(const Options& options, int argc, char** argv)
    : options_(options),
      params_{ETN_FEATURES, ETN_ENGINES, ETN_DEPTH, ETN_CLASSES},
      shape_{ETN_FEATURES, ETN_ENGINES, ETN_DEPTH, ETN_CLASSES},
      context_(new VerilatedContext),
      model_(params_),
      mem_(options.seed * 7919 + 1, [this](uint64_t cycle, const std::string& text) { fail(cycle, text); }),
      axil_(options.seed * 104729 + 3, static_cast<int>(kWriteDelay) + 1,
            [this](uint64_t cycle, const std::string& text) { fail(cycle, text); }),
      stream_(events_, ETN_FEATURES, kMarkerDelay),
      checker_(options.check, [this](uint64_t cycle, const std::string& text) { fail(cycle, text); }),
      rng_(options.seed) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Vetn_top(context_.get(), "etn_top"));
  mem_.set_latency(options.mem_latency);
  mem_.set_backpressure(options.mem_backpressure);
  mem_.set_ready_policy(options.awready, options.wready);
  axil_.on_read_accept([this](AxilRead& read, uint64_t cycle) { expect_read(read, cycle); });
  axil_.on_read_done([this](AxilRead& read, uint64_t cycle) { check_read(read, cycle); });
  axil_.on_write_accept([this](AxilWrite& write, uint64_t cycle) { accept_write(write, cycle); });
  axil_.on_write_done([this](AxilWrite& write, uint64_t cycle) {
    if (write.bresp != write.expected_resp)
      fail(cycle, "register write " + hex(write.addr) + ": BRESP " + std::to_string(write.bresp) + ", expected " +
                      std::to_string(write.expected_resp));
  });
  max_cycles_ = options.max_cycles ? options.max_cycles : options.crossings * 40 + 4000000;
  reset_mirror();
}

Bench::~Bench() {
  if (top_) top_->final();
#if VM_COVERAGE
  // One file per run, named by process, when the coverage script gives a folder
  const char* folder = std::getenv("ETN_COVERAGE_DIR");
  if (folder && *folder)
    context_->coveragep()->write(std::string(folder) + "/etna_sim_" + std::to_string(getpid()) + ".dat");
  else
    context_->coveragep()->write();
#endif
}

void Bench::fail(uint64_t cycle, const std::string& text) {
  ++failures_;
  if (failures_ <= options_.max_failures) std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
  if (failures_ == options_.max_failures && stop_at_limit_) throw RunAbort("stopped after " + std::to_string(failures_) + " failures");
}

// =============================================================================
// One clock cycle
// =============================================================================
void Bench::tick() {
  Vetn_top& top = *top_;

  // inputs of this cycle
  StreamPins stream;
  stream_.drive(stream, cycle_);
  AxiManagerIn memory;
  mem_.drive(memory, cycle_);
  AxilManagerOut lite;
  axil_.drive(lite, rst_n_, cycle_);

  top.clk = 0;
  top.rst_n = rst_n_;
  top.orbit = stream.orbit;
  top.s_axis_tvalid = stream.tvalid;
  put_wide(top.s_axis_tdata, stream.tdata);
  top.s_axis_tuser = stream.tuser;
  top.s_axis_tlast = stream.tlast;

  top.m_axi_arready = memory.arready;
  top.m_axi_rvalid = memory.rvalid;
  top.m_axi_rid = memory.rid;
  put_wide(top.m_axi_rdata, memory.rdata);
  top.m_axi_rresp = memory.rresp;
  top.m_axi_rlast = memory.rlast;
  top.m_axi_awready = memory.awready;
  top.m_axi_wready = memory.wready;
  top.m_axi_bvalid = memory.bvalid;
  top.m_axi_bid = memory.bid;
  top.m_axi_bresp = memory.bresp;

  top.s_axil_awaddr = lite.awaddr;
  top.s_axil_awprot = 0;
  top.s_axil_awvalid = lite.awvalid;
  top.s_axil_wdata = lite.wdata;
  top.s_axil_wstrb = lite.wstrb;
  top.s_axil_wvalid = lite.wvalid;
  top.s_axil_bready = lite.bready;
  top.s_axil_araddr = lite.araddr;
  top.s_axil_arprot = 0;
  top.s_axil_arvalid = lite.arvalid;
  top.s_axil_rready = lite.rready;
  top.eval();

  // outputs of this cycle
  AxiManagerOut manager;
  manager.arvalid = top.m_axi_arvalid;
  manager.arid = top.m_axi_arid;
  manager.araddr = top.m_axi_araddr;
  manager.arlen = top.m_axi_arlen;
  manager.arsize = top.m_axi_arsize;
  manager.arburst = top.m_axi_arburst;
  manager.arcache = top.m_axi_arcache;
  manager.arprot = top.m_axi_arprot;
  manager.rready = top.m_axi_rready;
  manager.awvalid = top.m_axi_awvalid;
  manager.awid = top.m_axi_awid;
  manager.awaddr = top.m_axi_awaddr;
  manager.awlen = top.m_axi_awlen;
  manager.awsize = top.m_axi_awsize;
  manager.awburst = top.m_axi_awburst;
  manager.awcache = top.m_axi_awcache;
  manager.awprot = top.m_axi_awprot;
  manager.wvalid = top.m_axi_wvalid;
  manager.wdata = get_wide(top.m_axi_wdata);
  manager.wstrb = top.m_axi_wstrb;
  manager.wlast = top.m_axi_wlast;
  manager.bready = top.m_axi_bready;

  AxilManagerIn subordinate;
  subordinate.awready = top.s_axil_awready;
  subordinate.wready = top.s_axil_wready;
  subordinate.bvalid = top.s_axil_bvalid;
  subordinate.bresp = top.s_axil_bresp;
  subordinate.arready = top.s_axil_arready;
  subordinate.rvalid = top.s_axil_rvalid;
  subordinate.rdata = top.s_axil_rdata;
  subordinate.rresp = top.s_axil_rresp;

  bool trig_valid = top.trig_valid;
  auto word = get_wide(top.trig_word);
  irq_ = top.irq;

  // handshakes; reads see the registers as they stand at the start of the cycle
  errors_.advance(model_.counters(), cycle_);
  if (!rst_n_ && !rst_n_before_ && irq_) fail("irq high in reset");
  if (options_.trace && rst_n_ && irq_ != irq_before_)
    std::printf("trace %llu: irq %d\n", static_cast<unsigned long long>(cycle_), irq_ ? 1 : 0);
  if (rst_n_ && irq_service_) irq_service();
  if (rst_n_ && irq_check_)
    irq_cycle();
  else if (rst_n_ && irq_ && !irq_before_)
    on_irq_rise();
  mem_.set_write_source((rw_[ETN_CTRL] & ETN_CTRL_SPY_EN) != 0);
  mem_.sample(manager, rst_n_, rst_n_before_, cycle_);
  if (mem_.write_deadlock()) throw RunAbort("watchdog: write channels deadlocked");
  axil_.sample(subordinate, rst_n_, rst_n_before_, cycle_);

  // Writes act in their write cycle, kWriteDelay cycles after the handshake.
  // One whose write cycle falls in reset is lost.
  acting_.clear();
  prescale_write_ = {};
  while (!delayed_.empty() && delayed_.front().write_cycle <= cycle_) {
    if (rst_n_) acting_.push_back(delayed_.front());
    delayed_.pop_front();
  }
  for (const AxilWrite& write : acting_)
    for (int c = 0; c < 4; ++c)
      if (write.addr == ETN_PRESCALE(c) && write_effect(write, 0).action) prescale_write_[static_cast<size_t>(c)] = true;

  // the timebase takes a marker in its marker cycle
  markers_.push_back(rst_n_ && stream.orbit);
  bool marker = false;
  if (markers_.size() > static_cast<size_t>(kMarkerDelay)) {
    marker = markers_.front() && rst_n_;
    markers_.pop_front();
  }

  // reference model
  etn::CycleIn in;
  in.rst_n = rst_n_;
  in.orbit = marker;
  in.tvalid = stream.tvalid;
  in.tdata = stream.tdata;
  in.tuser = stream.tuser;
  in.tlast = stream.tlast;
  in.run = (rw_[ETN_CTRL] & ETN_CTRL_RUN) != 0;
  in.orbit_len = rw_[ETN_ORBIT_LEN];
  for (int c = 0; c < 4; ++c) in.prescale[static_cast<size_t>(c)] = rw_[ETN_PRESCALE(c)];
  in.prescale_write = prescale_write_;
  in.swap_orbit = rw_[ETN_SWAP_ORBIT];
  in.load_regs = {rw_[ETN_MODEL_BASE], rw_[ETN_MODEL_LEN], rw_[ETN_MODEL_LINE], rw_[ETN_MODEL_STRIDE]};
  in.scrub = rw_[ETN_SCRUB];
  in.parity_inject = rw_[ETN_PARITY_INJECT];
  for (const AxilWrite& write : acting_) {
    if (write.addr == ETN_CTRL) in.command |= write_effect(write, rw_[ETN_CTRL]).command;
    if (write.addr == ETN_IRQ_STATUS) in.irq_clear |= write_effect(write, 0).cleared;
  }
  if (rst_n_ && mem_.loader_beat_in(cycle_)) {
    // image word of the beat, from the lines of the running load
    uint32_t offset = mem_.loader_beat_addr() - pending_.base;
    in.load_beat = true;
    in.load_word = (offset / pending_.stride * pending_.line + offset % pending_.stride) / 16;
    in.load_resp = mem_.loader_beat_resp();
  }
  play_cycle(manager, memory, in);
  model_.step(in);
  control_cycle();

  // A LOAD that takes PARITY_INJECT clears ARM at the end of its write cycle.
  // A PARITY_INJECT write in the same cycle is applied after it.
  if (rst_n_ && model_.inject_taken()) {
    inject_value_ = rw_[ETN_PARITY_INJECT];
    inject_cycle_ = cycle_;
    if (inject_value_ & ETN_INJECT_ARM) checker_.allow_parity_faults();
    rw_[ETN_PARITY_INJECT] &= ~ETN_INJECT_ARM;
  }
  checker_.step(cycle_, trig_valid, word, model_);
  spy_cycle(manager, memory, trig_valid, word);
  if (rst_n_ && trig_valid) rate_.release(cycle_, static_cast<uint32_t>(Checker::field(word, 76, 4)));

  // register writes take effect at the end of the cycle
  for (const AxilWrite& write : acting_) apply_write(write, cycle_);
  if (!rst_n_) reset_mirror();

  top.clk = 1;
  top.eval();
  // An assertion failure is counted and the run goes on, so what follows it
  // is still checked. Only $finish without an error ends the run.
  if (context_->gotError()) {
    context_->gotError(false);
    context_->gotFinish(false);
    fail("assertion failed in the design (see the message above)");
  }
  if (context_->gotFinish()) {
    fail("design called $finish");
    throw RunAbort("simulation finished by the design");
  }

  rst_n_before_ = rst_n_;
  irq_before_ = rst_n_ ? irq_ : false;
  ++cycle_;
  if (after_cycle_) after_cycle_();
  if (cycle_ >= max_cycles_) {
    fail("watchdog: " + std::to_string(max_cycles_) + " cycles");
    throw RunAbort("watchdog");
  }
}

void Bench::idle(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Bench::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= limit) {
      fail("watchdog: " + what + " not done in " + std::to_string(limit) + " cycles");
      throw RunAbort("watchdog");
    }
    tick();
  }
}

void Bench::reset_mirror() {
  rw_.clear();
  for (const RegInfo& info : kRegs)
    if (info.kind == Kind::Rw) rw_[info.offset] = info.reset;
  load_running_ = false;
  expect_commit_ = false;
  crc_known_ = true;
  crc_ = 0;
  errors_ = ErrorHistory{};
  aborted_ = false;
  control_irq_ = ControlIrq{};
  rate_ = RateMirror{};
  spy_reset_mirror();
  play_reset_mirror();
}

void Bench::reset(int cycles, const std::function<void()>& before_release) {
  stream_.stop();
  checker_.unlock();
  rst_n_ = false;
  uint64_t start = cycle_;
  idle(static_cast<uint64_t>(cycles));
  if (before_release) before_release();
  rst_n_ = true;
  if (options_.trace)
    std::printf("trace %llu: rst_n low in cycles %llu to %llu\n", static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(start), static_cast<unsigned long long>(cycle_ - 1));
}

// =============================================================================
// Registers
// =============================================================================
uint32_t Bench::read(uint32_t addr) {
  ReadHandle handle = axil_.read(addr);
  wait_until([&] { return handle->done; }, kAccessLimit, "register read " + hex(addr));
  if (handle->aborted) fail("register read " + hex(addr) + " cut by reset");
  return handle->rdata;
}

AxilWrite Bench::write(uint32_t addr, uint32_t data, uint32_t strb, int aw_delay, int w_delay) {
  WriteHandle handle = axil_.write(addr, data, strb, aw_delay, w_delay);
  wait_until([&] { return handle->done; }, kAccessLimit, "register write " + hex(addr));
  if (handle->aborted) fail("register write " + hex(addr) + " cut by reset");

  // readback of every read-write register, checked against the mirror
  const RegInfo* info = find_reg(addr);
  if (info && info->kind == Kind::Rw && !handle->aborted) read(addr);
  return *handle;
}

void Bench::expect_read(AxilRead& read, uint64_t cycle) {
  const RegInfo* info = find_reg(read.addr);
  read.check = true;
  read.mask = 0xFFFFFFFFu;
  if (!info) {
    read.expected = 0;
    read.expected_resp = kRespSlverr;
    return;
  }
  read.expected_resp = kRespOkay;
  switch (info->kind) {
    case Kind::Const:
      read.expected = info->reset;
      break;
    case Kind::Rw:
      read.expected = rw_[info->offset];
      break;
    case Kind::Status: {
      // bank and load fields from the model, where it knows them
      etn::Control control = model_.control();
      read.expected = control.status & control.known;
      read.mask = control.known | ETN_STATUS_SPY_BUSY | ETN_STATUS_PLAY_SRC | ETN_STATUS_PLAY_BUSY | 0xFFF00000u;
      spy_expect_read(read, cycle, *info);
      break;
    }
    case Kind::Crc:
      read.expected = crc_;
      if (!crc_known_) read.mask = 0;
      break;
    case Kind::Bx:
    case Kind::OrbitCount:
      // The value is compared only away from phase 0, where the model's
      // last stepped cycle holds the same BX as the read cycle.
      if (!model_.locked()) {
        read.expected = 0;
      } else if (model_.phase() == kPhases - 1) {
        read.mask = 0;
      } else if (info->kind == Kind::Bx) {
        read.expected = model_.bx() | ((model_.orbit_count() & 0xFFFFu) << 16);
      } else {
        read.expected = model_.orbit_count();
      }
      break;
    case Kind::Counter:
      read.expected = errors_.counter(info->index);
      break;
    case Kind::IrqStatus:
      read.expected = errors_.irq_bits() | (control_irq_.value & ~control_irq_.unknown);
      read.mask = ~control_irq_.unknown;
      spy_expect_read(read, cycle, *info);
      break;
    case Kind::SpyFrame:
    case Kind::SpySkipped:
      spy_expect_read(read, cycle, *info);
      break;
    case Kind::RateSeq:
      read.expected = rate_.seq;
      if (!rate_.seq_known || rate_.settling(cycle)) read.mask = 0;
      break;
    case Kind::RateCount:
      read.expected = rate_.counts[static_cast<size_t>(info->index)];
      if (!rate_.counts_known || rate_.settling(cycle)) read.mask = 0;
      if (read.mask && rate_.closed) ++rate_compared_;
      break;
    case Kind::Zero:
      read.expected = 0;
      break;
    case Kind::Parity: {
      etn::ParityState parity = model_.parity();
      const uint32_t values[] = {parity.scrub_step, parity.scrub_pass, parity.perr_info, parity.perr_orbit};
      read.expected = values[info->index];
      break;
    }
  }
  play_expect_read(read, cycle);
}

void Bench::check_read(AxilRead& read, uint64_t cycle) {
  if (read.aborted || !read.check) return;
  const RegInfo* info = find_reg(read.addr);
  std::string name = info ? info->name : "unmapped " + hex(read.addr);
  if (options_.trace)
    std::printf("trace %llu: read %s AR %llu -> %s resp %u\n", static_cast<unsigned long long>(cycle), name.c_str(),
                static_cast<unsigned long long>(read.ar_cycle), hex(read.rdata).c_str(), read.rresp);
  if (read.rresp != read.expected_resp)
    fail(cycle, "read " + name + ": RRESP " + std::to_string(read.rresp) + ", expected " +
                    std::to_string(read.expected_resp));
  if ((read.rdata & read.mask) != (read.expected & read.mask))
    fail(cycle, "read " + name + " (AR at cycle " + std::to_string(read.ar_cycle) + "): " + hex(read.rdata) +
                    ", expected " + hex(read.expected) + " under mask " + hex(read.mask));

  // error counters and bits compared at their exact counting cycle
  if (info && info->kind == Kind::Counter) {
    if (read.mask != 0xFFFFFFFFu) {
      ++counter_reads_masked_;
    } else {
      ++counter_reads_exact_;
      if (errors_.at_edge(info->index, read.ar_cycle)) ++counter_reads_edge_;
    }
  }
  if (info && info->kind == Kind::IrqStatus && (read.mask & kIrqErrorBits) == kIrqErrorBits) {
    ++irq_error_reads_;
    for (int index = 0; index <= kOrbitCounter; ++index)
      if (errors_.at_edge(index, read.ar_cycle)) {
        ++irq_error_edge_;
        break;
      }
  }

  // end of a failed load that drains reads of a length the model does not know
  if (info && info->kind == Kind::Status && load_running_ && !model_.load_end_known() && read.ar_cycle > load_cycle_ &&
      !(read.rdata & ETN_STATUS_BUSY)) {
    int cause = static_cast<int>(ETN_STATUS_CAUSE(read.rdata));
    if (cause != expected_cause_)
      fail(cycle, pending_.label + ": STATUS.CAUSE " + std::to_string(cause) + ", expected " +
                      std::to_string(expected_cause_));
    if (read.rdata & (ETN_STATUS_DRAIN | ETN_STATUS_MODEL_OK))
      fail(cycle, pending_.label + ": DRAIN or MODEL_OK set after the failed load went idle");
    model_.loader_idle();
    end_load("drained");
  }
}

void Bench::accept_write(AxilWrite& write, uint64_t cycle) {
  const RegInfo* info = find_reg(write.addr);
  if (options_.trace)
    std::printf("trace %llu: write %s %s strb %x\n", static_cast<unsigned long long>(cycle),
                info ? info->name : hex(write.addr).c_str(), hex(write.data).c_str(), write.strb);
  write.expected_resp = info ? kRespOkay : kRespSlverr;
  write.write_cycle = cycle + kWriteDelay;
  delayed_.push_back(write);
  if (after_accept_) after_accept_(write, cycle);
}

void Bench::apply_write(const AxilWrite& write, uint64_t cycle) {
  const RegInfo* info = find_reg(write.addr);
  if (!info) return;
  etn::RegWrite effect = write_effect(write, info->kind == Kind::Rw ? rw_[info->offset] : 0);
  if (info->kind == Kind::Rw) rw_[info->offset] = effect.value;
  if (info->offset == ETN_RATE_WINDOW && effect.action) {
    if (rate_.release_cycle == cycle && model_.locked()) ++rate_write_on_release_;
    rate_.write(rw_[ETN_RATE_WINDOW], cycle);
  }
  if (info->kind == Kind::Counter && effect.action) errors_.clear(info->index);
  if (info->kind == Kind::IrqStatus) errors_.clear_irq(effect.cleared);
}

// Commands, commit and load ends as the model takes them in this cycle
void Bench::control_cycle() {
  uint32_t cleared = 0;
  for (const AxilWrite& write : acting_)
    if (write.addr == ETN_IRQ_STATUS) cleared |= write_effect(write, 0).cleared;
  control_irq_.update(model_.control(), cleared & kIrqBankBits);
  if (!rst_n_) return;

  const etn::Milestones& marks = model_.milestones();
  if (model_.abort_acted() && marks.cancel != cycle_ && load_running_) {
    aborted_ = true;
    abort_cycle_ = cycle_;
    expect_commit_ = false;
    expected_cause_ = ETN_CAUSE_ABORT;
  }
  if (model_.load_taken()) {
    load_running_ = true;
    load_cycle_ = cycle_;
    load_start_ = marks.load_start;
    load_beside_play_ = (rw_[ETN_CTRL] & ETN_CTRL_PLAY_EN) || (play_ && play_->busy());
    committed_ = false;
    crc_known_ = false;
    aborted_ = false;
    if (model_.load_cause() == ETN_CAUSE_SWAP) expect_commit_ = false;
  }
  if (marks.commit == cycle_) {
    const std::string& label = pending_.label;
    if (!expect_commit_) fail(label + ": model commits, expected cause " + std::to_string(expected_cause_));
    uint32_t length = static_cast<uint32_t>(pending_bytes_.size());
    committed_ = true;
    commit_cycle_ = cycle_ + 1;
    crc_known_ = length >= 16;
    crc_ = length >= 16 ? crc32_bytes(pending_bytes_.data(), length - 16) : 0;
    end_load("committed");
  } else if (load_running_ && !model_.load_running()) {
    end_load("ended");
  }
}

// The load's cause from the model against the one the testbench worked out
// from the image, the injected response and the ABORT, and the cycle of its
// first read against the start cycle s. A read before s + 1 fails. A first
// read after s + 1 is noted only, because the reads may begin inside the
// loader in s + 1 and reach the pins later.
void Bench::end_load(const std::string& how) {
  load_running_ = false;
  int cause = model_.load_cause();
  if (expected_cause_ >= 0 && cause != expected_cause_)
    fail(pending_.label + ": load " + how + " with cause " + std::to_string(cause) + " in the model, the testbench expects " +
         std::to_string(expected_cause_));
  const std::vector<uint64_t>& starts = mem_.loader_request_starts();
  if (starts.empty()) return;
  uint64_t first = *std::min_element(starts.begin(), starts.end());
  if (first <= load_start_)
    fail(pending_.label + ": first read shown at cycle " + std::to_string(first) + ", the load starts in cycle " +
         std::to_string(load_start_) + " and reads from the next cycle");
  else if (first != load_start_ + 1 && !load_beside_play_)
    std::printf("note: %s: first read shown at s + %llu\n", pending_.label.c_str(),
                static_cast<unsigned long long>(first - load_start_));
}

void Bench::set_run(bool run) {
  uint32_t ctrl = rw_[ETN_CTRL] & kCtrlRw;
  write(ETN_CTRL, run ? (ctrl | ETN_CTRL_RUN) : (ctrl & ~ETN_CTRL_RUN));
}

void Bench::check_ids() {
  read(ETN_ID);
  read(ETN_VERSION);
  read(ETN_BUILD);
}

void Bench::check_all_registers() {
  for (const RegInfo& info : kRegs) read(info.offset);
  for (uint32_t offset : kUnmapped) read(offset);
}

// =============================================================================
// Placed accesses and released words
// =============================================================================
WriteHandle Bench::issue_write(uint64_t cycle, uint32_t addr, uint32_t data, const std::string& what) {
  uint64_t lag = write_lag() + kWriteDelay;
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  if (cycle < cycle_ + lag) throw std::logic_error(what + " for cycle " + std::to_string(cycle) + " issued too late");
  wait_until([&] { return cycle_ + lag == cycle; }, cycle - cycle_, what + " cycle");
  return axil_.write(addr, data, 0xF, 0, 0);
}

WriteHandle Bench::write_in(uint64_t cycle, uint32_t addr, uint32_t data) {
  WriteHandle handle = issue_write(cycle, addr, data, "write");
  handle->b_hold = 0;
  return handle;
}

ReadHandle Bench::read_in(uint64_t cycle, uint32_t addr) {
  wait_until([&] { return axil_.reads_idle(); }, kAccessLimit, "register read");
  if (cycle < cycle_) throw std::logic_error("read for cycle " + std::to_string(cycle) + " issued too late");
  wait_until([&] { return cycle_ == cycle; }, cycle - cycle_ + 1, "read cycle");
  ReadHandle handle = axil_.read(addr, 0);
  handle->r_hold = 0;
  wait_until([&] { return handle->done; }, kAccessLimit, "placed read");
  return handle;
}

std::string Bench::missed(const AxilRead& read, uint64_t cycle) {
  return "read of " + hex(read.addr) + " accepted in cycle " + std::to_string(read.ar_cycle) + ", planned " +
         std::to_string(cycle) + ", the case was not exercised";
}

bool Bench::take_released(ReleasedWord& record) const {
  uint64_t c = cycle_ - 1;
  const etn::Expected* released = checker_.released(c);
  if (!released) return false;
  record.cycle0 = released->cycle - static_cast<uint64_t>(etn::kRelease);
  record.seq = released->seq;
  record.scrub = released->scrub;
  record.bank = released->bank;
  if (const std::array<uint8_t, 16>* seen = checker_.seen(c)) {
    record.word = *seen;
    record.have_word = true;
  }
  return true;
}

// =============================================================================
// Model loads
// =============================================================================
std::vector<uint8_t> Bench::gathered(const LoadSpec& spec) const {
  uint32_t length = spec.length ? spec.length : static_cast<uint32_t>(spec.image.size());
  std::vector<uint8_t> bytes;
  bytes.reserve(length);
  for (uint32_t offset = 0; offset < length; ++offset) {
    uint32_t addr = spec.base + (offset / spec.line) * spec.stride + offset % spec.line;
    bytes.push_back(mem_.byte(addr));
  }
  return bytes;
}

bool Bench::prepare_load(const LoadSpec& spec) {
  pending_ = spec;
  uint32_t length = spec.length ? spec.length : static_cast<uint32_t>(spec.image.size());
  bool params_ok = length && spec.line && spec.base % 16 == 0 && length % 16 == 0 && spec.line % 16 == 0 &&
                   spec.stride % 16 == 0 && spec.stride >= spec.line;

  // image lines, with poison in the gaps
  if (params_ok) {
    uint32_t lines = (length + spec.line - 1) / spec.line;
    if (spec.stride > spec.line) mem_.fill(spec.base, static_cast<size_t>(lines) * spec.stride, kPoison);
    for (uint32_t m = 0; m * spec.line < spec.image.size(); ++m) {
      size_t start = static_cast<size_t>(m) * spec.line;
      size_t size = std::min<size_t>(spec.line, spec.image.size() - start);
      mem_.write_bytes(spec.base + m * spec.stride, &spec.image[start], size);
    }
    mem_.set_lines(spec.base, length, spec.line, spec.stride);
    uint32_t trailer = length - 16;
    mem_.watch(spec.base + (trailer / spec.line) * spec.stride + trailer % spec.line);
  } else {
    mem_.watch(0xFFFFFFFFu);
  }
  mem_.clear_stats();
  if (spec.inject_resp != kRespOkay)
    mem_.inject(spec.base + (spec.inject_offset / spec.line) * spec.stride + spec.inject_offset % spec.line,
                spec.inject_resp);
  else
    mem_.clear_inject();

  // expected result, from the parameters, the injection or the model
  if (!params_ok) {
    expected_cause_ = ETN_CAUSE_PARAM;
    pending_bytes_.clear();
  } else {
    // the model reads the image at the LOAD, the scratch model judges it alone
    pending_bytes_ = gathered(spec);
    etn::RefModel scratch(params_);
    etn::LoadRegs regs{spec.base, length, spec.line, spec.stride};
    try {
      expected_cause_ = scratch.load_image(pending_bytes_, regs);
      model_.load_image(pending_bytes_, regs);
    } catch (const std::exception& error) {
      fail(spec.label + ": model rejects the image: " + error.what());
      expected_cause_ = -1;
    }
    if (spec.inject_resp != kRespOkay && spec.inject_offset < length &&
        (expected_cause_ == ETN_CAUSE_OK || expected_cause_ == ETN_CAUSE_CRC))
      expected_cause_ = spec.inject_resp == kRespSlverr ? ETN_CAUSE_SLVERR : ETN_CAUSE_DECERR;
  }
  if (spec.forced_cause >= 0) expected_cause_ = spec.forced_cause;
  expect_commit_ = expected_cause_ == ETN_CAUSE_OK;
  return params_ok;
}

void Bench::write_model_regs(const LoadSpec& spec) {
  write(ETN_MODEL_BASE, spec.base);
  write(ETN_MODEL_LEN, spec.length ? spec.length : static_cast<uint32_t>(spec.image.size()));
  write(ETN_MODEL_LINE, spec.line);
  write(ETN_MODEL_STRIDE, spec.stride);
}

void Bench::stage_load(const LoadSpec& spec) {
  prepare_load(spec);
  write(ETN_IRQ_STATUS, ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR);
  write_model_regs(spec);
}

void Bench::begin_load(const LoadSpec& spec) {
  bool params_ok = prepare_load(spec);

  // interrupt set-up, so the commit cycle shows on irq
  write(ETN_IRQ_STATUS, ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR);
  write(ETN_IRQ_ENABLE, ETN_IRQ_LOAD_DONE);
  tick();
  if (irq_) fail(spec.label + ": irq still high after LOAD_DONE was cleared");

  write_model_regs(spec);
  uint32_t lanes = etn::strobe_lanes(spec.load_strb);
  uint32_t value = (((rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD) & lanes) | ~lanes;
  AxilWrite written;
  if (params_ok) {
    written = write(ETN_CTRL, value, spec.load_strb);
  } else {
    // STATUS polled beside the LOAD write, every two cycles, so the model
    // compares BUSY and DRAIN in w + 1 or w + 2 and the cause from w + 3,
    // where w is the write cycle
    WriteHandle handle = axil_.write(ETN_CTRL, value, spec.load_strb, 0, 0);
    std::vector<ReadHandle> polls;
    for (int i = 0; i < 5 + static_cast<int>(kWriteDelay); ++i) {
      polls.push_back(axil_.read(ETN_STATUS, 0));
      polls.back()->r_hold = 0;
    }
    wait_until([&] { return handle->done && polls.back()->done; }, kAccessLimit, "LOAD write and STATUS polls");
    written = *handle;
    read(ETN_CTRL);
    bool busy = false;
    bool ended = false;
    uint64_t w = written.write_cycle;
    for (const ReadHandle& poll : polls) {
      busy = busy || (poll->ar_cycle > w && poll->ar_cycle <= w + 2);
      ended = ended || poll->ar_cycle >= w + 3;
    }
    if (!busy || !ended)
      fail(spec.label + ": no STATUS read in cycle w + 1 or w + 2 and one from w + 3 (LOAD in cycle " +
           std::to_string(w) + "), the end of the load was not compared");
  }

  // A load with invalid parameters has ended by now, so the LOAD is checked
  // as taken in its write cycle rather than as still running
  if (!written.accepted || load_cycle_ != written.write_cycle)
    fail(spec.label + ": LOAD not taken in its write cycle, a load was still running");
}

// With the pin check off, a rise of irq needs an enabled bit that is set,
// and one by LOAD_DONE must come three cycles after the trailer beat at the
// pins. The spy and playback bits are not followed here.
void Bench::on_irq_rise() {
  uint32_t enabled = rw_[ETN_IRQ_ENABLE];
  if (control_irq_.raised & enabled & ETN_IRQ_LOAD_DONE) {
    if (!mem_.watch_seen() || cycle_ != mem_.watch_cycle() + kCommitIrq)
      fail(pending_.label + ": irq rose " + std::to_string(cycle_ - mem_.watch_cycle()) +
           " cycles after the trailer beat, expected " + std::to_string(kCommitIrq));
    return;
  }
  uint32_t set = (control_irq_.value | errors_.irq_bits()) & enabled;
  uint32_t open = enabled & (control_irq_.unknown | ETN_IRQ_SPY_START | ETN_IRQ_SPY_DONE | ETN_IRQ_SPY_ERR |
                             ETN_IRQ_PLAY_START | ETN_IRQ_PLAY_DONE | ETN_IRQ_PLAY_ERR);
  if (set || open) return;
  fail("irq rose with no enabled bit of IRQ_STATUS set in the model (IRQ_ENABLE " + hex(enabled) + ")");
}

// =============================================================================
// Interrupt pin
// =============================================================================
namespace {

constexpr uint32_t kIrqSpyBits[3]  = {ETN_IRQ_SPY_START, ETN_IRQ_SPY_DONE, ETN_IRQ_SPY_ERR};
constexpr uint32_t kIrqPlayBits[3] = {ETN_IRQ_PLAY_START, ETN_IRQ_PLAY_DONE, ETN_IRQ_PLAY_ERR};
constexpr uint32_t kIrqModelled    = ETN_IRQ_INPUT_ERR | ETN_IRQ_ORBIT_ERR | ETN_IRQ_SPY_START | ETN_IRQ_SPY_DONE |
                                  ETN_IRQ_SPY_ERR | ETN_IRQ_PLAY_START | ETN_IRQ_PLAY_DONE | ETN_IRQ_PLAY_ERR |
                                  kIrqBankBits;
constexpr uint32_t kIrqBits        = 13;
constexpr uint64_t kIrqDelay       = 40;  // service latency, cycles
constexpr size_t   kIrqSpyFirst    = 4;
constexpr size_t   kIrqPlayFirst   = 7;
const char* const  kIrqNames[kIrqBits] = {"LOAD_DONE", "LOAD_ERR",  "INPUT_ERR", "ORBIT_ERR",  "SPY_START", "SPY_DONE",
                                          "SPY_ERR",   "PLAY_START", "PLAY_DONE", "PLAY_ERR", "SWAP_DONE", "SWAP_ERR",
                                          "PERR"};

}  // namespace

// irq against the bits of IRQ_STATUS in force in this cycle, those set by the
// end of the last one, under IRQ_ENABLE. A bit whose event or clear has not
// settled leaves the pin unchecked unless another enabled bit is surely set.
void Bench::irq_cycle() {
  uint32_t enabled = rw_[ETN_IRQ_ENABLE] & ((1u << kIrqBits) - 1);
  bool set = false;
  bool unsure = (enabled & ~kIrqModelled) != 0;
  std::string holding;
  uint32_t errors = (errors_.irq_bits() | (control_irq_.value & ~control_irq_.unknown)) & enabled;
  if (enabled & control_irq_.unknown) unsure = true;
  for (size_t bit = 0; bit < kIrqBits; ++bit)
    if (errors & (1u << bit)) {
      set = true;
      holding += std::string(holding.empty() ? "" : ", ") + kIrqNames[bit];
    }
  for (size_t bit = 0; bit < 3; ++bit) {
    const int states[2] = {spy_irq_bit(bit, cycle_), play_irq_bit(bit, cycle_)};
    const uint32_t masks[2] = {kIrqSpyBits[bit], kIrqPlayBits[bit]};
    const size_t names[2] = {kIrqSpyFirst + bit, kIrqPlayFirst + bit};
    for (int unit = 0; unit < 2; ++unit) {
      if (!(enabled & masks[unit])) continue;
      if (states[unit] == 1) {
        set = true;
        holding += std::string(holding.empty() ? "" : ", ") + kIrqNames[names[unit]];
      }
      if (states[unit] < 0) unsure = true;
    }
  }
  if (irq_) ++irq_high_;
  if (!set && unsure) {
    ++irq_unsure_;
    return;
  }
  ++irq_checked_;
  if (set) ++irq_expected_high_;
  if (irq_ == set) return;
  ++irq_faults_;
  if (set)
    fail("irq low with " + holding + " set and enabled (IRQ_ENABLE " + hex(enabled) + ")");
  else
    fail("irq high with no enabled bit of IRQ_STATUS set (IRQ_ENABLE " + hex(enabled) + ")");
}

// Software service: read IRQ_STATUS while irq is high, then clear what it
// shows enabled, all at once or the lowest bit alone
void Bench::irq_service() {
  if (irq_read_ && irq_read_->done) {
    ReadHandle done = irq_read_;
    irq_read_.reset();
    if (!done->aborted) {
      for (uint32_t bit = 0; bit < kIrqBits; ++bit)
        if (done->rdata & (1u << bit)) ++irq_seen_[bit];
      uint32_t pending = done->rdata & rw_[ETN_IRQ_ENABLE] & kIrqModelled;
      if (pending) {
        uint32_t clear = rng_() % 2 ? pending & (~pending + 1) : pending;
        axil_.write(ETN_IRQ_STATUS, clear);
        for (uint32_t bit = 0; bit < kIrqBits; ++bit)
          if (clear & (1u << bit)) ++irq_cleared_[bit];
      }
      irq_next_ = cycle_ + rng_() % kIrqDelay;
    }
  }
  if (!irq_read_ && irq_ && cycle_ >= irq_next_ && axil_.idle()) irq_read_ = axil_.read(ETN_IRQ_STATUS);
}

void Bench::irq_report(const std::string& name) {
  std::string bits;
  for (uint32_t bit = 0; bit < kIrqBits; ++bit)
    if (irq_seen_[bit] || irq_cleared_[bit])
      bits += std::string(bits.empty() ? "" : ", ") + kIrqNames[bit] + " read set " + std::to_string(irq_seen_[bit]) +
              " times and cleared " + std::to_string(irq_cleared_[bit]);
  std::printf("note: %s: irq compared in %llu cycles (%llu expected high), unsettled in %llu, high in %llu, %llu "
              "mismatches, %s\n",
              name.c_str(), static_cast<unsigned long long>(irq_checked_),
              static_cast<unsigned long long>(irq_expected_high_), static_cast<unsigned long long>(irq_unsure_),
              static_cast<unsigned long long>(irq_high_),
              static_cast<unsigned long long>(irq_faults_), bits.c_str());
}

void Bench::error_report() {
  std::printf("note: %s: %llu counter reads compared exactly at their counting cycle (%llu within two cycles of a "
              "decision of their counter), %llu masked; %llu IRQ_STATUS reads with INPUT_ERR and ORBIT_ERR compared "
              "(%llu within two cycles of a decision)\n",
              options_.test.c_str(), static_cast<unsigned long long>(counter_reads_exact_),
              static_cast<unsigned long long>(counter_reads_edge_),
              static_cast<unsigned long long>(counter_reads_masked_), static_cast<unsigned long long>(irq_error_reads_),
              static_cast<unsigned long long>(irq_error_edge_));
}

void Bench::finish_load() {
  const std::string label = pending_.label;
  uint64_t start = cycle_;
  while (load_running_) {
    if (cycle_ - start > load_limit_) {
      fail("watchdog: " + label + " did not end in " + std::to_string(load_limit_) + " cycles");
      throw RunAbort("watchdog");
    }
    if (axil_.reads_idle()) axil_.read(ETN_STATUS);
    tick();
  }
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");

  uint32_t status = read(ETN_STATUS);
  std::printf("note: %s: cause %u, expected %d, %llu beats read, LOAD at cycle %llu, start %llu, bank %d, ended by "
              "cycle %llu\n",
              label.c_str(), ETN_STATUS_CAUSE(status), expected_cause_,
              static_cast<unsigned long long>(mem_.loader_beats()), static_cast<unsigned long long>(load_cycle_),
              static_cast<unsigned long long>(load_start_), model_.load_target(), static_cast<unsigned long long>(cycle_));
  uint32_t irq_status = read(ETN_IRQ_STATUS);
  bool ok = ETN_STATUS_CAUSE(status) == ETN_CAUSE_OK;
  if (ok != ((irq_status & ETN_IRQ_LOAD_DONE) != 0))
    fail(label + ": IRQ_STATUS.LOAD_DONE " + std::to_string((irq_status & ETN_IRQ_LOAD_DONE) != 0) + " after cause " +
         std::to_string(ETN_STATUS_CAUSE(status)));
  if (!ok && !(irq_status & ETN_IRQ_LOAD_ERR)) fail(label + ": IRQ_STATUS.LOAD_ERR clear after a failed load");
  if (ok && (irq_status & ETN_IRQ_LOAD_ERR)) fail(label + ": IRQ_STATUS.LOAD_ERR set after a commit");
  read(ETN_MODEL_CRC);

  if (committed_) {
    std::printf("note: %s: load time %llu cycles, LOAD accepted at cycle %llu, MODEL_OK from cycle %llu\n",
                label.c_str(), static_cast<unsigned long long>(commit_cycle_ - load_cycle_),
                static_cast<unsigned long long>(load_cycle_), static_cast<unsigned long long>(commit_cycle_));
    uint32_t length = static_cast<uint32_t>(pending_bytes_.size());
    const auto& reads = mem_.loader_reads();
    uint64_t beats = length / 16;
    bool once = reads.size() == beats;
    for (const auto& entry : reads) once = once && entry.second == 1;
    if (!once || mem_.loader_beats() != beats)
      fail(label + ": loader read " + std::to_string(mem_.loader_beats()) + " beats over " +
           std::to_string(reads.size()) + " addresses, expected each of " + std::to_string(beats) + " once");
  }
  if ((expected_cause_ == ETN_CAUSE_PARAM || expected_cause_ == ETN_CAUSE_SWAP) && mem_.loader_requests() != 0)
    fail(label + ": " + std::to_string(mem_.loader_requests()) + " reads issued for a load that ends at once");

  // after an error no new read may start later than the cycle after it
  uint64_t error_at = 0;
  bool error_seen = false;
  if (pending_.inject_resp != kRespOkay && mem_.error_sent()) {
    error_at = mem_.error_cycle();
    error_seen = true;
    if (pending_.need_outstanding && mem_.outstanding_at_error() == 0)
      fail(label + ": no other read outstanding at the error beat, the case was not exercised");
  } else if (pending_.inject_resp != kRespOkay) {
    fail(label + ": the injected error beat was never read");
  }
  if (aborted_) {
    error_at = abort_cycle_;
    error_seen = true;
  }
  if ((expected_cause_ == ETN_CAUSE_HEADER || expected_cause_ == ETN_CAUSE_LENGTH) && mem_.loader_beats()) {
    error_at = mem_.first_beat_cycle();
    error_seen = true;
  }
  if (error_seen)
    for (uint64_t started : mem_.loader_request_starts())
      if (started > error_at + 1)
        fail(label + ": read request started at cycle " + std::to_string(started) + " after the error at cycle " +
             std::to_string(error_at));
  aborted_ = false;
  mem_.clear_inject();
}

// =============================================================================
// Traffic
// =============================================================================
void Bench::start_stream(int prelock) {
  uint64_t lock = cycle_ + 4 + rng_() % kPhases + static_cast<uint64_t>(prelock) * kPhases;
  stream_.start(lock, rw_[ETN_ORBIT_LEN], prelock);
  checker_.lock(lock);
}

void Bench::run_to(int64_t target) {
  while (crossing() < target) tick();
}

void Bench::clear_counters() {
  for (const RegInfo& info : kRegs)
    if (info.kind == Kind::Counter) write(info.offset, 0);
}

void Bench::finish() {
  stream_.force(crossing() + 1, EventOp::Ok);
  run_to(crossing() + kTailCrossings);
  for (const RegInfo& info : kRegs)
    if (info.kind == Kind::Counter) read(info.offset);
  read(ETN_STATUS);
  idle(100);
}

// =============================================================================
// Inputs
// =============================================================================
std::vector<uint8_t> Bench::make_image(const std::string& source, uint64_t seed) {
  if (source.compare(0, 4, "gen:") == 0) {
    std::mt19937_64 rng(seed);
    return pack_image(make_tables(shape_, source.substr(4), rng));
  }
  std::ifstream in(source, std::ios::binary);
  if (!in) throw std::runtime_error("cannot open model image " + source);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (bytes.empty() || bytes.size() % 16) throw std::runtime_error("model image " + source + " is not whole 16-byte words");
  return bytes;
}

void Bench::prepare_inputs() {
  image_ = make_image(options_.model, options_.seed);
  second_image_ = options_.model.compare(0, 4, "gen:") == 0 ? make_image(options_.model, options_.seed + 1) : image_;
  if (image_.size() == static_cast<size_t>(shape_.words()) * 16) {
    std::mt19937_64 rng(options_.seed * 17 + 9);
    partner_image_ = pack_image(make_partner(unpack_image(image_, shape_), rng));
  }

  std::string error;
  if (options_.events.compare(0, 4, "gen:") == 0) {
    std::vector<std::array<int16_t, 127>> cuts;
    if (options_.events == "gen:ties") cuts = image_cuts(image_, shape_);
    uint64_t lines = std::min<uint64_t>(options_.crossings, 50000);
    std::mt19937_64 rng(options_.seed * 31 + 5);
    if (!events_.generate(options_.events.substr(4), static_cast<int>(lines), ETN_FEATURES, cuts, rng, error))
      throw std::runtime_error(error);
  } else if (!events_.load(options_.events, ETN_FEATURES, error)) {
    throw std::runtime_error(error);
  }
}

LoadSpec Bench::spec_of(const std::vector<uint8_t>& image, uint32_t base, const std::string& label) const {
  LoadSpec spec = good_load();
  spec.image = image;
  spec.base = base;
  spec.label = label;
  return spec;
}

bool Bench::load_image(const std::vector<uint8_t>& image, uint32_t base, const std::string& label) {
  load(spec_of(image, base, label));
  if (!committed_) fail(label + ": no commit");
  return committed_;
}

// Active model running under traffic, then the partner image in the shadow
void Bench::load_with_shadow(uint32_t shadow_base) {
  load_image(image_, kImageBase, "active model");
  set_run(true);
  start_stream();
  run_to(crossing() + 10);
  load_image(partner_image_, shadow_base, "shadow model");
}

LoadSpec Bench::good_load() const {
  LoadSpec spec;
  spec.image = image_;
  spec.label = "load";
  return spec;
}

// Second image at its own base, for loads over a committed model
LoadSpec Bench::second_load(const char* label) const {
  LoadSpec spec = good_load();
  spec.image = second_image_;
  spec.base = kSecondBase;
  spec.label = label;
  return spec;
}

// Image with the trees of the first one and other leaves and constants, so
// the words of the two banks differ
LoadSpec Bench::partner_load(const char* label) const {
  if (partner_image_.empty()) throw std::runtime_error("the model image does not fit the build, no partner image");
  LoadSpec spec = good_load();
  spec.image = partner_image_;
  spec.base = kPartnerBase;
  spec.label = label;
  return spec;
}

// =============================================================================
// Model banks
// =============================================================================
AxilWrite Bench::command(uint32_t bits) { return write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | bits); }

// A write of IRQ_ENABLE with its own value, presented at once, measures the
// lag. The port must give the same lag every time.
uint64_t Bench::write_lag() {
  for (int probe = 0; probe < (write_lag_ < 0 ? 2 : 0); ++probe) {
    wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
    WriteHandle handle = axil_.write(ETN_IRQ_ENABLE, rw_[ETN_IRQ_ENABLE], 0xF, 0, 0);
    wait_until([&] { return handle->done; }, kAccessLimit, "probe write");
    int64_t seen = static_cast<int64_t>(handle->accept_cycle - handle->start_cycle);
    if (write_lag_ >= 0 && seen != write_lag_)
      throw std::runtime_error("write acceptance lag " + std::to_string(seen) + " after " + std::to_string(write_lag_));
    write_lag_ = seen;
  }
  return static_cast<uint64_t>(write_lag_);
}

AxilWrite Bench::command_at(uint64_t cycle, uint32_t bits) {
  WriteHandle handle = issue_write(cycle, ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | bits, "command");
  wait_until([&] { return handle->done; }, kAccessLimit, "command write");
  if (handle->write_cycle != cycle)
    fail("command " + hex(bits) + " written in cycle " + std::to_string(handle->write_cycle) + ", planned " +
         std::to_string(cycle) + ", the case was not exercised");
  return *handle;
}

uint32_t Bench::next_orbit() const { return model_.orbit_count() + 1; }

// The model has stepped cycle_ - 1, whose phase and BX it gives
uint64_t Bench::next_phase0() const { return cycle_ + static_cast<uint64_t>(kPhases - 1 - model_.phase()); }

uint64_t Bench::next_boundary() const {
  uint64_t length = std::max<uint32_t>(rw_.at(ETN_ORBIT_LEN) & 0xFFFu, 1);
  uint64_t bx = model_.bx();
  uint64_t crossings = bx + 1 >= length ? 0 : length - 1 - bx;
  return next_phase0() + kPhases * crossings;
}

// Cycle 0 of the next scrub crossing that takes the shadow, at least lead
// cycles ahead. The alternation bit toggles at every scrub crossing on the
// way, which holds only while the shadow is valid and no load runs. An inner
// crossing also has both its neighbours in the window.
uint64_t Bench::next_shadow_scrub(uint32_t orbit, uint32_t first, uint32_t last, uint64_t lead, bool inner) const {
  auto inside = [&](uint32_t bx) { return first <= last ? bx >= first && bx <= last : bx >= first || bx <= last; };
  bool take_shadow = model_.parity().alternation;
  uint64_t c0 = next_phase0();
  uint32_t bx = (model_.bx() + 1) % orbit;
  for (uint32_t n = 0; n < 4 * orbit; ++n, c0 += kPhases, bx = (bx + 1) % orbit) {
    if (!inside(bx)) continue;
    bool neighbours = !inner || (inside((bx + orbit - 1) % orbit) && inside((bx + 1) % orbit));
    if (take_shadow && neighbours && c0 >= cycle_ + lead) return c0;
    take_shadow = !take_shadow;
  }
  throw std::logic_error("no scrub crossing of the shadow ahead");
}

uint64_t Bench::swap_at(uint32_t orbit) {
  write(ETN_SWAP_ORBIT, orbit);
  return command(ETN_CTRL_SWAP).write_cycle;
}

void Bench::read_control() {
  read(ETN_STATUS);
  read(ETN_IRQ_STATUS);
}

// SWAP_DONE or SWAP_ERR reads set two cycles after the boundary
void Bench::wait_swap(uint64_t limit) {
  wait_until([&] { return !model_.swap_pending(); }, limit, "swap at orbit " + std::to_string(model_.swap_orbit()));
  idle(2);
  read_control();
}

void Bench::wait_activation(uint64_t limit) {
  wait_until([&] { return !model_.activating(); }, limit, "activation");
  read_control();
}

// =============================================================================
// Scenarios
// =============================================================================
void Bench::test_basic() {
  load(good_load());
  set_run(true);
  start_stream();
  if (!options_.scores.empty()) checker_.capture(options_.crossings);
  run_to(static_cast<int64_t>(options_.crossings));
  finish();
}

void Bench::test_regs() {
  check_all_registers();

  // read-write registers, whole words and single lanes
  for (const RegInfo& info : kRegs) {
    if (info.kind != Kind::Rw || info.offset == ETN_CTRL || info.offset == ETN_IRQ_ENABLE) continue;
    write(info.offset, 0x5A5AA5A5u & info.mask);
    read(info.offset);
    write(info.offset, 0xFFFFFFFFu, 0x2);
    read(info.offset);
    write(info.offset, info.reset);
    read(info.offset);
  }
  write(ETN_MODEL_BASE, 0x11223344u);
  for (uint32_t strb = 0; strb < 16; ++strb) {
    write(ETN_MODEL_BASE, 0xA0B0C0D0u + strb, strb);
    read(ETN_MODEL_BASE);
  }
  write(ETN_MODEL_BASE, 0);

  // read-only and unmapped writes
  for (const RegInfo& info : kRegs)
    if (info.kind == Kind::Const || info.kind == Kind::Status || info.kind == Kind::Crc || info.kind == Kind::Bx ||
        info.kind == Kind::OrbitCount || info.kind == Kind::Zero || info.kind == Kind::SpyFrame ||
        info.kind == Kind::SpySkipped) {
      write(info.offset, 0xFFFFFFFFu);
      read(info.offset);
    }
  for (uint32_t offset : kUnmapped) write(offset, 0xFFFFFFFFu);
  check_all_registers();

  // AW before W, W before AW
  write(ETN_PRESCALE(1), 7, 0xF, 0, 3);
  read(ETN_PRESCALE(1));
  write(ETN_PRESCALE(1), 9, 0xF, 3, 0);
  read(ETN_PRESCALE(1));
  write(ETN_PRESCALE(1), 1, 0xF, 2, 2);

  // read and write of one register in the same cycle
  bool same_cycle = false;
  for (int attempt = 0; attempt < 4 && !same_cycle; ++attempt) {
    WriteHandle written = axil_.write(ETN_MODEL_STRIDE, 0x2000u + 16u * static_cast<uint32_t>(attempt), 0xF, 0, 0);
    ReadHandle seen = axil_.read(ETN_MODEL_STRIDE, static_cast<int>(kWriteDelay));
    wait_until([&] { return written->done && seen->done; }, kAccessLimit, "simultaneous access");
    same_cycle = seen->ar_cycle == written->write_cycle;
  }
  if (!same_cycle) fail("regs: AR and the write cycle never met, the case was not exercised");

  // read in the cycle of BVALID, the first to return the new value
  bool b_cycle = false;
  for (int attempt = 0; attempt < 4 && !b_cycle; ++attempt) {
    WriteHandle written = axil_.write(ETN_MODEL_STRIDE, 0x3000u + 16u * static_cast<uint32_t>(attempt), 0xF, 0, 0);
    ReadHandle seen = axil_.read(ETN_MODEL_STRIDE, static_cast<int>(kWriteDelay) + 1);
    wait_until([&] { return written->done && seen->done; }, kAccessLimit, "access in the BVALID cycle");
    b_cycle = seen->ar_cycle == written->write_cycle + 1;
  }
  if (!b_cycle) fail("regs: AR never met the BVALID cycle of a write, the case was not exercised");
  write(ETN_MODEL_STRIDE, ETN_RST_MODEL_STRIDE);

  // traffic with an error in every crossing, irq following the error bits.
  // The pin check starts before the enable write, because a rise with the
  // check off is taken as a load commit.
  load(good_load());
  set_run(true);
  start_stream();
  run_to(20);
  irq_check_ = true;
  write(ETN_IRQ_ENABLE, kIrqErrorBits);
  stream_.force(crossing() + 1, EventOp::Miss);
  run_to(crossing() + 4);
  uint32_t pending = read(ETN_IRQ_STATUS);
  if (!(pending & ETN_IRQ_INPUT_ERR)) fail("regs: IRQ_STATUS.INPUT_ERR clear while every crossing is missing");

  // reads swept over the ten phases, so that one is accepted in each of the
  // two cycles after the phase-9 decision of a missing event
  std::array<bool, kPhases> read_phases{};
  for (int offset = 0; offset < kPhases; ++offset) {
    wait_until([&] { return (cycle_ - stream_.lock_cycle()) % kPhases == static_cast<uint64_t>(offset); }, 20,
               "phase alignment");
    ReadHandle swept = axil_.read(ETN_ERR_MISSING);
    wait_until([&] { return swept->done; }, kAccessLimit, "swept read");
    read_phases[(swept->ar_cycle - stream_.lock_cycle()) % kPhases] = true;
    idle(7);
  }
  if (!read_phases[0] || !read_phases[1])
    fail("regs: no ERR_MISSING read was accepted in one of the two cycles after a phase-9 decision, the case was "
         "not exercised");

  // W1C and RC clear against the event, swept over the ten phases. Only the
  // clear written in the cycle after the phase-9 decision keeps it, so
  // exactly one phase must see it, and every read is compared exactly.
  for (int kind = 0; kind < 2; ++kind) {
    uint32_t target = kind == 0 ? ETN_IRQ_STATUS : ETN_ERR_MISSING;
    uint32_t clear = kind == 0 ? ETN_IRQ_INPUT_ERR : 0;
    int hits = 0;
    int exercised = 0;
    for (int offset = 0; offset < kPhases; ++offset) {
      wait_until([&] { return (cycle_ - stream_.lock_cycle()) % kPhases == static_cast<uint64_t>(offset); }, 20,
                 "phase alignment");
      ReadHandle follow;
      after_accept_ = [&](const AxilWrite& written, uint64_t) {
        if (written.addr == target) follow = axil_.read(target, static_cast<int>(kWriteDelay));
      };
      AxilWrite written = write(target, clear, 0xF, 0, 0);
      after_accept_ = nullptr;
      wait_until([&] { return follow && follow->done; }, kAccessLimit, "read after clear");
      if (follow->ar_cycle != written.write_cycle + 1) continue;
      ++exercised;
      uint32_t value = kind == 0 ? (follow->rdata & ETN_IRQ_INPUT_ERR ? 1 : 0) : follow->rdata;
      if (value > 1) fail("regs: " + std::string(kind ? "ERR_MISSING" : "INPUT_ERR") + " reads " + std::to_string(value) + " one cycle after its clear");
      hits += value ? 1 : 0;
      idle(7);
    }
    if (exercised != kPhases)
      fail("regs: the read one cycle after the clear was exercised at " + std::to_string(exercised) + " of 10 phases");
    else if (hits != 1)
      fail("regs: " + std::string(kind ? "ERR_MISSING clear" : "INPUT_ERR W1C") + " met its event at " +
           std::to_string(hits) + " of 10 phases, expected exactly 1");
  }
  stream_.force(crossing() + 1, EventOp::Ok);
  run_to(crossing() + 3);
  clear_counters();
  write(ETN_IRQ_STATUS, ETN_IRQ_INPUT_ERR);
  if (read(ETN_IRQ_STATUS) & ETN_IRQ_INPUT_ERR) fail("regs: INPUT_ERR still set after W1C with valid events only");
  stream_.release();
  run_to(static_cast<int64_t>(options_.crossings));
  finish();
  irq_report("regs");
}

// Writes under every WSTRB value to every kind of register bit. Each write is
// followed by a read of every register, compared with the mirror, which
// applies the strobes by the model's rules.
void Bench::test_regs_strobe() {
  const uint32_t kCtrlQuiet = ETN_CTRL_RUN | ETN_CTRL_SPY_SCORE | ETN_CTRL_SPY_PARK | ETN_CTRL_PLAY_PARK;
  uint64_t writes = 0;
  auto strobed = [&](uint32_t addr, uint32_t data, uint32_t strb) {
    write(addr, data, strb);
    ++writes;
    check_all_registers();
  };
  check_all_registers();

  // RW fields, every strobe value. CTRL keeps SPY_EN and PLAY_EN clear.
  for (const RegInfo& info : kRegs) {
    if (info.kind != Kind::Rw) continue;
    for (uint32_t strb = 0; strb < 16; ++strb) {
      uint32_t data = static_cast<uint32_t>(rng_());
      if (info.offset == ETN_CTRL) data &= ~(ETN_CTRL_SPY_EN | ETN_CTRL_PLAY_EN | ETN_CTRL_LOAD | ETN_CTRL_ABORT);
      if (info.offset == ETN_CTRL) data |= 0xFFFF0000u & ~kCtrlQuiet;
      strobed(info.offset, data, strb);
    }
    uint32_t restore = info.reset;
    if (info.offset == ETN_CTRL) restore = 0;
    write(info.offset, restore);
  }

  // read-only registers and unmapped offsets
  for (const RegInfo& info : kRegs)
    if (info.kind != Kind::Rw && info.kind != Kind::Counter && info.kind != Kind::IrqStatus &&
        info.kind != Kind::SpySkipped)
      for (uint32_t strb = 0; strb < 16; ++strb) strobed(info.offset, 0xFFFFFFFFu ^ (strb << 4), strb);
  for (uint32_t strb = 0; strb < 16; strb += 5) strobed(kUnmapped[strb % 16], 0xFFFFFFFFu, strb);

  // LOAD without lane 0 starts nothing, with the parameters at reset
  mem_.clear_stats();
  for (uint32_t strb : {0x0u, 0x2u, 0x4u, 0x8u, 0xEu}) {
    uint32_t lanes = etn::strobe_lanes(strb);
    strobed(ETN_CTRL, ((rw_[ETN_CTRL] & kCtrlRw) & lanes) | (~lanes & 0xFFFFFFFFu) | ETN_CTRL_LOAD, strb);
  }
  idle(40);
  uint32_t pending = read(ETN_IRQ_STATUS);
  uint32_t status = read(ETN_STATUS);
  if (mem_.loader_requests() || (pending & 0x3u) || (status & ETN_STATUS_BUSY) ||
      ETN_STATUS_CAUSE(status) != ETN_CAUSE_NONE)
    fail("regs_strobe: LOAD with lane 0 low acted (IRQ_STATUS " + hex(pending) + ", STATUS " + hex(status) + ")");

  // LOAD on lane 0 alone, then ABORT without lane 0 and with it, while the
  // trailer beat is held so the load cannot end on its own
  load(good_load());
  LoadSpec spec = second_load("load started by lane 0 alone");
  spec.load_strb = 0x1;
  uint32_t length = static_cast<uint32_t>(spec.image.size());
  begin_load(spec);
  mem_.hold_beat(spec.base + length - 16);
  wait_until([&] { return mem_.beat_waiting(); }, load_limit_, "trailer beat held");
  uint32_t ctrl = rw_[ETN_CTRL] & kCtrlRw;
  for (uint32_t strb : {0x0u, 0x2u, 0x4u, 0x8u, 0xEu}) {
    uint32_t lanes = etn::strobe_lanes(strb);
    strobed(ETN_CTRL, (ctrl & lanes) | (~lanes & 0xFFFFFFFFu) | ETN_CTRL_ABORT, strb);
  }
  if (!load_running_ || aborted_) fail("regs_strobe: ABORT with lane 0 low acted");
  strobed(ETN_CTRL, (ctrl & 0xFFu) | 0xFFFFFF00u | ETN_CTRL_ABORT, 0x1);
  if (!aborted_) fail("regs_strobe: the testbench did not take ABORT on lane 0 as acting");
  mem_.release_beat(cycle_ + 1);
  finish_load();
  check_all_registers();

  // committed load, traffic of valid events, then input and orbit errors
  LoadSpec again = good_load();
  again.label = "load after the strobed ABORT";
  load(again);
  set_run(true);
  start_stream();
  stream_.force(0, EventOp::Ok);
  run_to(20);

  // W1C lanes: LOAD_DONE, LOAD_ERR, INPUT_ERR and ORBIT_ERR in lane 0 are
  // mirrored here, and the mirror of the spy and playback bits is generic
  const uint32_t kIrqLow = ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR | ETN_IRQ_INPUT_ERR | ETN_IRQ_ORBIT_ERR;
  const std::vector<std::vector<uint32_t>> rounds = {{0x0, 0x4, 0x8, 0xC, 0x2, 0x1}, {0xE, 0x3}, {0xD, 0xF}};
  for (const auto& round : rounds) {
    stream_.force(crossing() + 1, EventOp::Miss);
    stream_.extra_marker(crossing() + 3, 4);
    run_to(crossing() + 4);
    stream_.force(crossing() + 1, EventOp::Ok);
    run_to(crossing() + 4);
    uint32_t expected = ETN_IRQ_INPUT_ERR | ETN_IRQ_ORBIT_ERR;
    if (&round == &rounds[0]) expected |= ETN_IRQ_LOAD_DONE;
    uint32_t seen = read(ETN_IRQ_STATUS) & kIrqLow;
    if (seen != expected)
      fail("regs_strobe: IRQ_STATUS low bits " + hex(seen) + " before the W1C round, expected " + hex(expected));
    for (uint32_t strb : round) {
      uint32_t data = strb == 0x3 ? 0x3FFu : 0xFFFFFFFFu;
      strobed(ETN_IRQ_STATUS, data, strb);
      expected &= ~etn::write_register(reg_bits(*find_reg(ETN_IRQ_STATUS)), 0, data, strb).cleared;
      uint32_t low = read(ETN_IRQ_STATUS) & kIrqLow;
      if (low != expected)
        fail("regs_strobe: IRQ_STATUS low bits " + hex(low) + " after W1C with WSTRB " + hex(strb) + ", expected " +
             hex(expected));
    }
  }

  // RC counters: every ERR counter cleared twice, so every strobe value is
  // used once. Errors of every kind come first, then valid events only.
  const EventOp kErrors[] = {EventOp::Short, EventOp::Long, EventOp::Late, EventOp::Miss, EventOp::Extra,
                             EventOp::Stray};
  for (uint32_t round = 0; round < 2; ++round) {
    for (EventOp op : kErrors) {
      stream_.force(crossing() + 1, op);
      run_to(crossing() + 3);
    }
    stream_.extra_marker(crossing() + 2, 7);
    stream_.force(crossing() + 1, EventOp::Ok);
    run_to(crossing() + 6);
    int index = 0;
    for (const RegInfo& info : kRegs) {
      if (info.kind != Kind::Counter) continue;
      uint32_t strb = round * 8 + static_cast<uint32_t>(index++);
      uint32_t before = read(info.offset);
      strobed(info.offset, static_cast<uint32_t>(rng_()), strb);
      uint32_t after = read(info.offset);
      if (after != 0) fail(std::string("regs_strobe: ") + info.name + " reads " + std::to_string(after) +
                           " after a write with WSTRB " + hex(strb));
      if (before == 0 && info.offset != ETN_ERR_PLAY)
        std::printf("note: regs_strobe: %s was 0 before its clear with WSTRB %s\n", info.name, hex(strb).c_str());
    }
  }
  strobed(ETN_SPY_SKIPPED, 0xFFFFFFFFu, 0x0);
  strobed(ETN_SPY_SKIPPED, 0, 0x5);

  // PRESCALE count reset and RATE_WINDOW restart by writes with WSTRB 0,
  // and partial writes of both fields, under traffic
  write(ETN_PRESCALE(0), 3);
  write(ETN_PRESCALE(1), 0x0102);
  write(ETN_RATE_WINDOW, 25);
  for (int step = 0; step < 12; ++step) {
    run_to(crossing() + 5 + static_cast<int64_t>(rng_() % 7));
    idle(rng_() % kPhases);
    uint32_t data = static_cast<uint32_t>(rng_());
    switch (step % 4) {
      case 0: strobed(ETN_PRESCALE(0), data, 0x0); break;
      case 1: strobed(ETN_RATE_WINDOW, data, 0x0); break;
      case 2: strobed(ETN_PRESCALE(1), (data & 0xFF00u) | 0x2u, step % 8 == 2 ? 0x1 : 0x2); break;
      default: strobed(ETN_RATE_WINDOW, (data & 0xFFFF0000u) | (20u + step), 0x1); break;
    }
  }

  std::printf("note: regs_strobe: %llu strobed writes, each followed by a read of every register\n",
              static_cast<unsigned long long>(writes));
  stream_.release();
  run_to(std::max<int64_t>(crossing() + 20, static_cast<int64_t>(options_.crossings)));
  finish();
}

void Bench::test_prescale() {
  write(ETN_PRESCALE(0), 0);
  write(ETN_PRESCALE(1), 1);
  write(ETN_PRESCALE(2), 3);
  write(ETN_PRESCALE(3), 7);
  load(good_load());
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 5);

  // writes at every phase, so one meets a candidate's decision cycle
  for (int offset = 0; offset < kPhases; ++offset) {
    wait_until([&] { return (cycle_ - stream_.lock_cycle()) % kPhases == static_cast<uint64_t>(offset); }, 20,
               "phase alignment");
    write(ETN_PRESCALE(offset % 4), static_cast<uint32_t>(1 + offset % 3), 0xF, 0, 0);
    idle(11);
  }
  run_to(2 * total / 5);
  set_run(false);
  run_to(crossing() + 30);
  set_run(true);
  write(ETN_PRESCALE(0), 2);
  write(ETN_PRESCALE(3), 0);
  run_to(total);
  finish();
}

void Bench::test_orbit() {
  const std::string& name = options_.test;
  uint32_t orbit_len = name == "orbit_small" ? 3 : kOrbitTest;
  if (name != "orbit_lock") write(ETN_ORBIT_LEN, orbit_len);
  load(good_load());
  set_run(true);
  start_stream(name == "orbit_lock" ? 6 : 0);
  if (name == "orbit_bx") {
    stream_.extra_marker(237, 0);
    stream_.extra_marker(1000, 0);
  } else if (name == "orbit_phase") {
    stream_.extra_marker(150, 3);
    stream_.extra_marker(455, 9);
    stream_.extra_marker(600, 0);
    stream_.extra_marker(600, 5);
  } else if (name == "orbit_missing") {
    stream_.skip_marker(300);
    stream_.skip_marker(1200);
  }
  run_to(static_cast<int64_t>(options_.crossings));
  finish();
}

// Loads with RUN set go to the shadow bank and are swapped in at the next
// orbit boundary, with short orbits so the swaps fall inside the run
void Bench::test_load_in_run() {
  write(ETN_ORBIT_LEN, kOrbitTest);
  load(good_load());
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 3);
  LoadSpec second = second_load("load in run");
  load(second);
  swap_at(next_orbit());
  wait_swap();
  run_to(2 * total / 3);
  LoadSpec third = good_load();
  third.label = "load back in run";
  load(third);
  swap_at(next_orbit());
  wait_swap();
  run_to(total);
  finish();
}

void Bench::test_bad_load() {
  const std::string& name = options_.test;
  load(good_load());
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 4);

  std::vector<LoadSpec> bad;
  uint32_t size = static_cast<uint32_t>(image_.size());
  if (name == "slverr" || name == "decerr") {
    LoadSpec spec = good_load();
    spec.inject_offset = (size / 2) & ~15u;
    spec.inject_resp = name == "slverr" ? kRespSlverr : kRespDecerr;
    spec.need_outstanding = true;
    spec.label = name + " load";
    bad.push_back(spec);
  } else if (name == "bad_image") {
    if (options_.alt_model.empty()) throw std::invalid_argument("test bad_image needs --alt-model");
    LoadSpec spec = good_load();
    spec.image = make_image(options_.alt_model, options_.seed);
    spec.label = "image " + options_.alt_model;
    bad.push_back(spec);
  } else if (name == "crc") {
    LoadSpec spec = good_load();
    spec.image[static_cast<size_t>(leaf_row_word(shape_)) * 16 + 5] ^= 0x10;
    spec.label = "leaf bit flip";
    bad.push_back(spec);
    spec = good_load();
    spec.image[size - 16] ^= 0x01;
    spec.label = "trailer bit flip";
    bad.push_back(spec);
  } else if (name == "header") {
    const std::pair<const char*, std::pair<int, int>> edits[] = {
        {"MAGIC", {0, 8}}, {"VERSION", {32, 8}}, {"FEATURES", {40, 8}}, {"ENGINES", {48, 8}},
        {"DEPTH", {56, 4}}, {"CLASSES", {60, 4}}, {"TREES", {64, 16}}};
    for (const auto& edit : edits) {
      LoadSpec spec = good_load();
      uint64_t value = get_bits(spec.image.data(), edit.second.first, edit.second.second);
      if (std::string(edit.first) == "TREES") value = 10u * ETN_ENGINES + 1;
      else value ^= 1;
      set_bits(spec.image.data(), edit.second.first, edit.second.second, value);
      refresh_crc(spec.image);
      spec.label = std::string("header ") + edit.first;
      bad.push_back(spec);
    }
  } else if (name == "length") {
    LoadSpec spec = good_load();
    set_bits(spec.image.data(), 80, 32, size + 16);
    refresh_crc(spec.image);
    spec.label = "header LENGTH one word long";
    bad.push_back(spec);
    spec = good_load();
    spec.length = size - 16;
    spec.label = "MODEL_LEN one word short";
    bad.push_back(spec);
    spec = good_load();
    spec.length = size + 64;
    spec.label = "MODEL_LEN four words long";
    bad.push_back(spec);
  } else if (name == "param") {
    LoadSpec spec = good_load();
    spec.image.clear();
    spec.label = "MODEL_LEN 0";
    bad.push_back(spec);
    spec = good_load();
    spec.base += 8;
    spec.label = "MODEL_BASE unaligned";
    bad.push_back(spec);
    spec = good_load();
    spec.length = size - 4;
    spec.label = "MODEL_LEN unaligned";
    bad.push_back(spec);
    spec = good_load();
    spec.line = 0;
    spec.label = "MODEL_LINE 0";
    bad.push_back(spec);
    spec = good_load();
    spec.line = 2048;
    spec.stride = 1024;
    spec.label = "MODEL_STRIDE below MODEL_LINE";
    bad.push_back(spec);
  }

  for (LoadSpec& spec : bad) {
    begin_load(spec);
    if (expected_cause_ == ETN_CAUSE_OK) fail(spec.label + ": the corrupted image is accepted by the model");
    finish_load();
    run_to(crossing() + 40);
  }
  run_to(std::max<int64_t>(crossing() + 50, total / 2));
  LoadSpec recover = good_load();
  recover.label = "load after errors";
  load(recover);
  run_to(total);
  finish();
}

void Bench::test_abort() {
  load(good_load());
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 4);

  LoadSpec spec = good_load();
  spec.label = "aborted load";
  spec.forced_cause = ETN_CAUSE_ABORT;
  begin_load(spec);
  wait_until([&] { return mem_.loader_beats() >= 64; }, kLoadLimit, "first beats of the load");
  write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_ABORT);
  finish_load();

  // LOAD with ABORT, and ABORT alone, with no load running
  mem_.clear_stats();
  write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD | ETN_CTRL_ABORT);
  idle(50);
  write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_ABORT);
  idle(50);
  if (mem_.loader_requests()) fail("abort: LOAD with ABORT started reads");
  read(ETN_STATUS);

  LoadSpec recover = good_load();
  recover.label = "load after abort";
  load(recover);
  run_to(crossing() + 30);
  mem_.clear_stats();
  write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD | ETN_CTRL_ABORT);
  idle(50);
  if (mem_.loader_requests()) fail("abort: LOAD with ABORT started reads with a model committed");
  read(ETN_STATUS);
  run_to(total);
  finish();
}

// ABORT written around the commit. The trailer beat is held and presented
// in a chosen cycle t, and the write cycle of the ABORT is t + offset.
// STATUS or IRQ_STATUS is read on both sides of the cycle in which the
// outcome must first read, in one of two phases per offset.
void Bench::test_abort_commit() {
  auto commit_delay = [&](const std::string& label) {
    if (committed_ && commit_cycle_ != mem_.watch_cycle() + kCommitIrq)
      fail(label + ": irq rose " + std::to_string(commit_cycle_ - mem_.watch_cycle()) +
           " cycles after the trailer beat, expected " + std::to_string(kCommitIrq));
  };
  load(good_load());
  commit_delay("first load");
  set_run(true);
  start_stream();
  run_to(20);

  // acceptance lag of a write presented at once on an idle port
  int64_t lag = -1;
  for (int probe = 0; probe < 3; ++probe) {
    wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
    WriteHandle handle = axil_.write(ETN_IRQ_ENABLE, rw_[ETN_IRQ_ENABLE], 0xF, 0, 0);
    wait_until([&] { return handle->done; }, kAccessLimit, "probe write");
    int64_t seen = static_cast<int64_t>(handle->accept_cycle - handle->start_cycle);
    if (lag >= 0 && seen != lag) fail("abort_commit: write acceptance lag " + std::to_string(seen) + " after " +
                                      std::to_string(lag) + ", the ABORT cycle cannot be placed");
    lag = seen;
  }
  if (lag > 8) throw std::runtime_error("abort_commit: write acceptance lag " + std::to_string(lag) + " cycles");

  struct Case {
    int offset;          // write cycle of the ABORT less the trailer cycle t
    uint32_t read_addr;  // register read around the first cycle of the outcome
    int phase;           // reads at first - 2 + phase and first + phase
    const char* trailer; // "ok", "slverr", "decerr" or "crc"
  };
  std::vector<Case> cases;
  for (int offset = -2; offset <= 4; ++offset)
    for (uint32_t addr : {ETN_STATUS, ETN_IRQ_STATUS})
      for (int phase = 0; phase < 2; ++phase)
        if (offset >= 1 || (addr == ETN_STATUS && phase == 0)) cases.push_back({offset, addr, phase, "ok"});
  cases.push_back({1, ETN_STATUS, 0, "slverr"});
  cases.push_back({1, ETN_STATUS, 0, "decerr"});
  cases.push_back({1, ETN_STATUS, 0, "crc"});
  cases.push_back({2, ETN_STATUS, 0, "slverr"});
  cases.push_back({2, ETN_STATUS, 0, "decerr"});
  cases.push_back({2, ETN_STATUS, 0, "crc"});
  cases.push_back({0, ETN_STATUS, 0, "crc"});
  cases.push_back({0, ETN_STATUS, 0, "slverr"});

  int index = 0;
  int exercised = 0;
  for (const Case& item : cases) {
    std::string trailer = item.trailer;
    LoadSpec spec = index++ % 2 ? second_load("") : good_load();
    uint32_t length = static_cast<uint32_t>(spec.image.size());
    if (trailer == "crc") {
      spec.image[length - 16] ^= 0x01;
    } else if (trailer != "ok") {
      spec.inject_offset = length - 16;
      spec.inject_resp = trailer == "slverr" ? kRespSlverr : kRespDecerr;
    }
    spec.label = "ABORT at t" + std::string(item.offset < 0 ? "" : "+") + std::to_string(item.offset) + ", " +
                 (item.read_addr == ETN_STATUS ? "STATUS" : "IRQ_STATUS") + " phase " + std::to_string(item.phase) +
                 ", trailer " + trailer;

    // outcome by the write cycle of the ABORT. A failed trailer beat
    // records its cause in cycle t + 1, and DRAIN reads set from t + 2.
    int cause = ETN_CAUSE_ABORT;
    if (item.offset >= 3) cause = ETN_CAUSE_OK;
    if (item.offset >= 1 && trailer != "ok")
      cause = trailer == "crc" ? ETN_CAUSE_CRC : trailer == "slverr" ? ETN_CAUSE_SLVERR : ETN_CAUSE_DECERR;
    if (item.offset >= 3 && trailer != "ok") throw std::logic_error("abort_commit: no outcome for this case");
    int64_t first = item.offset == 1 ? 4 : 3;  // from t, where the outcome first reads
    bool timed = item.offset >= 1 && trailer == "ok";

    begin_load(spec);
    uint32_t trailer_addr = spec.base + ((length - 16) / spec.line) * spec.stride + (length - 16) % spec.line;
    mem_.hold_beat(trailer_addr);
    wait_until([&] { return mem_.beat_waiting(); }, load_limit_, spec.label + ": trailer beat held");
    wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");

    // trailer in cycle t, ABORT written in t + offset, reads around t + first
    uint64_t written = cycle_ + 10 + kWriteDelay;
    uint64_t t = written - static_cast<uint64_t>(item.offset);
    uint64_t start = written - kWriteDelay - static_cast<uint64_t>(lag);
    std::array<uint64_t, 2> read_at = {t + first - 2 + item.phase, t + first + item.phase};
    mem_.release_beat(t);
    WriteHandle abort_write;
    std::array<ReadHandle, 2> reads;
    while (!(abort_write && abort_write->done && cycle_ > t + 5 && (!timed || (reads[1] && reads[1]->done)))) {
      if (cycle_ == start) abort_write = axil_.write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_ABORT, 0xF, 0, 0);
      for (size_t i = 0; i < 2; ++i)
        if (timed && cycle_ == read_at[i]) {
          reads[i] = axil_.read(item.read_addr, 0);
          reads[i]->r_hold = 0;
        }
      if (cycle_ > t + 40) {
        fail(spec.label + ": ABORT write or reads not done 40 cycles after the trailer");
        throw RunAbort("watchdog");
      }
      tick();
    }

    // placement
    bool placed = mem_.watch_seen() && mem_.watch_cycle() == t && abort_write->write_cycle == written;
    for (size_t i = 0; i < 2 && timed; ++i) placed = placed && reads[i]->ar_cycle == read_at[i];
    if (!placed) {
      fail(spec.label + ": trailer at cycle " + std::to_string(mem_.watch_cycle()) + ", ABORT written at " +
           std::to_string(abort_write->write_cycle) + ", planned " + std::to_string(t) + " and " + std::to_string(written) +
           ", the case was not exercised");
    } else {
      ++exercised;
    }
    expected_cause_ = cause;
    expect_commit_ = cause == ETN_CAUSE_OK;

    // reads before and from the first cycle of the outcome
    for (size_t i = 0; i < 2 && timed; ++i) {
      bool after = reads[i]->ar_cycle >= t + static_cast<uint64_t>(first);
      uint32_t value = reads[i]->rdata;
      std::string where = " read at t+" + std::to_string(reads[i]->ar_cycle - t) + ": " + hex(value);
      if (item.read_addr == ETN_STATUS) {
        bool busy = (value & ETN_STATUS_BUSY) != 0;
        bool model_ok = (value & ETN_STATUS_MODEL_OK) != 0;
        if (!after && (!busy || model_ok)) fail(spec.label + ": STATUS" + where + ", expected BUSY set, MODEL_OK clear");
        if (after && (busy || (value & ETN_STATUS_DRAIN) || model_ok != (cause == ETN_CAUSE_OK) ||
                      ETN_STATUS_CAUSE(value) != static_cast<uint32_t>(cause)))
          fail(spec.label + ": STATUS" + where + ", expected BUSY and DRAIN clear, CAUSE " + std::to_string(cause));
      } else {
        uint32_t load_bits = value & (ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR);
        uint32_t want = !after ? 0 : cause == ETN_CAUSE_OK ? ETN_IRQ_LOAD_DONE : ETN_IRQ_LOAD_ERR;
        if (load_bits != want) fail(spec.label + ": IRQ_STATUS" + where + ", expected LOAD_DONE and LOAD_ERR " + hex(want));
      }
    }
    finish_load();
    if (committed_ && commit_cycle_ != t + kCommitIrq)
      fail(spec.label + ": irq rose at t+" + std::to_string(commit_cycle_ - t) + ", expected t+" +
           std::to_string(kCommitIrq));

    // MODEL_CRC over every word before the trailer
    bool abort_at_trailer = cause == ETN_CAUSE_ABORT && item.offset >= 1;
    if (cause == ETN_CAUSE_OK || cause == ETN_CAUSE_CRC || abort_at_trailer) {
      crc_known_ = true;
      crc_ = crc32_bytes(pending_bytes_.data(), length - 16);
      read(ETN_MODEL_CRC);
    }
    if ((cause == ETN_CAUSE_OK) != committed_) fail(spec.label + ": commit " + std::to_string(committed_) + ", cause " + std::to_string(cause));
    std::printf("note: %s: cause %d, %s\n", spec.label.c_str(), cause,
                committed_ ? "committed" : "MODEL_OK clear, words checked with MODEL and trigger bits clear");
    run_to(crossing() + 12);
  }
  if (exercised != static_cast<int>(cases.size()))
    fail("abort_commit: " + std::to_string(exercised) + " of " + std::to_string(cases.size()) + " cases placed");

  // a clean load after the last ABORT commits, with RUN cleared so that its
  // tables are activated and used
  LoadSpec recover = second_load("load after the ABORT cases");
  set_run(false);
  load(recover);
  commit_delay(recover.label);
  wait_activation();
  set_run(true);
  run_to(std::max<int64_t>(crossing() + 40, static_cast<int64_t>(options_.crossings)));
  finish();
}

void Bench::test_load_twice() {
  load(good_load());
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 3);
  LoadSpec spec = second_load("load with a second LOAD");
  begin_load(spec);
  wait_until([&] { return mem_.loader_beats() >= 48; }, kLoadLimit, "first beats of the load");
  write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD);
  finish_load();
  run_to(total);
  finish();
}

void Bench::test_stride() {
  LoadSpec spec = good_load();
  spec.base = kStrideBase;
  spec.line = 3008;
  spec.stride = 5008;
  spec.label = "strided load";
  load(spec);
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 2);

  // reloads with RUN cleared, so each commit activates the image just read
  spec = good_load();
  spec.image = second_image_;
  spec.base = kStrideBase + 0x100000u;
  spec.line = 16;
  spec.stride = 48;
  spec.label = "one-beat lines";
  set_run(false);
  load(spec);
  wait_activation();
  set_run(true);
  run_to(3 * total / 4);
  spec = good_load();
  spec.base = kHighBase;
  spec.line = 2000;
  spec.stride = 4112;
  spec.label = "strided load in the upper half";
  set_run(false);
  load(spec);
  wait_activation();
  set_run(true);
  run_to(total);
  finish();
}

namespace {

constexpr uint32_t kLostOrbitLen = 77;
constexpr uint64_t kLostWatch    = 200;  // cycles, beyond the release of a lock crossing

}  // namespace

void Bench::test_reset_mid() {
  load(good_load());
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  run_to(total / 3);

  // reset with a load and traffic in flight
  LoadSpec spec = second_load("load cut by reset");
  begin_load(spec);
  wait_until([&] { return mem_.loader_beats() >= 200 && mem_.outstanding() > 0; }, kLoadLimit,
             "reads outstanding");
  ReadHandle first;
  reset(6, [&] { first = axil_.read(ETN_ID); });
  tick();
  if (!first->ar_done || first->ar_cycle != cycle_ - 1)
    std::printf("note: the read presented in the first cycle after reset was not accepted in that cycle\n");
  wait_until([&] { return first->done; }, kAccessLimit, "read after reset");
  check_all_registers();

  // One reset cycle h + 1 after an ORBIT_LEN write handshaken in cycle h,
  // with the orbit pin high in h and in h + 1. The write cycle of the write
  // and the marker cycle of the first marker fall in the reset, as does the
  // pin cycle of the second, so all three are lost.
  uint64_t lag = write_lag();
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  uint64_t h = cycle_ + lag;
  WriteHandle lost = axil_.write(ETN_ORBIT_LEN, kLostOrbitLen, 0xF, 0, 0);
  wait_until([&] { return cycle_ == h; }, lag + 1, "handshake cycle");
  stream_.start(h + kMarkerDelay, ETN_RST_ORBIT_LEN);
  stream_.extra_marker(0, kMarkerDelay);
  tick();
  checker_.unlock();
  rst_n_ = false;
  tick();
  rst_n_ = true;
  if (!lost->accepted || lost->accept_cycle != h || lost->write_cycle != h + 1)
    fail("reset_mid: ORBIT_LEN write accepted at cycle " + std::to_string(lost->accept_cycle) + ", planned " +
         std::to_string(h) + ", the case was not exercised");

  // ORBIT_LEN at its reset value, and no lock and no word for 20 crossings
  read(ETN_ORBIT_LEN);
  uint64_t quiet = cycle_ + kLostWatch;
  while (cycle_ < quiet) {
    read(ETN_STATUS);
    read(ETN_BX_STATUS);
    idle(kPhases);
  }
  read(ETN_ORBIT_LEN);
  if (model_.locked()) fail("reset_mid: the model locked on a marker lost to reset");
  std::printf("note: reset_mid: write handshaken and marker on the pin in cycle %llu, reset in cycle %llu\n",
              static_cast<unsigned long long>(h), static_cast<unsigned long long>(h + 1));

  load(good_load());
  set_run(true);
  start_stream();
  run_to(total - total / 3);
  finish();
}

// Short resets under error traffic, each length from 1 to 9 cycles at every
// phase, then every register read back against the mirror.
void Bench::test_reset_short() {
  set_run(true);
  for (int cycles = 1; cycles <= 9; ++cycles) {
    for (int phase = 0; phase < kPhases; ++phase) {
      start_stream();
      run_to(crossing() + 20);
      for (int i = 0; i < phase; ++i) tick();
      reset(cycles);
      check_all_registers();
    }
  }
  start_stream();
  finish();
}

void Bench::test_rate() {
  // A random model can leave class 0 silent. Its threshold is set to the
  // lowest score, so every unmasked valid crossing is a class 0 candidate.
  LoadSpec spec = good_load();
  set_bits(spec.image.data(), 2 * 128, 18, 0x20000u);
  refresh_crc(spec.image);

  write(ETN_PRESCALE(1), 2);
  write(ETN_PRESCALE(3), 3);
  load(spec);
  set_run(true);
  start_stream();
  int64_t total = static_cast<int64_t>(options_.crossings);
  write(ETN_RATE_WINDOW, kRateWindow);

  // counts are read as soon as RATE_SEQ moves
  auto poll = [&](int64_t until) {
    uint32_t seen = read(ETN_RATE_SEQ);
    while (crossing() < until) {
      uint32_t seq = read(ETN_RATE_SEQ);
      if (seq != seen)
        for (int c = 0; c < 4; ++c) read(ETN_RATE_COUNT(c));
      seen = seq;
      idle(rng_() % 40);
    }
  };
  poll(total / 4);

  // new windows started at every phase, so one write meets a release
  for (int offset = 0; offset < kPhases; ++offset) {
    wait_until([&] { return (cycle_ - stream_.lock_cycle()) % kPhases == static_cast<uint64_t>(offset); }, 20,
               "phase alignment");
    uint32_t window = 20 + 3 * static_cast<uint32_t>(offset);
    write(ETN_RATE_WINDOW, window, 0xF, 0, 0);
    poll(crossing() + 2 * window + 10);
  }
  if (rate_write_on_release_ == 0)
    fail("rate: no RATE_WINDOW write had a release in its write cycle, the case was not exercised");

  // window 0 stops the counters, and RUN clear gives empty windows
  write(ETN_RATE_WINDOW, 0);
  poll(crossing() + 200);
  set_run(false);
  write(ETN_RATE_WINDOW, 40);
  poll(crossing() + 130);
  set_run(true);
  write(ETN_RATE_WINDOW, kRateWindow);
  poll(total);
  finish();
  for (int c = 0; c < 4; ++c) read(ETN_RATE_COUNT(c));

  std::printf("note: rate: %u windows, %llu counts compared, trigger bits counted %llu %llu %llu %llu\n", rate_.seq,
              static_cast<unsigned long long>(rate_compared_), static_cast<unsigned long long>(rate_.totals[0]),
              static_cast<unsigned long long>(rate_.totals[1]), static_cast<unsigned long long>(rate_.totals[2]),
              static_cast<unsigned long long>(rate_.totals[3]));
  if (rate_compared_ < kRateChecks)
    fail("rate: " + std::to_string(rate_compared_) + " window counts compared, expected at least " +
         std::to_string(kRateChecks));
  if (rate_.totals[0] == 0) fail("rate: no window held a trigger bit 0, the counts were not exercised");
}

void Bench::write_scores() {
  std::FILE* out = std::fopen(options_.scores.c_str(), "w");
  if (!out) {
    fail("cannot write " + options_.scores);
    return;
  }
  const auto& observed = checker_.observed();
  uint64_t written = 0;
  for (uint64_t n = 0; n < options_.crossings; ++n) {
    if (n >= observed.size() || !observed[n].first) continue;
    const auto& word = observed[n].second;
    std::fprintf(out, "%zu %llu %llx %llx", stream_.line_of(static_cast<int64_t>(n)),
                 static_cast<unsigned long long>(Checker::field(word, 108, 3)),
                 static_cast<unsigned long long>(Checker::field(word, 72, 4)),
                 static_cast<unsigned long long>(Checker::field(word, 76, 4)));
    for (int c = 0; c < 4; ++c) {
      int64_t score = static_cast<int64_t>(Checker::field(word, 18 * c, 18));
      if (score & 0x20000) score -= 0x40000;
      std::fprintf(out, " %lld", static_cast<long long>(score));
    }
    std::fprintf(out, "\n");
    ++written;
  }
  std::fclose(out);
  if (written != options_.crossings)
    fail("scores: " + std::to_string(written) + " of " + std::to_string(options_.crossings) + " crossings written");
}

// =============================================================================
// Run
// =============================================================================
int Bench::run() {
  std::map<std::string, void (Bench::*)()> kTests = {
      {"basic", &Bench::test_basic},           {"regs", &Bench::test_regs},
      {"prescale", &Bench::test_prescale},     {"orbit_lock", &Bench::test_orbit},
      {"orbit_bx", &Bench::test_orbit},        {"orbit_phase", &Bench::test_orbit},
      {"orbit_missing", &Bench::test_orbit},   {"orbit_small", &Bench::test_orbit},
      {"load_in_run", &Bench::test_load_in_run}, {"slverr", &Bench::test_bad_load},
      {"decerr", &Bench::test_bad_load},       {"crc", &Bench::test_bad_load},
      {"header", &Bench::test_bad_load},       {"length", &Bench::test_bad_load},
      {"param", &Bench::test_bad_load},        {"bad_image", &Bench::test_bad_load},        {"abort", &Bench::test_abort},
      {"abort_commit", &Bench::test_abort_commit}, {"regs_strobe", &Bench::test_regs_strobe},
      {"load_twice", &Bench::test_load_twice}, {"stride", &Bench::test_stride},
      {"reset_mid", &Bench::test_reset_mid},   {"rate", &Bench::test_rate},
      {"reset_short", &Bench::test_reset_short},
  };
  add_spy_tests(kTests);
  add_play_tests(kTests);
  add_mix_tests(kTests);
  add_cover_tests(kTests);
  add_bank_tests(kTests);
  add_parity_tests(kTests);
  add_saturate_tests(kTests);
  add_parity_edge_tests(kTests);
  add_parity_cycle_tests(kTests);
  auto test = kTests.find(options_.test);
  std::string outcome;
  try {
    if (test == kTests.end()) throw std::invalid_argument("unknown test '" + options_.test + "'");
    prepare_inputs();
    reset(kResetCycles);
    check_ids();
    (this->*(test->second))();
    wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
    spy_finish();
    play_finish();
    if (!options_.scores.empty()) write_scores();
  } catch (const RunAbort& stop) {
    outcome = std::string(" (") + stop.what() + ")";
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    ++failures_;
  }
  stop_at_limit_ = false;
  error_report();
  if (checker_.unsure())
    std::printf("note: %s: %llu words with a node flip in flight, their scores, class, trigger and PERR bits left "
                "open\n", options_.test.c_str(), static_cast<unsigned long long>(checker_.unsure()));
  std::printf("note: %s: words compared with MODEL set, bank 0 %llu, bank 1 %llu\n", options_.test.c_str(),
              static_cast<unsigned long long>(checker_.bank_words(0)),
              static_cast<unsigned long long>(checker_.bank_words(1)));
  if (options_.check && checker_.checked() == 0) fail("no trigger word was compared");
  if (options_.check && (checker_.min_latency() != 90 || checker_.max_latency() != 90) && checker_.words())
    fail("latency " + std::to_string(checker_.min_latency()) + " to " + std::to_string(checker_.max_latency()) +
         " cycles, expected exactly 90");

  std::printf("etna_sim %s F%d_E%d_D%d_C%d seed %llu: %s%s, %llu cycles, %llu words, %llu compared, "
              "latency %llu..%llu, %llu misses, %llu failures\n",
              options_.test.c_str(), ETN_FEATURES, ETN_ENGINES, ETN_DEPTH, ETN_CLASSES,
              static_cast<unsigned long long>(options_.seed), failures_ ? "FAIL" : "PASS", outcome.c_str(),
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(checker_.words()),
              static_cast<unsigned long long>(checker_.checked()),
              static_cast<unsigned long long>(checker_.min_latency()),
              static_cast<unsigned long long>(checker_.max_latency()),
              static_cast<unsigned long long>(checker_.misses()), static_cast<unsigned long long>(failures_));
  return failures_ ? 1 : 0;
}

}  // namespace etna_tb

int main(int argc, char** argv) {
  using namespace etna_tb;
  Options options;
  try {
    if (!parse_options(argc, argv, options)) {
      usage();
      return 2;
    }
  } catch (const std::exception& error) {
    std::fprintf(stderr, "etna_sim: %s\n", error.what());
    usage();
    return 2;
  }
  try {
    Bench bench(options, argc, argv);
    return bench.run();
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    return 1;
  }
}
