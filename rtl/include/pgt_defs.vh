// Phosgenite-TSN shared definitions
//
// Included inside a module body, so every localparam is module scoped and the
// file carries no include guard.

// Every module that includes this file sees all of its localparams, so unused ones are expected
/* verilator lint_off UNUSEDPARAM */

// Ports, classes and paths
localparam integer PGT_PORTS = 8;
localparam integer PGT_PORT_WIDTH = 3;
localparam integer PGT_XG_PORTS = 2;
localparam integer PGT_GE_PORTS = 6;
localparam integer PGT_CLASSES = 8;
localparam integer PGT_CLASS_WIDTH = 3;
localparam integer PGT_QUEUES = 64;
localparam integer PGT_QUEUE_WIDTH = 6;
localparam integer PGT_PATHS = 2;
localparam integer PGT_PATH_EXPRESS = 0;
localparam integer PGT_PATH_PREEMPT = 1;
localparam integer PGT_CONTEXTS = 16;
localparam integer PGT_CONTEXT_WIDTH = 4;

// MAC clients
localparam integer PGT_XG_DATA_WIDTH = 64;
localparam integer PGT_XG_KEEP_WIDTH = 8;
localparam integer PGT_GE_DATA_WIDTH = 8;

// Buffer geometry
localparam integer PGT_WORD_WIDTH = 128;
localparam integer PGT_WORD_BYTES = 16;
localparam integer PGT_WORD_BYTE_WIDTH = 4;
localparam integer PGT_BUF_WORDS = 8192;
localparam integer PGT_WORD_ADDR_WIDTH = 13;
localparam integer PGT_BANKS = 8;
localparam integer PGT_BANK_WIDTH = 3;
localparam integer PGT_BANK_WORDS = 1024;
localparam integer PGT_BANK_ADDR_WIDTH = 10;
localparam integer PGT_CELL_WORDS = 8;
localparam integer PGT_CELL_WORD_WIDTH = 3;
localparam integer PGT_CELLS = 1024;
localparam integer PGT_CELL_WIDTH = 10;
localparam integer PGT_CELLS_PER_BANK = 128;
localparam integer PGT_BANK_CELL_WIDTH = 7;
localparam integer PGT_FRAME_CELLS_MAX = 13;
localparam integer PGT_CELL_COUNT_WIDTH = 4;
localparam integer PGT_QUEUE_CELLS_WIDTH = 11;
localparam integer PGT_DESCRIPTORS = 2048;
localparam integer PGT_DESC_WIDTH = 11;
localparam integer PGT_REFCOUNT_WIDTH = 3;
localparam integer PGT_FREE_CELLS_WIDTH = PGT_CELL_WIDTH + 1;
localparam integer PGT_FREE_DESC_WIDTH = PGT_DESC_WIDTH + 1;
localparam integer PGT_BANK_TIMER_WIDTH = 8;

// Transmit FIFO depth per path, in 128-bit words, which is also the path's
// credit count in the read engine. PGT_TXF_CREDITS is the largest of them.
localparam integer PGT_TXF_DEPTH_LOG2_XG = 4;
localparam integer PGT_TXF_DEPTH_LOG2_GE = 2;
localparam integer PGT_TXF_CREDITS_XG = 1 << PGT_TXF_DEPTH_LOG2_XG;
localparam integer PGT_TXF_CREDITS_GE = 1 << PGT_TXF_DEPTH_LOG2_GE;
localparam integer PGT_TXF_CREDITS = PGT_TXF_CREDITS_XG;
localparam integer PGT_TXF_CREDIT_WIDTH = 5;

// Transmit descriptor FIFO depth per path, in frames
localparam integer PGT_TXD_DEPTH_LOG2_XG = 3;
localparam integer PGT_TXD_DEPTH_LOG2_GE = 2;

// Transmit FIFO word: data, byte count less one, last word
localparam integer PGT_TXF_DATA_LSB = 0;
localparam integer PGT_TXF_COUNT_LSB = PGT_TXF_DATA_LSB + PGT_WORD_WIDTH;
localparam integer PGT_TXF_LAST = PGT_TXF_COUNT_LSB + PGT_WORD_BYTE_WIDTH;
localparam integer PGT_TXF_WIDTH = PGT_TXF_LAST + 1;

// Frame limits in bytes at the client, FCS excluded
localparam integer PGT_FRAME_MIN = 60;
localparam integer PGT_FRAME_MAX = 1524;
localparam integer PGT_LENGTH_WIDTH = 11;
localparam integer PGT_VLAN_BYTES = 4;
localparam integer PGT_RTAG_BYTES = 6;
localparam [15:0] PGT_ETYPE_VLAN = 16'h8100;
localparam [15:0] PGT_ETYPE_RTAG = 16'hF1C1;

// Wire overhead per frame: FCS, preamble with SFD, minimum IPG
localparam integer PGT_WIRE_OVERHEAD_BYTES = 24;

// Time, PTP format: 48-bit seconds above 32-bit nanoseconds
localparam integer PGT_TIME_WIDTH = 80;
localparam integer PGT_SEC_WIDTH = 48;
localparam integer PGT_NS_WIDTH = 32;
localparam integer PGT_UNTIL_WIDTH = 24;

// Opening time from the gate scheduler: seconds bit 0 above nanoseconds [29:0]
localparam integer PGT_RELEASE_NS_WIDTH = 30;
localparam integer PGT_RELEASE_WIDTH = PGT_RELEASE_NS_WIDTH + 1;

// Release time of a frame start: whole seconds above nanoseconds [29:0]
localparam integer PGT_RELEASE_FULL_WIDTH = PGT_SEC_WIDTH + PGT_RELEASE_NS_WIDTH;

// Transmit frame descriptor: words, ingress nanoseconds, class, timed, release
localparam integer PGT_TXD_WORDS_LSB = 0;
localparam integer PGT_TXD_WORDS_WIDTH = 7;
localparam integer PGT_TXD_NS_LSB = PGT_TXD_WORDS_LSB + PGT_TXD_WORDS_WIDTH;
localparam integer PGT_TXD_CLASS_LSB = PGT_TXD_NS_LSB + PGT_NS_WIDTH;
localparam integer PGT_TXD_TIMED = PGT_TXD_CLASS_LSB + PGT_CLASS_WIDTH;
localparam integer PGT_TXD_RELEASE_LSB = PGT_TXD_TIMED + 1;
localparam integer PGT_TXD_WIDTH = PGT_TXD_RELEASE_LSB + PGT_RELEASE_FULL_WIDTH;

// Address and stream tables
localparam integer PGT_MAC_WIDTH = 48;
localparam integer PGT_VID_WIDTH = 12;
localparam integer PGT_PCP_WIDTH = 3;
localparam integer PGT_ATBL_SETS = 512;
localparam integer PGT_ATBL_SET_WIDTH = 9;
localparam integer PGT_ATBL_WAYS = 4;
localparam integer PGT_ATBL_WAY_WIDTH = 2;
localparam integer PGT_STREAMS = 256;
localparam integer PGT_STREAM_WIDTH = 8;
localparam integer PGT_STBL_SETS = 128;
localparam integer PGT_STBL_SET_WIDTH = 7;
localparam integer PGT_STBL_WAYS = 4;
localparam integer PGT_STBL_WAY_WIDTH = 2;
localparam integer PGT_SEQ_WIDTH = 16;
localparam integer PGT_LKP_OUTSTANDING = 4;
localparam integer PGT_AGE_PERIOD_WIDTH = 24;

// Address table entry
localparam integer PGT_ATE_MAC_LSB = 0;
localparam integer PGT_ATE_VID_LSB = 48;
localparam integer PGT_ATE_MASK_LSB = 60;
localparam integer PGT_ATE_VALID = 68;
localparam integer PGT_ATE_STATIC = 69;
localparam integer PGT_ATE_AGE = 70;
localparam integer PGT_ATE_WIDTH = 71;

// Stream table entry
localparam integer PGT_STE_MAC_LSB = 0;
localparam integer PGT_STE_VID_LSB = 48;
localparam integer PGT_STE_MASK_LSB = 60;
localparam integer PGT_STE_HANDLE_LSB = 68;
localparam integer PGT_STE_VALID = 76;
localparam integer PGT_STE_WIDTH = 77;

// Table access operations
localparam [1:0] PGT_TBL_OP_READ = 2'd1;
localparam [1:0] PGT_TBL_OP_WRITE = 2'd2;
localparam [1:0] PGT_TBL_OP_FIND = 2'd3;
localparam integer PGT_TBL_OP_WIDTH = 2;

// Header word, word 0 of a frame's first cell. Only the nanoseconds of the
// ingress stamp are kept, in [31:0], because no output shows its seconds, and
// [79:32] are zero.
localparam integer PGT_HDR_TS_LSB = 0;
localparam integer PGT_HDR_LEN_LSB = 80;
localparam integer PGT_HDR_SEQ_LSB = 91;
localparam integer PGT_HDR_SEQ_VALID = 107;
localparam integer PGT_HDR_RTAG = 108;
localparam integer PGT_HDR_VLAN = 109;
localparam integer PGT_HDR_STREAM_HIT = 110;
localparam integer PGT_HDR_HANDLE_LSB = 111;
localparam integer PGT_HDR_PORT_LSB = 119;
localparam integer PGT_HDR_CLASS_LSB = 122;
localparam integer PGT_HDR_USED = 125;

// Commit record, receive bridge to buffer manager
localparam integer PGT_CMT_PORT_LSB = 0;
localparam integer PGT_CMT_FIRST_LSB = 3;
localparam integer PGT_CMT_CELLS_LSB = 13;
localparam integer PGT_CMT_LEN_LSB = 17;
localparam integer PGT_CMT_STATUS_LSB = 28;
localparam integer PGT_CMT_NS_LSB = 31;
localparam integer PGT_CMT_VID_LSB = 63;
localparam integer PGT_CMT_CLASS_LSB = 75;
localparam integer PGT_CMT_VLAN = 78;
localparam integer PGT_CMT_RTAG = 79;
localparam integer PGT_CMT_SEQ_LSB = 80;
localparam integer PGT_CMT_MASK_LSB = 96;
localparam integer PGT_CMT_STREAM_HIT = 104;
localparam integer PGT_CMT_HANDLE_LSB = 105;
localparam integer PGT_CMT_SEQ_VALID = 113;
localparam integer PGT_CMT_WIDTH = 114;

// Frame status
localparam integer PGT_STATUS_WIDTH = 3;
localparam [2:0] PGT_STATUS_OK = 3'd0;
localparam [2:0] PGT_STATUS_RX_ERROR = 3'd1;
localparam [2:0] PGT_STATUS_RUNT = 3'd2;
localparam [2:0] PGT_STATUS_OVERSIZE = 3'd3;
localparam [2:0] PGT_STATUS_TRUNCATED = 3'd4;
localparam [2:0] PGT_STATUS_NO_CELL = 3'd5;
localparam [2:0] PGT_STATUS_FRER_DISCARD = 3'd6;

// FRER pipeline operations
localparam integer PGT_FRER_KIND_WIDTH = 3;
localparam [2:0] PGT_FRER_KIND_IDLE = 3'd0;
localparam [2:0] PGT_FRER_KIND_BYPASS = 3'd1;
localparam [2:0] PGT_FRER_KIND_COMMIT = 3'd2;
localparam [2:0] PGT_FRER_KIND_SCAN = 3'd3;
localparam [2:0] PGT_FRER_KIND_READ = 3'd4;
localparam [2:0] PGT_FRER_KIND_CONFIG = 3'd5;
localparam [2:0] PGT_FRER_KIND_RESET = 3'd6;
localparam [2:0] PGT_FRER_KIND_CLEAR = 3'd7;

// FRER command operations and FRER_CFG fields
localparam [1:0] PGT_FRER_OP_READ = 2'd1;
localparam [1:0] PGT_FRER_OP_CONFIG = 2'd2;
localparam [1:0] PGT_FRER_OP_RESET = 2'd3;
localparam integer PGT_FRER_OP_WIDTH = 2;
localparam integer PGT_FRER_CFG_GENERATE = 0;
localparam integer PGT_FRER_CFG_RECOVER = 1;
localparam integer PGT_FRER_CFG_LENGTH_LSB = 8;
localparam integer PGT_FRER_CFG_TIMEOUT_LSB = 16;
localparam integer PGT_FRER_LENGTH_WIDTH = 5;
localparam integer PGT_FRER_TIMEOUT_WIDTH = 16;
localparam integer PGT_FRER_HISTORY_WIDTH = 32;
localparam integer PGT_FRER_SELECT_WIDTH = 4;

// FRER registers: configuration and state words as read, latent error test
// period and threshold, tick
localparam integer PGT_FRER_CFG_WIDTH = 32;
localparam integer PGT_FRER_STATE_WIDTH = 32;
localparam integer PGT_FRER_PERIOD_WIDTH = 16;
localparam integer PGT_FRER_THRESHOLD_WIDTH = 16;
localparam integer PGT_FRER_LATENT_WIDTH = PGT_FRER_PERIOD_WIDTH + PGT_FRER_THRESHOLD_WIDTH;
localparam integer PGT_FRER_TICK_WIDTH = 24;

// FRER state word, one per stream handle
localparam integer PGT_FRS_GEN_LSB = 0;
localparam integer PGT_FRS_RECOV_LSB = 16;
localparam integer PGT_FRS_HISTORY_LSB = 32;
localparam integer PGT_FRS_REMAIN_LSB = 64;
localparam integer PGT_FRS_TAKE_ANY = 80;
localparam integer PGT_FRS_GENERATE = 81;
localparam integer PGT_FRS_RECOVER = 82;
localparam integer PGT_FRS_LENGTH_LSB = 83;
localparam integer PGT_FRS_TIMEOUT_LSB = 88;
localparam integer PGT_FRS_WIDTH = 104;

// FRER counter row, by counter select, with the latent balance last
localparam integer PGT_FRC_PASSED = 0;
localparam integer PGT_FRC_DISCARDED = 1;
localparam integer PGT_FRC_OUT_OF_ORDER = 2;
localparam integer PGT_FRC_ROGUE = 3;
localparam integer PGT_FRC_LOST = 4;
localparam integer PGT_FRC_TAGGED = 5;
localparam integer PGT_FRC_UNTAGGED = 6;
localparam integer PGT_FRC_RESETS = 7;
localparam integer PGT_FRC_LATENT = 8;
localparam integer PGT_FRC_BALANCE = 9;
localparam integer PGT_FRC_EVENTS = 8;
localparam integer PGT_FRC_READABLE = 9;
localparam integer PGT_FRC_WORDS = 10;
localparam integer PGT_FRC_WIDTH = 32;

// Egress timestamp record
localparam integer PGT_ETS_TS_LSB = 0;
localparam integer PGT_ETS_INGRESS_NS_LSB = 80;
localparam integer PGT_ETS_CLASS_LSB = 112;
localparam integer PGT_ETS_PATH = 115;
localparam integer PGT_ETS_WIDTH = 116;

// Gate control list entry
localparam integer PGT_GCL_ENTRIES = 64;
localparam integer PGT_GCL_INDEX_WIDTH = 6;
localparam integer PGT_GCL_GATES_LSB = 0;
localparam integer PGT_GCL_OP_LSB = 8;
localparam integer PGT_GCL_INTERVAL_LSB = 10;
localparam integer PGT_GCL_WIDTH = 42;
localparam [1:0] PGT_GCL_OP_SET = 2'd0;
localparam [1:0] PGT_GCL_OP_SET_HOLD = 2'd1;
localparam [1:0] PGT_GCL_OP_SET_RELEASE = 2'd2;

// Gate scheduler registers: times in nanoseconds, list length, status
localparam integer PGT_GATE_NS_WIDTH = 32;
localparam integer PGT_GATE_LENGTH_WIDTH = PGT_GCL_INDEX_WIDTH + 1;
localparam integer PGT_GATE_STATUS_WIDTH = PGT_GCL_INDEX_WIDTH + 5;
localparam integer PGT_MIN_SLEEP_WIDTH = 24;

// Strap
localparam integer PGT_STRAP_WIDTH = 2;
localparam [1:0] PGT_STRAP_PLANE_A = 2'd0;
localparam [1:0] PGT_STRAP_PLANE_B = 2'd1;
localparam [1:0] PGT_STRAP_ZONE = 2'd2;

// Per-port event counters, index within a port's block
localparam integer PGT_CNT_RX_FRAMES = 0;
localparam integer PGT_CNT_RX_OCTETS = 1;
localparam integer PGT_CNT_RX_ERROR = 2;
localparam integer PGT_CNT_RX_RUNT = 3;
localparam integer PGT_CNT_RX_OVERSIZE = 4;
localparam integer PGT_CNT_RX_TRUNCATED = 5;
localparam integer PGT_CNT_RX_NO_CELL = 6;
localparam integer PGT_CNT_TX_EXPRESS = 7;
localparam integer PGT_CNT_TX_PREEMPT = 8;
localparam integer PGT_CNT_DROP_QUEUE = 9;
localparam integer PGT_CNT_DROP_DESC = 10;
localparam integer PGT_CNT_TX_UNDERRUN = 11;
localparam integer PGT_CNT_FLOODED = 12;
localparam integer PGT_CNT_FILTERED = 13;
localparam integer PGT_CNT_DROP_NO_PORT = 14;
localparam integer PGT_CNT_PER_PORT = 15;
localparam integer PGT_CNT_INDEX_WIDTH = 4;
localparam integer PGT_CNT_WIDTH = 32;

// Clock slices
localparam integer PGT_SLICE_INGRESS_LSB = 0;
localparam integer PGT_SLICE_EGRESS_LSB = 8;
localparam integer PGT_SLICE_LOOKUP = 16;
localparam integer PGT_SLICE_FRER = 17;
localparam integer PGT_SLICE_BUFFER = 18;
localparam integer PGT_SLICE_GATE = 19;
localparam integer PGT_SLICE_REGFILE = 20;
localparam integer PGT_SLICES = 21;

/* verilator lint_on UNUSEDPARAM */
