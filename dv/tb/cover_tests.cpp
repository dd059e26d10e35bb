// =============================================================================
// cover_tests.cpp : runs that reach coverage holes
// =============================================================================

#include "bench.h"

namespace etna_tb {

void Bench::add_cover_tests(std::map<std::string, void (Bench::*)()>& tests) {
  tests["cover_reset_marker"] = &Bench::test_cover;
}

void Bench::test_cover() {
  const std::string& name = options_.test;
  int64_t total = static_cast<int64_t>(options_.crossings);

  // ===========================================================================
  // Marker and register accesses in the first cycle after reset
  // ===========================================================================
  // Reset cuts a load and the event stream. The orbit marker that locks the
  // timebase again, a register read and a register write are all on the pins
  // in the first cycle with rst_n high. The marker and the write act in the
  // second.
  if (name == "cover_reset_marker") {
    load(good_load());
    set_run(true);
    start_stream();
    run_to(total / 3);
    begin_load(second_load("load cut by reset"));
    wait_until([&] { return mem_.loader_beats() >= 100 && mem_.outstanding() > 0; }, kLoadLimit,
               "reads outstanding");

    ReadHandle first_read;
    WriteHandle first_write;
    uint64_t released = 0;
    reset(6, [&] {
      released = cycle_;
      stream_.start(cycle_ + kMarkerDelay, ETN_RST_ORBIT_LEN);
      checker_.lock(cycle_ + kMarkerDelay);
      first_read = axil_.read(ETN_STATUS);
      first_write = axil_.write(ETN_SPY_LINES, 5, 0xF, 0, 0);
    });
    wait_until([&] { return first_read->done && first_write->done; }, kAccessLimit, "accesses after reset");
    if (!first_read->ar_done || first_read->ar_cycle != released)
      fail(name + ": the read presented in the first cycle after reset was not accepted in it");
    if (!first_write->accepted || first_write->accept_cycle != released)
      fail(name + ": the write presented in the first cycle after reset was not accepted in it");
    check_all_registers();

    load(good_load());
    set_run(true);
    run_to(total);
    finish();
    return;
  }

  throw std::invalid_argument("no cover scenario '" + name + "'");
}

}  // namespace etna_tb
