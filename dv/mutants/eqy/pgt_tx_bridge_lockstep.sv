// Transmit bridge lockstep miter

`define GATE_CORE0 gate.\g_path[0].u_core
`define GATE_CORE1 gate.\g_path[1].u_core

module pgt_tx_bridge_lockstep #(
    parameter integer DATA_WIDTH = 8
) (
    input         clk,
    input         rst_n,
    input         slice_clk,
    input         slice_en,
    input         tx_clk,
    input         tx_rst_n,
    input         txw_valid,
    input         txw_path,
    input         txw_first,
    input         txw_last,
    input [127:0] txw_data,
    input         txw_timed,
    input [ 77:0] txw_release,
    input         egr_start_taken,
    input         egr_start_path,
    input [  1:0] ctx_busy,
    input [  1:0] ctx_timed,
    input         cfg_port_enable,
    input         cfg_backbone,
    input         gsc_hold,
    input         gsc_lpi,
    input [ 79:0] ptp_time,
    input         ptp_step,
    input         port_clk_en,
    input         tx_e_ready,
    input         tx_p_ready,
    input         tx_preempt_active,
    input         ets_ready
);

  wire [1:0] gold_credit;
  wire [1:0] gate_credit;

  pgt_tx_bridge #(
      .DATA_WIDTH(DATA_WIDTH)
  ) gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_clk        (slice_clk),
      .slice_en         (slice_en),
      .tx_clk           (tx_clk),
      .tx_rst_n         (tx_rst_n),
      .txw_valid        (txw_valid),
      .txw_path         (txw_path),
      .txw_first        (txw_first),
      .txw_last         (txw_last),
      .txw_data         (txw_data),
      .txw_timed        (txw_timed),
      .txw_release      (txw_release),
      .txw_credit       (gold_credit),
      .egr_start_taken  (egr_start_taken),
      .egr_start_path   (egr_start_path),
      .ctx_busy         (ctx_busy),
      .ctx_timed        (ctx_timed),
      .txb_abort        (),
      .cfg_port_enable  (cfg_port_enable),
      .cfg_backbone     (cfg_backbone),
      .gsc_hold         (gsc_hold),
      .gsc_lpi          (gsc_lpi),
      .preempt_active   (),
      .ptp_time         (ptp_time),
      .ptp_step         (ptp_step),
      .port_clk_en      (port_clk_en),
      .tx_e_valid       (),
      .tx_e_data        (),
      .tx_e_keep        (),
      .tx_e_last        (),
      .tx_e_error       (),
      .tx_e_ready       (tx_e_ready),
      .tx_p_valid       (),
      .tx_p_data        (),
      .tx_p_keep        (),
      .tx_p_last        (),
      .tx_p_error       (),
      .tx_p_ready       (tx_p_ready),
      .tx_hold          (),
      .tx_lpi_req       (),
      .tx_preempt_active(tx_preempt_active),
      .ets_valid        (),
      .ets_ready        (ets_ready),
      .ets_data         (),
      .evt_tx_underrun  (),
      .tx_pending       (),
      .evt_tx_frame     ()
  );

  // The gate copy is written out with its width already set
  pgt_tx_bridge_gate gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_clk        (slice_clk),
      .slice_en         (slice_en),
      .tx_clk           (tx_clk),
      .tx_rst_n         (tx_rst_n),
      .txw_valid        (txw_valid),
      .txw_path         (txw_path),
      .txw_first        (txw_first),
      .txw_last         (txw_last),
      .txw_data         (txw_data),
      .txw_timed        (txw_timed),
      .txw_release      (txw_release),
      .txw_credit       (gate_credit),
      .egr_start_taken  (egr_start_taken),
      .egr_start_path   (egr_start_path),
      .ctx_busy         (ctx_busy),
      .ctx_timed        (ctx_timed),
      .txb_abort        (),
      .cfg_port_enable  (cfg_port_enable),
      .cfg_backbone     (cfg_backbone),
      .gsc_hold         (gsc_hold),
      .gsc_lpi          (gsc_lpi),
      .preempt_active   (),
      .ptp_time         (ptp_time),
      .ptp_step         (ptp_step),
      .port_clk_en      (port_clk_en),
      .tx_e_valid       (),
      .tx_e_data        (),
      .tx_e_keep        (),
      .tx_e_last        (),
      .tx_e_error       (),
      .tx_e_ready       (tx_e_ready),
      .tx_p_valid       (),
      .tx_p_data        (),
      .tx_p_keep        (),
      .tx_p_last        (),
      .tx_p_error       (),
      .tx_p_ready       (tx_p_ready),
      .tx_hold          (),
      .tx_lpi_req       (),
      .tx_preempt_active(tx_preempt_active),
      .ets_valid        (),
      .ets_ready        (ets_ready),
      .ets_data         (),
      .evt_tx_underrun  (),
      .tx_pending       (),
      .evt_tx_frame     ()
  );

  // Tie the parts that feed the editors, which are the same in both copies
  wire same_parts = (gold.txb_core_rst_n == gate.txb_core_rst_n) &&
      (gold.txb_read_count_gray == gate.txb_read_count_gray) &&
      (gold.g_path[0].u_core.txc_read_gray_sync == `GATE_CORE0 .txc_read_gray_sync) &&
      (gold.g_path[1].u_core.txc_read_gray_sync == `GATE_CORE1 .txc_read_gray_sync);

  // Compare the read bus register
  wire same_input = (gold.txb_valid_s1 == gate.txb_valid_s1) &&
      (!gold.txb_valid_s1 || (gold.txb_last_s1 == gate.txb_last_s1)) &&
      (gold.txb_path_s1 == gate.txb_path_s1) && (gold.txb_first_s1 == gate.txb_first_s1) &&
      (gold.txb_data_s1 == gate.txb_data_s1) && (gold.txb_timed_s1 == gate.txb_timed_s1) &&
      (gold.txb_release_s1 == gate.txb_release_s1);

  // Compare the state of both frame editors
  wire same_core0 = (gold.g_path[0].u_core.txc_in_frame == `GATE_CORE0 .txc_in_frame) &&
      (gold.g_path[0].u_core.txc_mode == `GATE_CORE0 .txc_mode) &&
      (gold.g_path[0].u_core.txc_after_vlan == `GATE_CORE0 .txc_after_vlan) &&
      (gold.g_path[0].u_core.txc_position == `GATE_CORE0 .txc_position) &&
      (gold.g_path[0].u_core.txc_rtag == `GATE_CORE0 .txc_rtag) &&
      (gold.g_path[0].u_core.txc_last_m1 == `GATE_CORE0 .txc_last_m1) &&
      (gold.g_path[0].u_core.txc_spill == `GATE_CORE0 .txc_spill) &&
      (gold.g_path[0].u_core.txc_spill_m1 == `GATE_CORE0 .txc_spill_m1) &&
      (gold.g_path[0].u_core.txc_held == `GATE_CORE0 .txc_held) &&
      (gold.g_path[0].u_core.txc_flush == `GATE_CORE0 .txc_flush) &&
      (gold.g_path[0].u_core.txc_flush_strip == `GATE_CORE0 .txc_flush_strip) &&
      (gold.g_path[0].u_core.txc_flush_m1 == `GATE_CORE0 .txc_flush_m1) &&
      (gold.g_path[0].u_core.txc_freed_count == `GATE_CORE0 .txc_freed_count) &&
      (gold.g_path[0].u_core.txc_credit_pending == `GATE_CORE0 .txc_credit_pending) &&
      (gold.g_path[0].u_core.txc_credit == `GATE_CORE0 .txc_credit);
  wire same_core1 = (gold.g_path[1].u_core.txc_in_frame == `GATE_CORE1 .txc_in_frame) &&
      (gold.g_path[1].u_core.txc_mode == `GATE_CORE1 .txc_mode) &&
      (gold.g_path[1].u_core.txc_after_vlan == `GATE_CORE1 .txc_after_vlan) &&
      (gold.g_path[1].u_core.txc_position == `GATE_CORE1 .txc_position) &&
      (gold.g_path[1].u_core.txc_rtag == `GATE_CORE1 .txc_rtag) &&
      (gold.g_path[1].u_core.txc_last_m1 == `GATE_CORE1 .txc_last_m1) &&
      (gold.g_path[1].u_core.txc_spill == `GATE_CORE1 .txc_spill) &&
      (gold.g_path[1].u_core.txc_spill_m1 == `GATE_CORE1 .txc_spill_m1) &&
      (gold.g_path[1].u_core.txc_held == `GATE_CORE1 .txc_held) &&
      (gold.g_path[1].u_core.txc_flush == `GATE_CORE1 .txc_flush) &&
      (gold.g_path[1].u_core.txc_flush_strip == `GATE_CORE1 .txc_flush_strip) &&
      (gold.g_path[1].u_core.txc_flush_m1 == `GATE_CORE1 .txc_flush_m1) &&
      (gold.g_path[1].u_core.txc_freed_count == `GATE_CORE1 .txc_freed_count) &&
      (gold.g_path[1].u_core.txc_credit_pending == `GATE_CORE1 .txc_credit_pending) &&
      (gold.g_path[1].u_core.txc_credit == `GATE_CORE1 .txc_credit);

  // Start the editors in reset from any state
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    assume (same_parts);
    if (!started) assume (!gold.txb_core_rst_n);
    assert (same_input);
    assert (same_core0 && same_core1);
    assert (gold.txb_fifo_wr_valid == gate.txb_fifo_wr_valid);
    assert (gold.txb_fifo_wr_data == gate.txb_fifo_wr_data);
    assert (gold.txb_desc_wr_valid == gate.txb_desc_wr_valid);
    assert (gold.txb_desc_wr_data == gate.txb_desc_wr_data);
    assert (gold_credit == gate_credit);
  end

  // Show the last word of a frame reaching the editor after a reset
  always @*
    cover (started && gold.txb_core_rst_n && gold.txb_valid_s1 && gold.txb_last_s1 &&
                   gold.txb_fifo_wr_valid[0]);

endmodule
