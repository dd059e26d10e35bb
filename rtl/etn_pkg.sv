// =============================================================================
// etn_pkg.sv : Etna-BDT shared widths, fields and offsets
// =============================================================================

package etn_pkg;

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int XING_CYCLES = 10;  // core cycles per bunch crossing
  localparam int SLOTS = XING_CYCLES;  // trees per engine per crossing
  localparam int LANES = 8;  // binning lanes, features per beat
  localparam int FEAT_W = 16;
  localparam int BIN_W = 7;
  localparam int CUT_W = 16;
  localparam int CUT_STEPS = 7;
  localparam int FIDX_W = 6;
  localparam int NODE_W = FIDX_W + BIN_W;
  localparam int NODE_RAM_W = NODE_W + 1;  // node word with its even-parity bit
  localparam int NODE_PARITY = NODE_W;  // parity bit of the node word
  localparam int LEAF_W = 16;
  localparam int SCORE_W = 18;
  localparam int MAX_CLASSES = 4;
  localparam int CLASS_W = 2;
  localparam int MAX_FEATURES = 64;
  localparam int MAX_ENGINES = 16;
  localparam int MAX_DEPTH = 8;
  localparam int WORD_W = 128;
  localparam int BEAT_W = 3;
  localparam int SLOT_W = 4;
  localparam int PHASE_W = 4;
  localparam int TAG_W = 8;
  localparam int BANK_W = 2;
  localparam int AGE_W = 4;
  localparam int BX_W = 12;
  localparam int ORBIT_W = 32;
  localparam int PRESCALE_W = 16;
  localparam int ERRCNT_W = 16;
  localparam int ENGINE_GROUP = 8;  // engines per image row
  localparam int MODEL_BANKS = 2;
  localparam int CUT_QUEUE_ROWS = 32;  // cut rows waiting for a free step RAM cycle
  localparam int REGFILE_WORDS = 128;  // deepest 1R1W macro

  // ---------------------------------------------------------------------------
  // Defaults
  // ---------------------------------------------------------------------------
  localparam int DEF_FEATURES = 64;
  localparam int DEF_ENGINES = 16;
  localparam int DEF_DEPTH = 6;
  localparam int DEF_CLASSES = 4;
  localparam int DEF_ORBIT_LEN = 3564;

  // ---------------------------------------------------------------------------
  // Event path schedule, cycles after phase 0 of crossing n
  // ---------------------------------------------------------------------------
  localparam int T_META = 11;  // meta_if valid
  localparam int T_FEAT = 12;  // feat_if beat k valid at T_FEAT + k
  localparam int T_BIN = 19;  // bins of beat k readable in the bank at T_BIN + k
  localparam int T_E0 = 30;  // level 0 compare of slot 0
  localparam int T_RELEASE = 90;  // trigger word of crossing n at the pins
  localparam int SEQ_WORDS = 6;

  function automatic int add_stages(input int engines);
    return $clog2(engines);
  endfunction

  // leaf_if slot s valid at t_leaf + s
  function automatic int t_leaf(input int depth);
    return T_E0 + depth + 1;
  endfunction

  // score_if valid, and the decision cycle
  function automatic int t_score(input int depth, input int engines);
    return t_leaf(depth) + SLOTS + add_stages(engines);
  endfunction

  // word_if valid at the sequencer input
  function automatic int t_word(input int depth, input int engines);
    return t_score(depth, engines) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Event status
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    EV_VALID     = 3'd0,
    EV_SHORT     = 3'd1,
    EV_LONG      = 3'd2,
    EV_LATE      = 3'd3,
    EV_MISSING   = 3'd4,
    EV_PLAY_MISS = 3'd5,
    EV_SCRUB     = 3'd6
  } ev_status_e;

  typedef struct packed {
    logic [15:0]          orbit;
    logic [BX_W-1:0]      bx;
    ev_status_e           status;
    logic                 run;
    logic                 orbit_err;
    logic                 playback;
    logic                 model_bank;
    logic                 model_valid;
    logic                 scrub;
    logic [MAX_DEPTH-1:0] step;
  } xing_meta_t;

  // ---------------------------------------------------------------------------
  // Trigger word fields
  // ---------------------------------------------------------------------------
  localparam int WF_SCORE = 0;  // class c at WF_SCORE + SCORE_W * c
  localparam int WF_CLASS = 72;
  localparam int WF_TRIG = 76;
  localparam int WF_BX = 80;
  localparam int WF_ORBIT = 92;
  localparam int WF_STATUS = 108;
  localparam int WF_PLAYBACK = 111;
  localparam int WF_RUN = 112;
  localparam int WF_MODEL = 113;
  localparam int WF_ORBITERR = 114;
  localparam int WF_BANK = 115;
  localparam int WF_PERR = 116;  // class c at WF_PERR + c
  localparam int WF_SEQ = 120;

  // ---------------------------------------------------------------------------
  // Model image
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IMG_MAGIC = 32'h414E_5445;  // "ETNA" in memory order
  localparam logic [7:0] IMG_VERSION = 8'd1;

  localparam int HDR_MAGIC = 0;
  localparam int HDR_VERSION = 32;
  localparam int HDR_FEATURES = 40;
  localparam int HDR_ENGINES = 48;
  localparam int HDR_DEPTH = 56;
  localparam int HDR_CLASSES = 60;
  localparam int HDR_TREES = 64;
  localparam int HDR_LENGTH = 80;

  localparam int CONST_BASE = 0;  // word 1, class c at SCORE_W * c
  localparam int CONST_THRESH = 0;  // word 2, class c at SCORE_W * c
  localparam int CONST_MAP = 72;  // word 2, slot s at CONST_MAP + CLASS_W * s

  typedef enum logic [2:0] {
    SEC_HEADER = 3'd0,
    SEC_CONST0 = 3'd1,
    SEC_CONST1 = 3'd2,
    SEC_CUT    = 3'd3,
    SEC_NODE   = 3'd4,
    SEC_LEAF   = 3'd5,
    SEC_TRAIL  = 3'd6
  } img_section_e;

  localparam int ROW_W = 12;

  function automatic int beats_of(input int features);
    return features / LANES;
  endfunction

  function automatic int groups_of(input int engines);
    return (engines + ENGINE_GROUP - 1) / ENGINE_GROUP;
  endfunction

  function automatic int cut_words(input int features);
    return beats_of(features) * ((1 << CUT_STEPS) - 1);
  endfunction

  function automatic int node_words(input int engines, input int depth);
    return groups_of(engines) * SLOTS * ((1 << depth) - 1);
  endfunction

  function automatic int leaf_words(input int engines, input int depth);
    return groups_of(engines) * SLOTS * (1 << depth);
  endfunction

  // Node levels whose two banks fit one register-file macro
  function automatic bit node_in_regfile(input int level);
    return (MODEL_BANKS * SLOTS << level) <= REGFILE_WORDS;
  endfunction

  function automatic int image_words(input int features, input int engines, input int depth);
    return 3 + cut_words(features) + node_words(engines, depth) + leaf_words(engines, depth) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    LC_NONE   = 4'd0,
    LC_OK     = 4'd1,
    LC_SLVERR = 4'd2,
    LC_DECERR = 4'd3,
    LC_CRC    = 4'd4,
    LC_HEADER = 4'd5,
    LC_LENGTH = 4'd6,
    LC_ABORT  = 4'd7,
    LC_PARAM  = 4'd8,
    LC_SWAP   = 4'd9
  } load_cause_e;

  typedef enum logic [1:0] {
    LS_IDLE  = 2'd0,
    LS_READ  = 2'd1,
    LS_DRAIN = 2'd2,
    LS_WAIT  = 2'd3
  } load_state_e;

  // ---------------------------------------------------------------------------
  // Model bank swap
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SC_NONE       = 4'd0,
    SC_DONE       = 4'd1,
    SC_NO_SHADOW  = 4'd2,
    SC_LOAD_BUSY  = 4'd3,
    SC_ACTIVATING = 4'd4,
    SC_UNLOCKED   = 4'd5,
    SC_WITH_LOAD  = 4'd6,
    SC_PENDING    = 4'd7,
    SC_TARGET     = 4'd8,
    SC_ABORT      = 4'd9
  } swap_cause_e;

  // ---------------------------------------------------------------------------
  // AXI4 manager
  // ---------------------------------------------------------------------------
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_MAX_BEATS = 16;
  localparam int AXI_MAX_OUTST = 16;
  localparam int AXI_BEAT_B = 16;
  localparam int AXI_PAGE_B = 4096;

  // ---------------------------------------------------------------------------
  // Spy and playback
  // ---------------------------------------------------------------------------
  localparam int FRAME_LINES_W = 16;  // SPY_LINES, PLAY_LINES
  localparam int FRAME_COUNT_W = 6;  // SPY_FRAMES, PLAY_FRAMES, 1 to 32
  localparam int FRAME_STORE_W = 5;  // SPY_PARK, PLAY_PARK, ring position
  localparam int MAX_FRAMES = 32;
  localparam int SPY_BUF_BEATS = 256;
  localparam int SPY_MAX_BURSTS = 32;  // write responses outstanding
  localparam int T_ADMIT = T_FEAT;  // spy admission cycle of a crossing
  localparam int PLAY_BUF_LINES = 32;
  localparam int PLAY_SWITCH_LINES = 24;
  localparam int PLAY_AVAIL = 2;  // R beat at the pins to line buffered
  localparam int STAT_FRAME = 0;  // spy status record fields
  localparam int STAT_BX = 32;
  localparam int STAT_ORBIT = 44;
  localparam int STAT_LINES = 64;
  localparam int STAT_TRUNC = 80;
  localparam int STAT_WERR = 81;
  localparam int STAT_SCORES = 82;
  localparam int STAT_PARKED = 83;

  localparam logic [AXI_ID_W-1:0] ID_LOADER = 4'd0;
  localparam logic [AXI_ID_W-1:0] ID_PLAY = 4'd1;
  localparam logic [AXI_ID_W-1:0] ID_SPY = 4'd2;

  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MOD = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Registers, byte offsets on the AXI4-Lite port
  // ---------------------------------------------------------------------------
  localparam int CSR_ADDR_W = 12;

  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_VERSION = 12'h004;
  localparam logic [11:0] R_BUILD = 12'h008;
  localparam logic [11:0] R_CTRL = 12'h010;
  localparam logic [11:0] R_STATUS = 12'h014;
  localparam logic [11:0] R_MODEL_BASE = 12'h020;
  localparam logic [11:0] R_MODEL_LEN = 12'h024;
  localparam logic [11:0] R_MODEL_LINE = 12'h028;
  localparam logic [11:0] R_MODEL_STRIDE = 12'h02C;
  localparam logic [11:0] R_MODEL_CRC = 12'h030;
  localparam logic [11:0] R_SWAP_ORBIT = 12'h034;
  localparam logic [11:0] R_ORBIT_LEN = 12'h040;
  localparam logic [11:0] R_BX_STATUS = 12'h044;
  localparam logic [11:0] R_ORBIT_COUNT = 12'h048;
  localparam logic [11:0] R_PRESCALE0 = 12'h050;  // class c at +4c
  localparam logic [11:0] R_RATE_WINDOW = 12'h060;
  localparam logic [11:0] R_RATE_SEQ = 12'h064;
  localparam logic [11:0] R_RATE_COUNT0 = 12'h070;  // bit c at +4c
  localparam logic [11:0] R_ERR_SHORT = 12'h080;
  localparam logic [11:0] R_ERR_LONG = 12'h084;
  localparam logic [11:0] R_ERR_LATE = 12'h088;
  localparam logic [11:0] R_ERR_MISSING = 12'h08C;
  localparam logic [11:0] R_ERR_EXTRA = 12'h090;
  localparam logic [11:0] R_ERR_STRAY = 12'h094;
  localparam logic [11:0] R_ERR_ORBIT = 12'h098;
  localparam logic [11:0] R_ERR_PLAY = 12'h09C;
  localparam logic [11:0] R_IRQ_STATUS = 12'h0A0;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h0A4;
  localparam logic [11:0] R_SPY_BASE = 12'h100;
  localparam logic [11:0] R_SPY_STRIDE = 12'h104;
  localparam logic [11:0] R_SPY_LINES = 12'h108;
  localparam logic [11:0] R_SPY_FRAMES = 12'h10C;
  localparam logic [11:0] R_SPY_PARK = 12'h110;
  localparam logic [11:0] R_SPY_FRAME = 12'h114;
  localparam logic [11:0] R_SPY_SKIPPED = 12'h118;
  localparam logic [11:0] R_SPY_STAT_BASE = 12'h11C;
  localparam logic [11:0] R_PLAY_BASE = 12'h140;
  localparam logic [11:0] R_PLAY_STRIDE = 12'h144;
  localparam logic [11:0] R_PLAY_LINES = 12'h148;
  localparam logic [11:0] R_PLAY_FRAMES = 12'h14C;
  localparam logic [11:0] R_PLAY_PARK = 12'h150;
  localparam logic [11:0] R_PLAY_FRAME = 12'h154;
  localparam logic [11:0] R_SCRUB = 12'h180;
  localparam logic [11:0] R_SCRUB_STEP = 12'h184;
  localparam logic [11:0] R_SCRUB_PASS = 12'h188;
  localparam logic [11:0] R_ERR_PARITY = 12'h18C;
  localparam logic [11:0] R_PERR_INFO = 12'h190;
  localparam logic [11:0] R_PERR_ORBIT = 12'h194;
  localparam logic [11:0] R_PARITY_INJECT = 12'h198;

  localparam logic [31:0] ID_VALUE = 32'h4554_4E41;  // "ETNA"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // CTRL bits
  localparam int CTRL_RUN = 0;
  localparam int CTRL_LOAD = 1;
  localparam int CTRL_ABORT = 2;
  localparam int CTRL_SWAP = 3;
  localparam int CTRL_SPY_EN = 4;
  localparam int CTRL_SPY_SCORE = 5;
  localparam int CTRL_SPY_PARK = 6;
  localparam int CTRL_PLAY_EN = 8;
  localparam int CTRL_PLAY_PARK = 9;

  // STATUS bits
  localparam int ST_MODEL_OK = 0;
  localparam int ST_LOAD_BUSY = 1;
  localparam int ST_LOAD_DRAIN = 2;
  localparam int ST_LOAD_WAIT = 3;
  localparam int ST_CAUSE = 4;  // 4 bits
  localparam int ST_LOCKED = 8;
  localparam int ST_SPY_BUSY = 9;
  localparam int ST_PLAY_SRC = 10;
  localparam int ST_PLAY_BUSY = 11;
  localparam int ST_ACTIVE = 12;
  localparam int ST_VALID = 13;  // bank b at ST_VALID + b
  localparam int ST_SWAP_PEND = 15;
  localparam int ST_SWAP_CAUSE = 16;  // 4 bits
  localparam int ST_PERR = 20;  // bank b at ST_PERR + b

  // IRQ bits
  localparam int IRQ_LOAD_DONE = 0;
  localparam int IRQ_LOAD_ERR = 1;
  localparam int IRQ_INPUT_ERR = 2;
  localparam int IRQ_ORBIT_ERR = 3;
  localparam int IRQ_SPY_START = 4;
  localparam int IRQ_SPY_DONE = 5;
  localparam int IRQ_SPY_ERR = 6;
  localparam int IRQ_PLAY_START = 7;
  localparam int IRQ_PLAY_DONE = 8;
  localparam int IRQ_PLAY_ERR = 9;
  localparam int IRQ_SWAP_DONE = 10;
  localparam int IRQ_SWAP_ERR = 11;
  localparam int IRQ_PERR = 12;
  localparam int IRQ_W = 13;

  // SCRUB fields
  localparam int SCRUB_FIRST = 0;  // BX_W bits
  localparam int SCRUB_LAST = 16;  // BX_W bits
  localparam int SCRUB_EN = 31;
  localparam int STEP_W = MAX_DEPTH;  // step count field of a bank in SCRUB_STEP
  localparam int PASS_W = 16;  // pass count of a bank in SCRUB_PASS

  // PERR_INFO fields
  localparam int PI_BX = 0;  // BX_W bits
  localparam int PI_PERR = 12;  // MAX_CLASSES bits
  localparam int PI_BANK = 16;
  localparam int PI_SCRUB = 17;
  localparam int PI_STEP = 24;  // STEP_W bits

  // PARITY_INJECT fields
  localparam int INJ_WORD = 0;
  localparam int INJ_WORD_W = 16;
  localparam int INJ_LANES = 16;  // ENGINE_GROUP bits
  localparam int INJ_ARM = 31;

  // Reset values
  localparam logic [31:0] RST_MODEL_LINE = 32'd4096;
  localparam logic [31:0] RST_MODEL_STRIDE = 32'd4096;
  localparam logic [31:0] RST_RATE_WINDOW = 32'd40_000_000;
  localparam logic [PRESCALE_W-1:0] RST_PRESCALE = 16'd1;

endpackage : etn_pkg
