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
constexpr int kCauseSwap   = 9;

// swap causes
constexpr int kSwapNone      = 0;
constexpr int kSwapDone      = 1;
constexpr int kSwapNoShadow  = 2;
constexpr int kSwapLoadBusy  = 3;
constexpr int kSwapActivating = 4;
constexpr int kSwapUnlocked  = 5;
constexpr int kSwapWithLoad  = 6;
constexpr int kSwapPending   = 7;
constexpr int kSwapTarget    = 8;
constexpr int kSwapAbort     = 9;

// CTRL commands, STATUS bits and interrupt bits kept by the model
constexpr uint32_t kCommandLoad  = 1u << 1;
constexpr uint32_t kCommandAbort = 1u << 2;
constexpr uint32_t kCommandSwap  = 1u << 3;

constexpr uint32_t kStatModelOk   = 1u << 0;
constexpr uint32_t kStatBusy      = 1u << 1;
constexpr uint32_t kStatDrain     = 1u << 2;
constexpr uint32_t kStatLoadWait  = 1u << 3;
constexpr uint32_t kStatCause     = 0xFu << 4;
constexpr uint32_t kStatLocked    = 1u << 8;
constexpr uint32_t kStatActive    = 1u << 12;
constexpr uint32_t kStatValid0    = 1u << 13;
constexpr uint32_t kStatValid1    = 1u << 14;
constexpr uint32_t kStatSwapPend  = 1u << 15;
constexpr uint32_t kStatSwapCause = 0xFu << 16;
constexpr uint32_t kStatPerr0     = 1u << 20;
constexpr uint32_t kStatPerr1     = 1u << 21;

constexpr uint32_t kIrqLoadDone = 1u << 0;
constexpr uint32_t kIrqLoadErr  = 1u << 1;
constexpr uint32_t kIrqSwapDone = 1u << 10;
constexpr uint32_t kIrqSwapErr  = 1u << 11;
constexpr uint32_t kIrqPerr     = 1u << 12;

constexpr uint32_t kVersionValue = 0x00010002u;

// SCRUB and PARITY_INJECT fields
constexpr uint32_t kScrubEnable  = 1u << 31;
constexpr int      kScrubFirst   = 0;   // 12 bits
constexpr int      kScrubLast    = 16;  // 12 bits
constexpr uint32_t kInjectArm    = 1u << 31;
constexpr int      kInjectWord   = 0;   // 16 bits
constexpr int      kInjectLanes  = 16;  // 8 bits
constexpr int      kNodeBits     = 14;  // node word with its parity bit
constexpr int      kNodeParity   = 13;

// event status
constexpr int kStatusValid    = 0;
constexpr int kStatusShort    = 1;
constexpr int kStatusLong     = 2;
constexpr int kStatusLate     = 3;
constexpr int kStatusMissing  = 4;
constexpr int kStatusPlayMiss = 5;
constexpr int kStatusScrub    = 6;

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
constexpr int kFieldBank     = 115;
constexpr int kFieldPerr     = 116;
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
// write-only command bits (CTRL.LOAD, ABORT, SWAP), and action marks an effect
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
// MODEL_BASE, MODEL_LEN, MODEL_LINE and MODEL_STRIDE
struct LoadRegs {
  uint32_t base = 0;
  uint32_t length = 0;
  uint32_t line = 4096;
  uint32_t stride = 4096;
  bool operator==(const LoadRegs& other) const {
    return base == other.base && length == other.length && line == other.line && stride == other.stride;
  }
};

// Register writes and the orbit marker are given in the cycle they act in,
// after the input registers of the block. A write acts in its write cycle,
// the cycle after its AW and W handshakes, and a marker in its marker cycle,
// the cycle after the pin, so orbit is the pin of the cycle before. The
// stream pins are taken as they arrive.
//
// Register fields hold the value during the cycle, before a write in it
// takes effect. A PRESCALEc write in the cycle sets prescale_write[c] while
// prescale[c] still holds the old value, and the new value is given from the
// next cycle on. command holds the CTRL command bits that act in the cycle,
// after the strobe rule. The loader fields describe a read beat of ARID 0
// accepted at the AXI4 pins. The playback fields are read at cycle 0 of a
// crossing only. A crossing with play set ignores the stream for its whole
// window.
//
// scrub and parity_inject are the SCRUB and PARITY_INJECT registers during
// the cycle. SCRUB is used at cycle 0 of each crossing. PARITY_INJECT is taken
// by a LOAD in this cycle that is neither ignored nor refused, and the model
// reports that through inject_taken(), after which the testbench clears ARM
// in its copy at the end of the cycle. irq_clear holds the IRQ_STATUS bits
// that a W1C write in this cycle clears (after the strobe rule), which the
// model needs for the PERR_INFO capture.
struct CycleIn {
  bool rst_n = false;
  bool orbit = false;
  bool tvalid = false;
  std::array<uint8_t, 16> tdata{};
  bool tuser = false;
  bool tlast = false;

  // register state during this cycle, as mirrored by the testbench
  bool run = false;
  uint32_t orbit_len = 3564;
  std::array<uint32_t, 4> prescale{{1, 1, 1, 1}};
  std::array<bool, 4> prescale_write{};  // a PRESCALE write in this cycle
  uint32_t swap_orbit = 0;
  LoadRegs load_regs;
  uint32_t command = 0;  // kCommandLoad, kCommandAbort, kCommandSwap
  uint32_t scrub = 0;          // SCRUB: FIRST, LAST, EN
  uint32_t parity_inject = 0;  // PARITY_INJECT: WORD, LANES, ARM
  uint32_t irq_clear = 0;      // IRQ_STATUS bits a W1C write clears in this cycle

  // loader read beat at the pins
  bool load_beat = false;
  uint32_t load_word = 0;  // image word, byte offset / 16
  uint32_t load_resp = 0;  // RRESP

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
  int bank = 0;                // model bank of the crossing (BANK)
  bool model_defined = false;  // its bank was valid in cycle 0 (MODEL)
  std::array<int16_t, kMaxFeatures> features{};  // features as evaluated, zero past FEATURES
  bool scrub = false;          // scrub crossing (STATUS SCRUB, features zero)
  uint32_t step = 0;           // its step, 0 for other crossings
  uint8_t perr = 0;            // PERR field, also in word
  // A node word of its bank was flipped between its cycle 0 and its cycle
  // T_SCORE. The model evaluates it with the flip made, while the RTL may
  // have read the word before it, so SCORE, CLASS, TRIG and PERR of this word
  // (and the later prescale counts, ERR_PARITY and capture) are open.
  bool parity_unsure = false;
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
  uint32_t parity_failures = 0;  // ERR_PARITY, counted at cycle T_SCORE of the crossing
};

// Bank and load control as it stands after the last step(), which is what a
// register read accepted in the next cycle returns. Bits outside known are
// not fixed by the specification at this point, such as BUSY and DRAIN while
// a failed load drains reads of unknown length, or CAUSE during a load.
struct Control {
  uint32_t status = 0;  // MODEL_OK to SWAP_CAUSE, PERR0, PERR1
  uint32_t known = 0;
  uint32_t irq_set = 0;     // LOAD_DONE, LOAD_ERR, SWAP_DONE, SWAP_ERR, PERR set at the end of the last cycle
  uint32_t irq_unsure = 0;  // bits that may be set at a cycle the model does not know
};

// Cycles of the last events of each kind since reset, UINT64_MAX for none
struct Milestones {
  uint64_t load_accept = UINT64_MAX;  // write cycle w of the last LOAD taken
  uint64_t load_start = UINT64_MAX;   // its start cycle s, reads from s + 1
  uint64_t commit = UINT64_MAX;       // commit, at the end of this cycle (t + 2)
  uint64_t activation = UINT64_MAX;   // activation cycle a
  uint64_t swap_accept = UINT64_MAX;  // SWAP made pending
  uint64_t boundary = UINT64_MAX;     // orbit boundary that took or cancelled a swap
  uint64_t refusal = UINT64_MAX;      // SWAP refused
  uint64_t cancel = UINT64_MAX;       // swap cancelled by ABORT
  uint64_t load_end = UINT64_MAX;     // last cycle with BUSY set, when known
};

// Parity and scrub state after the last step(), as a register read accepted
// in the next cycle returns it
struct ParityState {
  uint32_t scrub_step = 0;   // SCRUB_STEP
  uint32_t scrub_pass = 0;   // SCRUB_PASS
  uint32_t perr_info = 0;    // PERR_INFO
  uint32_t perr_orbit = 0;   // PERR_ORBIT
  bool irq = false;          // PERR bit of IRQ_STATUS, with the W1C writes of CycleIn::irq_clear
  std::array<bool, 2> sticky{};  // STATUS.PERR0, PERR1
  bool alternation = false;  // bit of section 13.4, 1 takes S next
  uint64_t last_failure = UINT64_MAX;  // decision cycle d of the last parity failure
  uint64_t last_pass = UINT64_MAX;     // cycle T_SCORE + 1 of the last pass counted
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

  // Parse and check an image as the loader would, and keep it as the image
  // of the next LOAD. Returns the load cause code of the specification. The
  // image is the byte sequence the lines join into. It must hold MODEL_LEN
  // bytes unless the header word already fails, otherwise
  // std::invalid_argument is thrown. A LOAD whose registers differ from regs
  // throws std::logic_error in step(). The tables of an image with cause OK
  // are given to scores() at once and reach a bank only at a commit.
  int load_image(const std::vector<uint8_t>& image, uint32_t model_len);
  int load_image(const std::vector<uint8_t>& image, const LoadRegs& regs);

  // Advance one cycle. Expected words become available through pop().
  // Throws std::logic_error on a command whose outcome depends on the end of
  // a failed load while that end is not known (see loader_idle()).
  void step(const CycleIn& in);

  // A failed or aborted load that drains reads ends at a cycle the
  // specification leaves open. The testbench calls this once STATUS has read
  // BUSY clear, and the model takes the load as ended from then on.
  void loader_idle();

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

  // Bank and load control after the last cycle stepped
  Control control() const;
  int active_bank() const;
  bool bank_valid(int bank) const;
  bool swap_pending() const;
  uint32_t swap_orbit() const;    // orbit taken by the pending swap
  int swap_cause() const;
  bool activating() const;        // a commit waits for its activation
  bool load_running() const;      // BUSY set, or a drain whose end is not known
  bool load_end_known() const;
  int load_target() const;        // bank of the last LOAD taken, -1 before any
  int load_cause() const;         // cause of the last load, known or not
  bool load_taken() const;        // the last cycle took a LOAD
  bool abort_acted() const;       // the last cycle's ABORT ended a load or cancelled a swap
  const Milestones& milestones() const;

  // Parity and scrubbing after the last cycle stepped
  ParityState parity() const;
  bool inject_taken() const;      // the last cycle's LOAD took PARITY_INJECT
  bool scrub_taken() const;       // the last cycle was cycle 0 of a scrub crossing
  int scrub_bank() const;         // its bank, -1 when it was not one

  // Node words of a bank, 14 bits with the parity bit in bit 13, at engine,
  // level and row r = slot * 2^level + node as in the image. flip_node()
  // inverts one bit (0 to 13) in the model's copy, as the testbench does in
  // the RAM between two cycles. It applies to every crossing decided after
  // it, and a crossing of that bank in flight is marked parity_unsure. A
  // flip of the bank that a running load writes throws std::logic_error,
  // because the commit replaces the whole table. Out of range arguments
  // throw std::out_of_range.
  uint16_t read_node(int bank, int engine, int level, int row) const;
  void flip_node(int bank, int engine, int level, int row, int bit);
  bool bank_in_flight(int bank) const;  // a crossing of the bank is between its cycle 0 and T_SCORE

  // Direct evaluation of one event, for tools, on the tables of the last
  // image load_image() accepted or on those of a bank. The vector must hold
  // FEATURES values, otherwise std::invalid_argument is thrown. Classes at or
  // above CLASSES report 0.
  std::array<int32_t, 4> scores(const std::vector<int16_t>& features) const;
  std::array<int32_t, 4> scores(const std::vector<int16_t>& features, int bank) const;
  uint8_t class_bits(const std::array<int32_t, 4>& scores) const;
  uint8_t class_bits(const std::array<int32_t, 4>& scores, int bank) const;

  // The same on the tables of a bank as they stand, with the PERR classes of
  // the reads (before the MODEL rule), and the forced path of a scrub
  // crossing of that step
  std::array<int32_t, 4> scores(const std::vector<int16_t>& features, int bank, uint8_t* perr) const;
  std::array<int32_t, 4> scrub_scores(int bank, uint32_t step, uint8_t* perr) const;

 private:
  struct Impl;
  Impl* impl_;
};

}  // namespace etn

#endif  // ETN_REF_MODEL_H
