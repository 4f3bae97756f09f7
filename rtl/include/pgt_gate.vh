// Gate scheduler definitions
//
// Included inside a module body after pgt_defs.vh.

/* verilator lint_off UNUSEDPARAM */

// Linear times in ns, signed, with the largest positive value meaning never
localparam integer GSC_TIME_WIDTH = 34;
localparam [GSC_TIME_WIDTH-1:0] GSC_NEVER = {1'b0, {(GSC_TIME_WIDTH - 1) {1'b1}}};
localparam [GSC_TIME_WIDTH-1:0] GSC_NEG_NEVER = {1'b1, {(GSC_TIME_WIDTH - 2) {1'b0}}, 1'b1};
localparam [PGT_UNTIL_WIDTH-1:0] GSC_UNTIL_NEVER = {PGT_UNTIL_WIDTH{1'b1}};
localparam [31:0] GSC_NS_PER_SEC = 32'd1000000000;

// List RAMs: port, bank and entry index
localparam integer GSC_RAM_DEPTH = PGT_PORTS * 2 * PGT_GCL_ENTRIES;
localparam integer GSC_RAM_ADDR_WIDTH = PGT_PORT_WIDTH + 1 + PGT_GCL_INDEX_WIDTH;

// Annotated entry
localparam integer GSC_AW_GATES_LSB = 0;
localparam integer GSC_AW_OP_LSB = 8;
localparam integer GSC_AW_EFF_LSB = 10;
localparam integer GSC_AW_OFFSET_LSB = 42;
localparam integer GSC_AW_RB_LSB = 74;
localparam integer GSC_AW_LEAD_SILENT = 108;
localparam integer GSC_AW_LEAD_NOOP = 109;
localparam integer GSC_AW_HC = 110;
localparam integer GSC_AW_SE_LSB = 111;
localparam integer GSC_AW_LE_LSB = 145;
localparam integer GSC_AW_HR_LSB = 179;
localparam integer GSC_AW_ELIG = 213;
localparam integer GSC_AW_QR = 214;
localparam integer GSC_AW_M_LSB = 215;
localparam integer GSC_AW_W_LSB = 223;
localparam integer GSC_AW_QUIET = GSC_AW_W_LSB + PGT_CLASSES * PGT_UNTIL_WIDTH;
localparam integer GSC_AW_NEXT_GATES_LSB = GSC_AW_QUIET + 1;
localparam integer GSC_AW_M_UNHELD_LSB = GSC_AW_NEXT_GATES_LSB + 8;
localparam integer GSC_AW_QR_UNHELD = GSC_AW_M_UNHELD_LSB + 8;
localparam integer GSC_AW_QUIET_UNHELD = GSC_AW_QR_UNHELD + 1;
localparam integer GSC_AW_WIDTH = GSC_AW_QUIET_UNHELD + 1;

// Event set of one entry, as the entry reader hands it to a port engine
localparam integer GSC_SET_START_LSB = 0;
localparam integer GSC_SET_END_LSB = 80;
localparam integer GSC_SET_EFF_LSB = 160;
localparam integer GSC_SET_OPEN_AT_LSB = 194;
localparam integer GSC_SET_SWITCH_AT_LSB = 228;
localparam integer GSC_SET_HOLD_AT_LSB = 262;
localparam integer GSC_SET_LPI_AT_LSB = 296;
localparam integer GSC_SET_RISE_LSB = 330;
localparam integer GSC_SET_CLOSE_LSB = 364;
localparam integer GSC_SET_GATES_LSB = 364 + PGT_CLASSES * GSC_TIME_WIDTH;
localparam integer GSC_SET_OP_LSB = GSC_SET_GATES_LSB + 8;
localparam integer GSC_SET_M_LSB = GSC_SET_OP_LSB + 2;
localparam integer GSC_SET_ELIG = GSC_SET_M_LSB + 8;
localparam integer GSC_SET_QR = GSC_SET_ELIG + 1;
localparam integer GSC_SET_HC = GSC_SET_QR + 1;
localparam integer GSC_SET_SWAP = GSC_SET_HC + 1;
localparam integer GSC_SET_PSEUDO = GSC_SET_SWAP + 1;
localparam integer GSC_SET_BANK = GSC_SET_PSEUDO + 1;
localparam integer GSC_SET_INDEX_LSB = GSC_SET_BANK + 1;
localparam integer GSC_SET_NEXT_GATES_LSB = GSC_SET_INDEX_LSB + PGT_GCL_INDEX_WIDTH;
localparam integer GSC_SET_M_UNHELD_LSB = GSC_SET_NEXT_GATES_LSB + 8;
localparam integer GSC_SET_QR_UNHELD = GSC_SET_M_UNHELD_LSB + 8;
localparam integer GSC_SET_CARRY = GSC_SET_QR_UNHELD + 1;
localparam integer GSC_SET_WIDTH = GSC_SET_CARRY + 1;

// Leads in ns. The engine output lags ptp_time by 7 core cycles (11.7 ns).
localparam [GSC_TIME_WIDTH-1:0] GSC_PIPE_NS = 34'd12;
localparam [GSC_TIME_WIDTH-1:0] GSC_LMAX_XG_NS = 34'd406;
localparam [GSC_TIME_WIDTH-1:0] GSC_LMAX_GE_NS = 34'd411;
localparam [GSC_TIME_WIDTH-1:0] GSC_SYNC_XG_NS = 34'd13;
localparam [GSC_TIME_WIDTH-1:0] GSC_SYNC_GE_NS = 34'd16;

/* verilator lint_on UNUSEDPARAM */
