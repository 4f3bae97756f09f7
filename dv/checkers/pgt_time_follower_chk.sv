// Time follower checker

module pgt_time_follower_chk #(
    parameter integer PERIOD_NS = 8,
    parameter integer PERIOD_FRAC_NUM = 0,
    parameter integer PERIOD_FRAC_DEN = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        post_rst_n,
    input logic [79:0] ptp_time,
    input logic        ptp_step,
    input logic        port_clk_en,
    input logic        post_due,
    input logic        post_ready,
    input logic        port_clk,
    input logic        port_rst_n,
    input logic [79:0] port_time,
    input logic        port_time_valid
);

  // The timer posts 256 core cycles after the previous post, and the first
  // acknowledge after port_clk_en rises brings a new post. A step or a reset
  // of either side may add one post at any time, so only posts closer
  // together than half the interval with no such cause in the interval
  // before are faults.
  localparam int POST_INTERVAL = 256;
  localparam int POST_SPACING_MIN = POST_INTERVAL / 2;

  // Error bound of a loaded follower, and the time after a step in which it
  // may still exceed it (6 port cycles and 4 core cycles)
  localparam longint BOUND_NS = 7;
  localparam longint SECOND_NS = 1_000_000_000;
  localparam real PORT_PERIOD_NS = PERIOD_NS + real'(PERIOD_FRAC_NUM) / PERIOD_FRAC_DEN;
  localparam real CORE_PERIOD_NS = 5.0 / 3.0;
  localparam real RATE_SETTLE_NS = 6000.0;

  // Port edges after port_clk_en rises by which a fresh snapshot has loaded,
  // once the core side has been out of reset long enough to post at once
  localparam int RELOAD_EDGES = 12;
  localparam int RESET_SETTLE_CYCLES = 64;

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  logic port_rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );
  pgt_chk_arm u_arm_port (
      .clk       (port_clk),
      .rst_n     (port_rst_n),
      .reset_seen(port_rst_n_seen)
  );

  logic post_accept;
  int   since_post;
  int   since_cause;

  assign post_accept = post_due & post_ready;

  // Count the cycles since the last post and since its last cause other
  // than the timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_post  <= POST_INTERVAL;
      since_cause <= 0;
    end else begin
      if (post_accept) since_post <= 0;
      else if (since_post < POST_INTERVAL) since_post <= since_post + 1;

      if (ptp_step || !post_rst_n || !port_clk_en) since_cause <= 0;
      else if (since_cause < POST_INTERVAL) since_cause <= since_cause + 1;
    end
  end

  a_snapshot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      post_accept && since_post < POST_SPACING_MIN |-> since_cause < POST_INTERVAL)
  else
    $error(
        "time follower: snapshot posted %0d core cycles after the previous one with no step, reset or clock enable",
        since_post + 1
    );

  // Note the core edge at which the last step appeared. It is known one
  // core edge later, and ptp_step covers that cycle.
  realtime core_edge_at = 0.0;
  realtime step_at = -1.0e9;

  // Note the last core or port edge off its nominal rate. The bound holds
  // at the nominal rates, and the follower adds the nominal port period, so
  // a bench clock off it (rx_overflow runs the core at 100 MHz and
  // ets_late_record slows a transmit clock) moves it by design. A gap
  // across a low port_clk_en is a clock stop, not a rate.
  realtime off_rate_at = -1.0e9;
  realtime port_edge_at = 0.0;
  bit      port_enable_seen = 1'b0;

  always @(posedge clk) begin
    if (ptp_step) step_at = core_edge_at;
    if (core_edge_at > 0.0 && (($realtime - core_edge_at) > CORE_PERIOD_NS * 1.01 ||
                               ($realtime - core_edge_at) < CORE_PERIOD_NS * 0.99))
      off_rate_at = $realtime;
    core_edge_at = $realtime;
  end

  // Measure the follower against ptp_time, the seconds saturated far beyond
  // the bound
  longint seconds;
  longint time_error;

  always_comb begin
    seconds = longint'(port_time[79:32]) - longint'(ptp_time[79:32]);
    if (seconds > 4) seconds = 4;
    if (seconds < -4) seconds = -4;
    time_error = seconds * SECOND_NS + longint'(port_time[31:0]) - longint'(ptp_time[31:0]);
  end

  // Check the bound at every port edge, from two snapshot intervals at the
  // slowest bench clock (5.12 us) after the last edge off its rate. The
  // check is procedural so that it sees the rate of the edge it runs at.
  always @(posedge port_clk) begin
    if (port_edge_at > 0.0 && port_enable_seen && port_clk_en &&
        (($realtime - port_edge_at) > PORT_PERIOD_NS * 1.01 ||
         ($realtime - port_edge_at) < PORT_PERIOD_NS * 0.99))
      off_rate_at = $realtime;

    // A core cycle already longer than nominal counts before its edge
    if (core_edge_at > 0.0 && $realtime - core_edge_at > CORE_PERIOD_NS * 1.01)
      off_rate_at = $realtime;
    port_edge_at = $realtime;
    port_enable_seen = port_clk_en;

    if (port_rst_n && port_rst_n_seen && rst_n_seen && post_rst_n && !ptp_step &&
        $realtime - off_rate_at > RATE_SETTLE_NS &&
        $realtime - step_at > 6 * PORT_PERIOD_NS + 4 * CORE_PERIOD_NS && port_time_valid)
      a_follower_bound :
      assert (time_error <= BOUND_NS && time_error >= -BOUND_NS)
      else
        $error(
            "time follower: port time %0d.%09d differs from ptp_time %0d.%09d by %0d ns",
            port_time[79:32],
            port_time[31:0],
            ptp_time[79:32],
            ptp_time[31:0],
            time_error
        );
  end

  // Count the port edges since port_clk_en rose. The port clock may be
  // stopped while it is low, so the rise is counted on the core side.
  logic enable_past;
  int   reset_age;
  int   rise_count;
  bit   rise_checked;
  int   rise_count_seen = 0;
  int   rise_age = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_past  <= 1'b0;
      reset_age    <= 0;
      rise_count   <= 0;
      rise_checked <= 1'b0;
    end else begin
      enable_past <= port_clk_en;
      if (!post_rst_n) reset_age <= 0;
      else if (reset_age < RESET_SETTLE_CYCLES) reset_age <= reset_age + 1;
      if (port_clk_en && !enable_past) begin
        rise_count   <= rise_count + 1;
        rise_checked <= reset_age == RESET_SETTLE_CYCLES;
      end
      if (!post_rst_n) rise_checked <= 1'b0;
    end
  end

  always_ff @(posedge port_clk) begin
    if (rise_count != rise_count_seen) begin
      rise_count_seen <= rise_count;
      rise_age <= 0;
    end else if (rise_age < RELOAD_EDGES) begin
      rise_age <= rise_age + 1;
    end
  end

  a_reload_after_enable :
  assert property (@(posedge port_clk)
      disable iff (!port_rst_n || !port_rst_n_seen || !rst_n_seen || !post_rst_n || !port_clk_en ||
                   !rise_checked || rise_count != rise_count_seen)
      rise_age == RELOAD_EDGES - 1 |-> port_time_valid)
  else
    $error("time follower: no snapshot loaded %0d port edges after port_clk_en rose", RELOAD_EDGES);

endmodule

bind pgt_time_follower pgt_time_follower_chk #(
    .PERIOD_NS      (PERIOD_NS),
    .PERIOD_FRAC_NUM(PERIOD_FRAC_NUM),
    .PERIOD_FRAC_DEN(PERIOD_FRAC_DEN)
) u_time_follower_chk (.*);
