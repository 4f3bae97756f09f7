// FRER state step

module pgt_frer_step (
    frer_kind,
    frer_word,
    frer_rtag,
    frer_seq,
    frer_cfg,
    frer_next_word,
    frer_generated,
    frer_discard,
    frer_event,
    frer_distance,
    frer_recovered
);

  `include "pgt_defs.vh"

  input wire [PGT_FRER_KIND_WIDTH-1:0] frer_kind;
  input wire [PGT_FRS_WIDTH-1:0] frer_word;
  input wire frer_rtag;
  input wire [PGT_SEQ_WIDTH-1:0] frer_seq;
  input wire [PGT_FRER_CFG_WIDTH-1:0] frer_cfg;
  output reg [PGT_FRS_WIDTH-1:0] frer_next_word;
  output reg frer_generated;
  output reg frer_discard;
  output reg [PGT_FRC_EVENTS-1:0] frer_event;
  output wire [PGT_FRER_LENGTH_WIDTH-1:0] frer_distance;
  output wire frer_recovered;

  localparam integer SEQ_HIGH_WIDTH = PGT_SEQ_WIDTH - PGT_FRER_LENGTH_WIDTH;

  wire [        PGT_SEQ_WIDTH-1:0] frer_gen;
  wire [        PGT_SEQ_WIDTH-1:0] frer_recov;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_history;
  wire [PGT_FRER_TIMEOUT_WIDTH-1:0] frer_remaining;
  wire                             frer_take_any;
  wire                             frer_generate_on;
  wire                             frer_recover_on;
  wire [ PGT_FRER_LENGTH_WIDTH-1:0] frer_length;
  wire [PGT_FRER_TIMEOUT_WIDTH-1:0] frer_timeout;

  wire [        PGT_SEQ_WIDTH-1:0] frer_ahead;
  wire [ PGT_FRER_LENGTH_WIDTH-1:0] frer_behind;
  wire                             frer_in_front;
  wire                             frer_in_back;
  wire                             frer_seen;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_keep;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_shifted;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_marked;
  wire                             frer_armed;

  // Unpack the state word
  assign frer_gen = frer_word[PGT_FRS_GEN_LSB+:PGT_SEQ_WIDTH];
  assign frer_recov = frer_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH];
  assign frer_history = frer_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH];
  assign frer_remaining = frer_word[PGT_FRS_REMAIN_LSB+:PGT_FRER_TIMEOUT_WIDTH];
  assign frer_take_any = frer_word[PGT_FRS_TAKE_ANY];
  assign frer_generate_on = frer_word[PGT_FRS_GENERATE];
  assign frer_recover_on = frer_word[PGT_FRS_RECOVER];
  assign frer_length = frer_word[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH];
  assign frer_timeout = frer_word[PGT_FRS_TIMEOUT_LSB+:PGT_FRER_TIMEOUT_WIDTH];
  assign frer_recovered = frer_recover_on;

  // Place the number against the window. The history is at most 32 long, so
  // only the low five bits of the distance matter once the high bits are
  // known to be all zeros or all ones.
  assign frer_ahead = frer_seq - frer_recov;
  assign frer_behind = frer_recov[PGT_FRER_LENGTH_WIDTH-1:0] - frer_seq[PGT_FRER_LENGTH_WIDTH-1:0];
  assign frer_distance = frer_ahead[PGT_FRER_LENGTH_WIDTH-1:0];
  assign frer_in_front = (frer_ahead[PGT_SEQ_WIDTH-1:PGT_FRER_LENGTH_WIDTH] == {SEQ_HIGH_WIDTH{1'b0}}) &&
      (frer_distance != {PGT_FRER_LENGTH_WIDTH{1'b0}}) && (frer_distance <= frer_length);
  assign frer_in_back = (frer_ahead == {PGT_SEQ_WIDTH{1'b0}}) ||
      ((frer_ahead[PGT_SEQ_WIDTH-1:PGT_FRER_LENGTH_WIDTH] == {SEQ_HIGH_WIDTH{1'b1}}) &&
      (frer_distance != {PGT_FRER_LENGTH_WIDTH{1'b0}}) && (frer_behind <= frer_length));
  assign frer_seen = frer_history[frer_behind];

  // Prepare both history updates
  assign frer_keep = ~({PGT_FRER_HISTORY_WIDTH{1'b1}} << frer_length << 1);
  assign frer_shifted = ((frer_history << frer_distance) | 1) & frer_keep;
  assign frer_marked = frer_history | ({{(PGT_FRER_HISTORY_WIDTH - 1) {1'b0}}, 1'b1} << frer_behind);

  assign frer_armed = frer_recover_on && !frer_take_any &&
      (frer_timeout != {PGT_FRER_TIMEOUT_WIDTH{1'b0}});

  always @(*) begin
    frer_next_word = frer_word;
    frer_generated = 1'b0;
    frer_discard = 1'b0;
    frer_event = {PGT_FRC_EVENTS{1'b0}};

    case (frer_kind)
      PGT_FRER_KIND_COMMIT: begin
        if (frer_generate_on && !frer_rtag) begin
          // Take the next generated number
          frer_generated = 1'b1;
          frer_next_word[PGT_FRS_GEN_LSB+:PGT_SEQ_WIDTH] = frer_gen + 1'b1;
        end else if (frer_recover_on && !frer_rtag) begin
          frer_event[PGT_FRC_UNTAGGED] = 1'b1;
          frer_discard = 1'b1;
        end else if (frer_recover_on) begin
          frer_event[PGT_FRC_TAGGED] = 1'b1;
          if (frer_take_any) begin
            // Start the window at this number
            frer_event[PGT_FRC_PASSED] = 1'b1;
            frer_next_word[PGT_FRS_TAKE_ANY] = 1'b0;
            frer_next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH] = frer_seq;
            frer_next_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH] = 1;
            frer_next_word[PGT_FRS_REMAIN_LSB+:PGT_FRER_TIMEOUT_WIDTH] = frer_timeout;
          end else if (frer_in_front) begin
            // Move the window forward
            frer_event[PGT_FRC_PASSED] = 1'b1;
            frer_event[PGT_FRC_OUT_OF_ORDER] = (frer_distance != 1);
            frer_event[PGT_FRC_LOST] = 1'b1;
            frer_next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH] = frer_seq;
            frer_next_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH] = frer_shifted;
            frer_next_word[PGT_FRS_REMAIN_LSB+:PGT_FRER_TIMEOUT_WIDTH] = frer_timeout;
          end else if (frer_in_back && frer_seen) begin
            frer_event[PGT_FRC_DISCARDED] = 1'b1;
            frer_discard = 1'b1;
          end else if (frer_in_back) begin
            // Fill a gap behind the window head
            frer_event[PGT_FRC_PASSED] = 1'b1;
            frer_event[PGT_FRC_OUT_OF_ORDER] = 1'b1;
            frer_next_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH] = frer_marked;
            frer_next_word[PGT_FRS_REMAIN_LSB+:PGT_FRER_TIMEOUT_WIDTH] = frer_timeout;
          end else begin
            frer_event[PGT_FRC_ROGUE] = 1'b1;
            frer_discard = 1'b1;
          end
        end
      end

      PGT_FRER_KIND_SCAN: begin
        // Count down an armed timer and reset the stream at zero
        if (frer_armed) begin
          frer_next_word[PGT_FRS_REMAIN_LSB+:PGT_FRER_TIMEOUT_WIDTH] = frer_remaining - 1'b1;
          if (frer_remaining == 1) begin
            frer_event[PGT_FRC_RESETS] = 1'b1;
            frer_next_word[PGT_FRS_TAKE_ANY] = 1'b1;
            frer_next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH] = {PGT_SEQ_WIDTH{1'b1}};
            frer_next_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH] = 0;
          end
        end
      end

      PGT_FRER_KIND_CONFIG: begin
        frer_next_word[PGT_FRS_GENERATE] = frer_cfg[PGT_FRER_CFG_GENERATE];
        frer_next_word[PGT_FRS_RECOVER] = frer_cfg[PGT_FRER_CFG_RECOVER];
        frer_next_word[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH] =
            frer_cfg[PGT_FRER_CFG_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH];
        frer_next_word[PGT_FRS_TIMEOUT_LSB+:PGT_FRER_TIMEOUT_WIDTH] =
            frer_cfg[PGT_FRER_CFG_TIMEOUT_LSB+:PGT_FRER_TIMEOUT_WIDTH];

        // Restart recovery on a new history length. A longer window would
        // otherwise take back numbers that have already left the old one.
        if (frer_cfg[PGT_FRER_CFG_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH] != frer_length) begin
          frer_next_word[PGT_FRS_TAKE_ANY] = 1'b1;
          frer_next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH] = {PGT_SEQ_WIDTH{1'b1}};
          frer_next_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH] = 0;
        end
      end

      PGT_FRER_KIND_RESET: begin
        frer_event[PGT_FRC_RESETS] = 1'b1;
        frer_next_word[PGT_FRS_TAKE_ANY] = 1'b1;
        frer_next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH] = {PGT_SEQ_WIDTH{1'b1}};
        frer_next_word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH] = 0;
      end

      PGT_FRER_KIND_CLEAR: begin
        frer_next_word = {PGT_FRS_WIDTH{1'b0}};
        frer_next_word[PGT_FRS_TAKE_ANY] = 1'b1;
        frer_next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH] = {PGT_SEQ_WIDTH{1'b1}};
      end

      default: begin
      end
    endcase
  end

endmodule
