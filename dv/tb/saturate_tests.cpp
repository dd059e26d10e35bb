// =============================================================================
// saturate_tests.cpp : error counters driven past saturation
// =============================================================================

#include "bench.h"

namespace etna_tb {

namespace {

constexpr int      kStrayCounter   = 5;      // ERR_STRAY in the counter file
constexpr int64_t  kSparseReads    = 8192;   // crossings between reads on the way up
constexpr uint32_t kDenseFrom      = 65510;  // reads back to back from this count on
constexpr uint32_t kDenseBeyond    = 24;     // and for this many increments past saturation
constexpr int64_t  kStayReads      = 250;    // crossings between reads while saturated
constexpr uint64_t kStayMargin     = 1000;   // increments past saturation before the clears
constexpr int64_t  kRestart        = 300;    // crossings counted after each clear
constexpr int64_t  kClearRounds    = 2;
constexpr int64_t  kMinCrossings   = 65536 + 2000 + kClearRounds * (kRestart + 20);

struct Watched {
  int index;
  uint32_t addr;
  const char* name;
  std::vector<uint32_t> values;  // every read, in order
};

}  // namespace

void Bench::add_saturate_tests(std::map<std::string, void (Bench::*)()>& tests) {
  tests["saturate"] = &Bench::test_saturate;
}

void Bench::test_saturate() {
  const std::string& name = options_.test;
  int64_t total = static_cast<int64_t>(options_.crossings);
  if (total < kMinCrossings)
    throw std::invalid_argument(name + ": --crossings must be at least " + std::to_string(kMinCrossings) +
                                " to pass saturation and clear twice");
  const uint64_t t_score = static_cast<uint64_t>(etn::t_score(params_));
  std::array<Watched, 2> counters = {Watched{kStrayCounter, ETN_ERR_STRAY, "ERR_STRAY", {}},
                                     Watched{kParityCounter, ETN_ERR_PARITY, "ERR_PARITY", {}}};

  auto since_clear = [&](int index) {
    size_t i = static_cast<size_t>(index);
    return errors_.shown[i] - errors_.cleared[i];
  };
  auto read_counter = [&](Watched& counter) {
    uint32_t value = read(counter.addr);
    counter.values.push_back(value);
    return value;
  };

  // A clear written in cycle w and a read of the counter accepted in w + 2,
  // both placed while the port is otherwise idle
  auto clear_and_read = [&](uint64_t w, Watched& counter) {
    WriteHandle clear = write_in(w, counter.addr, 0);
    wait_until([&] { return cycle_ == w + 2; }, kAccessLimit, "read cycle");
    ReadHandle handle = axil_.read(counter.addr, 0);
    handle->r_hold = 0;
    wait_until([&] { return clear->done && handle->done; }, kAccessLimit, "placed clear and read");
    if (clear->write_cycle != w || handle->ar_cycle != w + 2)
      fail(name + ": clear of " + counter.name + " in cycle " + std::to_string(clear->write_cycle) +
           " and read accepted in cycle " + std::to_string(handle->ar_cycle) + ", planned " + std::to_string(w) +
           " and " + std::to_string(w + 2) + ", the case was not exercised");
    counter.values.push_back(handle->rdata);
    return handle->rdata;
  };

  // Decision cycle of each counter in crossing n. A stray beat is decided in
  // its own cycle, phase 0, and a parity failure in cycle T_SCORE.
  auto decision = [&](const Watched& counter, int64_t n) {
    uint64_t cycle0 = stream_.lock_cycle() + static_cast<uint64_t>(n) * kPhases;
    return counter.index == kParityCounter ? cycle0 + t_score : cycle0;
  };
  auto decided_in = [&](const Watched& counter, uint64_t cycle) {
    const std::deque<uint64_t>& recent = errors_.cycles[static_cast<size_t>(counter.index)];
    return std::find(recent.begin(), recent.end(), cycle) != recent.end();
  };

  // ===========================================================================
  // Model, node flip and stray beats
  // ===========================================================================
  // The flip is made before lock, when no crossing is in flight. A level-0
  // node is read by every crossing, so each one counts a parity failure.
  load(good_load());
  int bank = model_.active_bank();
  ModelTables tables = unpack_image(image_, shape_);
  std::vector<int> slots;
  for (int slot = 0; slot < 10; ++slot)
    if (tables.slot_class[static_cast<size_t>(slot)] < ETN_CLASSES) slots.push_back(slot);
  if (slots.empty()) throw std::runtime_error(name + ": no slot of the image owns a reported class");
  int slot = slots[rng_() % slots.size()];
  int engine = static_cast<int>(rng_() % ETN_ENGINES);
  const int bits[] = {0, 1, 2, 3, 4, 5, 6, 13};
  int bit = bits[rng_() % 8];
  flip_node(bank, engine, 0, slot, bit);
  std::printf("note: %s: level-0 node of bank %d, engine %d, slot %d (class %d) flipped in bit %d\n", name.c_str(),
              bank, engine, slot, tables.slot_class[static_cast<size_t>(slot)], bit);

  set_run(true);
  start_stream();
  stream_.force(1, EventOp::Stray);
  run_to(4);
  clear_counters();
  for (Watched& counter : counters) read_counter(counter);

  // ===========================================================================
  // Approach and saturation
  // ===========================================================================
  auto lowest = [&] { return std::min(since_clear(counters[0].index), since_clear(counters[1].index)); };
  auto highest = [&] { return std::max(since_clear(counters[0].index), since_clear(counters[1].index)); };
  while (highest() < kDenseFrom) {
    run_to(std::min<int64_t>(crossing() + kSparseReads, crossing() + static_cast<int64_t>(kDenseFrom - highest())));
    for (Watched& counter : counters) read_counter(counter);
  }
  while (lowest() < kCounterMax + kDenseBeyond) {
    for (Watched& counter : counters) read_counter(counter);
    read(ETN_IRQ_STATUS);
  }

  // ===========================================================================
  // Held at 65535
  // ===========================================================================
  int64_t stay_end = total - kClearRounds * (kRestart + 20);
  while (crossing() < stay_end) {
    run_to(std::min(crossing() + kStayReads, stay_end));
    for (Watched& counter : counters) read_counter(counter);
  }
  for (const Watched& counter : counters) {
    uint64_t count = since_clear(counter.index);
    std::printf("note: %s: %s has %llu increments since its clear before the clears below\n", name.c_str(),
                counter.name, static_cast<unsigned long long>(count));
    if (count < kCounterMax + kStayMargin)
      fail(name + ": " + counter.name + " passed saturation by only " + std::to_string(count - kCounterMax) +
           " increments, the run is too short");
  }

  // Every read on the way: never falling, never past 65535, with the last
  // values below saturation and 65535 itself read
  for (const Watched& counter : counters) {
    const std::vector<uint32_t>& values = counter.values;
    bool near = false;
    uint32_t last_below = 0;
    uint64_t saturated = 0;
    for (size_t i = 0; i < values.size(); ++i) {
      if (values[i] > kCounterMax) fail(name + ": " + counter.name + " read " + hex(values[i]) + ", above 65535");
      if (i && values[i] < values[i - 1])
        fail(name + ": " + counter.name + " fell from " + std::to_string(values[i - 1]) + " to " +
             std::to_string(values[i]) + " with no clear");
      if (values[i] < kCounterMax) last_below = values[i];
      near = near || (values[i] >= kDenseFrom && values[i] < kCounterMax);
      if (values[i] == kCounterMax) ++saturated;
    }
    if (!near) fail(name + ": " + counter.name + " was not read between " + std::to_string(kDenseFrom) + " and 65534");
    if (saturated < 2) fail(name + ": " + counter.name + " read 65535 " + std::to_string(saturated) + " times");
    std::printf("note: %s: %s read %zu times up to saturation and while held, last below it %u, 65535 in %llu\n",
                name.c_str(), counter.name, values.size(), last_below, static_cast<unsigned long long>(saturated));
  }

  // ===========================================================================
  // Clears
  // ===========================================================================
  // Round 0 clears each saturated counter in the cycle in which an increment
  // is committed (d + 1), which then reads 1. Round 1 clears it one cycle
  // later (d + 2), which removes the increment, so it reads 0.
  for (int64_t round = 0; round < kClearRounds; ++round) {
    for (Watched& counter : counters) {
      int64_t n = crossing() + 3;
      uint64_t w = decision(counter, n) + 1 + static_cast<uint64_t>(round);
      uint32_t before = since_clear(counter.index) >= kCounterMax ? kCounterMax : 0;
      uint32_t value = clear_and_read(w, counter);
      uint32_t want = round == 0 ? 1 : 0;
      if (!decided_in(counter, w - 1 - static_cast<uint64_t>(round)))
        fail(name + ": no " + counter.name + " decision in cycle " + std::to_string(w - 1 - round) +
             ", the clear did not meet an increment");
      if (value != want)
        fail(name + ": " + counter.name + " read " + std::to_string(value) + " after a clear in cycle d + " +
             std::to_string(1 + round) + ", expected " + std::to_string(want));
      std::printf("note: %s: %s cleared in cycle d + %lld%s, then read %u\n", name.c_str(), counter.name,
                  static_cast<long long>(1 + round), before ? " while saturated" : "", value);
    }
    run_to(crossing() + kRestart);
    for (Watched& counter : counters) {
      uint32_t value = read_counter(counter);
      std::printf("note: %s: %s read %u after %lld crossings\n", name.c_str(), counter.name, value,
                  static_cast<long long>(kRestart));
      if (value < kRestart - 10 || value > kRestart + 20)
        fail(name + ": " + counter.name + " read " + std::to_string(value) + " some " + std::to_string(kRestart) +
             " crossings after its clear");
    }
  }

  finish();
}

}  // namespace etna_tb
