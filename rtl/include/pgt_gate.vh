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

// Widths of the list settings
localparam integer GSC_LENGTH_WIDTH = PGT_GCL_INDEX_WIDTH + 1;
localparam integer GSC_MIN_SLEEP_WIDTH = 24;
localparam integer GSC_STATUS_WIDTH = 11;

// Annotated entry word
localparam integer GSC_WORD_GATES_LSB = 0;
localparam integer GSC_WORD_OPERATION_LSB = GSC_WORD_GATES_LSB + PGT_CLASSES;
localparam integer GSC_WORD_EFFECTIVE_LSB = GSC_WORD_OPERATION_LSB + 2;
localparam integer GSC_WORD_OFFSET_LSB = GSC_WORD_EFFECTIVE_LSB + PGT_NS_WIDTH;
localparam integer GSC_WORD_RUN_BEFORE_LSB = GSC_WORD_OFFSET_LSB + PGT_NS_WIDTH;
localparam integer GSC_WORD_LEADING_SILENT = GSC_WORD_RUN_BEFORE_LSB + GSC_TIME_WIDTH;
localparam integer GSC_WORD_LEADING_NO_HOLD = GSC_WORD_LEADING_SILENT + 1;
localparam integer GSC_WORD_HOLD_CARRIED = GSC_WORD_LEADING_NO_HOLD + 1;
localparam integer GSC_WORD_SILENT_END_LSB = GSC_WORD_HOLD_CARRIED + 1;
localparam integer GSC_WORD_LPI_END_LSB = GSC_WORD_SILENT_END_LSB + GSC_TIME_WIDTH;
localparam integer GSC_WORD_HOLD_RISE_LSB = GSC_WORD_LPI_END_LSB + GSC_TIME_WIDTH;
localparam integer GSC_WORD_ELIGIBLE = GSC_WORD_HOLD_RISE_LSB + GSC_TIME_WIDTH;
localparam integer GSC_WORD_RISE_QUIET = GSC_WORD_ELIGIBLE + 1;
localparam integer GSC_WORD_CLOSE_QUIET_LSB = GSC_WORD_RISE_QUIET + 1;
localparam integer GSC_WORD_CLOSE_LSB = GSC_WORD_CLOSE_QUIET_LSB + PGT_CLASSES;
localparam integer GSC_WORD_QUIET = GSC_WORD_CLOSE_LSB + PGT_CLASSES * PGT_UNTIL_WIDTH;
localparam integer GSC_WORD_NEXT_GATES_LSB = GSC_WORD_QUIET + 1;
localparam integer GSC_WORD_CLOSE_QUIET_UNHELD_LSB = GSC_WORD_NEXT_GATES_LSB + PGT_CLASSES;
localparam integer GSC_WORD_RISE_QUIET_UNHELD = GSC_WORD_CLOSE_QUIET_UNHELD_LSB + PGT_CLASSES;
localparam integer GSC_WORD_QUIET_UNHELD = GSC_WORD_RISE_QUIET_UNHELD + 1;
localparam integer GSC_WORD_CARRY_KEPT = GSC_WORD_QUIET_UNHELD + 1;
localparam integer GSC_WORD_CARRY_KEEPS = GSC_WORD_CARRY_KEPT + 1;
localparam integer GSC_WORD_WIDTH = GSC_WORD_CARRY_KEEPS + 1;

// Event set of one entry, as the entry reader hands it to a port engine. The times from the
// entry start come last, because the next set keeps them only as offsets from the start of
// the current entry.
localparam integer GSC_SET_START_LSB = 0;
localparam integer GSC_SET_END_LSB = GSC_SET_START_LSB + PGT_TIME_WIDTH;
localparam integer GSC_SET_LENGTH_LSB = GSC_SET_END_LSB + PGT_TIME_WIDTH;
localparam integer GSC_SET_GATES_LSB = GSC_SET_LENGTH_LSB + GSC_TIME_WIDTH;
localparam integer GSC_SET_OPERATION_LSB = GSC_SET_GATES_LSB + PGT_CLASSES;
localparam integer GSC_SET_CLOSE_QUIET_LSB = GSC_SET_OPERATION_LSB + 2;
localparam integer GSC_SET_ELIGIBLE = GSC_SET_CLOSE_QUIET_LSB + PGT_CLASSES;
localparam integer GSC_SET_RISE_QUIET = GSC_SET_ELIGIBLE + 1;
localparam integer GSC_SET_HOLD_CARRIED = GSC_SET_RISE_QUIET + 1;
localparam integer GSC_SET_SWAP = GSC_SET_HOLD_CARRIED + 1;
localparam integer GSC_SET_PSEUDO = GSC_SET_SWAP + 1;
localparam integer GSC_SET_BANK = GSC_SET_PSEUDO + 1;
localparam integer GSC_SET_INDEX_LSB = GSC_SET_BANK + 1;
localparam integer GSC_SET_NEXT_GATES_LSB = GSC_SET_INDEX_LSB + PGT_GCL_INDEX_WIDTH;
localparam integer GSC_SET_CLOSE_QUIET_UNHELD_LSB = GSC_SET_NEXT_GATES_LSB + PGT_CLASSES;
localparam integer GSC_SET_RISE_QUIET_UNHELD = GSC_SET_CLOSE_QUIET_UNHELD_LSB + PGT_CLASSES;
localparam integer GSC_SET_CARRY = GSC_SET_RISE_QUIET_UNHELD + 1;
localparam integer GSC_SET_TIMES_LSB = GSC_SET_CARRY + 1;
localparam integer GSC_SET_LPI_AT_LSB = GSC_SET_TIMES_LSB;
localparam integer GSC_SET_RISE_LSB = GSC_SET_LPI_AT_LSB + GSC_TIME_WIDTH;
localparam integer GSC_SET_CLOSE_LSB = GSC_SET_RISE_LSB + GSC_TIME_WIDTH;
localparam integer GSC_SET_WIDTH = GSC_SET_CLOSE_LSB + PGT_CLASSES * GSC_TIME_WIDTH;

// Leads in ns. The engine outputs lag ptp_time by 6 core cycles (10 ns), which the openings,
// hold and LPI round up to 12 ns.
localparam [GSC_TIME_WIDTH-1:0] GSC_PIPE_NS = 34'd12;
// Age of the time sample behind a registered engine output, six core cycles at 600 MHz
localparam [GSC_TIME_WIDTH-1:0] GSC_OUTPUT_LAG_NS = 34'd10;
localparam [GSC_TIME_WIDTH-1:0] GSC_LMAX_XG_NS = 34'd406;
localparam [GSC_TIME_WIDTH-1:0] GSC_LMAX_GE_NS = 34'd411;
localparam [GSC_TIME_WIDTH-1:0] GSC_SYNC_XG_NS = 34'd13;
localparam [GSC_TIME_WIDTH-1:0] GSC_SYNC_GE_NS = 34'd16;

// Measured lead of the close and hold deadlines over the engine pipeline. The last sample
// of ptp_time it takes is 2 core cycles before the deadlines are shown, and those cycles
// are taken as 4 ns, the most ptp_time advances in them.
localparam integer GSC_LEAD_WIDTH = 8;
localparam [GSC_LEAD_WIDTH-1:0] GSC_LEAD_AHEAD_NS = 8'd4;

// Low bits of ptp_time that an engine compares with its entry end to fetch ahead
localparam integer GSC_NEAR_WIDTH = 16;

/* verilator lint_on UNUSEDPARAM */
