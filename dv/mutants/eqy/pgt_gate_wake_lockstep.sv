// Gate wake path lockstep miter

module pgt_gate_wake_lockstep (
    input          clk,
    input          rst_n,
    input          test_en,
    input          psel,
    input  [ 79:0] ptp_time,
    input          ptp_step,
    input  [  7:0] rx_word_valid,
    input  [  7:0] rx_reset_active,
    input  [  7:0] lkp_req_valid,
    input  [  7:0] lkp_req_fire,
    input  [  7:0] lkp_rsp_seen,
    input  [  7:0] alc_req,
    input  [  7:0] bwr_valid,
    input  [  7:0] port_cmt_valid,
    input          lkp_busy,
    input          atbl_cmd_seen,
    input          atbl_done_seen,
    input          stbl_cmd_seen,
    input          stbl_done_seen,
    input          cfg_aging_enable,
    input  [ 23:0] cfg_age_period,
    input          cmt_valid,
    input          frer_out_valid,
    input          frer_busy,
    input          frer_cmd_seen,
    input          frer_done_seen,
    input  [ 23:0] cfg_frer_tick,
    input          buf_busy,
    input  [  7:0] egr_start_valid,
    input  [ 15:0] ctx_busy,
    input  [  7:0] q_port_busy,
    input  [  7:0] txb_abort,
    input  [  7:0] cfg_port_enable,
    input  [  7:0] egr_busy,
    input  [  7:0] tx_pending,
    input  [  7:0] tx_clients_idle,
    input  [  7:0] gsc_commit_pending,
    input  [  7:0] gsc_swap_armed,
    input  [  7:0] gsc_realigning,
    input          gsc_fetching,
    input  [  7:0] ets_waiting,
    input  [  7:0] evt_tx_underrun,
    input  [  7:0] cfg_gate_enable,
    input  [639:0] cfg_gate_base,
    input  [255:0] cfg_gate_cycle,
    input  [ 55:0] cfg_gate_length,
    input  [255:0] cfg_gate_hold_advance,
    input  [255:0] cfg_gate_wake_lead,
    input  [ 23:0] cfg_min_sleep,
    input  [  7:0] gcl_write,
    input  [ 47:0] gcl_index,
    input  [335:0] gcl_entry,
    input  [  7:0] gcl_commit,
    input  [ 79:0] now_q,
    input  [719:0] sample_times,
    input  [101:0] trio_0,
    input  [101:0] trio_1,
    input  [101:0] trio_2,
    input  [101:0] trio_3,
    input  [101:0] trio_4,
    input  [101:0] trio_5,
    input  [101:0] trio_6,
    input  [101:0] trio_7
);

  localparam integer GATE = 19;
  localparam [5:0] SETTLE = 6'd13;

  wire        gold_valid;
  wire [79:0] gold_event;
  wire        gold_far_toggle;
  wire        gold_wake;
  wire        gold_ptp_step;
  wire        gold_woken;
  wire        gold_age_tick;
  wire        gold_scan_tick;
  wire [ 7:0] gold_underrun;
  wire [ 7:0] gold_port_clk_en;
  wire [20:0] gold_slice_en;
  wire [20:0] gold_slice_clk;

  wire        gate_valid;
  wire [79:0] gate_event;
  wire        gate_far_toggle;
  wire        gate_wake;
  wire        gate_ptp_step;
  wire        gate_woken;
  wire        gate_age_tick;
  wire        gate_scan_tick;
  wire [ 7:0] gate_underrun;
  wire [ 7:0] gate_port_clk_en;
  wire [20:0] gate_slice_en;
  wire [20:0] gate_slice_clk;

  // Event path of each scheduler, on its own slice clock
  pgt_gate_sched_gold gold_sched (
      .clk                  (gold_slice_clk[GATE]),
      .rst_n                (rst_n),
      .ptp_time             (ptp_time),
      .ptp_step             (gold_ptp_step),
      .slice_woken          (gold_woken),
      .cfg_gate_enable      (cfg_gate_enable),
      .cfg_gate_base        (cfg_gate_base),
      .cfg_gate_cycle       (cfg_gate_cycle),
      .cfg_gate_length      (cfg_gate_length),
      .cfg_gate_hold_advance(cfg_gate_hold_advance),
      .cfg_gate_wake_lead   (cfg_gate_wake_lead),
      .cfg_min_sleep        (cfg_min_sleep),
      .gcl_write            (gcl_write),
      .gcl_index            (gcl_index),
      .gcl_entry            (gcl_entry),
      .gcl_commit           (gcl_commit),
      .q_port_busy          (q_port_busy),
      .gsc_next_valid       (gold_valid),
      .gsc_next_event       (gold_event),
      .gsc_far_toggle       (gold_far_toggle),
      .now_q                (now_q),
      .sample_times         (sample_times),
      .gsc_commit_pending   (gsc_commit_pending),
      .trio_0               (trio_0),
      .trio_1               (trio_1),
      .trio_2               (trio_2),
      .trio_3               (trio_3),
      .trio_4               (trio_4),
      .trio_5               (trio_5),
      .trio_6               (trio_6),
      .trio_7               (trio_7)
  );

  pgt_gate_sched_gate gate_sched (
      .clk                  (gate_slice_clk[GATE]),
      .rst_n                (rst_n),
      .ptp_time             (ptp_time),
      .ptp_step             (gate_ptp_step),
      .slice_woken          (gate_woken),
      .cfg_gate_enable      (cfg_gate_enable),
      .cfg_gate_base        (cfg_gate_base),
      .cfg_gate_cycle       (cfg_gate_cycle),
      .cfg_gate_length      (cfg_gate_length),
      .cfg_gate_hold_advance(cfg_gate_hold_advance),
      .cfg_gate_wake_lead   (cfg_gate_wake_lead),
      .cfg_min_sleep        (cfg_min_sleep),
      .gcl_write            (gcl_write),
      .gcl_index            (gcl_index),
      .gcl_entry            (gcl_entry),
      .gcl_commit           (gcl_commit),
      .q_port_busy          (q_port_busy),
      .gsc_next_valid       (gate_valid),
      .gsc_next_event       (gate_event),
      .gsc_far_toggle       (gate_far_toggle),
      .now_q                (now_q),
      .sample_times         (sample_times),
      .gsc_commit_pending   (gsc_commit_pending),
      .trio_0               (trio_0),
      .trio_1               (trio_1),
      .trio_2               (trio_2),
      .trio_3               (trio_3),
      .trio_4               (trio_4),
      .trio_5               (trio_5),
      .trio_6               (trio_6),
      .trio_7               (trio_7)
  );

  // Wake comparators
  pgt_gate_wake gold_compare (
      .clk       (clk),
      .rst_n     (rst_n),
      .ptp_time  (ptp_time),
      .ptp_step  (ptp_step),
      .next_valid(gold_valid),
      .next_event(gold_event),
      .far_toggle(gold_far_toggle),
      .wake      (gold_wake)
  );

  pgt_gate_wake gate_compare (
      .clk       (clk),
      .rst_n     (rst_n),
      .ptp_time  (ptp_time),
      .ptp_step  (ptp_step),
      .next_valid(gate_valid),
      .next_event(gate_event),
      .far_toggle(gate_far_toggle),
      .wake      (gate_wake)
  );

  // Power controllers
  pgt_power_ctrl gold_power (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .psel              (psel),
      .ptp_step          (ptp_step),
      .rx_word_valid     (rx_word_valid),
      .rx_reset_active   (rx_reset_active),
      .lkp_req_valid     (lkp_req_valid),
      .lkp_req_fire      (lkp_req_fire),
      .lkp_rsp_seen      (lkp_rsp_seen),
      .alc_req           (alc_req),
      .bwr_valid         (bwr_valid),
      .port_cmt_valid    (port_cmt_valid),
      .lkp_busy          (lkp_busy),
      .atbl_cmd_seen     (atbl_cmd_seen),
      .atbl_done_seen    (atbl_done_seen),
      .stbl_cmd_seen     (stbl_cmd_seen),
      .stbl_done_seen    (stbl_done_seen),
      .cfg_aging_enable  (cfg_aging_enable),
      .cfg_age_period    (cfg_age_period),
      .age_tick          (gold_age_tick),
      .cmt_valid         (cmt_valid),
      .frer_out_valid    (frer_out_valid),
      .frer_busy         (frer_busy),
      .frer_cmd_seen     (frer_cmd_seen),
      .frer_done_seen    (frer_done_seen),
      .cfg_frer_tick     (cfg_frer_tick),
      .frer_scan_tick    (gold_scan_tick),
      .buf_busy          (buf_busy),
      .egr_start_valid   (egr_start_valid),
      .ctx_busy          (ctx_busy),
      .q_port_busy       (q_port_busy),
      .txb_abort         (txb_abort),
      .cfg_port_enable   (cfg_port_enable),
      .egr_busy          (egr_busy),
      .tx_pending        (tx_pending),
      .tx_clients_idle   (tx_clients_idle),
      .gsc_wake          (gold_wake),
      .gsc_commit_pending(gsc_commit_pending),
      .gsc_swap_armed    (gsc_swap_armed),
      .gsc_realigning    (gsc_realigning),
      .gsc_fetching      (gsc_fetching),
      .gate_ptp_step     (gold_ptp_step),
      .gate_woken        (gold_woken),
      .ets_waiting       (ets_waiting),
      .evt_tx_underrun   (evt_tx_underrun),
      .reg_tx_underrun   (gold_underrun),
      .port_clk_en       (gold_port_clk_en),
      .slice_en          (gold_slice_en),
      .slice_clk         (gold_slice_clk)
  );

  pgt_power_ctrl gate_power (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .psel              (psel),
      .ptp_step          (ptp_step),
      .rx_word_valid     (rx_word_valid),
      .rx_reset_active   (rx_reset_active),
      .lkp_req_valid     (lkp_req_valid),
      .lkp_req_fire      (lkp_req_fire),
      .lkp_rsp_seen      (lkp_rsp_seen),
      .alc_req           (alc_req),
      .bwr_valid         (bwr_valid),
      .port_cmt_valid    (port_cmt_valid),
      .lkp_busy          (lkp_busy),
      .atbl_cmd_seen     (atbl_cmd_seen),
      .atbl_done_seen    (atbl_done_seen),
      .stbl_cmd_seen     (stbl_cmd_seen),
      .stbl_done_seen    (stbl_done_seen),
      .cfg_aging_enable  (cfg_aging_enable),
      .cfg_age_period    (cfg_age_period),
      .age_tick          (gate_age_tick),
      .cmt_valid         (cmt_valid),
      .frer_out_valid    (frer_out_valid),
      .frer_busy         (frer_busy),
      .frer_cmd_seen     (frer_cmd_seen),
      .frer_done_seen    (frer_done_seen),
      .cfg_frer_tick     (cfg_frer_tick),
      .frer_scan_tick    (gate_scan_tick),
      .buf_busy          (buf_busy),
      .egr_start_valid   (egr_start_valid),
      .ctx_busy          (ctx_busy),
      .q_port_busy       (q_port_busy),
      .txb_abort         (txb_abort),
      .cfg_port_enable   (cfg_port_enable),
      .egr_busy          (egr_busy),
      .tx_pending        (tx_pending),
      .tx_clients_idle   (tx_clients_idle),
      .gsc_wake          (gate_wake),
      .gsc_commit_pending(gsc_commit_pending),
      .gsc_swap_armed    (gsc_swap_armed),
      .gsc_realigning    (gsc_realigning),
      .gsc_fetching      (gsc_fetching),
      .gate_ptp_step     (gate_ptp_step),
      .gate_woken        (gate_woken),
      .ets_waiting       (ets_waiting),
      .evt_tx_underrun   (evt_tx_underrun),
      .reg_tx_underrun   (gate_underrun),
      .port_clk_en       (gate_port_clk_en),
      .slice_en          (gate_slice_en),
      .slice_clk         (gate_slice_clk)
  );

  // Count core clock edges since the reset, saturated
  reg [3:0] since;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since <= 4'd0;
    else if (since != 4'd15) since <= since + 4'd1;
  end

  // Compare the clock gate latches once clk has been low, because they have no reset
  reg  low_seen = 1'b0;
  wire latched = low_seen || !clk;

  always @(negedge clk) begin
    low_seen <= 1'b1;
  end

  // Compare the state of the power controllers
  wire [20:0] same_linger;
  wire [ 7:0] same_port;

  genvar index;
  generate
    for (index = 0; index < 21; index = index + 1) begin : g_slice
      assign same_linger[index] = (gold_power.g_slice[index].pwr_linger ==
                                   gate_power.g_slice[index].pwr_linger) &&
          (!latched || (gold_power.g_slice[index].u_gate.enable_latched ==
                        gate_power.g_slice[index].u_gate.enable_latched));
    end
    for (index = 0; index < 8; index = index + 1) begin : g_port
      assign same_port[index] = (gold_power.pwr_lookups[index] == gate_power.pwr_lookups[index]) &&
          (gold_power.pwr_drain[index] == gate_power.pwr_drain[index]);
    end
  endgenerate

  wire same_power = (&same_linger) && (&same_port) &&
      (gold_power.pwr_enable_q == gate_power.pwr_enable_q) &&
      (gold_power.pwr_gate_settle == gate_power.pwr_gate_settle) &&
      (gold_power.pwr_gate_slept == gate_power.pwr_gate_slept) &&
      (gold_power.pwr_step_pending == gate_power.pwr_step_pending) &&
      (gold_power.pwr_age_pending == gate_power.pwr_age_pending) &&
      (gold_power.pwr_scan_pending == gate_power.pwr_scan_pending) &&
      (gold_power.pwr_underrun_pending == gate_power.pwr_underrun_pending) &&
      (gold_power.pwr_atbl_pending == gate_power.pwr_atbl_pending) &&
      (gold_power.pwr_stbl_pending == gate_power.pwr_stbl_pending) &&
      (gold_power.pwr_frer_pending == gate_power.pwr_frer_pending) &&
      (gold_power.pwr_rx_reset_q == gate_power.pwr_rx_reset_q) &&
      (gold_power.pwr_abort_q == gate_power.pwr_abort_q) &&
      (gold_power.port_clk_en == gate_power.port_clk_en) &&
      (gold_power.u_age_tick.tick_count == gate_power.u_age_tick.tick_count) &&
      (gold_power.u_age_tick.tick == gate_power.u_age_tick.tick) &&
      (gold_power.u_scan_tick.tick_count == gate_power.u_scan_tick.tick_count) &&
      (gold_power.u_scan_tick.tick == gate_power.u_scan_tick.tick);

  // Compare the state of the event paths that the mutant cannot reach
  wire same_path = (gold_sched.refill_left == gate_sched.refill_left) &&
      (gold_sched.sample_room == gate_sched.sample_room) &&
      (gold_sched.gsc_far_toggle == gate_sched.gsc_far_toggle) &&
      (gold_compare.ns_s1 == gate_compare.ns_s1) && (gold_compare.sec_s1 == gate_compare.sec_s1) &&
      (gold_compare.ns_s2 == gate_compare.ns_s2) && (gold_compare.low_s2 == gate_compare.low_s2) &&
      (gold_compare.high_s2 == gate_compare.high_s2) &&
      (gold_compare.lead_s3 == gate_compare.lead_s3) &&
      (gold_compare.step_hold == gate_compare.step_hold) &&
      (gold_compare.step_wake == gate_compare.step_wake) &&
      (gold_compare.far_seen == gate_compare.far_seen);

  // Follow the reset value of the flag one stage a clock edge, with the slice kept clocked
  wire settling = (since >= SETTLE[3:0]) ||
      (gold_power.pwr_enable_q[GATE] && (gold_power.pwr_gate_settle >= SETTLE - {2'd0, since}));
  wire refilling = (since > 4'd9) || (gold_sched.refill_left >= 4'd9 - since);
  wire flag_passed = (gold_sched.engine_event_ahead == gate_sched.engine_event_ahead) ||
      (since == 4'd0);
  wire group_passed = (gold_sched.group_ahead == gate_sched.group_ahead) || (since == 4'd1);
  wire nearest_passed = (gold_sched.nearest_ahead == gate_sched.nearest_ahead) || (since == 4'd2);
  wire next_passed = ((gold_sched.next_valid_q == gate_sched.next_valid_q) &&
                      (gold_sched.next_event_q == gate_sched.next_event_q)) || (since == 4'd3);
  wire compare_passed = ((gold_compare.greater_s4 == gate_compare.greater_s4) &&
                         (gold_compare.equal_s4 == gate_compare.equal_s4)) || (since == 4'd4);
  wire wake_passed = (gold_compare.event_wake == gate_compare.event_wake) ||
      (since == 4'd4) || (since == 4'd5);

  // Start in reset from any state
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
    assert (same_power);
    assert (same_path);
    assert (settling && refilling);
    assert (flag_passed && group_passed && nearest_passed && next_passed);
    assert (compare_passed && wake_passed);
    assert (gold_slice_en == gate_slice_en);
    assert (!latched || (gold_slice_clk == gate_slice_clk));
    assert (gold_ptp_step == gate_ptp_step);
    assert (gold_woken == gate_woken);
    assert (gold_age_tick == gate_age_tick);
    assert (gold_scan_tick == gate_scan_tick);
    assert (gold_underrun == gate_underrun);
    assert (gold_port_clk_en == gate_port_clk_en);
  end

  // Show the two wakes apart while the slice settles, and the slice asleep later
  always @* begin
    cover (gold_wake != gate_wake);
    cover ((since == 4'd14) && !gold_slice_en[GATE]);
  end

endmodule
