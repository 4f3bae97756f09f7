// Pulse synchronizer checker

module pgt_sync_pulse_chk (
    input src_clk,
    input src_rst_n,
    input src_pulse,
    input src_busy,
    input dst_clk,
    input dst_rst_n,
    input dst_pulse
);

  int unsigned sent_count;
  int unsigned delivered_count;
  int unsigned seen_count;
  logic        busy_seen_q;

  wire         both_rst_n;
  wire         accept;
  wire         src_known;
  wire         busy_known;
  wire         all_delivered;
  wire         pulse_owed;

  // Conditions for the properties
  assign both_rst_n = src_rst_n && dst_rst_n;
  assign accept = src_pulse && !src_busy;
  assign src_known = !$isunknown({src_pulse, src_busy});
  assign busy_known = src_busy && busy_seen_q;
  assign all_delivered = seen_count == sent_count;
  assign pulse_owed = delivered_count < sent_count;

  // Count pulses on each side, cleared by either reset
  always_ff @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) sent_count <= 0;
    else if (accept) sent_count <= sent_count + 1;
  end

  always_ff @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) delivered_count <= 0;
    else if (dst_pulse) delivered_count <= delivered_count + 1;
  end

  // Count a pulse that is still on the output as delivered
  assign seen_count = delivered_count + 32'(dst_pulse);

  // Check the source side
  // Flops start random, so no property holds before the first reset
  logic both_rst_n_seen;
  logic dst_rst_n_seen;
  logic src_rst_n_seen;
  pgt_chk_arm u_arm_both (
      .clk       (dst_clk),
      .rst_n     (both_rst_n),
      .reset_seen(both_rst_n_seen)
  );
  pgt_chk_arm u_arm_dst (
      .clk       (dst_clk),
      .rst_n     (dst_rst_n),
      .reset_seen(dst_rst_n_seen)
  );
  pgt_chk_arm u_arm_src (
      .clk       (src_clk),
      .rst_n     (src_rst_n),
      .reset_seen(src_rst_n_seen)
  );

  a_src_known :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) src_known)
  else $error("X on src_pulse or src_busy");

  // A reset of the destination raises src_busy at once, so a pulse already on
  // the way in that cycle is dropped without an error. The pulse is an error
  // when busy was already high, or a pulse was taken, at the edge before.
  always_ff @(posedge src_clk) busy_seen_q <= src_busy || accept;

  a_no_pulse_while_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) src_pulse |-> !busy_known)
  else $error("src_pulse while src_busy, pulse dropped");

  a_busy_after_pulse :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) accept |=> src_busy)
  else $error("src_busy not raised after a pulse");

  a_delivered_before_idle :
  assert property (@(posedge src_clk) disable iff (!both_rst_n || !both_rst_n_seen) $fell(
      src_busy
  ) |-> all_delivered)
  else $error("src_busy fell before the pulse was delivered");

  // Check the destination side
  a_dst_known :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_rst_n_seen) !$isunknown(
      dst_pulse
  ))
  else $error("X on dst_pulse");

  a_single_cycle :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_rst_n_seen) dst_pulse |=> !dst_pulse)
  else $error("dst_pulse longer than one cycle");

  a_not_invented :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n || !both_rst_n_seen) dst_pulse |-> pulse_owed)
  else $error("dst_pulse without a source pulse");

  c_pulse :
  cover property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) accept);

  c_delivered :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_rst_n_seen) dst_pulse);

  c_dropped_in_reset :
  cover property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) src_pulse && src_busy);

  c_busy_wait :
  cover property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) src_busy ##1 !src_busy);

endmodule
