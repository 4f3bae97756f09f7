// Slice clock enable checker

module pgt_power_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        test_en,
    input logic [20:0] slice_en,
    input logic [20:0] slice_work,
    input logic [ 7:0] port_clk_en,
    input logic [ 7:0] cfg_port_enable,
    input logic [ 7:0] txb_abort,
    input logic [ 7:0] tx_clients_idle,

    // Transfers into the ingress slices
    input logic [7:0] lkp_rsp_valid,
    input logic [7:0] alc_ack,

    // Transfers into the lookup, FRER and gate slices
    input logic       atbl_cmd_valid,
    input logic       stbl_cmd_valid,
    input logic       frer_cmd_valid,
    input logic [7:0] gcl_write,
    input logic [7:0] gcl_commit,

    // Transfers into the egress slices
    input logic [7:0] txw_valid,

    // Transfers into the register file
    input logic [119:0] evt_port,
    input logic         atbl_cmd_done,
    input logic         stbl_cmd_done,
    input logic         frer_cmd_done,
    input logic         evt_learn_fail,
    input logic         evt_frer_latent,
    input logic [  7:0] gsc_swap_done,
    input logic [  7:0] ets_valid,
    input logic [  7:0] ets_ready,

    // Slice outputs that must hold while the slice sleeps
    input logic [ 7:0] lkp_req_valid,
    input logic [ 7:0] alc_req,
    input logic [ 7:0] bwr_valid,
    input logic [ 7:0] port_cmt_valid,
    input logic [ 7:0] egr_start_valid,
    input logic [63:0] q_nonempty,
    input logic [15:0] ctx_busy,
    input logic [10:0] free_cells,

    // Gate events against the time
    input logic [79:0] ptp_time,
    input logic        ptp_step,
    input logic        gsc_next_valid,
    input logic [79:0] gsc_next_event,
    input logic [ 7:0] gate_list_running,
    input logic [ 7:0] gate_next_ready,
    input logic [ 7:0] q_port_busy
);

  `include "pgt_defs.vh"

  wire [7:0] ing_en = slice_en[PGT_SLICE_INGRESS_LSB+:PGT_PORTS];
  wire [7:0] egr_en = slice_en[PGT_SLICE_EGRESS_LSB+:PGT_PORTS];
  wire lkp_en = slice_en[PGT_SLICE_LOOKUP];
  wire frer_en = slice_en[PGT_SLICE_FRER];
  wire buf_en = slice_en[PGT_SLICE_BUFFER];
  wire gate_en = slice_en[PGT_SLICE_GATE];
  wire reg_en = slice_en[PGT_SLICE_REGFILE];

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // Count the cycles and rises of each enable, for the report at the end
  longint cycles;
  longint high_cycles[PGT_SLICES];
  longint rises[PGT_SLICES];
  logic [PGT_SLICES-1:0] slice_en_q;

  always @(posedge clk) begin
    if (rst_n && rst_n_seen) begin
      cycles++;
      for (int s = 0; s < PGT_SLICES; s++) begin
        high_cycles[s] += longint'(slice_en[s]);
        rises[s] += longint'(slice_en[s] && !slice_en_q[s]);
      end
    end
    slice_en_q <= slice_en;
  end

  final begin
    string line;
    line = "";
    for (int s = 0; s < PGT_SLICES; s++) begin
      line = {line, $sformatf(" %0d:%.1f/%0d", s, cycles == 0 ? 0.0 : 100.0 * high_cycles[s] / cycles,
                              rises[s])};
    end
    $display("power: slice enable duty in percent and rises over %0d cycles:%s", cycles, line);
  end

  // Check the enable rules of every slice
  for (genvar s = 0; s < PGT_SLICES; s++) begin : g_slice
    a_work_enables :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        slice_work[s] |=> slice_en[s])
    else $error("slice %0d had work but its enable stayed low", s);

    a_test_enables :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        test_en |=> slice_en[s])
    else $error("slice %0d enable low under test_en", s);

    c_sleeps :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(slice_en[s]));

    c_wakes :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(slice_en[s]));
  end

  // A transfer into a slice takes effect only in a cycle that clocks it
  for (genvar p = 0; p < PGT_PORTS; p++) begin : g_port
    a_response_clocked :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        lkp_rsp_valid[p] && lkp_en |-> ing_en[p])
    else $error("lookup response to port %0d with its ingress slice asleep", p);

    a_cell_clocked :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        alc_ack[p] && buf_en |-> ing_en[p])
    else $error("cell answer to port %0d with its ingress slice asleep", p);

    a_word_clocked :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        txw_valid[p] && buf_en |-> egr_en[p])
    else $error("read word for port %0d with its egress slice asleep", p);

    a_gate_write_clocked :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        (gcl_write[p] || gcl_commit[p]) && reg_en |-> gate_en)
    else $error("gate list write for port %0d with the scheduler asleep", p);

    a_record_clocked :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        ets_valid[p] && ets_ready[p] |=> reg_en)
    else $error("timestamp record of port %0d waited with the register file asleep", p);

    // A sleeping slice holds its outputs
    a_ingress_holds :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        !ing_en[p] |=> $stable(
        {lkp_req_valid[p], alc_req[p], bwr_valid[p], port_cmt_valid[p]}
    ))
    else $error("ingress slice %0d changed its requests while asleep", p);

    a_egress_holds :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        !egr_en[p] |=> $stable(egr_start_valid[p]))
    else $error("egress slice %0d changed its start while asleep", p);

    // Port clock enables
    a_port_clock_rises :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        $rose(cfg_port_enable[p]) |=> port_clk_en[p])
    else $error("port_clk_en[%0d] late after the port was enabled", p);

    a_port_clock_falls :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        $fell(port_clk_en[p]) |-> $past(!cfg_port_enable[p] && txb_abort[p]))
    else $error("port_clk_en[%0d] fell before the transmit side was aborted", p);

    a_port_clock_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        $fell(port_clk_en[p]) |-> $past(tx_clients_idle[p]))
    else $error("port_clk_en[%0d] fell with a transmit client frame open", p);

    c_port_clock_off :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(port_clk_en[p]));
  end

  a_command_clocked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      reg_en && (atbl_cmd_valid || stbl_cmd_valid) |-> lkp_en)
  else $error("table command with the lookup asleep");

  a_frer_command_clocked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      reg_en && frer_cmd_valid |-> frer_en)
  else $error("FRER command with the FRER slice asleep");

  a_event_clocked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      (|evt_port) || (lkp_en && (atbl_cmd_done || stbl_cmd_done || evt_learn_fail)) ||
      (frer_en && (frer_cmd_done || evt_frer_latent)) || (gate_en && (|gsc_swap_done))
      |-> reg_en)
  else $error("event or command answer with the register file asleep");

  // A gate event must never come due while the scheduler sleeps. A time step
  // can jump past an event, so the check rests until the step has woken it.
  logic [3:0] step_rest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_rest <= '0;
    else if (ptp_step) step_rest <= 4'd15;
    else if (step_rest != 0) step_rest <= step_rest - 1'b1;
  end

  a_gate_event_clocked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      !gate_en && gsc_next_valid && !ptp_step && step_rest == 0 |-> ptp_time < gsc_next_event)
  else $error("gate event at %0d.%09d due with the scheduler asleep", gsc_next_event[79:32],
              gsc_next_event[31:0]);

  // The scheduler clears its close times in the ninth cycle after the last queue
  // empties, so it must stay clocked for 11 cycles after that
  logic [3:0] queue_rest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_rest <= '0;
    else if (|q_port_busy) queue_rest <= 4'd11;
    else if (queue_rest != 0) queue_rest <= queue_rest - 1'b1;
  end

  a_gate_queue_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      queue_rest != 0 |-> gate_en)
  else $error("gate scheduler asleep %0d cycles after the last queue emptied", 12 - queue_rest);

  // The gate slice must not sleep while a port fetches its next set, or the
  // events of that set are missing from gsc_next_event during the sleep
  a_gate_sleeps_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      $fell(gate_en) |-> (gate_next_ready | ~gate_list_running) == 8'hFF)
  else $error("gate scheduler slept with the next set of a port in flight (running %b, ready %b)",
              gate_list_running, gate_next_ready);

  a_buffer_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      !buf_en |=> $stable(
      {alc_ack, q_nonempty, ctx_busy, free_cells}
  ))
  else $error("buffer changed its state while asleep");

endmodule

bind pgt_switch pgt_power_chk u_power_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .test_en        (test_en),
    .slice_en       (slice_en),
    .slice_work     (u_power_ctrl.pwr_work),
    .port_clk_en    (port_clk_en),
    .cfg_port_enable(cfg_port_enable),
    .txb_abort      (txb_abort),
    .tx_clients_idle(tx_clients_idle),
    .lkp_rsp_valid  (lkp_rsp_valid),
    .alc_ack        (alc_ack),
    .atbl_cmd_valid (atbl_cmd_valid),
    .stbl_cmd_valid (stbl_cmd_valid),
    .frer_cmd_valid (frer_cmd_valid),
    .gcl_write      (gcl_write),
    .gcl_commit     (gcl_commit),
    .txw_valid      (txw_valid),
    .evt_port       (evt_port),
    .atbl_cmd_done  (atbl_cmd_done),
    .stbl_cmd_done  (stbl_cmd_done),
    .frer_cmd_done  (frer_cmd_done),
    .ets_valid      (ets_valid),
    .ets_ready      (ets_ready),
    .lkp_req_valid  (lkp_req_valid),
    .alc_req        (alc_req),
    .bwr_valid      (bwr_valid),
    .port_cmt_valid (port_cmt_valid),
    .egr_start_valid(egr_start_valid),
    .q_nonempty     (q_nonempty),
    .ctx_busy       (ctx_busy),
    .free_cells     (free_cells),
    .evt_learn_fail (evt_learn_fail),
    .evt_frer_latent(evt_frer_latent),
    .gsc_swap_done  (gsc_swap_done),
    .ptp_time       (ptp_time),
    .ptp_step       (ptp_step),
    .gsc_next_valid (gsc_next_valid),
    .gsc_next_event (gsc_next_event),
    .gate_list_running({
      u_gate_sched.g_engine[7].u_engine.cur_valid,
      u_gate_sched.g_engine[6].u_engine.cur_valid,
      u_gate_sched.g_engine[5].u_engine.cur_valid,
      u_gate_sched.g_engine[4].u_engine.cur_valid,
      u_gate_sched.g_engine[3].u_engine.cur_valid,
      u_gate_sched.g_engine[2].u_engine.cur_valid,
      u_gate_sched.g_engine[1].u_engine.cur_valid,
      u_gate_sched.g_engine[0].u_engine.cur_valid
    }),
    .gate_next_ready({
      u_gate_sched.g_engine[7].u_engine.pend_ready,
      u_gate_sched.g_engine[6].u_engine.pend_ready,
      u_gate_sched.g_engine[5].u_engine.pend_ready,
      u_gate_sched.g_engine[4].u_engine.pend_ready,
      u_gate_sched.g_engine[3].u_engine.pend_ready,
      u_gate_sched.g_engine[2].u_engine.pend_ready,
      u_gate_sched.g_engine[1].u_engine.pend_ready,
      u_gate_sched.g_engine[0].u_engine.pend_ready
    }),
    .q_port_busy    (q_port_busy)
);
