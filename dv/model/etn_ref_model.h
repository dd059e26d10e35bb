// =============================================================================
// etn_ref_model.h : transaction-level reference model of Etna-BDT
// =============================================================================

#ifndef ETN_REF_MODEL_H
#define ETN_REF_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace etn {

// ---------------------------------------------------------------------------
// Build parameters
// ---------------------------------------------------------------------------
struct Params {
  int features = 64;
  int engines = 16;
  int depth = 6;
  int classes = 4;
};

// ---------------------------------------------------------------------------
// Fixed values
// ---------------------------------------------------------------------------
constexpr int kSlots       = 10;
constexpr int kPhases      = 10;
constexpr int kRelease     = 90;
constexpr int kCuts        = 127;
constexpr int kMaxFeatures = 64;
constexpr int kMaxClasses  = 4;

// load causes
constexpr int kCauseNone   = 0;
constexpr int kCauseOk     = 1;
constexpr int kCauseSlverr = 2;
constexpr int kCauseDecerr = 3;
constexpr int kCauseCrc    = 4;
constexpr int kCauseHeader = 5;
constexpr int kCauseLength = 6;
constexpr int kCauseAbort  = 7;
constexpr int kCauseParam  = 8;

// event status
constexpr int kStatusValid    = 0;
constexpr int kStatusShort    = 1;
constexpr int kStatusLong     = 2;
constexpr int kStatusLate     = 3;
constexpr int kStatusMissing  = 4;
constexpr int kStatusPlayMiss = 5;

// trigger word fields
constexpr int kFieldScore    = 0;
constexpr int kFieldClass    = 72;
constexpr int kFieldTrig     = 76;
constexpr int kFieldBx       = 80;
constexpr int kFieldOrbit    = 92;
constexpr int kFieldStatus   = 108;
constexpr int kFieldPlay     = 111;
constexpr int kFieldRun      = 112;
constexpr int kFieldModel    = 113;
constexpr int kFieldOrbitErr = 114;
constexpr int kFieldSeq      = 120;

// DEPTH + ceil(log2 ENGINES) + 41
int t_score(const Params& params);

// Words of the model image at this build
int image_words(const Params& params);

// zlib crc32 of a whole buffer
uint32_t crc32(const uint8_t* data, std::size_t size);

// ---------------------------------------------------------------------------
// Register writes under byte strobes
// ---------------------------------------------------------------------------
// A register is described by its kind and bits. fields are the RW field bits
// of a ReadWrite register or the bits of a W1c register, commands the
// write-only command bits (CTRL.LOAD, CTRL.ABORT), and action marks an effect
// that does not depend on WDATA (PRESCALEc count reset, RATE_WINDOW restart).
// An RC counter is cleared by every write, whatever its strobes.
enum class RegKind { ReadOnly, ReadWrite, W1c, Clear };

struct RegBits {
  RegKind kind = RegKind::ReadOnly;
  uint32_t fields = 0;
  uint32_t commands = 0;
  bool action = false;
};

struct RegWrite {
  uint32_t value = 0;    // register value after the write
  uint32_t command = 0;  // command bits written 1 on a lane with its strobe high
  uint32_t cleared = 0;  // W1C bits written 1 on a lane with its strobe high
  bool action = false;   // counter cleared, prescale count reset or window restarted
};

uint32_t strobe_lanes(uint32_t strb);  // WSTRB bit b to WDATA bits 8b+7..8b
RegWrite write_register(const RegBits& reg, uint32_t old, uint32_t data, uint32_t strb);

// ---------------------------------------------------------------------------
// One clock cycle at the block's pins and in its registers
// ---------------------------------------------------------------------------
// Register fields hold the value during the cycle, before a write accepted in
// the same cycle takes effect. A PRESCALEc write accepted in the cycle sets
// prescale_write[c] while prescale[c] still holds the old value, and the new
// value is given from the next cycle on. model_ok is STATUS.MODEL_OK as the
// block holds it in the cycle, so the load timing comes from the testbench.
// The playback fields are read at cycle 0 of a crossing only. A crossing with
// play set ignores the stream for its whole window.
struct CycleIn {
  bool rst_n = false;
  bool orbit = false;
  bool tvalid = false;
  std::array<uint8_t, 16> tdata{};
  bool tuser = false;
  bool tlast = false;

  // register state during this cycle, as mirrored by the testbench
  bool run = false;
  bool model_ok = false;
  uint32_t orbit_len = 3564;
  std::array<uint32_t, 4> prescale{{1, 1, 1, 1}};
  std::array<bool, 4> prescale_write{};  // a PRESCALE write accepted this cycle

  // playback, at cycle 0 of a crossing
  bool play = false;        // the crossing takes a playback line
  bool play_ready = false;  // its line is buffered and not an error line
  std::array<int16_t, kMaxFeatures> play_features{};  // the line, zero past FEATURES
};

struct Word {
  std::array<uint8_t, 16> bytes{};  // bit j of the word in byte j / 8
  uint64_t field(int lsb, int width) const;  // width 1 to 64
  void set_field(int lsb, int width, uint64_t value);
};

// Expected trigger word with the cycle it must appear in. Cycles are indexed by
// the number of step() calls made before the one that carries the cycle, so
// the first step() after construction is cycle 0 and a reset does not restart
// the count.
struct Expected {
  uint64_t cycle = 0;  // count of step() calls before the one it appears in
  uint64_t seq = 0;    // crossing number since lock, 0 at the lock crossing
  Word word;
  bool model_defined = false;  // scores and class bits defined (MODEL bit)
  std::array<int16_t, kMaxFeatures> features{};  // features as evaluated, zero past FEATURES
};

// Totals since the last reset, neither cleared by register writes nor
// saturated. The ERR_* registers saturate at 65535 and clear on a write, so
// the testbench compares min(total - total at its last clear, 65535). The
// model counts in the cycle in which each error is decided, and missing and
// late events in phase 9, so a read two or more cycles later includes it.
struct Counters {
  uint32_t short_events = 0;
  uint32_t long_events = 0;
  uint32_t late_events = 0;
  uint32_t missing_events = 0;
  uint32_t extra_events = 0;
  uint32_t stray_beats = 0;
  uint32_t orbit_errors = 0;
  uint32_t play_missed = 0;  // ERR_PLAY
};

// MODEL_BASE, MODEL_LEN, MODEL_LINE and MODEL_STRIDE as latched at the start
struct LoadRegs {
  uint32_t base = 0;
  uint32_t length = 0;
  uint32_t line = 4096;
  uint32_t stride = 4096;
};

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
class RefModel {
 public:
  explicit RefModel(const Params& params);  // throws on a build out of range
  ~RefModel();
  RefModel(const RefModel&) = delete;
  RefModel& operator=(const RefModel&) = delete;

  // Parse and check an image as the loader would; on success the tables are
  // replaced. Returns the load cause code of the specification. The image is
  // the byte sequence the lines join into. It must hold MODEL_LEN bytes unless
  // the header word already fails, otherwise std::invalid_argument is thrown.
  // Call it before the step() of the cycle T_SCORE cycles after model_ok
  // rises at the commit. A crossing takes its scores from the tables in its
  // decision cycle, and no crossing with MODEL set decides earlier.
  int load_image(const std::vector<uint8_t>& image, uint32_t model_len);
  int load_image(const std::vector<uint8_t>& image, const LoadRegs& regs);

  // Advance one cycle. Expected words become available through pop().
  void step(const CycleIn& in);

  // Expected words in release order. A word is queued by the step() of its own
  // release cycle and never earlier, because a reset up to that cycle still
  // cancels it. After step() of cycle i, trig_valid must be high exactly when
  // the front word has cycle i.
  bool has_expected() const;
  Expected pop_expected();

  const Counters& counters() const;
  bool locked() const;

  uint64_t cycle() const;         // step() calls so far
  int phase() const;              // phase of the last cycle stepped
  uint32_t bx() const;            // BX of the last cycle stepped
  uint32_t orbit_count() const;   // full orbit count of the last cycle stepped

  // Direct evaluation of one event on the loaded tables, for tools. The vector
  // must hold FEATURES values, otherwise std::invalid_argument is thrown.
  // Classes at or above CLASSES report 0.
  std::array<int32_t, 4> scores(const std::vector<int16_t>& features) const;
  uint8_t class_bits(const std::array<int32_t, 4>& scores) const;

 private:
  struct Impl;
  Impl* impl_;
};

}  // namespace etn

#endif  // ETN_REF_MODEL_H
