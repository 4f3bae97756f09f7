// Egress guard band harness

module pgt_egress_guard_formal (
    input wire [ 2:0] nonempty_offer,
    input wire [ 5:0] length_pick,
    input wire [ 2:0] rtag_offer,
    input wire [ 2:0] seq_valid_offer,
    input wire [ 1:0] ctx_busy,
    input wire        ready_offer,
    input wire [ 2:0] open_offer,
    input wire [ 2:0] open_early,
    input wire [32:0] close_report,
    input wire [ 2:0] close_reload,
    input wire [15:0] close_reload_units,
    input wire        hold_offer,
    input wire [10:0] hold_report,
    input wire        hold_reload,
    input wire [15:0] hold_reload_units,
    input wire [17:0] config_offer,
    input wire        clk
);

  `include "pgt_defs.vh"

  // Figures at 10G in units of 1/15 ns
  localparam integer CLASSES = 3;
  localparam integer UNTIL_WIDTH = 11;
  localparam integer W = 20;
  localparam [W-1:0] CYCLE = 20'd25;
  localparam [W-1:0] BYTE = 20'd12;
  localparam [W-1:0] LMAX = 20'd6088;
  localparam [W-1:0] NP = 20'd1476;
  localparam [W-1:0] EDGE = 20'd192;

  reg                          rst_n = 1'b0;
  reg                          backbone;
  reg     [               7:0] path_map;
  reg                          preempt;
  reg     [               7:0] close_lpi;

  reg     [       CLASSES-1:0] nonempty = {CLASSES{1'b0}};
  reg     [      CLASSES*11-1:0] head_length;
  reg     [       CLASSES-1:0] head_rtag;
  reg     [       CLASSES-1:0] head_seq_valid;
  reg     [      CLASSES*16-1:0] close_left = {(CLASSES * 16) {1'b0}};
  reg     [              15:0] hold_left = 16'd0;

  wire                         start_valid;
  wire    [               2:0] start_class;
  wire                         start_path;
  wire                         start_timed;
  wire    [              77:0] start_release;
  wire                         busy;
  wire                         start_ready;
  wire                         accept;
  wire                         hold;
  wire    [   8*UNTIL_WIDTH-1:0] until_close;
  wire    [     UNTIL_WIDTH-1:0] until_hold;
  integer                      index;

  // Take the configuration in reset and hold it for the whole run
  always @(posedge clk) begin
    if (!rst_n) begin
      backbone  <= config_offer[0];
      path_map  <= config_offer[8:1];
      preempt   <= config_offer[9];
      close_lpi <= config_offer[17:10];
    end
  end

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Pick each head length from a few values
  function automatic [10:0] length_value(input [1:0] pick);
    case (pick)
      2'd0: length_value = 11'd60;
      2'd1: length_value = 11'd90;
      2'd2: length_value = 11'd200;
      default: length_value = 11'd1500;
    endcase
  endfunction

  // Change a head only when its queue is empty or its frame was just taken
  always @(posedge clk) begin
    for (index = 0; index < CLASSES; index = index + 1) begin
      if (!nonempty[index] || (accept && (start_class == index))) begin
        nonempty[index] <= nonempty_offer[index];
        head_length[index*11+:11] <= length_value(length_pick[index*2+:2]);
        head_rtag[index] <= rtag_offer[index];
        head_seq_valid[index] <= seq_valid_offer[index];
      end
    end
  end

  // Count the true close and hold times down, and move one only once it is
  // reached. A report may lie below the true time but never above it.
  function automatic [15:0] count_down(input [15:0] left);
    count_down = (left > 16'd25) ? left - 16'd25 : 16'd0;
  endfunction

  always @(posedge clk) begin
    for (index = 0; index < CLASSES; index = index + 1) begin
      if (close_left[index*16+:16] == 16'd0 && close_reload[index])
        close_left[index*16+:16] <= close_reload_units;
      else close_left[index*16+:16] <= count_down(close_left[index*16+:16]);
    end
    if (hold_left == 16'd0 && hold_reload && !hold) hold_left <= hold_reload_units;
    else hold_left <= count_down(hold_left);
  end

  genvar c;
  for (c = 0; c < 8; c = c + 1) begin : g_close
    if (c < CLASSES) begin : g_used
      wire [10:0] report = close_report[c*11+:11];
      wire [15:0] report_units = ({5'd0, report} << 4) - {5'd0, report};
      assign until_close[c*UNTIL_WIDTH+:UNTIL_WIDTH] =
          (report_units <= close_left[c*16+:16]) ? report : 11'd0;
    end else begin : g_unused
      assign until_close[c*UNTIL_WIDTH+:UNTIL_WIDTH] = {UNTIL_WIDTH{1'b0}};
    end
  end

  wire [15:0] hold_report_units = ({5'd0, hold_report} << 4) - {5'd0, hold_report};
  assign until_hold = (hold_report_units <= hold_left) ? hold_report : 11'd0;
  assign hold = hold_offer && (hold_left == 16'd0);

  // Take every offer within two cycles
  reg [1:0] offer_age = 2'd0;

  always @(posedge clk) begin
    if (!start_valid || accept) offer_age <= 2'd0;
    else offer_age <= offer_age + 2'd1;
  end

  assign start_ready = ready_offer || (offer_age == 2'd2);
  assign accept = start_valid && start_ready;

  pgt_egress_select #(
      .XG(1),
      .UNTIL_WIDTH(UNTIL_WIDTH)
  ) u_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .q_nonempty      ({{(8 - CLASSES) {1'b0}}, nonempty}),
      .q_head_len      ({{((8 - CLASSES) * 11) {1'b0}}, head_length}),
      .q_head_rtag     ({{(8 - CLASSES) {1'b0}}, head_rtag}),
      .q_head_seq_valid({{(8 - CLASSES) {1'b0}}, head_seq_valid}),
      .ctx_busy        (ctx_busy),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_class     (start_class),
      .start_path      (start_path),
      .start_timed     (start_timed),
      .start_release   (start_release),
      .cfg_port_enable (1'b1),
      .cfg_backbone    (backbone),
      .cfg_path_map    (path_map),
      .preempt_active  (preempt),
      .abort           (1'b0),
      .gsc_open        ({{(8 - CLASSES) {1'b0}}, open_offer}),
      .gsc_open_early  ({{(8 - CLASSES) {1'b0}}, open_early}),
      .gsc_open_time   (31'd0),
      .gsc_until_close (until_close),
      .gsc_hold        (hold),
      .gsc_until_hold  (until_hold),
      .gsc_close_lpi   (close_lpi),
      .ptp_time        (80'd0),
      .busy            (busy)
  );

  // Wire time of the offered head after the R-tag edit
  wire [10:0] length = head_length[start_class*11+:11];
  wire insert = backbone && head_seq_valid[start_class] && !head_rtag[start_class];
  wire strip = !backbone && head_rtag[start_class];
  wire [10:0] edited = insert ? length + 11'd6 : strip ? length - 11'd6 : length;
  wire [W-1:0] wire_bytes = {9'd0, (edited < 11'd60) ? 11'd60 : edited} + 20'd24;
  wire [W-1:0] wire_time = (wire_bytes << 3) + (wire_bytes << 2);

  // Shadow projections, as times left from the present cycle
  reg [W-1:0] express_left = {W{1'b0}};
  reg [W-1:0] preempt_left = {W{1'b0}};
  reg [W-1:0] end_pending = {W{1'b0}};
  reg offer_open = 1'b0;

  function automatic [W-1:0] later(input [W-1:0] a, input [W-1:0] b);
    later = (a > b) ? a : b;
  endfunction

  function automatic [W-1:0] earlier(input [W-1:0] a, input [W-1:0] b);
    earlier = (a < b) ? a : b;
  endfunction

  function automatic [W-1:0] step(input [W-1:0] left);
    step = (left > CYCLE) ? left - CYCLE : {W{1'b0}};
  endfunction

  // Apply the guard band rules at the decision
  wire offer_new = start_valid && !offer_open;
  wire express = (start_path == PGT_PATH_EXPRESS[0]);
  wire relaxed = preempt && !close_lpi[start_class];
  wire [W-1:0] close_time = {4'd0, close_left[start_class*16+:16]};
  wire [W-1:0] hold_time = {4'd0, hold_left};
  wire [W-1:0] express_from = preempt ?
      later(LMAX, express_left) + earlier(preempt_left, NP) :
      later(later(LMAX, express_left), preempt_left);
  wire [W-1:0] preempt_from = later(later(LMAX, express_left), preempt_left);
  wire [W-1:0] preempt_need = relaxed ? earlier(wire_time, NP) : wire_time;
  wire express_fits = express_from + wire_time + EDGE <= close_time;
  wire preempt_fits = !hold &&
      (preempt_from + preempt_need + EDGE <= earlier(close_time, hold_time));
  wire guard_kept = !offer_new || (express ? express_fits : preempt_fits);

  always @(posedge clk) begin
    if (!rst_n) begin
      end_pending <= {W{1'b0}};
    end else if (offer_new) begin
      end_pending <= step((express ? express_from : preempt_from) + wire_time);
    end else begin
      end_pending <= step(end_pending);
    end
    offer_open <= rst_n && start_valid && !accept;
  end

  // Move the projections on a start, else count them down
  wire [W-1:0] pending_end = offer_new ? (express ? express_from : preempt_from) + wire_time : end_pending;

  always @(posedge clk) begin
    if (!rst_n) express_left <= {W{1'b0}};
    else if (accept && express) express_left <= step(pending_end);
    else express_left <= step(express_left);

    if (!rst_n) begin
      preempt_left <= {W{1'b0}};
    end else if (accept && !express) begin
      preempt_left <= step(pending_end);
    end else if (accept && !preempt && preempt_left != {W{1'b0}}) begin
      preempt_left <= hold ? preempt_left + wire_time : step(preempt_left + wire_time);
    end else if (hold || (preempt && (express_left != {W{1'b0}} || accept))) begin
      preempt_left <= preempt_left;
    end else begin
      preempt_left <= step(preempt_left);
    end
  end

  // Tie the projections to the selector's once no start is in flight, and
  // bound them. An induction needs these, and they are checked with the guard.
  localparam [W-1:0] EXPRESS_FAR = 20'h08000;
  localparam [W-1:0] PREEMPT_FAR = 20'h0d000;

  wire quiet = !u_select.egr_upd_valid_s1 && !u_select.egr_upd_valid_s2 &&
      !u_select.egr_upd_valid_s3;
  wire express_tied = !quiet || (u_select.egr_express_left >= express_left);
  wire preempt_tied = !quiet || (u_select.egr_preempt_left >= preempt_left);

  // Keep one start in flight at a time, and offer only once settled
  wire one_update = (u_select.egr_upd_valid_s1 ? (u_select.egr_settle == 3'd0) &&
                                                 !u_select.egr_upd_valid_s2 &&
                                                 !u_select.egr_upd_valid_s3 : 1'b1) &&
      (u_select.egr_upd_valid_s2 ? (u_select.egr_settle == 3'd1) &&
                                   !u_select.egr_upd_valid_s3 : 1'b1) &&
      (u_select.egr_upd_valid_s3 ? (u_select.egr_settle == 3'd2) : 1'b1) &&
      (!start_valid || (u_select.egr_settle >= 3'd7)) && (offer_age != 2'd3);

  // Check a new offer against the selector's own projections. The decision
  // saw them four cycles before the offer with a margin of 282 units, and
  // the close has moved three cycles since the report behind it was sampled.
  localparam [W-1:0] REPORT_LIMIT = 20'd30705;
  localparam [W-1:0] DECISION_MARGIN = 20'd282;
  localparam [W-1:0] OFFER_MARGIN = 20'd207;

  wire [W-1:0] own_express = u_select.egr_express_left;
  wire [W-1:0] own_preempt = u_select.egr_preempt_left;
  wire [W-1:0] own_from = (express && preempt) ?
      later(LMAX, own_express) + earlier(own_preempt, NP) :
      later(later(LMAX, own_express), own_preempt);
  wire [W-1:0] own_end = own_from + (express ? wire_time : preempt_need);
  wire decided = !offer_new || ((own_end + DECISION_MARGIN <= REPORT_LIMIT) &&
      (own_end + OFFER_MARGIN <= (express ? close_time : earlier(close_time, hold_time))));

  wire bounded = (express_left < EXPRESS_FAR) && (u_select.egr_express_left < EXPRESS_FAR) &&
      (preempt_left < PREEMPT_FAR) && (u_select.egr_preempt_left < PREEMPT_FAR) &&
      (end_pending < PREEMPT_FAR);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (guard_kept);
      assert (express_tied);
      assert (preempt_tied);
      assert (bounded);
      assert (one_update);
      assert (decided);
    end
  end

  always @(posedge clk) begin
    cover (rst_n && offer_new && !express && relaxed);
    cover (rst_n && offer_new && express && preempt && preempt_left != {W{1'b0}});
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) guard_kept);
  assert property (@(posedge clk) disable iff (!rst_n) express_tied);
  assert property (@(posedge clk) disable iff (!rst_n) preempt_tied);
  assert property (@(posedge clk) disable iff (!rst_n) bounded);
  assert property (@(posedge clk) disable iff (!rst_n) one_update);
  assert property (@(posedge clk) disable iff (!rst_n) decided);
`endif

endmodule
