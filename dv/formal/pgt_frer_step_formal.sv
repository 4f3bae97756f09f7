// FRER recovery step duplicate harness

module pgt_frer_step_formal (
    input wire         clk,
    input wire [  2:0] kind,
    input wire         rtag,
    input wire [ 15:0] seq,
    input wire [ 31:0] cfg,
    input wire [103:0] loose
);

  `include "pgt_defs.vh"

  localparam integer SEQ_SPACE = 1 << PGT_SEQ_WIDTH;

  reg  [        PGT_FRS_WIDTH-1:0] kept;
  wire [        PGT_FRS_WIDTH-1:0] word;
  wire [        PGT_FRS_WIDTH-1:0] next_word;
  wire                             generated;
  wire                             discard;
  wire [       PGT_FRC_EVENTS-1:0] event_flags;
  wire [PGT_FRER_LENGTH_WIDTH-1:0] distance;
  wire                             recovered;
  reg  [        PGT_SEQ_WIDTH-1:0] watched;
  reg                              watched_passed = 1'b0;
  reg  [          PGT_SEQ_WIDTH:0] advance;

  pgt_frer_step u_step (
      .frer_kind     (kind),
      .frer_word     (word),
      .frer_rtag     (rtag),
      .frer_seq      (seq[PGT_SEQ_WIDTH-1:0]),
      .frer_cfg      (cfg),
      .frer_next_word(next_word),
      .frer_generated(generated),
      .frer_discard  (discard),
      .frer_event    (event_flags),
      .frer_distance (distance),
      .frer_recovered(recovered)
  );

  // Start from any state word and keep the window fields of the stepped one
  //
  // The other fields are free in every step, which covers every value the
  // generator, the timer and the flags could take.
  localparam [PGT_FRS_WIDTH-1:0] KEEP = ({PGT_FRS_WIDTH{1'b0}} | {PGT_SEQ_WIDTH{1'b1}}) <<
      PGT_FRS_RECOV_LSB | ({PGT_FRS_WIDTH{1'b0}} | {PGT_FRER_HISTORY_WIDTH{1'b1}}) <<
      PGT_FRS_HISTORY_LSB | ({PGT_FRS_WIDTH{1'b0}} | {PGT_FRER_LENGTH_WIDTH{1'b1}}) <<
      PGT_FRS_LENGTH_LSB | ({PGT_FRS_WIDTH{1'b0}} | 1'b1) << PGT_FRS_TAKE_ANY;

  assign word = (kept & KEEP) | (loose & ~KEEP);

  always @(posedge clk) begin
    kept <= next_word;
  end

  // Watch one arbitrary number: its start value is free and it never changes
  always @(posedge clk) begin
    watched <= watched;
  end

  // Take the verdict as the specification defines it
  wire [PGT_SEQ_WIDTH-1:0] recov_now = word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH];
  wire [PGT_SEQ_WIDTH-1:0] recov_next = next_word[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH];
  wire [PGT_FRER_LENGTH_WIDTH-1:0] length_now = word[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH];
  wire [PGT_FRER_LENGTH_WIDTH-1:0] length_next =
      next_word[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH];
  wire recovering = (kind == PGT_FRER_KIND_COMMIT) && word[PGT_FRS_RECOVER] && rtag;
  wire passes = recovering && !discard;
  wire watched_passes = passes && (seq[PGT_SEQ_WIDTH-1:0] == watched);

  // The window is left once recov_seq is 2^S - H + 1 past the number
  wire [PGT_SEQ_WIDTH:0] leave_advance = SEQ_SPACE - length_now;
  wire in_window = watched_passed && (advance < leave_advance);
  wire [PGT_SEQ_WIDTH-1:0] moved = recov_next - recov_now;

  // End the watch at a reset, which sets take_any, and at a change of H
  always @(posedge clk) begin
    if (next_word[PGT_FRS_TAKE_ANY] || (length_next != length_now)) begin
      watched_passed <= 1'b0;
      advance <= {(PGT_SEQ_WIDTH + 1) {1'b0}};
    end else if (watched_passes) begin
      watched_passed <= 1'b1;
      advance <= {1'b0, recov_next - watched};
    end else if (watched_passed && (advance < SEQ_SPACE)) begin
      advance <= advance + moved;
    end
  end

  wire no_repeat = !(in_window && watched_passes);

  // Hold the window facts that make the proof inductive
  wire [PGT_FRER_HISTORY_WIDTH-1:0] history_now = word[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH];
  wire advance_known = !watched_passed || advance[PGT_SEQ_WIDTH] ||
      ((advance[PGT_SEQ_WIDTH-1:0] == recov_now - watched) && !word[PGT_FRS_TAKE_ANY]);
  wire watched_marked = !watched_passed || (advance > length_now) ||
      history_now[advance[PGT_FRER_LENGTH_WIDTH-1:0]];

`ifdef FORMAL
  always @(*) begin
    assert (no_repeat);
    assert (advance_known);
    assert (watched_marked);
  end

  always @(posedge clk) begin
    cover (in_window && recovering && (seq[PGT_SEQ_WIDTH-1:0] == watched) && discard &&
           (advance != 0));
    cover (watched_passed && !in_window && watched_passes);
  end
`else
  assert property (@(posedge clk) no_repeat);
  assert property (@(posedge clk) advance_known);
  assert property (@(posedge clk) watched_marked);
`endif

endmodule
