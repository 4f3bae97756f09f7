// Phosgenite-TSN register map
//
// Byte addresses on the APB. Every register is 32 bits wide.

// Every module that includes this file sees all of its localparams, so unused ones are expected
/* verilator lint_off UNUSEDPARAM */

localparam integer PGT_APB_ADDR_WIDTH = 16;
localparam integer PGT_APB_DATA_WIDTH = 32;

// Identification and global control
localparam [15:0] PGT_REG_ID = 16'h0000;
localparam [15:0] PGT_REG_CTRL = 16'h0004;
localparam [15:0] PGT_REG_PORT_ENABLE = 16'h0008;
localparam [15:0] PGT_REG_PORT_ROLE = 16'h000C;
localparam [15:0] PGT_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] PGT_REG_IRQ_ENABLE = 16'h0014;
localparam [15:0] PGT_REG_AGE_PERIOD = 16'h0018;
localparam [15:0] PGT_REG_LEARN_FAIL = 16'h001C;
localparam [15:0] PGT_REG_BANK_MARKS = 16'h0020;
localparam [15:0] PGT_REG_BANK_TIMING = 16'h0024;
localparam [15:0] PGT_REG_BANK_STATUS = 16'h0028;
localparam [15:0] PGT_REG_FRER_TICK = 16'h002C;
localparam [15:0] PGT_REG_FRER_LATENT = 16'h0030;
localparam [15:0] PGT_REG_FREE_CELLS = 16'h0034;
localparam [15:0] PGT_REG_FREE_DESC = 16'h0038;
localparam [15:0] PGT_REG_MIN_SLEEP = 16'h003C;

// Shortest FRER tick, a 256-handle scan with room for the commits and
// commands that delay its visits
localparam [23:0] PGT_FRER_TICK_MIN = 24'd512;

// Per-port configuration, stride 4
localparam [15:0] PGT_REG_PORT_CFG = 16'h0040;
localparam [15:0] PGT_REG_NONSTREAM_MASK = 16'h0060;

// Per-queue thresholds, queue = port * 8 + class, stride 4
localparam [15:0] PGT_REG_QUEUE_THRESHOLD = 16'h0100;

// Address table access
localparam [15:0] PGT_REG_ATBL_CMD = 16'h0200;
localparam [15:0] PGT_REG_ATBL_DATA0 = 16'h0204;
localparam [15:0] PGT_REG_ATBL_DATA1 = 16'h0208;
localparam [15:0] PGT_REG_ATBL_DATA2 = 16'h020C;

// Stream table access
localparam [15:0] PGT_REG_STBL_CMD = 16'h0220;
localparam [15:0] PGT_REG_STBL_DATA0 = 16'h0224;
localparam [15:0] PGT_REG_STBL_DATA1 = 16'h0228;
localparam [15:0] PGT_REG_STBL_DATA2 = 16'h022C;
localparam [15:0] PGT_REG_STBL_FIND = 16'h0230;

// FRER stream configuration and counters
localparam [15:0] PGT_REG_FRER_CMD = 16'h0240;
localparam [15:0] PGT_REG_FRER_CFG = 16'h0244;
localparam [15:0] PGT_REG_FRER_STATE = 16'h0248;
localparam [15:0] PGT_REG_FRER_COUNT = 16'h024C;

// Egress timestamp FIFOs, stride 0x20 per port
localparam [15:0] PGT_REG_ETS = 16'h0800;
localparam [15:0] PGT_REG_ETS_STRIDE = 16'h0020;
localparam [15:0] PGT_REG_ETS_STATUS = 16'h0000;
localparam [15:0] PGT_REG_ETS_DATA0 = 16'h0004;
localparam [15:0] PGT_REG_ETS_DATA1 = 16'h0008;
localparam [15:0] PGT_REG_ETS_DATA2 = 16'h000C;
localparam [15:0] PGT_REG_ETS_DATA3 = 16'h0010;

// Gate scheduler, stride 0x40 per port
localparam [15:0] PGT_REG_GATE = 16'h0C00;
localparam [15:0] PGT_REG_GATE_STRIDE = 16'h0040;
localparam integer PGT_REG_GATE_OFFSET_WIDTH = 6;
localparam [15:0] PGT_REG_GATE_CTRL = 16'h0000;
localparam [15:0] PGT_REG_GATE_BASE_NS = 16'h0004;
localparam [15:0] PGT_REG_GATE_BASE_SEC_LO = 16'h0008;
localparam [15:0] PGT_REG_GATE_BASE_SEC_HI = 16'h000C;
localparam [15:0] PGT_REG_GATE_CYCLE = 16'h0010;
localparam [15:0] PGT_REG_GATE_LENGTH = 16'h0014;
localparam [15:0] PGT_REG_GATE_HOLD_ADVANCE = 16'h0018;
localparam [15:0] PGT_REG_GATE_WAKE_LEAD = 16'h001C;
localparam [15:0] PGT_REG_GATE_INDEX = 16'h0020;
localparam [15:0] PGT_REG_GATE_ENTRY = 16'h0024;
localparam [15:0] PGT_REG_GATE_INTERVAL = 16'h0028;
localparam [15:0] PGT_REG_GATE_STATUS = 16'h002C;

// Per-port event counters, stride 0x40 per port, 4 per counter
localparam [15:0] PGT_REG_COUNTERS = 16'h1000;
localparam [15:0] PGT_REG_COUNTER_STRIDE = 16'h0040;

// Identification value
localparam [15:0] PGT_ID_MAGIC = 16'h5047;
localparam [7:0] PGT_ID_VERSION = 8'h01;

/* verilator lint_on UNUSEDPARAM */
