// Gate scheduler checker

module pgt_gate_chk #(
    parameter integer UNTIL_WIDTH = 14
) (
    input logic          clk,
    input logic          rst_n,
    input logic          ptp_step,
    input logic [   7:0] cfg_gate_enable,
    input logic [   7:0] gcl_write,
    input logic [   7:0] gsc_commit_pending,
    input logic [   7:0] gsc_swap_armed,
    input logic [   7:0] gsc_realigning,
    input logic [  87:0] gsc_status,
    input logic [   7:0] gsc_swap_done,
    input logic [  63:0] gsc_open,
    input logic [  63:0] gsc_open_early,
    input logic [64*UNTIL_WIDTH-1:0] gsc_until_close,
    input logic [ 8*UNTIL_WIDTH-1:0] gsc_until_hold,
    input logic [   7:0] gsc_hold,
    input logic [   7:0] gsc_lpi,
    input logic [   7:0] q_port_busy,
    input logic          until_live
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // Idle cycles in a row, and busy cycles since a queue filled after a long idle run
  localparam int unsigned STOP_IDLE = 8;
  localparam int unsigned REFILL_CYCLES = 8;
  int unsigned idle_run;
  int unsigned since_refill;
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_run <= 1000;
      since_refill <= 0;
    end else if (|q_port_busy) begin
      idle_run <= 0;
      if (idle_run >= STOP_IDLE) since_refill <= 1;
      else if (since_refill < 1000) since_refill <= since_refill + 1;
    end else if (idle_run < 1000) begin
      idle_run <= idle_run + 1;
    end
  end

  // Close times are forced to 0 only after a long idle run and during the refill that follows
  // it. A queue that fills after a shorter run must see live times at once, because the
  // registered close times shown in that cycle were taken in the last idle cycle.
  a_close_times_live :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      |q_port_busy && idle_run <= STOP_IDLE && since_refill >= REFILL_CYCLES |->
      $past(until_live))
  else $error("close times forced to 0 with a queue busy after %0d idle cycles", idle_run);

  // Register writes come from one APB access at a time
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(gcl_write))
  else $error("entry writes for more than one port in one cycle: %b", gcl_write);

  // Saturated time from an engine offset to an event
  function automatic logic [UNTIL_WIDTH-1:0] time_left(logic [GSC_TIME_WIDTH-1:0] event_time,
                                                       logic [GSC_TIME_WIDTH-1:0] now_offset);
    logic [GSC_TIME_WIDTH-1:0] left = event_time - now_offset;
    if (event_time == GSC_NEVER) return '1;
    if (left[GSC_TIME_WIDTH-1]) return '0;
    if (left >= GSC_TIME_WIDTH'(1) << UNTIL_WIDTH) return '1;
    return left[UNTIL_WIDTH-1:0];
  endfunction

  for (genvar p = 0; p < PGT_PORTS; p++) begin : g_port
    wire [7:0] open = gsc_open[p*8+:8];
    wire [7:0] early = gsc_open_early[p*8+:8];

    // Classes that the next entry closes and that reopen at its end, shown early
    wire signed [GSC_TIME_WIDTH-1:0] end_at =
        g_engine[p].u_engine.cur_length - GSC_OUTPUT_LAG_NS;
    wire end_seen = $signed(g_engine[p].u_engine.elapsed) >= end_at;
    wire [7:0] reopening = {8{end_seen && g_engine[p].u_engine.far_window}} &
        g_engine[p].u_engine.cur_gates & ~g_engine[p].u_engine.cur_next_gates &
        g_engine[p].u_engine.pend_next_gates;
    wire shown_live = cfg_gate_enable[p] && g_engine[p].u_engine.running &&
        !g_engine[p].u_engine.realigning && !g_engine[p].u_engine.stall && until_live;

    // Register the reopening classes and their time left, as the output register does. The
    // check is a one-cycle property, because a multi-cycle property that reads a wire of this
    // loop shares its state between the loop instances in the simulator (Verilator 5.052).
    logic [7:0] reopen_shown;
    logic [8*UNTIL_WIDTH-1:0] reopen_left;
    always @(posedge clk) begin
      reopen_shown <= rst_n ? {8{shown_live}} & reopening : 8'd0;
      for (int c = 0; c < PGT_CLASSES; c++) begin
        reopen_left[c*UNTIL_WIDTH+:UNTIL_WIDTH] <= time_left(
            g_engine[p].u_engine.far_close[c*GSC_TIME_WIDTH+:GSC_TIME_WIDTH],
            g_engine[p].u_engine.elapsed + GSC_TIME_WIDTH'(g_engine[p].u_engine.until_lead));
      end
    end

    // Register the time to the next set's hold rise while the next view is shown with that
    // set neither silent nor holding. Hold can fall there ahead of the entry change.
    wire next_view = g_engine[p].u_engine.pend_ready &&
        $signed(g_engine[p].u_engine.elapsed) >= $signed(g_engine[p].u_engine.cur_switch_at);
    wire next_released = !g_engine[p].u_engine.pend_silent && !g_engine[p].u_engine.pend_carried;
    wire [GSC_TIME_WIDTH-1:0] next_rise =
        g_engine[p].u_engine.pend_times[GSC_SET_RISE_LSB+:GSC_TIME_WIDTH];
    wire [GSC_TIME_WIDTH-1:0] next_rise_at = (next_rise == GSC_NEVER) ? GSC_NEVER :
        g_engine[p].u_engine.cur_length + next_rise;
    logic next_hold_shown;
    logic [UNTIL_WIDTH-1:0] next_hold_left;
    always @(posedge clk) begin
      next_hold_shown <= rst_n && cfg_gate_enable[p] && g_engine[p].u_engine.running &&
          !g_engine[p].u_engine.realigning && next_view && next_released;
      next_hold_left <= time_left(next_rise_at, g_engine[p].u_engine.elapsed +
                                  GSC_TIME_WIDTH'(g_engine[p].u_engine.until_lead));
    end

    // Register a realignment within a list that nothing in it releases, while a hold carried
    // in by its swap is high
    logic carry_kept_load;
    always @(posedge clk) begin
      carry_kept_load <= rst_n && g_engine[p].u_engine.realign_load &&
          !g_engine[p].u_engine.stop && g_engine[p].u_engine.hold_carried &&
          g_engine[p].u_engine.swap_carry && !g_engine[p].u_engine.load_pseudo &&
          g_engine[p].u_engine.load_bank == g_engine[p].u_engine.cur_bank &&
          g_engine[p].u_engine.load_carry_keeps;
    end

    // Register a port that the realignment holds frozen
    logic frozen_before;
    always @(posedge clk) begin
      frozen_before <= rst_n && g_engine[p].u_engine.realign_freeze &&
          g_engine[p].u_engine.enable;
    end

    // Count cycles from the step, or from the end of a commit that was running at the step. A
    // commit started after the step leaves the count running.
    logic commit_at_step;
    int unsigned since_step;
    always @(posedge clk) begin
      if (!rst_n) commit_at_step <= 1'b0;
      else if (ptp_step) commit_at_step <= gsc_commit_pending[p];
      else commit_at_step <= commit_at_step && gsc_commit_pending[p];
      if (!rst_n || ptp_step || commit_at_step) since_step <= 0;
      else if (since_step < 100_000) since_step <= since_step + 1;
    end

    // Register a cycle of stop, from a disable or a realignment
    logic stopped_before;
    always @(posedge clk) begin
      stopped_before <= rst_n && g_engine[p].u_engine.stop;
    end

    // A realignment loads only a port frozen up to that cycle
    a_load_frozen :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        g_engine[p].u_engine.realign_load |-> frozen_before)
    else $error("port %0d loaded by a realignment without being frozen", p);

    // A disabled port has every gate open and requests nothing
    a_disabled_open :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        !cfg_gate_enable[p] |-> open == 8'hFF)
    else $error("port %0d disabled with gates %h", p, open);

    a_disabled_quiet :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        !cfg_gate_enable[p] && $past(!cfg_gate_enable[p]) |->
        !gsc_hold[p] && !gsc_lpi[p] && early == 8'd0 && !gsc_swap_armed[p])
    else $error("port %0d disabled with hold %b lpi %b early %h", p, gsc_hold[p], gsc_lpi[p],
                early);

    // Realignment closes every gate and drops the request for low-power idle
    a_realign_closed :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        gsc_realigning[p] |-> open == 8'd0 && early == 8'd0 && !gsc_lpi[p])
    else $error("port %0d realigning with gates %h lpi %b", p, open, gsc_lpi[p]);

    a_realign_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        gsc_realigning[p] |-> since_step <= 100 * (p + 1))
    else $error("port %0d still realigning %0d cycles after the step or its commit", p,
                since_step);

    // An early opening is one of the open gates
    a_early_open :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) (early & ~open) == 8'd0)
    else $error("port %0d early %h outside open %h", p, early, open);

    // A closed gate has no time left
    for (genvar c = 0; c < PGT_CLASSES; c++) begin : g_class
      a_closed_until :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          !open[c] |-> gsc_until_close[(p*8+c)*UNTIL_WIDTH+:UNTIL_WIDTH] == '0)
      else $error("port %0d class %0d closed with %0d ns left", p, c,
                  gsc_until_close[(p*8+c)*UNTIL_WIDTH+:UNTIL_WIDTH]);
    end

    // A class closed for less than the lead stays open in the view, so from the entry end its
    // time left must run to the close of the reopened window
    for (genvar c = 0; c < PGT_CLASSES; c++) begin : g_reopen
      a_reopen_close :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          reopen_shown[c] |->
          gsc_until_close[(p*8+c)*UNTIL_WIDTH+:UNTIL_WIDTH] ==
          reopen_left[c*UNTIL_WIDTH+:UNTIL_WIDTH])
      else $error("port %0d class %0d reopens within the lead but shows %0d ns left, %0d expected",
                  p, c, gsc_until_close[(p*8+c)*UNTIL_WIDTH+:UNTIL_WIDTH],
                  reopen_left[c*UNTIL_WIDTH+:UNTIL_WIDTH]);
    end

    // From the view switch, the time until hold rises counts to the next set's rise
    a_next_until_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        next_hold_shown |->
        gsc_until_hold[p*UNTIL_WIDTH+:UNTIL_WIDTH] == next_hold_left)
    else $error("port %0d shows the next set's hold with %0d ns until it rises, %0d expected",
                p, gsc_until_hold[p*UNTIL_WIDTH+:UNTIL_WIDTH], next_hold_left);

    // The carried hold survives that realignment
    a_realign_keeps_carry :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        carry_kept_load |-> g_engine[p].u_engine.hold_carried && g_engine[p].u_engine.swap_carry)
    else $error("port %0d drops the hold carried across its swap at a realignment", p);

    // Low-power idle is requested only inside a silent run, where hold is high
    a_lpi_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) gsc_lpi[p] |-> gsc_hold[p])
    else $error("port %0d requests low-power idle with hold low", p);

    // A commit is pending or its swap armed, never both
    a_pending_or_armed :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        !(gsc_commit_pending[p] && gsc_swap_armed[p]))
    else $error("port %0d shows a pending commit and an armed swap", p);

    // The held set waits only behind the next set and starts at its end, because the engine
    // keeps no start for it, and its fetch never overlaps a fetch of the current entry
    a_held_behind_next :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        g_engine[p].u_engine.held_valid |->
        g_engine[p].u_engine.pend_valid && ($past(g_engine[p].u_engine.held_valid) ||
        $past(g_engine[p].u_engine.set_data[GSC_SET_START_LSB+:PGT_TIME_WIDTH]) ==
        g_engine[p].u_engine.pend[GSC_SET_END_LSB+:PGT_TIME_WIDTH]))
    else $error("port %0d holds a set that does not follow its next set", p);

    a_held_fetch_alone :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        !(g_engine[p].u_engine.waiting_held && g_engine[p].u_engine.waiting_cur))
    else $error("port %0d fetches the held entry and the current entry together", p);

    // A stop drops every fetch, so no set is awaited after it, also when the reader granted a
    // fetch in that cycle
    a_stop_clears_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        stopped_before |-> !g_engine[p].u_engine.waiting_cur && !g_engine[p].u_engine.waiting_held)
    else $error("port %0d awaits a set after a stop, current %b held %b", p,
                g_engine[p].u_engine.waiting_cur, g_engine[p].u_engine.waiting_held);

    // The swap pulse lasts one cycle
    a_swap_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        gsc_swap_done[p] |=> !gsc_swap_done[p])
    else $error("port %0d swap pulse longer than one cycle", p);

    // Status mirrors hold and the low-power request, unused bits read 0
    a_status :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        gsc_status[p*11+6+:2] == 2'd0 && gsc_status[p*11+9] == gsc_lpi[p] &&
        gsc_status[p*11+10] == gsc_hold[p])
    else $error("port %0d status %h", p, gsc_status[p*11+:11]);

    c_swap :
    cover property (@(posedge clk) gsc_swap_done[p]);

    c_realign :
    cover property (@(posedge clk) $fell(gsc_realigning[p]));

    c_early :
    cover property (@(posedge clk) early != 8'd0);

    c_lpi :
    cover property (@(posedge clk) gsc_lpi[p]);
  end

endmodule

bind pgt_gate_sched pgt_gate_chk #(.UNTIL_WIDTH(PGT_UNTIL_WIDTH)) u_gate_chk (.*);
