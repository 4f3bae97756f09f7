// Gate engine behind the close sign rule of the entry reader

module pgt_gate_engine_ruled (
    clk,
    rst_n,
    now,
    ptp_ns_low,
    enable,
    armed,
    arm_event,
    new_bank,
    bank_last,
    until_live,
    until_lead,
    realign_freeze,
    realign_load,
    load_pseudo,
    load_bank,
    load_index,
    load_start,
    load_hold,
    load_carry_kept,
    load_carry_keeps,
    load_cycle_start,
    realign_shown,
    arm_busy,
    fetching,
    request,
    request_bank,
    request_index,
    request_start,
    request_swap,
    request_pseudo,
    request_first,
    grant,
    set_valid,
    set_data,
    swap_done,
    cycle_start,
    current_index,
    event_ahead,
    gate_open,
    gate_open_early,
    gate_open_time,
    until_close,
    close_lpi,
    until_hold,
    hold,
    lpi
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_TIME_WIDTH-1:0] now;
  input wire [GSC_NEAR_WIDTH-1:0] ptp_ns_low;
  input wire enable;
  input wire armed;
  input wire arm_event;
  input wire new_bank;
  input wire [2*PGT_GCL_INDEX_WIDTH-1:0] bank_last;
  input wire until_live;
  input wire [GSC_LEAD_WIDTH-1:0] until_lead;
  input wire realign_freeze;
  input wire realign_load;
  input wire load_pseudo;
  input wire load_bank;
  input wire [PGT_GCL_INDEX_WIDTH-1:0] load_index;
  input wire [PGT_TIME_WIDTH-1:0] load_start;
  input wire load_hold;
  input wire load_carry_kept;
  input wire load_carry_keeps;
  input wire [PGT_TIME_WIDTH-1:0] load_cycle_start;
  output wire realign_shown;
  output wire arm_busy;
  output wire fetching;
  output wire request;
  output wire request_bank;
  output wire [PGT_GCL_INDEX_WIDTH-1:0] request_index;
  output wire [PGT_TIME_WIDTH-1:0] request_start;
  output wire request_swap;
  output wire request_pseudo;
  output wire request_first;
  input wire grant;
  input wire set_valid;
  input wire [GSC_SET_WIDTH-1:0] set_data;
  output wire swap_done;
  output wire [PGT_TIME_WIDTH-1:0] cycle_start;
  output wire [PGT_GCL_INDEX_WIDTH-1:0] current_index;
  output wire [GSC_TIME_WIDTH-1:0] event_ahead;
  output wire [PGT_CLASSES-1:0] gate_open;
  output wire [PGT_CLASSES-1:0] gate_open_early;
  output wire [PGT_RELEASE_WIDTH-1:0] gate_open_time;
  output wire [PGT_CLASSES*PGT_UNTIL_WIDTH-1:0] until_close;
  output wire [PGT_CLASSES-1:0] close_lpi;
  output wire [PGT_UNTIL_WIDTH-1:0] until_hold;
  output wire hold;
  output wire lpi;

  localparam integer TW = GSC_TIME_WIDTH;

  reg [GSC_SET_WIDTH-1:0] ruled_set;
  integer class_index;

  // Clear the sign of every close time of a valid set
  always @(*) begin
    ruled_set = set_data;
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      ruled_set[GSC_SET_CLOSE_LSB+class_index*TW+TW-1] =
          set_data[GSC_SET_CLOSE_LSB+class_index*TW+TW-1] && !set_valid;
    end
  end

  pgt_gate_engine u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .ptp_ns_low      (ptp_ns_low),
      .enable          (enable),
      .armed           (armed),
      .arm_event       (arm_event),
      .new_bank        (new_bank),
      .bank_last       (bank_last),
      .until_live      (until_live),
      .until_lead      (until_lead),
      .realign_freeze  (realign_freeze),
      .realign_load    (realign_load),
      .load_pseudo     (load_pseudo),
      .load_bank       (load_bank),
      .load_index      (load_index),
      .load_start      (load_start),
      .load_hold       (load_hold),
      .load_carry_kept (load_carry_kept),
      .load_carry_keeps(load_carry_keeps),
      .load_cycle_start(load_cycle_start),
      .realign_shown   (realign_shown),
      .arm_busy        (arm_busy),
      .fetching        (fetching),
      .request         (request),
      .request_bank    (request_bank),
      .request_index   (request_index),
      .request_start   (request_start),
      .request_swap    (request_swap),
      .request_pseudo  (request_pseudo),
      .request_first   (request_first),
      .grant           (grant),
      .set_valid       (set_valid),
      .set_data        (ruled_set),
      .swap_done       (swap_done),
      .cycle_start     (cycle_start),
      .current_index   (current_index),
      .event_ahead     (event_ahead),
      .gate_open       (gate_open),
      .gate_open_early (gate_open_early),
      .gate_open_time  (gate_open_time),
      .until_close     (until_close),
      .close_lpi       (close_lpi),
      .until_hold      (until_hold),
      .hold            (hold),
      .lpi             (lpi)
  );

endmodule
