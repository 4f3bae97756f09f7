// FRER stream state pipeline

module pgt_frer_state (
    clk,
    rst_n,
    frer_enter_kind,
    frer_enter_handle,
    frer_enter_record,
    frer_enter_cfg,
    frer_enter_select,
    frer_enter_latent,
    frer_kind_s4,
    frer_handle_s4,
    frer_record_s4,
    frer_select_s4,
    frer_latent_s4,
    frer_event_s4,
    frer_history_s4,
    frer_length_s4,
    frer_distance_s4,
    frer_rsp_cfg_s4,
    frer_rsp_state_s4,
    frer_state_busy
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_FRER_KIND_WIDTH-1:0] frer_enter_kind;
  input wire [PGT_STREAM_WIDTH-1:0] frer_enter_handle;
  input wire [PGT_CMT_WIDTH-1:0] frer_enter_record;
  input wire [PGT_FRER_CFG_WIDTH-1:0] frer_enter_cfg;
  input wire [PGT_FRER_SELECT_WIDTH-1:0] frer_enter_select;
  input wire frer_enter_latent;
  output reg [PGT_FRER_KIND_WIDTH-1:0] frer_kind_s4;
  output reg [PGT_STREAM_WIDTH-1:0] frer_handle_s4;
  output reg [PGT_CMT_WIDTH-1:0] frer_record_s4;
  output reg [PGT_FRER_SELECT_WIDTH-1:0] frer_select_s4;
  output reg frer_latent_s4;
  output reg [PGT_FRC_EVENTS-1:0] frer_event_s4;
  output reg [PGT_FRER_HISTORY_WIDTH-1:0] frer_history_s4;
  output reg [PGT_FRER_LENGTH_WIDTH-1:0] frer_length_s4;
  output reg [PGT_FRER_LENGTH_WIDTH-1:0] frer_distance_s4;
  output reg [PGT_FRER_CFG_WIDTH-1:0] frer_rsp_cfg_s4;
  output reg [PGT_FRER_STATE_WIDTH-1:0] frer_rsp_state_s4;
  output wire frer_state_busy;


  reg  [   PGT_FRER_KIND_WIDTH-1:0] frer_kind_s2;
  reg  [      PGT_STREAM_WIDTH-1:0] frer_handle_s2;
  reg  [         PGT_CMT_WIDTH-1:0] frer_record_s2;
  reg  [                      31:0] frer_cfg_s2;
  reg  [ PGT_FRER_SELECT_WIDTH-1:0] frer_select_s2;
  reg                               frer_latent_s2;

  reg  [   PGT_FRER_KIND_WIDTH-1:0] frer_kind_s3;
  reg  [      PGT_STREAM_WIDTH-1:0] frer_handle_s3;
  reg  [         PGT_CMT_WIDTH-1:0] frer_record_s3;
  reg  [                      31:0] frer_cfg_s3;
  reg  [ PGT_FRER_SELECT_WIDTH-1:0] frer_select_s3;
  reg                               frer_latent_s3;
  wire [         PGT_FRS_WIDTH-1:0] frer_word_s3;
  wire [         PGT_FRS_WIDTH-1:0] frer_next_word_s3;
  wire                              frer_rtag_s3;
  wire [         PGT_SEQ_WIDTH-1:0] frer_seq_s3;
  wire                              frer_generated_s3;
  wire                              frer_discard_s3;
  wire [        PGT_FRC_EVENTS-1:0] frer_event_s3;
  wire [ PGT_FRER_LENGTH_WIDTH-1:0] frer_distance_s3;
  wire                              frer_recovered_s3;
  reg  [         PGT_CMT_WIDTH-1:0] frer_record_out_s3;

  reg  [         PGT_FRS_WIDTH-1:0] frer_word_s4;

  // Read the stream word, forwarding the words still being written

  pgt_frer_forward_ram #(
      .WIDTH(PGT_FRS_WIDTH)
  ) u_state_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_kind    (frer_enter_kind),
      .read_handle  (frer_enter_handle),
      .middle_handle(frer_handle_s2),
      .last_handle  (frer_handle_s3),
      .write_kind   (frer_kind_s4),
      .write_handle (frer_handle_s4),
      .write_word   (frer_word_s4),
      .last_word    (frer_word_s3)
  );

  // Stage 2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_kind_s2 <= PGT_FRER_KIND_IDLE;
    end else begin
      frer_kind_s2 <= frer_enter_kind;
    end
  end

  always @(posedge clk) begin
    frer_handle_s2 <= frer_enter_handle;
    frer_record_s2 <= frer_enter_record;
    frer_cfg_s2 <= frer_enter_cfg;
    frer_select_s2 <= frer_enter_select;
    frer_latent_s2 <= frer_enter_latent;
  end

  // Stage 3 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_kind_s3 <= PGT_FRER_KIND_IDLE;
    end else begin
      frer_kind_s3 <= frer_kind_s2;
    end
  end

  always @(posedge clk) begin
    frer_handle_s3 <= frer_handle_s2;
    frer_record_s3 <= frer_record_s2;
    frer_cfg_s3 <= frer_cfg_s2;
    frer_select_s3 <= frer_select_s2;
    frer_latent_s3 <= frer_latent_s2;
  end

  // Step the state
  assign frer_rtag_s3 = frer_record_s3[PGT_CMT_RTAG];
  assign frer_seq_s3 = frer_record_s3[PGT_CMT_SEQ_LSB+:PGT_SEQ_WIDTH];

  pgt_frer_step u_step (
      .frer_kind     (frer_kind_s3),
      .frer_word     (frer_word_s3),
      .frer_rtag     (frer_rtag_s3),
      .frer_seq      (frer_seq_s3),
      .frer_cfg      (frer_cfg_s3),
      .frer_next_word(frer_next_word_s3),
      .frer_generated(frer_generated_s3),
      .frer_discard  (frer_discard_s3),
      .frer_event    (frer_event_s3),
      .frer_distance (frer_distance_s3),
      .frer_recovered(frer_recovered_s3)
  );

  // Write the number or the verdict into the commit record
  always @(*) begin
    frer_record_out_s3 = frer_record_s3;
    if (frer_generated_s3) begin
      frer_record_out_s3[PGT_CMT_SEQ_LSB+:PGT_SEQ_WIDTH] =
          frer_word_s3[PGT_FRS_GEN_LSB+:PGT_SEQ_WIDTH];
      frer_record_out_s3[PGT_CMT_SEQ_VALID] = 1'b1;
    end
    if (frer_discard_s3) begin
      frer_record_out_s3[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH] = PGT_STATUS_FRER_DISCARD;
    end
  end

  // Stage 4 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_kind_s4 <= PGT_FRER_KIND_IDLE;
    end else begin
      frer_kind_s4 <= frer_kind_s3;
    end
  end

  always @(posedge clk) begin
    frer_handle_s4 <= frer_handle_s3;
    frer_record_s4 <= frer_record_out_s3;
    frer_select_s4 <= frer_select_s3;
    frer_latent_s4 <= frer_latent_s3 && frer_recovered_s3;
    frer_event_s4 <= frer_event_s3;
    frer_history_s4 <= frer_word_s3[PGT_FRS_HISTORY_LSB+:PGT_FRER_HISTORY_WIDTH];
    frer_length_s4 <= frer_word_s3[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH];
    frer_distance_s4 <= frer_distance_s3;
    frer_word_s4 <= frer_next_word_s3;
  end

  // Answer a read with the word before the step
  always @(posedge clk) begin
    frer_rsp_cfg_s4 <= {
      frer_word_s3[PGT_FRS_TIMEOUT_LSB+:PGT_FRER_TIMEOUT_WIDTH],
      3'd0,
      frer_word_s3[PGT_FRS_LENGTH_LSB+:PGT_FRER_LENGTH_WIDTH],
      6'd0,
      frer_word_s3[PGT_FRS_RECOVER],
      frer_word_s3[PGT_FRS_GENERATE]
    };
    frer_rsp_state_s4 <= {
      frer_word_s3[PGT_FRS_RECOV_LSB+:PGT_SEQ_WIDTH], frer_word_s3[PGT_FRS_GEN_LSB+:PGT_SEQ_WIDTH]
    };
  end

  assign frer_state_busy = (frer_kind_s2 != PGT_FRER_KIND_IDLE) ||
      (frer_kind_s3 != PGT_FRER_KIND_IDLE) || (frer_kind_s4 != PGT_FRER_KIND_IDLE);

endmodule
