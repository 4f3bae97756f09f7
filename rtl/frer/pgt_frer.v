// Frame replication and elimination

module pgt_frer (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    cfg_frer_latent,
    scan_tick,
    frer_cmd_valid,
    frer_cmd_op,
    frer_cmd_handle,
    frer_cmd_counter,
    frer_cmd_cfg,
    frer_cmd_done,
    frer_rsp_cfg,
    frer_rsp_state,
    frer_rsp_count,
    evt_frer_latent,
    frer_busy
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  // Commits from the commit arbiter
  input wire in_valid;
  output wire in_ready;
  input wire [PGT_CMT_WIDTH-1:0] in_data;

  // Commits to the buffer manager
  output wire out_valid;
  input wire out_ready;
  output wire [PGT_CMT_WIDTH-1:0] out_data;

  // Configuration and the scan tick (one cycle every FRER_TICK core cycles)
  input wire [PGT_FRER_LATENT_WIDTH-1:0] cfg_frer_latent;
  input wire scan_tick;

  // Software access
  input wire frer_cmd_valid;
  input wire [PGT_FRER_OP_WIDTH-1:0] frer_cmd_op;
  input wire [PGT_STREAM_WIDTH-1:0] frer_cmd_handle;
  input wire [PGT_FRER_SELECT_WIDTH-1:0] frer_cmd_counter;
  input wire [PGT_FRER_CFG_WIDTH-1:0] frer_cmd_cfg;
  output wire frer_cmd_done;
  output wire [PGT_FRER_CFG_WIDTH-1:0] frer_rsp_cfg;
  output wire [PGT_FRER_STATE_WIDTH-1:0] frer_rsp_state;
  output wire [PGT_FRC_WIDTH-1:0] frer_rsp_count;

  // Latent error event and pending work
  output wire evt_frer_latent;
  output wire frer_busy;

  localparam integer QUEUE_COUNT_WIDTH = 4;
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_DEPTH = 8;

  reg                              frer_cmd_pending;
  reg  [                      1:0] frer_cmd_op_q;
  reg  [     PGT_STREAM_WIDTH-1:0] frer_cmd_handle_q;
  reg  [PGT_FRER_SELECT_WIDTH-1:0] frer_cmd_select_q;
  reg  [                     31:0] frer_cmd_cfg_q;

  wire                             frer_sweep_valid;
  wire                             frer_sweep_clear;
  wire [     PGT_STREAM_WIDTH-1:0] frer_sweep_handle;
  wire                             frer_sweep_latent;
  wire                             frer_sweep_busy;
  wire                             frer_sweep_take;
  wire                             frer_cmd_hold;
  wire                             frer_commit_take;
  wire                             frer_cmd_take;
  wire                             frer_cmd_ready;
  wire                             frer_commit_hit;

  reg  [  PGT_FRER_KIND_WIDTH-1:0] frer_enter_kind;
  reg  [     PGT_STREAM_WIDTH-1:0] frer_enter_handle;

  wire [  PGT_FRER_KIND_WIDTH-1:0] frer_kind_s4;
  wire [     PGT_STREAM_WIDTH-1:0] frer_handle_s4;
  wire [        PGT_CMT_WIDTH-1:0] frer_record_s4;
  wire [PGT_FRER_SELECT_WIDTH-1:0] frer_select_s4;
  wire                             frer_latent_s4;
  wire [       PGT_FRC_EVENTS-1:0] frer_event_s4;
  wire [PGT_FRER_HISTORY_WIDTH-1:0] frer_history_s4;
  wire [PGT_FRER_LENGTH_WIDTH-1:0] frer_length_s4;
  wire [PGT_FRER_LENGTH_WIDTH-1:0] frer_distance_s4;
  wire [                     31:0] frer_rsp_cfg_s4;
  wire [                     31:0] frer_rsp_state_s4;
  wire                             frer_state_busy;
  wire                             frer_count_busy;

  wire                             frer_push_s4;
  reg  [    QUEUE_COUNT_WIDTH-1:0] frer_inflight;
  wire [    QUEUE_COUNT_WIDTH-1:0] frer_queue_count;

  // Hold a command until it enters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_cmd_pending <= 1'b0;
    end else if (frer_cmd_valid) begin
      frer_cmd_pending <= 1'b1;
    end else if (frer_cmd_take) begin
      frer_cmd_pending <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (frer_cmd_valid) begin
      frer_cmd_op_q <= frer_cmd_op;
      frer_cmd_handle_q <= frer_cmd_handle;
      frer_cmd_select_q <= frer_cmd_counter;
      frer_cmd_cfg_q <= frer_cmd_cfg;
    end
  end

  // Admit one operation per cycle: the clear, then a commit, a command and a
  // scan visit. A command waits for the scans of earlier ticks to pass its
  // handle. Once it may go, it closes in_ready for one cycle, so commits
  // cannot hold it off. The reset level gates in_ready directly, because the
  // flops behind it are undefined until the first clock edge in reset.
  assign frer_cmd_ready = frer_cmd_pending && !frer_cmd_hold && !frer_sweep_clear;
  assign in_ready = rst_n && !frer_sweep_clear && !frer_cmd_ready &&
      ((frer_inflight + frer_queue_count) < QUEUE_DEPTH);
  assign frer_commit_take = in_valid && in_ready;
  assign frer_cmd_take = frer_cmd_ready;
  assign frer_sweep_take = frer_sweep_valid &&
      (frer_sweep_clear || (!frer_commit_take && !frer_cmd_ready));

  assign frer_commit_hit = in_data[PGT_CMT_STREAM_HIT] &&
      (in_data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH] == PGT_STATUS_OK);

  always @(*) begin
    frer_enter_kind   = PGT_FRER_KIND_IDLE;
    frer_enter_handle = frer_sweep_handle;
    if (frer_commit_take) begin
      frer_enter_kind   = frer_commit_hit ? PGT_FRER_KIND_COMMIT : PGT_FRER_KIND_BYPASS;
      frer_enter_handle = in_data[PGT_CMT_HANDLE_LSB+:PGT_STREAM_WIDTH];
    end else if (frer_cmd_take) begin
      frer_enter_handle = frer_cmd_handle_q;
      case (frer_cmd_op_q)
        PGT_FRER_OP_CONFIG: frer_enter_kind = PGT_FRER_KIND_CONFIG;
        PGT_FRER_OP_RESET:  frer_enter_kind = PGT_FRER_KIND_RESET;
        default:            frer_enter_kind = PGT_FRER_KIND_READ;
      endcase
    end else if (frer_sweep_take) begin
      frer_enter_kind = frer_sweep_clear ? PGT_FRER_KIND_CLEAR : PGT_FRER_KIND_SCAN;
    end
  end

  pgt_frer_sweep u_sweep (
      .clk              (clk),
      .rst_n            (rst_n),
      .scan_tick        (scan_tick),
      .cfg_latent_period(cfg_frer_latent[15:0]),
      .frer_sweep_take  (frer_sweep_take),
      .frer_cmd_capture (frer_cmd_valid),
      .frer_cmd_handle  (frer_cmd_handle_q),
      .frer_cmd_hold    (frer_cmd_hold),
      .frer_sweep_valid (frer_sweep_valid),
      .frer_sweep_clear (frer_sweep_clear),
      .frer_sweep_handle(frer_sweep_handle),
      .frer_sweep_latent(frer_sweep_latent),
      .frer_sweep_busy  (frer_sweep_busy)
  );

  pgt_frer_state u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .frer_enter_kind  (frer_enter_kind),
      .frer_enter_handle(frer_enter_handle),
      .frer_enter_record(in_data),
      .frer_enter_cfg   (frer_cmd_cfg_q),
      .frer_enter_select(frer_cmd_select_q),
      .frer_enter_latent(frer_sweep_take && frer_sweep_latent),
      .frer_kind_s4     (frer_kind_s4),
      .frer_handle_s4   (frer_handle_s4),
      .frer_record_s4   (frer_record_s4),
      .frer_select_s4   (frer_select_s4),
      .frer_latent_s4   (frer_latent_s4),
      .frer_event_s4    (frer_event_s4),
      .frer_history_s4  (frer_history_s4),
      .frer_length_s4   (frer_length_s4),
      .frer_distance_s4 (frer_distance_s4),
      .frer_rsp_cfg_s4  (frer_rsp_cfg_s4),
      .frer_rsp_state_s4(frer_rsp_state_s4),
      .frer_state_busy  (frer_state_busy)
  );

  pgt_frer_count u_count (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_latent_threshold(cfg_frer_latent[31:16]),
      .frer_kind_s4        (frer_kind_s4),
      .frer_handle_s4      (frer_handle_s4),
      .frer_select_s4      (frer_select_s4),
      .frer_latent_s4      (frer_latent_s4),
      .frer_event_s4       (frer_event_s4),
      .frer_history_s4     (frer_history_s4),
      .frer_length_s4      (frer_length_s4),
      .frer_distance_s4    (frer_distance_s4),
      .frer_rsp_cfg_s4     (frer_rsp_cfg_s4),
      .frer_rsp_state_s4   (frer_rsp_state_s4),
      .frer_cmd_done       (frer_cmd_done),
      .frer_rsp_cfg        (frer_rsp_cfg),
      .frer_rsp_state      (frer_rsp_state),
      .frer_rsp_count      (frer_rsp_count),
      .evt_frer_latent     (evt_frer_latent),
      .frer_count_busy     (frer_count_busy)
  );

  // Count the commits between admission and the queue, so that each admitted
  // commit has a queue slot waiting for it
  assign frer_push_s4 = (frer_kind_s4 == PGT_FRER_KIND_COMMIT) ||
      (frer_kind_s4 == PGT_FRER_KIND_BYPASS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_inflight <= {QUEUE_COUNT_WIDTH{1'b0}};
    end else if (frer_commit_take && !frer_push_s4) begin
      frer_inflight <= frer_inflight + 1'b1;
    end else if (!frer_commit_take && frer_push_s4) begin
      frer_inflight <= frer_inflight - 1'b1;
    end
  end

  pgt_frer_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (frer_push_s4),
      .push_data  (frer_record_s4),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .queue_count(frer_queue_count)
  );

  // Count arriving work as well, so that the slice clock stays on from the
  // cycle in which it arrives
  assign frer_busy = in_valid || scan_tick || frer_cmd_valid || frer_cmd_pending ||
      frer_sweep_busy || frer_state_busy || frer_count_busy || out_valid;

endmodule
