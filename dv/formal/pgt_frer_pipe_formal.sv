// FRER state pipeline duplicate harness

module pgt_frer_pipe_formal (
    input wire        clk,
    input wire [ 2:0] kind,
    input wire        handle,
    input wire        rtag,
    input wire [15:0] seq,
    input wire [31:0] cfg
);

  `include "pgt_defs.vh"

  localparam integer SEQ_SPACE = 1 << PGT_SEQ_WIDTH;
  localparam [PGT_SEQ_WIDTH-1:0] SEQ_HALF = 1 << (PGT_SEQ_WIDTH - 1);

  reg                               rst_n = 1'b0;
  reg  [         PGT_CMT_WIDTH-1:0] enter_record;
  wire [   PGT_FRER_KIND_WIDTH-1:0] kind_s4;
  wire [      PGT_STREAM_WIDTH-1:0] handle_s4;
  wire [         PGT_CMT_WIDTH-1:0] record_s4;
  wire [ PGT_FRER_SELECT_WIDTH-1:0] select_s4;
  wire                              latent_s4;
  wire [        PGT_FRC_EVENTS-1:0] event_s4;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] history_s4;
  wire [ PGT_FRER_LENGTH_WIDTH-1:0] length_s4;
  wire [ PGT_FRER_LENGTH_WIDTH-1:0] distance_s4;
  wire [                      31:0] rsp_cfg_s4;
  wire [                      31:0] rsp_state_s4;
  wire                              state_busy;
  reg  [ PGT_FRER_LENGTH_WIDTH-1:0] length_s2;
  reg  [ PGT_FRER_LENGTH_WIDTH-1:0] length_s3;
  reg  [ PGT_FRER_LENGTH_WIDTH-1:0] length_s4_cfg;
  reg  [      PGT_STREAM_WIDTH-1:0] watched_handle;
  reg  [         PGT_SEQ_WIDTH-1:0] watched;
  reg                               model_known = 1'b0;
  reg                               model_take_any;
  reg  [         PGT_SEQ_WIDTH-1:0] model_recov;
  reg  [ PGT_FRER_LENGTH_WIDTH-1:0] model_length;
  reg                               watched_passed = 1'b0;
  reg  [           PGT_SEQ_WIDTH:0] advance;

  always @(*) begin
    enter_record = {PGT_CMT_WIDTH{1'b0}};
    enter_record[PGT_CMT_RTAG] = rtag;
    enter_record[PGT_CMT_SEQ_LSB+:PGT_SEQ_WIDTH] = seq[PGT_SEQ_WIDTH-1:0];
  end

  pgt_frer_state u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .frer_enter_kind  (kind),
      .frer_enter_handle(handle),
      .frer_enter_record(enter_record),
      .frer_enter_cfg   (cfg),
      .frer_enter_select({PGT_FRER_SELECT_WIDTH{1'b0}}),
      .frer_enter_latent(1'b0),
      .frer_kind_s4     (kind_s4),
      .frer_handle_s4   (handle_s4),
      .frer_record_s4   (record_s4),
      .frer_select_s4   (select_s4),
      .frer_latent_s4   (latent_s4),
      .frer_event_s4    (event_s4),
      .frer_history_s4  (history_s4),
      .frer_length_s4   (length_s4),
      .frer_distance_s4 (distance_s4),
      .frer_rsp_cfg_s4  (rsp_cfg_s4),
      .frer_rsp_state_s4(rsp_state_s4),
      .frer_state_busy  (state_busy)
  );

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Carry the configured length along with the operation
  always @(posedge clk) begin
    length_s2 <= cfg[PGT_FRER_CFG_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH];
    length_s3 <= length_s2;
    length_s4_cfg <= length_s3;
  end

  // Watch one arbitrary stream and number: start values are free and never change
  always @(posedge clk) begin
    watched_handle <= watched_handle;
    watched <= watched;
  end

  // Judge each finished operation on the watched stream
  wire watched_op = (kind_s4 != PGT_FRER_KIND_IDLE) && (kind_s4 != PGT_FRER_KIND_BYPASS) &&
      (handle_s4 == watched_handle);
  wire [PGT_SEQ_WIDTH-1:0] seq_s4 = record_s4[PGT_CMT_SEQ_LSB+:PGT_SEQ_WIDTH];
  wire recovering = watched_op && (kind_s4 == PGT_FRER_KIND_COMMIT) &&
      rsp_cfg_s4[PGT_FRER_CFG_RECOVER] && record_s4[PGT_CMT_RTAG];
  wire passes = recovering &&
      (record_s4[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH] != PGT_STATUS_FRER_DISCARD);
  wire watched_passes = passes && (seq_s4 == watched);
  wire resets = watched_op && ((kind_s4 == PGT_FRER_KIND_CLEAR) ||
      (kind_s4 == PGT_FRER_KIND_RESET) || event_s4[PGT_FRC_RESETS]);
  wire relength = watched_op && (kind_s4 == PGT_FRER_KIND_CONFIG) &&
      (length_s4_cfg != model_length);

  // Move the window as the specification does on a pass
  wire [PGT_SEQ_WIDTH-1:0] ahead = seq_s4 - model_recov;
  wire moves = passes && (model_take_any || ((ahead != 0) && (ahead < SEQ_HALF)));
  wire [PGT_SEQ_WIDTH-1:0] recov_after = moves ? seq_s4 : model_recov;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_known <= 1'b0;
    end else if (watched_op && (kind_s4 == PGT_FRER_KIND_CLEAR)) begin
      model_known  <= 1'b1;
      model_length <= {PGT_FRER_LENGTH_WIDTH{1'b0}};
    end else if (watched_op && (kind_s4 == PGT_FRER_KIND_CONFIG)) begin
      model_length <= length_s4_cfg;
    end
    if (resets || relength) begin
      model_take_any <= 1'b1;
      model_recov <= {PGT_SEQ_WIDTH{1'b1}};
    end else if (moves) begin
      model_take_any <= 1'b0;
      model_recov <= seq_s4;
    end
  end

  // Count how far recov_seq has moved past the watched number
  wire [PGT_SEQ_WIDTH:0] leave_advance = SEQ_SPACE - model_length;
  wire in_window = model_known && watched_passed && (advance < leave_advance);

  always @(posedge clk) begin
    if (!rst_n || resets || relength) begin
      watched_passed <= 1'b0;
    end else if (watched_passes) begin
      watched_passed <= 1'b1;
      advance <= {1'b0, recov_after - watched};
    end else if (watched_passed && moves && (advance < SEQ_SPACE)) begin
      advance <= advance + ahead;
    end
  end

  // Never pass the watched number twice in its window, and read the newest word
  wire no_repeat = !(in_window && watched_passes);
  wire recov_read = !(model_known && watched_op && !model_take_any &&
      (kind_s4 != PGT_FRER_KIND_CLEAR)) ||
      (rsp_state_s4[PGT_SEQ_WIDTH+:PGT_SEQ_WIDTH] == model_recov);

  // Hold the stored word of the watched stream to the model
  wire [PGT_FRS_WIDTH-1:0] stored = u_state.u_state_ram.u_ram.g_array.memory[watched_handle];
  wire [PGT_SEQ_WIDTH-1:0] stored_recov = stored[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH];
  wire [PGT_FRER_HISTORY_WIDTH-1:0] stored_history =
      stored[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH];
  wire stored_known = !model_known || ((stored[PGT_FRS_TAKE_ANY] == model_take_any) &&
      (model_take_any || (stored_recov == model_recov)) &&
      (stored[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH] == model_length));
  wire advance_known = !(model_known && watched_passed) || advance[PGT_SEQ_WIDTH] ||
      ((advance[PGT_SEQ_WIDTH-1:0] == model_recov - watched) && !model_take_any);
  wire watched_marked = !(model_known && watched_passed) || (advance > model_length) ||
      stored_history[advance[PGT_FRER_LENGTH_WIDTH-1:0]];

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (no_repeat);
      assert (recov_read);
      assert (stored_known);
      assert (advance_known);
      assert (watched_marked);
    end
  end

  always @(posedge clk) begin
    cover (in_window && recovering && (seq_s4 == watched) && (advance != 0));
    cover (passes && $past(passes) && (handle_s4 == $past(handle_s4)));
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) no_repeat);
  assert property (@(posedge clk) disable iff (!rst_n) recov_read);
  assert property (@(posedge clk) disable iff (!rst_n) stored_known);
  assert property (@(posedge clk) disable iff (!rst_n) advance_known);
  assert property (@(posedge clk) disable iff (!rst_n) watched_marked);
`endif

endmodule
