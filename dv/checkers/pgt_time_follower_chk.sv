// Time follower checker

module pgt_time_follower_chk (
    input logic clk,
    input logic rst_n,
    input logic post_rst_n,
    input logic ptp_step,
    input logic post_due,
    input logic post_ready
);

  // The timer posts 256 core cycles after the previous post, and a snapshot
  // that waited 128 cycles for its acknowledge is replaced at the acknowledge.
  // A step or a reset of either side may add one post at any time, so only
  // posts closer together than half the interval with no such cause in the
  // interval before are faults.
  localparam int POST_INTERVAL = 256;
  localparam int POST_SPACING_MIN = POST_INTERVAL / 2;

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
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

      if (ptp_step || !post_rst_n) since_cause <= 0;
      else if (since_cause < POST_INTERVAL) since_cause <= since_cause + 1;
    end
  end

  a_snapshot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      post_accept && since_post < POST_SPACING_MIN |-> since_cause < POST_INTERVAL)
  else
    $error(
        "time follower: snapshot posted %0d core cycles after the previous one with no step or reset",
        since_post + 1
    );

endmodule

bind pgt_time_follower pgt_time_follower_chk u_time_follower_chk (.*);
