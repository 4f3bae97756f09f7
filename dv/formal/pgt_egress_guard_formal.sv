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
    input wire        watch_offer,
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
  localparam [W-1:0] CUT = 20'd288;
  localparam [W-1:0] EDGE = 20'd192;
  localparam [W-1:0] FLOOR = 20'd6213;
  localparam [W-1:0] OFFER_FLOOR = 20'd6188;
  localparam [W-1:0] STALE = 20'd75;
  localparam integer DEPTH = 3;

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

  // Show hold up to 16 ns before it rises, as the scheduler does to cover
  // the synchronizer to the client
  localparam [15:0] HOLD_LEAD = 16'd240;

  wire [15:0] hold_report_units = ({5'd0, hold_report} << 4) - {5'd0, hold_report};
  assign until_hold = (hold_report_units <= hold_left) ? hold_report : 11'd0;
  assign hold = hold_offer && (hold_left <= HOLD_LEAD);

  // Hold at the client by the rule: it rises when hold is shown and the
  // forecast of its rise has run out, and stays up while hold is shown
  reg  hold_risen = 1'b0;
  wire hold_rule = hold && ((until_hold == {UNTIL_WIDTH{1'b0}}) || hold_risen);

  always @(posedge clk) begin
    hold_risen <= rst_n && hold_rule;
  end

  // Take an offer in its cycle or not at all. The buffer takes every offer of
  // a port that is not aborting (pgt_start_ready_formal), and the free ready
  // also covers the offer that lapses in the first cycle of an abort.
  assign start_ready = ready_offer;
  assign accept = start_valid && start_ready;

  // Tie the opening time and ptp_time to zero. The opening compare can only
  // withhold a class shown open early, and with both at zero every such class
  // is due from the second cycle, so the claims cover the earliest offers the
  // selector can make.
  pgt_egress_select #(
      .XG         (1),
      .UNTIL_WIDTH(UNTIL_WIDTH),
      .GUARD_DEPTH(DEPTH)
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

  // Shadow projections, as times left from the present cycle. While hold is
  // low at the client, an express start pushes a preemptable projection that
  // lies ahead by its wire time, and by the cut with preemption. When the
  // selector's stand ends after hold has fallen, a preemptable projection
  // that lies ahead is put behind the express one. Both adds stop at the
  // ceiling below which the selector adds.
  localparam [W-1:0] UNSET = {W{1'b1}};
  localparam [W-1:0] SIDE_CEILING = 20'h80000;

  reg [W-1:0] express_left = {W{1'b0}};
  reg [W-1:0] preempt_left = {W{1'b0}};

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
  wire offer_new = start_valid;
  wire express = (start_path == PGT_PATH_EXPRESS[0]);
  wire relaxed = preempt && !close_lpi[start_class];
  wire [W-1:0] close_time = {4'd0, close_left[start_class*16+:16]};
  wire [W-1:0] hold_time = {4'd0, hold_left};
  wire [W-1:0] express_from = preempt ?
      later(LMAX + earlier(preempt_left, NP), express_left) :
      later(later(LMAX, express_left), preempt_left);
  wire [W-1:0] preempt_from = later(later(LMAX, express_left), preempt_left);
  wire [W-1:0] preempt_need = relaxed ? earlier(wire_time, NP) : wire_time;
  wire [W-1:0] keep_from = preempt ? express_from : later(LMAX, express_left);

  // One preemptable frame, picked freely at its start, is watched until its
  // guarded part has gone. Its wire time after the guarded part grows by each
  // later start when that start lands in the selector, which no offer sees
  // before. As any frame can be picked, the check covers every frame.
  reg watch_on = 1'b0;
  reg watch_fresh = 1'b0;
  reg [W-1:0] watch_limit = {W{1'b0}};
  reg [W-1:0] watch_after = {W{1'b0}};
  reg [W-1:0] flight_wire = {W{1'b0}};
  reg [W-1:0] flight_guard = {W{1'b0}};
  wire watch_pending = watch_on && (preempt_left > watch_after);
  wire watch_fits = !watch_pending ||
      (keep_from + wire_time + EDGE + (preempt_left - watch_after) <= watch_limit);

  wire express_fits = (express_from + wire_time + EDGE <= close_time) && watch_fits;
  wire preempt_fits = !hold &&
      (preempt_from + preempt_need + EDGE <= earlier(close_time, hold_time));
  wire guard_kept = !offer_new || (express ? express_fits : preempt_fits);

  // Move the projections on a start, else count them down
  wire [W-1:0] pending_end = (express ? express_from : preempt_from) + wire_time;
  wire [W-1:0] side_end = later(preempt_left,
      earlier(preempt_left + wire_time + (preempt ? CUT : {W{1'b0}}), SIDE_CEILING));
  wire hold_client = u_select.egr_hold_client;
  wire stand_end = u_select.egr_stand_end;
  wire [W-1:0] fall_end = (stand_end && (preempt_left != {W{1'b0}})) ?
      later(preempt_left, earlier(preempt_left + express_left, SIDE_CEILING)) : preempt_left;

  always @(posedge clk) begin
    if (!rst_n) express_left <= {W{1'b0}};
    else if (accept && express) express_left <= step(pending_end);
    else express_left <= step(express_left);

    if (accept && !express) begin
      flight_wire  <= wire_time;
      flight_guard <= preempt_need;
    end

    if (!rst_n) begin
      watch_on    <= 1'b0;
      watch_fresh <= 1'b0;
    end else if (watch_on && !watch_pending) begin
      watch_on    <= 1'b0;
      watch_fresh <= 1'b0;
    end else if (watch_on) begin
      watch_limit <= step(watch_limit);
      if (u_select.egr_upd_preempt_s3 && watch_fresh) watch_fresh <= 1'b0;
      else if (u_select.egr_upd_preempt_s3) watch_after <= watch_after + flight_wire;
    end else if (accept && !express && watch_offer) begin
      watch_on    <= 1'b1;
      watch_fresh <= 1'b1;
      watch_limit <= step(earlier(close_time, hold_time));
      watch_after <= wire_time - preempt_need;
    end

    if (!rst_n) begin
      preempt_left <= {W{1'b0}};
    end else if (accept && !express) begin
      preempt_left <= step(pending_end);
    end else if (accept && !hold_client && preempt_left != {W{1'b0}}) begin
      preempt_left <= step(side_end);
    end else if (hold_rule) begin
      preempt_left <= preempt_left;
    end else begin
      preempt_left <= step(fall_end);
    end
  end

  // Tie the projections to the selector's, and bound them. An induction
  // needs these, and they are checked with the guard. While a start is in
  // flight, the selector's projection is taken as it will stand when the
  // update lands three cycles after the start. An express projection counts
  // down to that cycle on both sides. A preemptable one is taken as the new
  // projection less the count-down of the cycles since the start, which the
  // selector records as standing still or not.
  localparam [W-1:0] EXPRESS_FAR = 20'h08000;
  localparam [W-1:0] PREEMPT_FAR = 20'h8C000;

  wire flight_s1 = u_select.egr_upd_valid_s1;
  wire flight_s2 = u_select.egr_upd_valid_s2;
  wire flight_s3 = u_select.egr_upd_valid_s3;
  wire quiet = !flight_s1 && !flight_s2 && !flight_s3;
  wire express_s1 = flight_s1 && (u_select.egr_upd_path_s1 == PGT_PATH_EXPRESS[0]);
  wire express_s2 = flight_s2 && (u_select.egr_upd_path_s2 == PGT_PATH_EXPRESS[0]);
  wire express_s3 = flight_s3 && (u_select.egr_upd_path_s3 == PGT_PATH_EXPRESS[0]);
  localparam [W-1:0] LAND = 4 * CYCLE;

  wire [3:0] still = u_select.egr_preempt_still;
  wire side_s1 = u_select.egr_upd_side_s1;
  wire side_s2 = u_select.egr_upd_side_s2;
  wire side_s3 = u_select.egr_upd_side_s3;
  wire preempt_s1 = (flight_s1 && !express_s1) || side_s1;
  wire preempt_s2 = (flight_s2 && !express_s2) || side_s2;
  wire preempt_s3 = (flight_s3 && !express_s3) || side_s3;
  wire [W-1:0] wire_s1 = {2'd0, u_select.egr_upd_wire_s1};
  wire [W-1:0] wire_s2 = {2'd0, u_select.egr_upd_wire_s2};
  wire [W-1:0] express_end_s1 = later(u_select.egr_upd_free_s1, u_select.egr_upd_floor_s1) +
      wire_s1;
  wire [W-1:0] express_end_s2 = u_select.egr_upd_free_s2 + wire_s2;
  wire [W-1:0] side_add_s1 = wire_s1 + (u_select.egr_upd_cut_s1 ? CUT : {W{1'b0}});
  wire [W-1:0] preempt_end_s1 = express_s1 ? u_select.egr_upd_left_s1 + side_add_s1 :
      u_select.egr_upd_free_s1 + wire_s1;
  wire [W-1:0] preempt_end_s2 = u_select.egr_upd_base_s2 + {2'd0, u_select.egr_upd_add_s2};
  wire [W-1:0] counted_s1 = still[0] ? {W{1'b0}} : CYCLE;
  wire [W-1:0] counted_s2 = (still[0] ? {W{1'b0}} : CYCLE) + (still[1] ? {W{1'b0}} : CYCLE);
  wire [W-1:0] own_express_left = u_select.egr_express_left;
  wire [W-1:0] own_preempt_left = u_select.egr_preempt_left;

  wire [W-1:0] express_landing = express_s1 ? express_end_s1 - LAND :
      express_s2 ? express_end_s2 - LAND :
      express_s3 ? u_select.egr_upd_express_end_s3 : own_express_left;
  wire [W-1:0] express_shadow_landing = express_s1 ? step(step(step(express_left))) :
      express_s2 ? step(step(express_left)) : express_s3 ? step(express_left) : express_left;
  wire [W-1:0] own_preempt_view = preempt_s1 ? preempt_end_s1 - counted_s1 :
      preempt_s2 ? preempt_end_s2 - counted_s2 :
      preempt_s3 ? u_select.egr_upd_land_s3 : own_preempt_left;

  // Wire time of a start, from 60 to 1,506 bytes
  function automatic wire_in_range(input [17:0] delay);
    wire_in_range = (delay >= 18'd1008) && (delay <= 18'd18360);
  endfunction

  wire express_tied = express_landing >= express_shadow_landing;
  wire preempt_tied = own_preempt_view >= preempt_left;

  // Keep one start in flight at a time, and offer only once settled
  wire one_update = (u_select.egr_upd_valid_s1 ? (u_select.egr_settle == 3'd0) &&
                                                 !u_select.egr_upd_valid_s2 &&
                                                 !u_select.egr_upd_valid_s3 : 1'b1) &&
      (u_select.egr_upd_valid_s2 ? (u_select.egr_settle == 3'd1) &&
                                   !u_select.egr_upd_valid_s3 : 1'b1) &&
      (u_select.egr_upd_valid_s3 ? (u_select.egr_settle == 3'd2) : 1'b1) &&
      (!start_valid || (u_select.egr_settle >= 3'd7)) &&
      (!flight_s1 || (u_select.egr_upd_cut_s1 == (express_s1 && preempt))) &&
      !(u_select.egr_stand_q && !hold_client && u_select.egr_offer_valid) &&
      (!hold_risen || (u_select.egr_stand_q && (u_select.egr_hold_tail != 4'd0))) &&
      (!u_select.egr_upd_side_s1 || express_s1) &&
      (!u_select.egr_upd_side_s2 || express_s2) &&
      (!u_select.egr_upd_side_s3 || express_s3);

  // Check a new offer against the selector's own projections. The decision
  // saw them five cycles before the offer with a margin of 142 units, two
  // cycles older than the report of the close behind it.
  localparam [W-1:0] REPORT_LIMIT = 20'd30705;
  localparam [W-1:0] DECISION_MARGIN = 20'd142;
  localparam [W-1:0] OFFER_MARGIN = 20'd192;

  wire [W-1:0] own_express = own_express_left;
  wire [W-1:0] own_preempt = own_preempt_left;
  wire [W-1:0] own_from = (express && preempt) ?
      later(LMAX + earlier(own_preempt, NP), own_express) :
      later(later(LMAX, own_express), own_preempt);
  wire [W-1:0] own_end = own_from + (express ? wire_time : preempt_need);

  // The new projections of a start in flight stay below the far bounds and
  // above the count-down still to come
  wire bounded = (express_left < EXPRESS_FAR) && (u_select.egr_express_left < EXPRESS_FAR) &&
      (preempt_left < PREEMPT_FAR) && (u_select.egr_preempt_left < PREEMPT_FAR) &&
      (express_landing < EXPRESS_FAR) && (own_preempt_view < PREEMPT_FAR) &&
      (!flight_s1 || (wire_in_range(u_select.egr_upd_wire_s1) &&
                      (u_select.egr_upd_free_s1 >= LMAX) &&
                      (u_select.egr_upd_free_s1 < PREEMPT_FAR) &&
                      (u_select.egr_upd_left_s1 < PREEMPT_FAR) &&
                      (u_select.egr_upd_floor_s1 <= LMAX + NP) &&
                      (express_s1 || (u_select.egr_upd_floor_s1 == {W{1'b0}})) &&
                      (express_end_s1 < PREEMPT_FAR) &&
                      (!preempt_s1 || (preempt_end_s1 < PREEMPT_FAR)))) &&
      (!flight_s2 || ((u_select.egr_upd_free_s2 >= LMAX) &&
                      (u_select.egr_upd_free_s2 < PREEMPT_FAR) &&
                      (u_select.egr_upd_base_s2 < PREEMPT_FAR) &&
                      (u_select.egr_upd_wire_s2 >= 18'd1008) &&
                      (u_select.egr_upd_add_s2 >= 18'd1008) &&
                      (u_select.egr_upd_add_s2 <= 18'd18648) &&
                      (express_end_s2 < PREEMPT_FAR) &&
                      (!preempt_s2 || (preempt_end_s2 < PREEMPT_FAR)))) &&
      (!flight_s3 || (u_select.egr_upd_express_end_s3 < PREEMPT_FAR)) &&
      (!preempt_s3 || ((u_select.egr_upd_end_s3 >= 20'd1008 - 2 * CYCLE) &&
                       (u_select.egr_upd_end_s3 < PREEMPT_FAR)));

  // Carry the decision through the selector's pipeline, one claim per stage,
  // so that each follows from the one before in a single cycle. Stage 3 to 5
  // hold once no start has landed since their inputs were sampled, which the
  // settle count shows, and the per-class stages once the head has stood long
  // enough. The margin shrinks by one cycle of projection and one of close
  // from the end at stage 5 to the fit at stage 6, and again to the offer.
  localparam [W-1:0] FIT_MARGIN = 20'd92;
  localparam [17:0] WIRE_MARGIN = 18'd142;
  localparam [17:0] WIRE_TAIL = 18'd1476;

  reg warm = 1'b0;

  always @(posedge clk) begin
    warm <= rst_n;
  end

  wire [2:0] settle = u_select.egr_settle;
  wire [W-1:0] free_express_now = preempt ?
      later(LMAX + earlier(own_preempt_left, NP), own_express_left) :
      later(later(LMAX, own_express_left), own_preempt_left);
  wire [W-1:0] free_preempt_now = later(later(LMAX, own_express_left), own_preempt_left);
  wire [W-1:0] floor_express_now = preempt ?
      later(FLOOR + earlier(own_preempt_left, NP), own_express_left) :
      later(later(FLOOR, own_express_left), own_preempt_left);
  wire [W-1:0] floor_preempt_now = later(later(FLOOR, own_express_left), own_preempt_left);

  // Projections of the last four cycles. Each follows from the one before it
  // by a count-down, or by none in a cycle the selector recorded as standing
  // still, once no start has landed since.
  reg [W-1:0] express_back1;
  reg [W-1:0] express_back2;
  reg [W-1:0] express_back3;
  reg [W-1:0] express_back4;
  reg [W-1:0] preempt_back1;
  reg [W-1:0] preempt_back2;
  reg [W-1:0] preempt_back3;
  reg [W-1:0] preempt_back4;
  reg [2:0] aged = 3'd0;

  always @(posedge clk) begin
    express_back1 <= own_express_left;
    express_back2 <= express_back1;
    express_back3 <= express_back2;
    express_back4 <= express_back3;
    preempt_back1 <= own_preempt_left;
    preempt_back2 <= preempt_back1;
    preempt_back3 <= preempt_back2;
    preempt_back4 <= preempt_back3;
    if (!rst_n) aged <= 3'd0;
    else if (aged != 3'd7) aged <= aged + 3'd1;
  end

  function automatic [W-1:0] step_unless(input stood, input [W-1:0] left);
    step_unless = stood ? left : step(left);
  endfunction

  wire back1_kept = (aged < 3'd2) || (settle < 3'd4) ||
      ((own_preempt_left == step_unless(still[0], preempt_back1)) &&
       (own_express_left == step(express_back1)));
  wire back2_kept = (aged < 3'd3) || (settle < 3'd5) ||
      ((preempt_back1 == step_unless(still[1], preempt_back2)) &&
       (express_back1 == step(express_back2)));
  wire back3_kept = (aged < 3'd4) || (settle < 3'd6) ||
      ((preempt_back2 == step_unless(still[2], preempt_back3)) &&
       (express_back2 == step(express_back3)));
  wire back4_kept = (aged < 3'd5) || (settle < 3'd7) ||
      ((preempt_back3 == step_unless(still[3], preempt_back4)) &&
       (express_back3 == step(express_back4)));

  // Wire-free times and flags of the offer stages from the projections they
  // were sampled from
  function automatic [W-1:0] free_of(input express_path, input [W-1:0] express_then,
                                     input [W-1:0] preempt_then);
    free_of = (express_path && preempt) ?
        later(FLOOR + earlier(preempt_then, NP), express_then) :
        later(later(FLOOR, express_then), preempt_then);
  endfunction

  function automatic above_of(input express_path, input [W-1:0] express_then,
                              input [W-1:0] preempt_then);
    above_of = (express_path && preempt) ?
        (express_then > OFFER_FLOOR + earlier(preempt_then, NP)) :
        ((express_then > OFFER_FLOOR) || (preempt_then > OFFER_FLOOR));
  endfunction

  function automatic still_of(input express_path, input [W-1:0] preempt_then);
    still_of = !(express_path && preempt) && (preempt_then > LMAX);
  endfunction

  wire sample3_kept = (aged < 3'd2) ||
      ((u_select.egr_preempt_s3 == preempt_back1) &&
       (u_select.egr_lmax_express_s3 == later(FLOOR, express_back1)) &&
       (u_select.egr_tail_floor_s3 == FLOOR + earlier(preempt_back1, NP)) &&
       (u_select.egr_tail_above_s3 == (express_back1 > OFFER_FLOOR + earlier(preempt_back1, NP))) &&
       (u_select.egr_preempt_active_s3 == preempt) &&
       (u_select.egr_express_above_s3 == (express_back1 > OFFER_FLOOR)) &&
       (u_select.egr_preempt_above_s3 == (preempt_back1 > OFFER_FLOOR)) &&
       (u_select.egr_preempt_behind_s3 == (preempt_back1 > LMAX)));
  wire less_kept = (aged < 3'd2) ||
      (u_select.egr_guard_less == earlier(preempt_back1, later(LMAX, express_back1)));
  wire sample4_kept = (aged < 3'd3) ||
      ((u_select.egr_free_express_s4 == free_of(1'b1, express_back2, preempt_back2)) &&
       (u_select.egr_free_preempt_s4 == free_of(1'b0, express_back2, preempt_back2)) &&
       (u_select.egr_above_express_s4 == above_of(1'b1, express_back2, preempt_back2)) &&
       (u_select.egr_above_preempt_s4 == above_of(1'b0, express_back2, preempt_back2)) &&
       (u_select.egr_still_express_s4 == still_of(1'b1, preempt_back2)) &&
       (u_select.egr_still_preempt_s4 == still_of(1'b0, preempt_back2)));
  wire sample5_kept = (aged < 3'd4) ||
      ((u_select.egr_above_express_s5 == above_of(1'b1, express_back3, preempt_back3)) &&
       (u_select.egr_above_preempt_s5 == above_of(1'b0, express_back3, preempt_back3)) &&
       (u_select.egr_still_express_s5 == still_of(1'b1, preempt_back3)) &&
       (u_select.egr_still_preempt_s5 == still_of(1'b0, preempt_back3)));

  function automatic near(input [W-1:0] value, input [W-1:0] floor, input [W-1:0] slack);
    near = (value >= floor) && (value <= floor + slack);
  endfunction

  wire stage3_kept = !warm || (settle < 3'd4) ||
      (near(u_select.egr_lmax_express_s3, later(FLOOR, own_express_left), CYCLE) &&
       near(u_select.egr_tail_floor_s3, FLOOR + earlier(own_preempt_left, NP), CYCLE) &&
       near(u_select.egr_preempt_s3, own_preempt_left, CYCLE) &&
       (u_select.egr_preempt_active_s3 == preempt));
  wire stage4_kept = !warm || (settle < 3'd5) ||
      (near(u_select.egr_free_express_s4, floor_express_now, 4 * CYCLE) &&
       near(u_select.egr_free_preempt_s4, floor_preempt_now, 4 * CYCLE));
  // Guard queue. An entry's wire time after its guarded part is the sum less
  // its end. The entries hold their frames in start order with at least
  // 1,008 units between those times, and the oldest has drained by no more
  // than the count-down since entries were last dropped. The limits rise from
  // the oldest, and each stays within the report limit of its frame's time.
  // A join gives the newest entry the end of the joined frame and keeps its
  // lower limit, which keeps that shape, because a guarded part is at least
  // 1,008 units long.
  localparam integer SW = W + 2;
  localparam integer LW = W + 1;
  localparam [SW-1:0] GAP_MIN = 22'd1008;

  wire [SW-1:0] guard_sum = u_select.u_guard.egr_guard_sum;
  wire [DEPTH-1:0] guard_valid = u_select.u_guard.egr_guard_valid;
  wire [DEPTH*SW-1:0] guard_ends = u_select.u_guard.egr_guard_ends;
  wire [DEPTH*LW-1:0] guard_limits = u_select.u_guard.egr_guard_limits;

  wire pf_s1 = flight_s1 && !express_s1;
  wire pf_s2 = flight_s2 && !express_s2;
  wire pf_s3 = flight_s3 && !express_s3;
  wire preempt_flight = pf_s1 || pf_s2 || pf_s3;
  wire [SW-1:0] flight_add = preempt_flight ? {2'd0, flight_wire} : {SW{1'b0}};
  wire [SW:0] excess = preempt_s1 ? 23'd25 : preempt_s2 ? 23'd50 : preempt_s3 ? 23'd75 : 23'd100;

  wire [SW-1:0] after_first = guard_sum - guard_ends[0+:SW];
  wire [LW-1:0] limit_first = guard_limits[0+:LW];

  wire [DEPTH-1:0] entry_kept;

  for (c = 0; c < DEPTH; c = c + 1) begin : g_entry
    wire [SW-1:0] after = guard_sum - guard_ends[c*SW+:SW];
    wire [LW-1:0] limit = guard_limits[c*LW+:LW];
    wire shape_kept;
    if (c == 0) begin : g_first
      assign shape_kept = !guard_valid[0] ||
          ({1'b0, after} + {1'b0, flight_add} < {3'd0, own_preempt_view} + excess);
    end else begin : g_later
      wire [SW-1:0] after_before = guard_sum - guard_ends[(c-1)*SW+:SW];
      wire [LW-1:0] limit_before = guard_limits[(c-1)*LW+:LW];
      assign shape_kept = !guard_valid[c] || (guard_valid[c-1] &&
          ({1'b0, after} + {1'b0, GAP_MIN} <= {1'b0, after_before}) && (limit_before <= limit));
    end
    assign entry_kept[c] = shape_kept &&
        (!guard_valid[c] || ({1'b0, limit} <= {2'd0, REPORT_LIMIT} + {1'b0, after}));
  end

  // Starts in flight, with the wire time and guarded part that the harness
  // took at the start
  wire [W-1:0] limit_pick_ns = {{(W - UNTIL_WIDTH) {1'b0}}, u_select.egr_upd_limit_s1};
  wire [W-1:0] limit_pick_s1 = (limit_pick_ns << 4) - limit_pick_ns;
  wire [W-1:0] guard_pick_s1 = (u_select.egr_upd_whole_s1 || (u_select.egr_upd_wire_s1 < 18'd1476)) ?
      {2'd0, u_select.egr_upd_wire_s1} : NP;
  wire [LW-1:0] key_s3 = u_select.egr_upd_key_s3;
  wire [LW-1:0] key_limit_s3 = key_s3 + {1'b0, flight_guard} + 3 * CYCLE;
  wire flight_kept = !preempt_flight ||
      (wire_in_range(flight_wire[17:0]) && (flight_wire[W-1:18] == 2'd0) &&
       ((flight_guard == flight_wire) || (flight_guard == earlier(flight_wire, NP))) &&
       (!pf_s1 || ((limit_pick_s1 <= REPORT_LIMIT) && ({2'd0, u_select.egr_upd_wire_s1} == flight_wire) &&
                   (guard_pick_s1 == flight_guard))) &&
       (!pf_s2 || ((u_select.egr_upd_limit_s2 <= REPORT_LIMIT) &&
                   (wire_s2 == flight_wire) &&
                   ({2'd0, u_select.egr_upd_add_s2} == flight_wire) &&
                   ({2'd0, u_select.egr_upd_guard_s2} == flight_guard))) &&
       (!pf_s3 || ((key_limit_s3 <= {1'b0, REPORT_LIMIT}) &&
                   (u_select.egr_upd_end_s3 + 2 * CYCLE >= flight_wire) &&
                   ({2'd0, u_select.egr_upd_wire_s3} == flight_wire) &&
                   ({2'd0, u_select.egr_upd_guard_s3} == flight_guard))));

  // The watched frame. While its start is in flight, the new entry will
  // land at or below the harness's limit. After that, some entry has at most
  // its wire time after the guarded part and at most its limit, so the
  // oldest entry's limit is no higher.
  wire [LW-1:0] watch_sum = {1'b0, watch_limit} + {1'b0, watch_after};
  wire watch_fresh_kept = !watch_fresh || (watch_on && preempt_flight &&
      (watch_after == flight_wire - flight_guard) &&
      (!pf_s1 || ((limit_pick_s1 <= watch_limit + CYCLE) && (watch_limit >= flight_guard + 3 * CYCLE))) &&
      (!pf_s2 || ((u_select.egr_upd_limit_s2 <= watch_limit + 2 * CYCLE) &&
                  (watch_limit >= flight_guard + 2 * CYCLE))) &&
      (!pf_s3 || (watch_limit >= flight_guard + CYCLE)) &&
      (!pf_s3 || (key_limit_s3 <= {1'b0, watch_limit} + 3 * CYCLE)));
  wire [DEPTH-1:0] witness;

  for (c = 0; c < DEPTH; c = c + 1) begin : g_witness
    wire [SW-1:0] after = guard_sum - guard_ends[c*SW+:SW];
    wire [LW-1:0] limit = guard_limits[c*LW+:LW];
    assign witness[c] = guard_valid[c] && (after <= {2'd0, watch_after}) && (limit <= watch_sum);
  end

  wire watch_kept = !watch_on || ((watch_limit <= 20'd65535) &&
      ({1'b0, watch_after} < {1'b0, preempt_left} + 21'd20000) && (watch_fresh || (|witness)));

  wire front_kept = !watch_on || watch_fresh ||
      (guard_valid[0] && (limit_first <= watch_sum));

  wire queue_tied = (&entry_kept) && flight_kept && watch_fresh_kept &&
      watch_kept && front_kept && (!guard_valid[1] || guard_valid[0]);

  // Wire-free time of an express candidate for the limits, which without
  // preemption leaves out the preemptable frames it may overtake
  wire [W-1:0] own_keep = preempt ? later(LMAX + earlier(own_preempt_left, NP), own_express_left) :
      later(LMAX, own_express_left);

  // Check a new offer
  wire decided_gate = !offer_new ||
      (own_end + OFFER_MARGIN <= (express ? close_time : earlier(close_time, hold_time)));
  wire decided_room = !offer_new || ((own_end + DECISION_MARGIN <= REPORT_LIMIT) &&
      (!express || !guard_valid[0] ||
       ({1'b0, own_keep} + {1'b0, wire_time} + {1'b0, OFFER_MARGIN} + {1'b0, own_preempt_left} <=
        limit_first)));
  wire decided = decided_gate && decided_room;

  wire hold_sampled = !warm ||
      ((u_select.egr_hold_until_s3 <= hold_time + CYCLE) && (u_select.egr_hold_until_s3 <= REPORT_LIMIT));

  wire [CLASSES-1:0] class_kept;
  wire [CLASSES-1:0] class_ready;
  wire [CLASSES-1:0] class_length_kept;

  for (c = 0; c < CLASSES; c = c + 1) begin : g_stage
    wire [10:0] class_length = head_length[c*11+:11];
    wire class_insert = backbone && head_seq_valid[c] && !head_rtag[c];
    wire class_strip = !backbone && head_rtag[c];
    wire [10:0] class_edited = class_insert ? class_length + 11'd6 :
        class_strip ? class_length - 11'd6 : class_length;
    wire [10:0] class_bytes = ((class_edited < 11'd60) ? 11'd60 : class_edited) + 11'd24;
    wire [W-1:0] class_wide = {9'd0, class_bytes};
    wire [W-1:0] class_wire = (class_wide << 3) + (class_wide << 2);
    wire class_relaxed = path_map[c] && preempt && !close_lpi[c];
    wire [W-1:0] class_from = path_map[c] ? free_preempt_now : free_express_now;
    wire [W-1:0] class_end = class_from + (class_relaxed ? earlier(class_wire, NP) : class_wire);
    wire [W-1:0] class_close = {4'd0, close_left[c*16+:16]};
    wire [2:0] age = u_select.g_class[c].egr_head_age;
    wire stable = !u_select.g_class[c].key_changed;

    // An express end under preemption ages with its floor, any other end
    // may stand on a preemptable projection that stood still
    wire express_tail = !path_map[c] && preempt;
    wire [W-1:0] class_amount = class_relaxed ? earlier(class_wire, NP) : class_wire;
    wire [W-1:0] class_tail = earlier(own_preempt_left, NP);
    wire [W-1:0] end_floor = express_tail ?
        later(LMAX + 2 * CYCLE + class_tail, own_express_left) + class_amount : class_end;
    wire [W-1:0] end_margin = express_tail ? DECISION_MARGIN + 3 * CYCLE : DECISION_MARGIN;
    wire [W-1:0] fit_floor = express_tail ?
        later(LMAX + CYCLE + class_tail, own_express_left) + class_amount : class_end;
    wire [W-1:0] fit_margin = express_tail ? OFFER_MARGIN : FIT_MARGIN;

    wire length_kept = !stable || (u_select.g_class[c].egr_length_s1 == class_edited);
    wire bytes_kept = !warm || !stable || (age < 3'd1) ||
        (u_select.g_class[c].egr_bytes_s2 == class_bytes);
    wire wire_kept = !warm || !stable || (age < 3'd2) ||
        ({2'd0, u_select.g_class[c].egr_wire_s3} == class_wire);
    wire cost_kept = !warm || !stable || (age < 3'd3) ||
        ((u_select.g_class[c].egr_cost_s4 == class_wire[17:0] + WIRE_MARGIN) &&
         (u_select.g_class[c].egr_tail_s4 ==
          ((class_wire[17:0] < WIRE_TAIL) ? class_wire[17:0] : WIRE_TAIL) + WIRE_MARGIN));
    wire close_sampled = !warm ||
        ((u_select.g_class[c].egr_until_s3 <= class_close + CYCLE) &&
         (u_select.g_class[c].egr_until_s3 <= REPORT_LIMIT));
    wire end_kept = !warm || !stable || (age < 3'd4) || (settle < 3'd6) ||
        (u_select.g_class[c].egr_end_s5 >= end_floor + end_margin);
    wire end_exact = !stable || (age < 3'd4) || (aged < 3'd4) ||
        (u_select.g_class[c].egr_end_s5 ==
         free_of(!path_map[c], express_back3, preempt_back3) + class_amount + DECISION_MARGIN);
    wire fit_kept = !warm || !stable || (age < 3'd5) || (settle < 3'd7) ||
        !u_select.g_class[c].egr_fit_s6 ||
        ((class_end + DECISION_MARGIN <= REPORT_LIMIT) && (fit_floor + fit_margin <= class_close) &&
         (!path_map[c] || (fit_floor + fit_margin <= hold_time)));

    assign class_ready[c] = (age == 3'd7) && stable && nonempty[c];
    assign class_length_kept[c] = (class_length == 11'd60) || (class_length == 11'd90) ||
        (class_length == 11'd200) || (class_length == 11'd1500);
    assign class_kept[c] = length_kept && bytes_kept && wire_kept && cost_kept && close_sampled &&
        end_kept && end_exact && fit_kept;
  end

  // The offered end is the end of stage 5 one cycle before, taken from the
  // projections four cycles before the offer
  wire offer_express = (u_select.egr_offer_path == PGT_PATH_EXPRESS[0]);
  wire [W-1:0] offer_amount = offer_express ? wire_time : preempt_need;
  wire offer_end_kept = !u_select.egr_offer_valid || (aged < 3'd5) ||
      ((u_select.egr_offer_end ==
        free_of(offer_express, express_back4, preempt_back4) + offer_amount + DECISION_MARGIN) &&
       (u_select.egr_offer_above == above_of(offer_express, express_back4, preempt_back4)) &&
       (u_select.egr_offer_still == still_of(offer_express, preempt_back4)));

  // An offer stands on a head that has not changed since its decision
  wire offer_kept = !start_valid ||
      ((start_class < CLASSES) && class_ready[start_class] && (start_path == path_map[start_class]));

  // The first cycle after reset still holds the reset values
  wire cold_kept = warm || ((settle == 3'd0) && !u_select.egr_offer_valid && quiet &&
      (u_select.g_class[0].egr_head_age == 3'd0) && (u_select.g_class[1].egr_head_age == 3'd0) &&
      (u_select.g_class[2].egr_head_age == 3'd0));

  wire side_kept = !warm ||
      (u_select.egr_upd_end_less_s3 == u_select.egr_upd_end_s3 - CYCLE);

  // The configuration stays as taken in reset, and an offer follows a settled decision
  wire offer_whole_kept = !u_select.egr_offer_valid ||
      ((u_select.egr_offer_whole == ((u_select.egr_offer_path == PGT_PATH_PREEMPT[0]) &&
        !(preempt && !close_lpi[u_select.egr_offer_class]))) &&
       (u_select.egr_offer_select == (8'd1 << u_select.egr_offer_class)));
  wire config_kept = offer_whole_kept && (!warm || (u_select.egr_backbone_q == backbone) &&
      (u_select.egr_path_map_q == path_map) && (u_select.egr_preempt_active_q == preempt) &&
      (u_select.egr_close_lpi_q == close_lpi) && (!u_select.egr_offer_valid || (settle == 3'd7)));

  // Reset is the first cycle, when every queue is still empty
  wire start_kept = rst_n || (nonempty == {CLASSES{1'b0}});

  wire back_kept = back1_kept && back2_kept && back3_kept && back4_kept && sample3_kept &&
      sample4_kept && sample5_kept && offer_end_kept && ((aged == 3'd7) || (settle <= aged));

  wire pipeline_kept = (&class_length_kept) && side_kept && config_kept && stage3_kept && stage4_kept && hold_sampled && (&class_kept) && offer_kept && back_kept &&
      cold_kept && less_kept;

`ifdef FORMAL
  localparam integer GROUP_START = 0;
  localparam integer GROUP_GUARD = 1;
  localparam integer GROUP_EXPRESS_TIED = 2;
  localparam integer GROUP_PREEMPT_TIED = 3;
  localparam integer GROUP_QUEUE_TIED = 4;
  localparam integer GROUP_BOUNDED = 5;
  localparam integer GROUP_ONE_UPDATE = 6;
  localparam integer GROUP_DECIDED = 7;
  localparam integer GROUP_PIPELINE = 8;
  localparam integer GROUP_BACK = 9;
  localparam integer GROUP_CLASS_0 = 10;
  localparam integer GROUP_CLASS_1 = 11;
  localparam integer GROUP_CLASS_2 = 12;
  localparam integer GROUP_DECIDED_ROOM = 13;
  localparam integer GROUPS = 14;

  wire pipeline_rest_kept = (&class_length_kept) && side_kept && config_kept && stage3_kept &&
      stage4_kept && hold_sampled && offer_kept && cold_kept && less_kept;

  wire [GROUPS-1:0] group_kept = {
    !rst_n || decided_room,
    !rst_n || class_kept[2],
    !rst_n || class_kept[1],
    !rst_n || class_kept[0],
    !rst_n || back_kept,
    !rst_n || pipeline_rest_kept,
    !rst_n || decided_gate,
    !rst_n || one_update,
    !rst_n || bounded,
    !rst_n || queue_tied,
    !rst_n || preempt_tied,
    !rst_n || express_tied,
    !rst_n || guard_kept,
    start_kept
  };

`ifdef GUARD_GROUP
  // Check one group in a cycle after one in which every group held. Over all
  // groups this is the same induction at depth 1 as one check of them all, in
  // smaller solver calls that can run side by side.
  reg held = 1'b1;

  always @(posedge clk) begin
    held <= &group_kept;
  end

  // Take the groups proved before a group as given in its own cycle. Each of
  // them is checked from the cycle before alone, and the order has no loop,
  // so the induction stays sound. With the back history and the settled
  // pipeline, the check of an offer against the gate times of its cycle needs
  // that cycle only, as does the guard with the decision, ties and bounds.
  localparam [GROUPS-1:0] DECIDED_BEFORE = (1 << GROUP_BACK) | (1 << GROUP_PIPELINE);
  localparam [GROUPS-1:0] GUARD_BEFORE = DECIDED_BEFORE | (1 << GROUP_DECIDED) |
      (1 << GROUP_DECIDED_ROOM) | (1 << GROUP_EXPRESS_TIED) | (1 << GROUP_PREEMPT_TIED) |
      (1 << GROUP_QUEUE_TIED) | (1 << GROUP_BOUNDED) | (1 << GROUP_ONE_UPDATE);
  localparam [GROUPS-1:0] BEFORE = (`GUARD_GROUP == GROUP_GUARD) ? GUARD_BEFORE :
      ((`GUARD_GROUP == GROUP_DECIDED) || (`GUARD_GROUP == GROUP_DECIDED_ROOM)) ?
      DECIDED_BEFORE : {GROUPS{1'b0}};

  always @(*) begin
    assume (held);
    assume (&(group_kept | ~BEFORE));
    assert (group_kept[`GUARD_GROUP]);
  end
`else
  always @(*) begin
    assert (start_kept);
    if (rst_n) begin
      assert (guard_kept);
      assert (express_tied);
      assert (preempt_tied);
      assert (queue_tied);
      assert (bounded);
      assert (one_update);
      assert (decided);
      assert (pipeline_kept);
    end
  end
`endif

  always @(posedge clk) begin
    cover (rst_n && offer_new && !express && relaxed);
    cover (rst_n && offer_new && express && preempt && preempt_left != {W{1'b0}});
    cover (rst_n && offer_new && express && watch_pending);
    cover (rst_n && u_select.u_guard.push && u_select.u_guard.egr_guard_join);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) guard_kept);
  assert property (@(posedge clk) disable iff (!rst_n) express_tied);
  assert property (@(posedge clk) disable iff (!rst_n) preempt_tied);
  assert property (@(posedge clk) disable iff (!rst_n) queue_tied);
  assert property (@(posedge clk) disable iff (!rst_n) bounded);
  assert property (@(posedge clk) disable iff (!rst_n) one_update);
  assert property (@(posedge clk) disable iff (!rst_n) decided);
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_kept);
  assert property (@(posedge clk) start_kept);
`endif

endmodule
