// =============================================================================
// bench.h : Etna-BDT top-level testbench class and shared helpers
// =============================================================================

#ifndef BENCH_H
#define BENCH_H

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vetn_top.h"
#include "verilated.h"

#include "axi_mem.h"
#include "axil_master.h"
#include "checker.h"
#include "etn_ref_model.h"
#include "etn_play_model.h"
#include "etn_regs.h"
#include "etn_spy_model.h"
#include "model_image.h"
#include "stream_driver.h"

#ifndef ETN_FEATURES
#define ETN_FEATURES 64
#endif
#ifndef ETN_ENGINES
#define ETN_ENGINES 16
#endif
#ifndef ETN_DEPTH
#define ETN_DEPTH 6
#endif
#ifndef ETN_CLASSES
#define ETN_CLASSES 4
#endif

namespace etna_tb {

// =============================================================================
// Constants
// =============================================================================
constexpr uint32_t kImageBase     = 0x20000000u;
constexpr uint32_t kSecondBase    = 0x30000000u;
constexpr uint32_t kPartnerBase   = 0x50000000u;
constexpr uint32_t kStrideBase    = 0x40000F00u;
constexpr uint32_t kHighBase      = 0x80000F40u;
constexpr uint8_t  kPoison        = 0xA5;
constexpr int      kResetCycles   = 8;
constexpr uint64_t kLoadLimit     = 400000;
constexpr uint64_t kAccessLimit   = 2000;
constexpr int      kTailCrossings = 14;
constexpr int      kPhases        = 10;
constexpr int      kCounters      = 9;
constexpr uint32_t kCounterMax    = 65535;
constexpr int      kCommitIrq     = 3;  // trailer beat to MODEL_OK, CAUSE and LOAD_DONE read, and irq
constexpr uint64_t kWriteDelay    = 1;  // AW and W handshake to the write cycle
constexpr int      kMarkerDelay   = 1;  // orbit pin to the marker cycle
constexpr uint64_t kSwapLimit     = 200000;
constexpr uint32_t kOrbitTest     = 100;
constexpr uint64_t kRateSettle    = 3;
constexpr uint32_t kRateWindow    = 50;
constexpr uint64_t kRateChecks    = 40;

// =============================================================================
// Trigger word fields
// =============================================================================
constexpr int kScoreLsb  = 0;
constexpr int kClassLsb  = 72;
constexpr int kTrigLsb   = 76;
constexpr int kBxLsb     = 80;
constexpr int kOrbitLsb  = 92;
constexpr int kStatusLsb = 108;
constexpr int kPlayBit   = 111;
constexpr int kRunBit    = 112;
constexpr int kModelBit  = 113;
constexpr int kBankBit   = 115;
constexpr int kPerrLsb   = 116;

struct RunAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// =============================================================================
// Register map
// =============================================================================
enum class Kind {
  Const, Rw, Status, Crc, Bx, OrbitCount, Counter, IrqStatus, RateSeq, RateCount, Zero, SpyFrame, SpySkipped, Parity
};

struct RegInfo {
  uint32_t offset;
  const char* name;
  Kind kind;
  uint32_t reset;
  uint32_t mask;  // writable bits of RW registers
  int index;      // counter number, or the field of ParityState
};

// Parity registers read from the model's ParityState
constexpr int kScrubStepReg = 0;
constexpr int kScrubPassReg = 1;
constexpr int kPerrInfoReg  = 2;
constexpr int kPerrOrbitReg = 3;
constexpr int kParityCounter = 8;
constexpr uint32_t kScrubRw  = ETN_SCRUB_EN | ETN_SCRUB_WINDOW(0xFFFu, 0xFFFu);
constexpr uint32_t kInjectRw = ETN_INJECT_ARM | ETN_INJECT(0xFFFFu, 0xFFu);
constexpr uint32_t kIrqAll   = (1u << 13) - 1;

const uint32_t kBuildValue = ETN_FEATURES | (ETN_ENGINES << 8) | (ETN_DEPTH << 16) | (ETN_CLASSES << 24);
const uint32_t kCtrlRw = ETN_CTRL_RUN | ETN_CTRL_SPY_EN | ETN_CTRL_SPY_SCORE | ETN_CTRL_SPY_PARK | ETN_CTRL_PLAY_EN |
                         ETN_CTRL_PLAY_PARK;

const RegInfo kRegs[] = {
    {ETN_ID,            "ID",            Kind::Const,      ETN_ID_VALUE,          0,           0},
    {ETN_VERSION,       "VERSION",       Kind::Const,      ETN_VERSION_VALUE,     0,           0},
    {ETN_BUILD,         "BUILD",         Kind::Const,      kBuildValue,           0,           0},
    {ETN_CTRL,          "CTRL",          Kind::Rw,         0,                     kCtrlRw,     0},
    {ETN_STATUS,        "STATUS",        Kind::Status,     0,                     0,           0},
    {ETN_MODEL_BASE,    "MODEL_BASE",    Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_MODEL_LEN,     "MODEL_LEN",     Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_MODEL_LINE,    "MODEL_LINE",    Kind::Rw,         ETN_RST_MODEL_LINE,    0xFFFFFFFFu, 0},
    {ETN_MODEL_STRIDE,  "MODEL_STRIDE",  Kind::Rw,         ETN_RST_MODEL_STRIDE,  0xFFFFFFFFu, 0},
    {ETN_MODEL_CRC,     "MODEL_CRC",     Kind::Crc,        0,                     0,           0},
    {ETN_SWAP_ORBIT,    "SWAP_ORBIT",    Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_ORBIT_LEN,     "ORBIT_LEN",     Kind::Rw,         ETN_RST_ORBIT_LEN,     0xFFFu,      0},
    {ETN_BX_STATUS,     "BX_STATUS",     Kind::Bx,         0,                     0,           0},
    {ETN_ORBIT_COUNT,   "ORBIT_COUNT",   Kind::OrbitCount, 0,                     0,           0},
    {ETN_PRESCALE(0),   "PRESCALE0",     Kind::Rw,         ETN_RST_PRESCALE,      0xFFFFu,     0},
    {ETN_PRESCALE(1),   "PRESCALE1",     Kind::Rw,         ETN_RST_PRESCALE,      0xFFFFu,     1},
    {ETN_PRESCALE(2),   "PRESCALE2",     Kind::Rw,         ETN_RST_PRESCALE,      0xFFFFu,     2},
    {ETN_PRESCALE(3),   "PRESCALE3",     Kind::Rw,         ETN_RST_PRESCALE,      0xFFFFu,     3},
    {ETN_RATE_WINDOW,   "RATE_WINDOW",   Kind::Rw,         ETN_RST_RATE_WINDOW,   0xFFFFFFFFu, 0},
    {ETN_RATE_SEQ,      "RATE_SEQ",      Kind::RateSeq,    0,                     0,           0},
    {ETN_RATE_COUNT(0), "RATE_COUNT0",   Kind::RateCount,  0,                     0,           0},
    {ETN_RATE_COUNT(1), "RATE_COUNT1",   Kind::RateCount,  0,                     0,           1},
    {ETN_RATE_COUNT(2), "RATE_COUNT2",   Kind::RateCount,  0,                     0,           2},
    {ETN_RATE_COUNT(3), "RATE_COUNT3",   Kind::RateCount,  0,                     0,           3},
    {ETN_ERR_SHORT,     "ERR_SHORT",     Kind::Counter,    0,                     0,           0},
    {ETN_ERR_LONG,      "ERR_LONG",      Kind::Counter,    0,                     0,           1},
    {ETN_ERR_LATE,      "ERR_LATE",      Kind::Counter,    0,                     0,           2},
    {ETN_ERR_MISSING,   "ERR_MISSING",   Kind::Counter,    0,                     0,           3},
    {ETN_ERR_EXTRA,     "ERR_EXTRA",     Kind::Counter,    0,                     0,           4},
    {ETN_ERR_STRAY,     "ERR_STRAY",     Kind::Counter,    0,                     0,           5},
    {ETN_ERR_ORBIT,     "ERR_ORBIT",     Kind::Counter,    0,                     0,           6},
    {ETN_ERR_PLAY,      "ERR_PLAY",      Kind::Counter,    0,                     0,           7},
    {ETN_IRQ_STATUS,    "IRQ_STATUS",    Kind::IrqStatus,  0,                     0,           0},
    {ETN_IRQ_ENABLE,    "IRQ_ENABLE",    Kind::Rw,         0,                     kIrqAll,     0},
    {ETN_SPY_BASE,      "SPY_BASE",      Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_SPY_STRIDE,    "SPY_STRIDE",    Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_SPY_LINES,     "SPY_LINES",     Kind::Rw,         0,                     0xFFFFu,     0},
    {ETN_SPY_FRAMES,    "SPY_FRAMES",    Kind::Rw,         0,                     0x3Fu,       0},
    {ETN_SPY_PARK,      "SPY_PARK",      Kind::Rw,         0,                     0x1Fu,       0},
    {ETN_SPY_FRAME,     "SPY_FRAME",     Kind::SpyFrame,   0,                     0,           0},
    {ETN_SPY_SKIPPED,   "SPY_SKIPPED",   Kind::SpySkipped, 0,                     0,           0},
    {ETN_SPY_STAT_BASE, "SPY_STAT_BASE", Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_PLAY_BASE,     "PLAY_BASE",     Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_PLAY_STRIDE,   "PLAY_STRIDE",   Kind::Rw,         0,                     0xFFFFFFFFu, 0},
    {ETN_PLAY_LINES,    "PLAY_LINES",    Kind::Rw,         0,                     0xFFFFu,     0},
    {ETN_PLAY_FRAMES,   "PLAY_FRAMES",   Kind::Rw,         0,                     0x3Fu,       0},
    {ETN_PLAY_PARK,     "PLAY_PARK",     Kind::Rw,         0,                     0x1Fu,       0},
    {ETN_PLAY_FRAME,    "PLAY_FRAME",    Kind::Zero,       0,                     0,           0},
    {ETN_SCRUB,         "SCRUB",         Kind::Rw,         0,                     kScrubRw,    0},
    {ETN_SCRUB_STEP,    "SCRUB_STEP",    Kind::Parity,     0,                     0,           kScrubStepReg},
    {ETN_SCRUB_PASS,    "SCRUB_PASS",    Kind::Parity,     0,                     0,           kScrubPassReg},
    {ETN_ERR_PARITY,    "ERR_PARITY",    Kind::Counter,    0,                     0,           kParityCounter},
    {ETN_PERR_INFO,     "PERR_INFO",     Kind::Parity,     0,                     0,           kPerrInfoReg},
    {ETN_PERR_ORBIT,    "PERR_ORBIT",    Kind::Parity,     0,                     0,           kPerrOrbitReg},
    {ETN_PARITY_INJECT, "PARITY_INJECT", Kind::Rw,         0,                     kInjectRw,   0},
};

const uint32_t kUnmapped[] = {0x00C, 0x018, 0x01C, 0x038, 0x03C, 0x04C, 0x068, 0x06C,
                              0x0A8, 0x0FC, 0x120, 0x13C, 0x158, 0x200, 0x800, 0xFFC};

inline const RegInfo* find_reg(uint32_t offset) {
  for (const RegInfo& info : kRegs)
    if (info.offset == offset) return &info;
  return nullptr;
}

// Bits of a register as the model's strobe rules take them
inline etn::RegBits reg_bits(const RegInfo& info) {
  etn::RegBits bits;
  switch (info.kind) {
    case Kind::Rw:
      bits.kind = etn::RegKind::ReadWrite;
      bits.fields = info.mask;
      if (info.offset == ETN_CTRL) bits.commands = ETN_CTRL_LOAD | ETN_CTRL_ABORT | ETN_CTRL_SWAP;
      bits.action = info.offset == ETN_RATE_WINDOW || (info.offset >= ETN_PRESCALE(0) && info.offset <= ETN_PRESCALE(3));
      break;
    case Kind::IrqStatus:
      bits.kind = etn::RegKind::W1c;
      bits.fields = kIrqAll;
      break;
    case Kind::Counter:
    case Kind::SpySkipped:
      bits.kind = etn::RegKind::Clear;
      break;
    default:
      break;
  }
  return bits;
}

inline etn::RegWrite write_effect(const AxilWrite& write, uint32_t old) {
  const RegInfo* info = find_reg(write.addr);
  if (!info) return etn::RegWrite{old, 0, 0, false};
  return etn::write_register(reg_bits(*info), old, write.data, write.strb);
}

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

inline uint32_t counter_total(const etn::Counters& counters, int index) {
  switch (index) {
    case 0: return counters.short_events;
    case 1: return counters.long_events;
    case 2: return counters.late_events;
    case 3: return counters.missing_events;
    case 4: return counters.extra_events;
    case 5: return counters.stray_beats;
    case 6: return counters.orbit_errors;
    case 7: return counters.play_missed;
    case kParityCounter: return counters.parity_failures;
    default: return 0;
  }
}

inline void put_wide(VlWide<4>& wide, const std::array<uint8_t, 16>& bytes) {
  for (int w = 0; w < 4; ++w) {
    uint32_t value = 0;
    for (int b = 0; b < 4; ++b) value |= static_cast<uint32_t>(bytes[static_cast<size_t>(4 * w + b)]) << (8 * b);
    wide[w] = value;
  }
}

inline std::array<uint8_t, 16> get_wide(const VlWide<4>& wide) {
  std::array<uint8_t, 16> bytes{};
  for (int j = 0; j < 16; ++j) bytes[static_cast<size_t>(j)] = static_cast<uint8_t>(wide[j / 4] >> (8 * (j % 4)));
  return bytes;
}

// =============================================================================
// Rate windows
// =============================================================================
struct RateMirror {
  uint32_t length = ETN_RST_RATE_WINDOW;
  uint32_t words = 0;
  std::array<uint32_t, 4> open{};
  uint32_t seq = 0;
  std::array<uint32_t, 4> counts{};
  bool seq_known = true;
  bool counts_known = true;
  bool closed = false;
  uint64_t close_cycle = 0;
  uint64_t release_cycle = 0;
  std::array<uint64_t, 4> totals{};

  void restart() {
    words = 0;
    open = {};
  }

  void release(uint64_t cycle, uint32_t trig) {
    release_cycle = cycle;
    if (length == 0) return;
    ++words;
    for (int c = 0; c < 4; ++c)
      if (trig & (1u << c)) ++open[static_cast<size_t>(c)];
    if (words < length) return;
    counts = open;
    for (int c = 0; c < 4; ++c) totals[static_cast<size_t>(c)] += open[static_cast<size_t>(c)];
    ++seq;
    counts_known = true;
    closed = true;
    close_cycle = cycle;
    restart();
  }

  // A window that closes in the cycle of a RATE_WINDOW write may or may not
  // be completed, so its sequence number and counts are left unchecked.
  void write(uint32_t value, uint64_t cycle) {
    if (closed && close_cycle == cycle) {
      seq_known = false;
      counts_known = false;
    }
    length = value;
    restart();
  }

  bool settling(uint64_t cycle) const { return closed && cycle <= close_cycle + kRateSettle; }
};

// =============================================================================
// Error counters and their interrupt bits
// =============================================================================
// The model counts an error in the step() of its decision cycle d, and the
// register takes it at the end of cycle d + 1. A read accepted in cycle r
// therefore shows the errors decided up to r - 2, and a clear or W1C written
// in cycle c removes those decided up to c - 2 and keeps one decided in c - 1.
constexpr int      kInputCounters = 6;  // ERR_SHORT to ERR_STRAY raise INPUT_ERR
constexpr int      kOrbitCounter  = 6;
constexpr uint32_t kIrqErrorBits  = ETN_IRQ_INPUT_ERR | ETN_IRQ_ORBIT_ERR;
constexpr uint64_t kDecisionKeep  = 4096;  // cycles of decisions kept for the read statistics

struct ErrorHistory {
  std::array<uint64_t, kCounters> decided{};  // totals decided up to cycle c - 1
  std::array<uint64_t, kCounters> shown{};    // totals decided up to cycle c - 2
  std::array<uint64_t, kCounters> cleared{};  // shown at the last clear
  uint64_t input_cleared = 0;
  uint64_t orbit_cleared = 0;
  std::array<std::deque<uint64_t>, kCounters> cycles;  // recent decision cycles

  // at the start of cycle c, with the model stepped through cycle c - 1
  void advance(const etn::Counters& totals, uint64_t cycle) {
    for (int i = 0; i < kCounters; ++i) {
      size_t index = static_cast<size_t>(i);
      shown[index] = decided[index];
      uint32_t total = counter_total(totals, i);
      if (total != decided[index] && cycle) cycles[index].push_back(cycle - 1);
      decided[index] = total;
      while (!cycles[index].empty() && cycles[index].front() + kDecisionKeep < cycle) cycles[index].pop_front();
    }
  }

  uint32_t counter(int index) const {
    size_t i = static_cast<size_t>(index);
    return static_cast<uint32_t>(std::min<uint64_t>(shown[i] - cleared[i], kCounterMax));
  }

  uint64_t input_shown() const {
    uint64_t sum = 0;
    for (int i = 0; i < kInputCounters; ++i) sum += shown[static_cast<size_t>(i)];
    return sum;
  }

  uint32_t irq_bits() const {
    uint32_t bits = 0;
    if (input_shown() != input_cleared) bits |= ETN_IRQ_INPUT_ERR;
    if (shown[kOrbitCounter] != orbit_cleared) bits |= ETN_IRQ_ORBIT_ERR;
    return bits;
  }

  void clear(int index) { cleared[static_cast<size_t>(index)] = shown[static_cast<size_t>(index)]; }

  void clear_irq(uint32_t bits) {
    if (bits & ETN_IRQ_INPUT_ERR) input_cleared = input_shown();
    if (bits & ETN_IRQ_ORBIT_ERR) orbit_cleared = shown[kOrbitCounter];
  }

  // a decision in one of the two cycles before a read, where its timing shows
  bool at_edge(int index, uint64_t read_cycle) const {
    const std::deque<uint64_t>& recent = cycles[static_cast<size_t>(index)];
    for (auto cycle = recent.rbegin(); cycle != recent.rend() && *cycle + 2 >= read_cycle; ++cycle)
      if (*cycle < read_cycle) return true;
    return false;
  }
};

// =============================================================================
// Load and swap interrupt bits
// =============================================================================
// LOAD_DONE, LOAD_ERR, SWAP_DONE, SWAP_ERR and PERR as the model sets them at
// the end of a cycle and W1C writes clear them. A bit the model may set at a
// cycle it does not know, at the end of a failed load's drain, stays
// unchecked until its next clear after that.
constexpr uint32_t kIrqBankBits = ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR | ETN_IRQ_SWAP_DONE | ETN_IRQ_SWAP_ERR |
                                 ETN_IRQ_PERR;

struct ControlIrq {
  uint32_t value = 0;
  uint32_t unknown = 0;
  uint32_t raised = 0;  // set at the end of the last cycle and clear before it

  void update(const etn::Control& control, uint32_t cleared) {
    uint32_t next = control.irq_set | (value & ~cleared);
    raised = next & ~value;
    value = next;
    unknown &= ~(cleared & ~control.irq_unsure);
    unknown |= control.irq_unsure;
  }
};

// =============================================================================
// Options
// =============================================================================
struct Options {
  std::string model;
  std::string alt_model;
  std::string events;
  std::string scores;
  std::string test = "basic";
  uint64_t crossings = 20000;
  uint64_t seed = 1;
  int mem_latency = 8;
  int mem_backpressure = 0;
  AwReady awready = AwReady::Random;
  WReady wready = WReady::Random;
  bool check = false;
  bool trace = false;
  uint64_t max_failures = 20;
  uint64_t max_cycles = 0;
};

inline void usage() {
  std::fprintf(stderr,
               "usage: etna_sim --model FILE|gen:KIND --events FILE|gen:KIND [--alt-model FILE] [--crossings N] [--check]\n"
               "                [--seed N] [--scores FILE] [--mem-latency CYCLES] [--mem-backpressure PERCENT]\n"
               "                [--awready random|wvalid|wlast] [--wready random|aw]\n"
               "                [--test NAME] [--max-failures N] [--max-cycles N] [--trace] [+verilator+...]\n");
}

inline AwReady aw_policy(const std::string& name) {
  if (name == "random") return AwReady::Random;
  if (name == "wvalid") return AwReady::AfterWvalid;
  if (name == "wlast") return AwReady::AfterWlast;
  throw std::invalid_argument("--awready: '" + name + "' is not random, wvalid or wlast");
}

inline WReady w_policy(const std::string& name) {
  if (name == "random") return WReady::Random;
  if (name == "aw") return WReady::AfterAw;
  throw std::invalid_argument("--wready: '" + name + "' is not random or aw");
}

inline bool parse_options(int argc, char** argv, Options& options) {
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (!arg.empty() && arg[0] == '+') continue;
    auto value = [&](const char* name) -> std::string {
      if (i + 1 >= argc) throw std::invalid_argument(std::string(name) + " needs a value");
      return argv[++i];
    };
    auto number = [&](const char* name) -> uint64_t {
      std::string text = value(name);
      char* end = nullptr;
      unsigned long long parsed = std::strtoull(text.c_str(), &end, 0);
      if (text.empty() || *end) throw std::invalid_argument(std::string(name) + ": '" + text + "' is not a number");
      return parsed;
    };
    if (arg == "--model") options.model = value("--model");
    else if (arg == "--alt-model") options.alt_model = value("--alt-model");
    else if (arg == "--events") options.events = value("--events");
    else if (arg == "--scores") options.scores = value("--scores");
    else if (arg == "--test") options.test = value("--test");
    else if (arg == "--crossings") options.crossings = number("--crossings");
    else if (arg == "--seed") options.seed = number("--seed");
    else if (arg == "--mem-latency") options.mem_latency = static_cast<int>(number("--mem-latency"));
    else if (arg == "--mem-backpressure") options.mem_backpressure = static_cast<int>(number("--mem-backpressure"));
    else if (arg == "--awready") options.awready = aw_policy(value("--awready"));
    else if (arg == "--wready") options.wready = w_policy(value("--wready"));
    else if (arg == "--max-failures") options.max_failures = number("--max-failures");
    else if (arg == "--max-cycles") options.max_cycles = number("--max-cycles");
    else if (arg == "--check") options.check = true;
    else if (arg == "--trace") options.trace = true;
    else if (arg == "--help" || arg == "-h") return false;
    else throw std::invalid_argument("unknown option " + arg);
  }
  if (options.model.empty() || options.events.empty()) throw std::invalid_argument("--model and --events are required");
  if (options.mem_backpressure < 0 || options.mem_backpressure > 95)
    throw std::invalid_argument("--mem-backpressure must be 0 to 95");
  if (options.crossings == 0) throw std::invalid_argument("--crossings must be at least 1");
  if (options.awready != AwReady::Random && options.wready != WReady::Random)
    throw std::invalid_argument("--awready and --wready cannot both wait for the other channel");
  return true;
}

// =============================================================================
// Testbench
// =============================================================================
struct LoadSpec {
  std::vector<uint8_t> image;
  uint32_t base = kImageBase;
  uint32_t length = 0;  // MODEL_LEN, 0 for the image size
  uint32_t line = ETN_RST_MODEL_LINE;
  uint32_t stride = ETN_RST_MODEL_STRIDE;
  uint32_t inject_offset = 0;
  uint32_t inject_resp = kRespOkay;
  bool need_outstanding = false;  // reads must be outstanding at the injected beat
  int forced_cause = -1;          // cause the scenario causes, such as ABORT or SWAP
  uint32_t load_strb = 0xF;       // WSTRB of the LOAD write, lanes left low carry ones
  std::string label = "load";
};

// Word released in the cycle just ended, with the word seen at the pins
struct ReleasedWord {
  uint64_t cycle0 = 0;
  uint64_t seq = 0;
  bool scrub = false;
  int bank = 0;
  std::array<uint8_t, 16> word{};
  bool have_word = false;
};

class Bench {
 public:
  explicit Bench(const Options& options, int argc, char** argv);
  ~Bench();
  int run();

 private:
  // cycle
  void tick();
  void fail(uint64_t cycle, const std::string& text);
  void fail(const std::string& text) { fail(cycle_, text); }
  void idle(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void reset(int cycles, const std::function<void()>& before_release = nullptr);
  void reset_mirror();

  // registers
  uint32_t read(uint32_t addr);
  AxilWrite write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, int aw_delay = kAxilRandom,
                  int w_delay = kAxilRandom);
  void expect_read(AxilRead& read, uint64_t cycle);
  void check_read(AxilRead& read, uint64_t cycle);
  void accept_write(AxilWrite& write, uint64_t cycle);
  void apply_write(const AxilWrite& write, uint64_t cycle);
  void check_ids();
  void check_all_registers();
  void set_run(bool run);

  // Model loads. prepare_load() sets up the memory and the expected outcome
  // with no register access, and stage_load() leaves only the LOAD write to
  // the caller.
  std::vector<uint8_t> gathered(const LoadSpec& spec) const;
  bool prepare_load(const LoadSpec& spec);
  void write_model_regs(const LoadSpec& spec);
  void stage_load(const LoadSpec& spec);
  void begin_load(const LoadSpec& spec);
  void finish_load();
  void load(const LoadSpec& spec) {
    begin_load(spec);
    finish_load();
  }
  LoadSpec spec_of(const std::vector<uint8_t>& image, uint32_t base, const std::string& label) const;
  bool load_image(const std::vector<uint8_t>& image, uint32_t base, const std::string& label);
  void load_with_shadow(uint32_t shadow_base);
  void on_irq_rise();
  void control_cycle();
  void end_load(const std::string& how);

  // Accesses placed at a cycle. write_in() does not wait for the write, so
  // reads can be placed beside it, and the caller checks the cycle taken.
  WriteHandle issue_write(uint64_t cycle, uint32_t addr, uint32_t data, const std::string& what);
  WriteHandle write_in(uint64_t cycle, uint32_t addr, uint32_t data);
  ReadHandle read_in(uint64_t cycle, uint32_t addr);
  static std::string missed(const AxilRead& read, uint64_t cycle);

  // released words and the hook of a scenario
  bool take_released(ReleasedWord& record) const;
  struct CycleHook {
    Bench& bench;
    ~CycleHook() { bench.after_cycle_ = nullptr; }
  };

  // interrupt pin against IRQ_STATUS and IRQ_ENABLE
  void irq_cycle();
  void irq_service();
  void irq_report(const std::string& name);
  void error_report();
  int spy_irq_bit(size_t bit, uint64_t cycle) const;
  int play_irq_bit(size_t bit, uint64_t cycle) const;

  // traffic
  void start_stream(int prelock = 0);
  int64_t crossing() const { return stream_.crossing(cycle_); }
  void run_to(int64_t crossing);
  void finish();
  void clear_counters();

  // inputs
  void prepare_inputs();
  std::vector<uint8_t> make_image(const std::string& source, uint64_t seed);
  LoadSpec good_load() const;
  LoadSpec second_load(const char* label) const;
  LoadSpec partner_load(const char* label) const;

  // scenarios
  void test_basic();
  void test_regs();
  void test_prescale();
  void test_orbit();
  void test_load_in_run();
  void test_bad_load();
  void test_abort();
  void test_abort_commit();
  void test_regs_strobe();
  void test_load_twice();
  void test_stride();
  void test_reset_mid();
  void test_reset_short();
  void test_rate();
  void write_scores();

  // Model banks. command() writes CTRL with command bits and the RW bits
  // kept. swap_at() writes SWAP_ORBIT and then SWAP and returns the write
  // cycle of the SWAP, next_orbit() gives the orbit number of the next orbit
  // boundary, and the waits tick until the model has made the swap or the
  // activation and the interrupt bits have settled, then read STATUS and
  // IRQ_STATUS. Every read is compared with the model.
  AxilWrite command(uint32_t bits);
  AxilWrite command_at(uint64_t cycle, uint32_t bits);  // written in cycle, or fails
  uint64_t write_lag();  // issue to acceptance on an idle port, probed at the first call
  uint64_t swap_at(uint32_t orbit);
  uint32_t next_orbit() const;
  uint64_t next_phase0() const;    // first cycle 0 of a crossing from cycle_ on, once locked
  uint64_t next_boundary() const;  // first orbit boundary from cycle_ on by BX wrap, once locked
  uint64_t next_shadow_scrub(uint32_t orbit, uint32_t first, uint32_t last, uint64_t lead, bool inner) const;
  void wait_swap(uint64_t limit = kSwapLimit);
  void wait_activation(uint64_t limit = kSwapLimit);
  void read_control();
  void add_bank_tests(std::map<std::string, void (Bench::*)()>& tests);
  void test_bank();

  // spy scenarios and checks (spy_tests.cpp)
  void add_spy_tests(std::map<std::string, void (Bench::*)()>& tests);
  void spy_cycle(const AxiManagerOut& manager, const AxiManagerIn& memory, bool trig_valid,
                 const std::array<uint8_t, 16>& word);
  void spy_reset_mirror();
  void spy_finish();
  void spy_expect_read(AxilRead& read, uint64_t cycle, const RegInfo& info);
  void spy_events();
  etn::SpyRegs spy_regs();
  void spy_program(const etn::SpyRegs& regs);
  void spy_control(const etn::SpyRegs& regs);
  void spy_run_to(int64_t target);
  void spy_poll();
  void spy_wait_line(uint32_t line);
  void spy_drain();
  void spy_report();
  void test_spy();
  void test_spy_irq();

  // playback scenarios and checks (play_tests.cpp)
  void add_play_tests(std::map<std::string, void (Bench::*)()>& tests);
  void play_cycle(const AxiManagerOut& manager, const AxiManagerIn& memory, etn::CycleIn& in);
  void play_reset_mirror();
  void play_finish();

  Options options_;
  etn::Params params_;
  BuildShape shape_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vetn_top> top_;
  etn::RefModel model_;
  AxiMem mem_;
  AxilMaster axil_;
  EventFile events_;
  StreamDriver stream_;
  Checker checker_;
  std::mt19937_64 rng_;
  uint64_t pick(uint64_t range) { return range ? rng_() % range : 0; }
  bool chance(uint64_t percent) { return rng_() % 100 < percent; }

  std::vector<uint8_t> image_;
  std::vector<uint8_t> second_image_;
  std::vector<uint8_t> partner_image_;  // same trees as image_, other leaves and constants

  uint64_t cycle_ = 0;
  uint64_t max_cycles_ = 0;
  uint64_t failures_ = 0;
  bool rst_n_ = false;
  bool rst_n_before_ = false;
  bool irq_before_ = false;
  bool irq_ = false;
  bool stop_at_limit_ = true;

  // register mirror
  std::map<uint32_t, uint32_t> rw_;
  std::deque<AxilWrite> delayed_;  // accepted, not yet in effect
  std::vector<AxilWrite> acting_;  // writes whose write cycle this is
  std::deque<bool> markers_;       // orbit pin up to its marker cycle
  ControlIrq control_irq_;
  std::array<bool, 4> prescale_write_{};
  ErrorHistory errors_;
  uint64_t counter_reads_exact_ = 0;
  uint64_t counter_reads_edge_ = 0;
  uint64_t counter_reads_masked_ = 0;
  uint64_t irq_error_reads_ = 0;
  uint64_t irq_error_edge_ = 0;
  RateMirror rate_;
  uint64_t rate_compared_ = 0;
  uint64_t rate_write_on_release_ = 0;

  // load tracking
  bool load_running_ = false;
  bool expect_commit_ = false;
  int expected_cause_ = ETN_CAUSE_NONE;
  bool crc_known_ = true;
  uint32_t crc_ = 0;
  uint64_t load_cycle_ = 0;
  uint64_t commit_cycle_ = 0;
  uint64_t load_limit_ = kLoadLimit;
  bool committed_ = false;
  LoadSpec pending_;
  std::vector<uint8_t> pending_bytes_;
  uint64_t abort_cycle_ = 0;
  bool aborted_ = false;
  bool load_beside_play_ = false;
  uint64_t load_start_ = 0;
  int64_t write_lag_ = -1;

  // hooks
  std::function<void(const AxilWrite&, uint64_t)> after_accept_;
  std::function<void()> after_cycle_;  // after every cycle, with cycle_ already advanced

  // interrupt pin checks and service
  bool irq_check_ = false;
  bool irq_service_ = false;
  uint64_t irq_checked_ = 0;
  uint64_t irq_unsure_ = 0;
  uint64_t irq_high_ = 0;
  uint64_t irq_expected_high_ = 0;
  uint64_t irq_faults_ = 0;
  uint64_t irq_next_ = 0;
  ReadHandle irq_read_;
  std::array<uint64_t, 13> irq_cleared_{};
  std::array<uint64_t, 13> irq_seen_{};

  // spy state
  struct SpyWindow {
    uint64_t from;
    uint64_t to;
  };
  struct SpyChange {
    uint64_t from;
    uint64_t to;
    uint32_t value;
  };
  struct SpySpan {
    uint64_t open_from;
    uint64_t open_to;
    uint64_t finish_from = 0;
    uint64_t finish_to = 0;
    bool finished = false;
  };
  etn::SpyModel spy_{ETN_FEATURES / 8, [this](uint64_t cycle, const std::string& text) { fail(cycle, text); }};
  bool spy_locked_ = false;
  uint64_t spy_lock_cycle_ = 0;
  std::array<bool, 2> spy_sources_{};
  std::array<std::vector<SpyWindow>, 3> spy_irq_events_;
  std::array<std::vector<uint64_t>, 3> spy_irq_clears_;
  std::vector<SpyWindow> spy_skips_;
  std::vector<uint64_t> spy_skip_clears_;
  uint32_t spy_frame_value_ = 0;
  std::deque<SpyChange> spy_frame_changes_;
  std::deque<SpySpan> spy_spans_;
  uint64_t spy_reads_ = 0;
  uint64_t spy_reads_unsettled_ = 0;
  uint64_t spy_irq_seen_ = 0;
  bool spy_poll_on_ = false;
  bool spy_poll_clears_ = true;
  ReadHandle spy_last_read_;

  // playback state
  struct PlayFlag {
    int value = 0;  // in force after the last commit, -1 where a clear met a raise window
    uint64_t unsure_through = 0;
    uint64_t raise_until = 0;
    bool set_due = false;
    uint64_t set_cycle = 0;
    bool clear_due = false;
    void set_at(uint64_t cycle);
    void raise(uint64_t cycle, uint64_t within);
    void clear() { clear_due = true; }
    void commit(uint64_t cycle);
    void unknown() { value = -1; }
    bool known(uint64_t cycle) const { return value >= 0 && cycle > unsure_through; }
  };
  struct PlaySetup {
    uint32_t base = 0;
    uint32_t stride = 0;
    uint32_t lines = 1;
    uint32_t frames = 1;
    uint32_t park = 0;
    bool park_mode = false;
    int zero_every = 0;  // every n-th line of a store holds zero features
    uint64_t seed = 0;
  };
  void play_expect_read(AxilRead& read, uint64_t cycle);
  void play_fix_reads();
  void play_store(const PlaySetup& setup);
  void play_enable(const PlaySetup& setup);
  void play_disable();
  void play_run(int64_t target);
  void play_until(const std::function<bool()>& done, int64_t crossings, const std::string& what);
  void play_require(bool ok, const std::string& text);
  void play_note(const std::string& name);
  PlaySetup play_contig_setup(uint32_t base, uint32_t lines, uint32_t frames) const;
  PlaySetup play_strided_setup(uint32_t base, uint32_t stride, uint32_t lines, uint32_t frames) const;
  void test_play_contig();
  void test_play_strided();
  void test_play_toggle();
  void test_play_rerr();
  void test_play_park();
  void test_play_invalid();
  void test_play_load();
  void test_play_reset();
  void test_play_irq();
  void test_play_taken();

  std::unique_ptr<etn::PlayModel> play_;
  std::vector<AxilRead*> play_reads_;
  PlayFlag play_start_flag_;
  PlayFlag play_done_flag_;
  PlayFlag play_err_flag_;
  uint32_t play_frame_ = 0;
  uint64_t play_frame_unsure_ = 0;
  bool play_src_start_ = false;
  bool play_busy_start_ = false;
  uint64_t play_src_change_ = 0;
  uint64_t play_busy_change_ = 0;
  bool play_missed_ = false;
  uint64_t play_miss_cycle_ = 0;
  bool play_count_unsure_ = false;
  uint64_t play_zero_lines_ = 0;
  uint64_t play_shared_cycles_ = 0;
  uint64_t play_reads_in_load_ = 0;
  uint64_t play_between_ = 0;
  uint64_t play_between_max_ = 0;

  // loader reads that may go, against the bound of 15 playback reads
  struct BoundRead {
    uint64_t ar = 0;
    uint64_t last = UINT64_MAX;  // cycle of its RLAST beat
  };
  void bound_cycle(const AxiManagerOut& manager, const AxiManagerIn& memory);
  int bound_hold(uint64_t cycle, uint64_t cut_rows) const;
  uint64_t bound_word(uint32_t addr) const;
  uint64_t bound_load_ = UINT64_MAX;
  std::deque<BoundRead> bound_reads_;
  std::vector<uint64_t> bound_written_;  // cut rows in arrival order, cycle by which each is surely written
  uint64_t bound_cut_issued_ = 0;      // cut rows in the loader reads issued
  std::vector<uint64_t> bound_play_;   // playback AR cycles since the last loader AR
  uint64_t bound_max_ = 0;             // playback reads while one loader read may go
  uint64_t bound_waits_ = 0;           // loader reads with a playback read while they may go
  uint64_t bound_room_held_ = 0;       // playback reads while the cut queue holds the loader read
  uint64_t bound_place_held_ = 0;      // playback reads while 2 loader reads hold their places
  int play_held_max_ = 0;
  uint64_t play_reads_exact_ = 0;
  uint64_t play_reads_unsure_ = 0;
  uint64_t play_enable_cycle_ = 0;
  int play_loader_max_ = 0;  // loader reads outstanding after an AR beside playback

  // parity scrubbing (parity_tests.cpp). flip_node() inverts one bit of a
  // node word in the RAM and in the model between two cycles.
  void add_parity_tests(std::map<std::string, void (Bench::*)()>& tests);
  void test_parity();
  void flip_node(int bank, int engine, int level, int row, int bit);
  uint32_t inject_value_ = 0;             // PARITY_INJECT as the last LOAD that took it saw it
  uint64_t inject_cycle_ = UINT64_MAX;   // write cycle of that LOAD

  // runs for coverage holes (cover_tests.cpp)
  void add_cover_tests(std::map<std::string, void (Bench::*)()>& tests);
  void test_cover();

  // error counters past saturation (saturate_tests.cpp)
  void add_saturate_tests(std::map<std::string, void (Bench::*)()>& tests);
  void test_saturate();

  // parity edge cases (parity_edge_tests.cpp)
  void add_parity_edge_tests(std::map<std::string, void (Bench::*)()>& tests);
  void test_parity_edge();

  // parity registers at reset and at one-cycle edges (parity_cycle_tests.cpp)
  void add_parity_cycle_tests(std::map<std::string, void (Bench::*)()>& tests);
  void test_parity_cycle();

  // mixed scenarios (mix_tests.cpp)
  void add_mix_tests(std::map<std::string, void (Bench::*)()>& tests);
  void mix_begin();
  void mix_poll();
  void mix_tick();
  void mix_run(int64_t target);
  void mix_until(const std::function<bool()>& done, int64_t crossings, const std::string& what);
  void mix_write(uint32_t addr, uint32_t data);
  void mix_load(const LoadSpec& spec, bool abort);
  void mix_play_off();
  void mix_spy_off();
  void test_play_spy();
  void test_all_at_once();
  void test_long_random();

  // counters across a reset (mix_tests.cpp)
  void count_traffic(const LoadSpec& spec, uint32_t play_base, bool prescale);
  void count_errors(int64_t first);
  std::vector<ReadHandle> read_counters(bool required);
  void test_reset_counters();

  bool mix_poll_on_ = false;
  size_t mix_next_reg_ = 0;
  uint64_t mix_next_access_ = 0;
  uint64_t mix_reg_reads_ = 0;
  uint64_t mix_reg_writes_ = 0;
  bool mix_record_ = false;
  uint64_t mix_taken_ = 0;
  std::map<uint64_t, std::array<uint8_t, 16>> mix_words_;  // model word of each crossing
  std::map<uint64_t, uint64_t> mix_lines_;                 // playback line of each crossing
};

}  // namespace etna_tb

#endif  // BENCH_H
