// FRER counter pipeline

module pgt_frer_count (
    clk,
    rst_n,
    cfg_latent_threshold,
    frer_kind_s4,
    frer_handle_s4,
    frer_select_s4,
    frer_latent_s4,
    frer_event_s4,
    frer_history_s4,
    frer_length_s4,
    frer_distance_s4,
    frer_rsp_cfg_s4,
    frer_rsp_state_s4,
    frer_cmd_done,
    frer_rsp_cfg,
    frer_rsp_state,
    frer_rsp_count,
    evt_frer_latent,
    frer_count_busy
);

  `include "pgt_defs.vh"

  localparam integer ROW_WIDTH = PGT_FRC_WORDS * PGT_FRC_WIDTH;
  localparam integer LOST_WIDTH = PGT_FRER_LENGTH_WIDTH + 1;
  localparam integer THRESHOLD_WIDTH = 16;
  localparam [PGT_FRER_SELECT_WIDTH-1:0] SELECT_LIMIT = PGT_FRC_READABLE[PGT_FRER_SELECT_WIDTH-1:0];

  input wire clk;
  input wire rst_n;
  input wire [THRESHOLD_WIDTH-1:0] cfg_latent_threshold;
  input wire [PGT_FRER_KIND_WIDTH-1:0] frer_kind_s4;
  input wire [PGT_STREAM_WIDTH-1:0] frer_handle_s4;
  input wire [PGT_FRER_SELECT_WIDTH-1:0] frer_select_s4;
  input wire frer_latent_s4;
  input wire [PGT_FRC_EVENTS-1:0] frer_event_s4;
  input wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_history_s4;
  input wire [PGT_FRER_LENGTH_WIDTH-1:0] frer_length_s4;
  input wire [PGT_FRER_LENGTH_WIDTH-1:0] frer_distance_s4;
  input wire [PGT_FRER_CFG_WIDTH-1:0] frer_rsp_cfg_s4;
  input wire [PGT_FRER_STATE_WIDTH-1:0] frer_rsp_state_s4;
  output reg frer_cmd_done;
  output reg [PGT_FRER_CFG_WIDTH-1:0] frer_rsp_cfg;
  output reg [PGT_FRER_STATE_WIDTH-1:0] frer_rsp_state;
  output reg [PGT_FRC_WIDTH-1:0] frer_rsp_count;
  output reg evt_frer_latent;
  output wire frer_count_busy;

  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_window_s4;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_behind_s4;
  wire [ PGT_FRER_LENGTH_WIDTH-1:0] frer_remain_s4;

  reg  [   PGT_FRER_KIND_WIDTH-1:0] frer_kind_s5;
  reg  [      PGT_STREAM_WIDTH-1:0] frer_handle_s5;
  reg  [ PGT_FRER_SELECT_WIDTH-1:0] frer_select_s5;
  reg                               frer_latent_s5;
  reg  [        PGT_FRC_EVENTS-1:0] frer_event_s5;
  reg  [PGT_FRER_HISTORY_WIDTH-1:0] frer_gap_s5;
  reg  [                      31:0] frer_rsp_cfg_s5;
  reg  [                      31:0] frer_rsp_state_s5;
  reg  [            LOST_WIDTH-1:0] frer_lost_s5;
  integer                           bit_index;

  reg  [   PGT_FRER_KIND_WIDTH-1:0] frer_kind_s6;
  reg  [      PGT_STREAM_WIDTH-1:0] frer_handle_s6;
  reg  [ PGT_FRER_SELECT_WIDTH-1:0] frer_select_s6;
  reg                               frer_latent_s6;
  reg  [        PGT_FRC_EVENTS-1:0] frer_event_s6;
  reg  [            LOST_WIDTH-1:0] frer_lost_s6;
  reg  [                      31:0] frer_rsp_cfg_s6;
  reg  [                      31:0] frer_rsp_state_s6;
  wire [             ROW_WIDTH-1:0] frer_row_s6;
  reg  [             ROW_WIDTH-1:0] frer_next_row_s6;
  wire [         PGT_FRC_WIDTH-1:0] frer_balance_s6;
  wire [         PGT_FRC_WIDTH-1:0] frer_magnitude_s6;
  wire                              frer_latent_hit_s6;
  reg  [         PGT_FRC_WIDTH-1:0] frer_count_s6;
  integer                           word_index;

  reg  [   PGT_FRER_KIND_WIDTH-1:0] frer_kind_s7;
  reg  [      PGT_STREAM_WIDTH-1:0] frer_handle_s7;
  reg  [             ROW_WIDTH-1:0] frer_row_s7;

  // Read the row, forwarding the rows still being written

  pgt_frer_forward_ram #(
      .WIDTH(ROW_WIDTH)
  ) u_count_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_kind    (frer_kind_s4),
      .read_handle  (frer_handle_s4),
      .middle_handle(frer_handle_s5),
      .last_handle  (frer_handle_s6),
      .write_kind   (frer_kind_s7),
      .write_handle (frer_handle_s7),
      .write_word   (frer_row_s7),
      .last_word    (frer_row_s6)
  );

  // Mark the empty history positions that a forward step pushes out
  assign frer_remain_s4 = frer_length_s4 - frer_distance_s4 + 1'b1;
  assign frer_window_s4 = ~({PGT_FRER_HISTORY_WIDTH{1'b1}} << frer_length_s4 << 1);
  assign frer_behind_s4 = ~({PGT_FRER_HISTORY_WIDTH{1'b1}} << frer_remain_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_kind_s5 <= PGT_FRER_KIND_IDLE;
    end else begin
      frer_kind_s5 <= frer_kind_s4;
    end
  end

  always @(posedge clk) begin
    frer_handle_s5 <= frer_handle_s4;
    frer_select_s5 <= frer_select_s4;
    frer_latent_s5 <= frer_latent_s4;
    frer_event_s5 <= frer_event_s4;
    frer_gap_s5 <= frer_event_s4[PGT_FRC_LOST] ?
        (~frer_history_s4 & frer_window_s4 & ~frer_behind_s4) : {PGT_FRER_HISTORY_WIDTH{1'b0}};
    frer_rsp_cfg_s5 <= frer_rsp_cfg_s4;
    frer_rsp_state_s5 <= frer_rsp_state_s4;
  end

  // Count the lost positions
  always @(*) begin
    frer_lost_s5 = {LOST_WIDTH{1'b0}};
    for (bit_index = 0; bit_index < PGT_FRER_HISTORY_WIDTH; bit_index = bit_index + 1) begin
      frer_lost_s5 = frer_lost_s5 + {{(LOST_WIDTH - 1) {1'b0}}, frer_gap_s5[bit_index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_kind_s6 <= PGT_FRER_KIND_IDLE;
    end else begin
      frer_kind_s6 <= frer_kind_s5;
    end
  end

  always @(posedge clk) begin
    frer_handle_s6 <= frer_handle_s5;
    frer_select_s6 <= frer_select_s5;
    frer_latent_s6 <= frer_latent_s5;
    frer_event_s6 <= frer_event_s5;
    frer_lost_s6 <= frer_lost_s5;
    frer_rsp_cfg_s6 <= frer_rsp_cfg_s5;
    frer_rsp_state_s6 <= frer_rsp_state_s5;
  end

  // Test the latent balance against the threshold, which needs only the
  // magnitude of a two's complement value
  assign frer_balance_s6 = frer_row_s6[PGT_FRC_BALANCE*PGT_FRC_WIDTH+:PGT_FRC_WIDTH];
  assign frer_magnitude_s6 = frer_balance_s6[PGT_FRC_WIDTH-1] ? ~frer_balance_s6 : frer_balance_s6;
  assign frer_latent_hit_s6 = (frer_kind_s6 == PGT_FRER_KIND_SCAN) && frer_latent_s6 &&
      ((frer_magnitude_s6[PGT_FRC_WIDTH-1:THRESHOLD_WIDTH] != 0) ||
      (frer_balance_s6[PGT_FRC_WIDTH-1] ? (frer_magnitude_s6[THRESHOLD_WIDTH-1:0] >= cfg_latent_threshold) :
      (frer_magnitude_s6[THRESHOLD_WIDTH-1:0] > cfg_latent_threshold)));

  // Add the increments of this operation
  always @(*) begin
    for (word_index = 0; word_index < PGT_FRC_EVENTS; word_index = word_index + 1) begin
      frer_next_row_s6[word_index*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] =
          frer_row_s6[word_index*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] +
          {{(PGT_FRC_WIDTH - 1) {1'b0}}, frer_event_s6[word_index]};
    end
    frer_next_row_s6[PGT_FRC_LOST*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] =
        frer_row_s6[PGT_FRC_LOST*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] +
        {{(PGT_FRC_WIDTH - LOST_WIDTH) {1'b0}}, frer_lost_s6};
    frer_next_row_s6[PGT_FRC_LATENT*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] =
        frer_row_s6[PGT_FRC_LATENT*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] +
        {{(PGT_FRC_WIDTH - 1) {1'b0}}, frer_latent_hit_s6};

    // Keep passes less discards since the last latent test
    if ((frer_kind_s6 == PGT_FRER_KIND_SCAN) && frer_latent_s6) begin
      frer_next_row_s6[PGT_FRC_BALANCE*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] = {PGT_FRC_WIDTH{1'b0}};
    end else if (frer_event_s6[PGT_FRC_PASSED]) begin
      frer_next_row_s6[PGT_FRC_BALANCE*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] = frer_balance_s6 + 1'b1;
    end else if (frer_event_s6[PGT_FRC_DISCARDED]) begin
      frer_next_row_s6[PGT_FRC_BALANCE*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] = frer_balance_s6 - 1'b1;
    end else begin
      frer_next_row_s6[PGT_FRC_BALANCE*PGT_FRC_WIDTH+:PGT_FRC_WIDTH] = frer_balance_s6;
    end

    if (frer_kind_s6 == PGT_FRER_KIND_CLEAR) begin
      frer_next_row_s6 = {ROW_WIDTH{1'b0}};
    end
  end

  // Select the counter for a read
  always @(*) begin
    frer_count_s6 = {PGT_FRC_WIDTH{1'b0}};
    if (frer_select_s6 < SELECT_LIMIT) begin
      frer_count_s6 = frer_row_s6[frer_select_s6*PGT_FRC_WIDTH+:PGT_FRC_WIDTH];
    end
  end

  // Stage 7 registers, the row write and the responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_kind_s7 <= PGT_FRER_KIND_IDLE;
      frer_cmd_done <= 1'b0;
      evt_frer_latent <= 1'b0;
    end else begin
      frer_kind_s7 <= frer_kind_s6;
      frer_cmd_done <= (frer_kind_s6 == PGT_FRER_KIND_READ) ||
          (frer_kind_s6 == PGT_FRER_KIND_CONFIG) || (frer_kind_s6 == PGT_FRER_KIND_RESET);
      evt_frer_latent <= frer_latent_hit_s6;
    end
  end

  always @(posedge clk) begin
    frer_handle_s7 <= frer_handle_s6;
    frer_row_s7 <= frer_next_row_s6;
    frer_rsp_cfg <= frer_rsp_cfg_s6;
    frer_rsp_state <= frer_rsp_state_s6;
    frer_rsp_count <= frer_count_s6;
  end

  assign frer_count_busy = (frer_kind_s5 != PGT_FRER_KIND_IDLE) ||
      (frer_kind_s6 != PGT_FRER_KIND_IDLE) || (frer_kind_s7 != PGT_FRER_KIND_IDLE);

endmodule
