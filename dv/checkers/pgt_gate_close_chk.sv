// Gate scheduler outputs against the schedule model

module pgt_gate_close_chk #(
    parameter integer UNTIL_WIDTH = 24
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [              79:0] ptp_time,
    input logic                      ptp_step,
    input logic [               7:0] cfg_gate_enable,
    input logic [               7:0] gcl_commit,
    input logic [               7:0] gsc_commit_pending,
    input logic [               7:0] gsc_realigning,
    input logic [               7:0] q_port_busy,
    input logic [              63:0] gsc_open,
    input logic [64*UNTIL_WIDTH-1:0] gsc_until_close,
    input logic [ 8*UNTIL_WIDTH-1:0] gsc_until_hold,
    input logic [               7:0] gsc_hold,
    input logic [               7:0] gsc_lpi
);

  localparam longint LIMIT = (64'd1 << UNTIL_WIDTH) - 1;

  // Cycles a port is left alone after a step, a realignment, a commit or an enable change
  localparam int SETTLE = 16;

  // Hold and LPI are evaluated two port cycles early, for their synchronizer
  localparam longint SYNC_XG = 13;
  localparam longint SYNC_GE = 16;

  // Properties, each of which can be switched off alone
  localparam bit CHECK_CLOSE_LATE = 1;
  localparam bit CHECK_HOLD_LATE = 1;
  localparam bit CHECK_GATES = 1;
  localparam bit CHECK_HOLD = 1;
  localparam bit CHECK_LPI = 1;

  // Uc and Uh at most BOUND_SLACK below the exact distance at ptp_time, the floor of the Guard
  // bands section
  localparam bit CHECK_CLOSE_EARLY = 1;
  localparam bit CHECK_HOLD_EARLY = 1;
  localparam longint BOUND_SLACK = 1;

  // First value below the floor, for the end-of-run summary
  longint bound_failures = 0;
  longint first_short_at = -1;
  longint first_short_cycle = 0;
  string first_short = "";
  longint close_short[8][8];
  longint hold_short[8];

  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // Switch-wide idle, during which the close times may be forced to 0
  int unsigned empty_run = 0;
  int unsigned since_busy = 1000;
  bit was_idle = 0;

  int unsigned settled[8];
  bit enable_seen[8];
  int serial_seen[8];
  bit [7:0] wrong_late[8];
  bit [7:0] wrong_early[8];
  bit [7:0] wrong_gate[8];
  bit [7:0] wrong_flag[8];
  longint gate_since[8][8];
  longint flag_since[8][3];
  longint close_since[8][8];

  longint close_checks = 0;
  longint hold_checks = 0;
  longint state_checks = 0;
  int failures = 0;

  function automatic longint saturate(longint value);
    if (value < 0) return 0;
    return value >= LIMIT ? LIMIT : value;
  endfunction

  // Keep the first value below the floor of the run
  function automatic void note_short(string what, longint now, longint high);
    bound_failures++;
    if (first_short_at >= 0) return;
    first_short_at = now;
    first_short_cycle = pgt_tb_pkg::core_cycle;
    first_short = $sformatf("%s, model %0d ns", what, high);
  endfunction

  function automatic void check_port(int p, longint now, bit stale);
    longint sync = p < 2 ? SYNC_XG : SYNC_GE;
    bit [7:0] earlier;
    bit [7:0] starts;
    bit [7:0] later;
    longint distance[8];
    bit [7:0] open = gsc_open[p*8+:8];
    bit hold_level;
    bit hold_stable;
    bit lpi_level;
    bit lpi_stable;
    bit wrong;
    pgt_gate_model_pkg::pgt_gate_slot slot_now;

    if (pgt_gate_model_pkg::ports[p] == null) return;

    // Leave the port alone while the model and the design may disagree on what is in force
    if (ptp_step || gsc_realigning[p] || gsc_commit_pending[p] || gcl_commit[p] ||
        pgt_gate_model_pkg::ports[p].enabled != cfg_gate_enable[p] || pgt_gate_model_pkg::ports[p].enabled != enable_seen[p] ||
        pgt_gate_model_pkg::ports[p].serial != serial_seen[p])
      settled[p] = 0;
    else if (settled[p] < SETTLE) settled[p]++;
    enable_seen[p] = pgt_gate_model_pkg::ports[p].enabled;
    serial_seen[p] = pgt_gate_model_pkg::ports[p].serial;
    if (settled[p] < SETTLE) begin
      wrong_late[p]  = 0;
      wrong_early[p] = 0;
      wrong_gate[p]  = 0;
      wrong_flag[p]  = 0;
      return;
    end

    // Gate state, judged where the model holds it for 3 ns either way
    earlier = pgt_gate_model_pkg::ports[p].starts(now - 3);
    starts  = pgt_gate_model_pkg::ports[p].starts(now);
    later   = pgt_gate_model_pkg::ports[p].starts(now + 3);
    pgt_gate_model_pkg::ports[p].close_distances(now, distance);
    slot_now = pgt_gate_model_pkg::ports[p].slot_near(now);
    for (int c = 0; c < 8; c++) begin
      longint value = longint'(gsc_until_close[(p*8+c)*UNTIL_WIDTH+:UNTIL_WIDTH]);
      longint high = saturate(distance[c]);
      longint low = saturate(
          distance[c] == pgt_gate_model_pkg::NEVER ? pgt_gate_model_pkg::NEVER : distance[c] - 1
      );
      bit stable = earlier[c] == starts[c] && later[c] == starts[c];
      state_checks++;
      // A gate may close late while it shows no time left, because closes are kept by Uc
      wrong = CHECK_GATES && stable && open[c] != starts[c] && !(open[c] && value == 0);

      // A later opening shown after a nearer one has passed is bounded only by its frame's start
      if (wrong && !open[c] && !slot_now.gates[c] &&
          pgt_gate_model_pkg::ports[p].opening_gap(slot_now.open_at[c]) != pgt_gate_model_pkg::NEVER)
        wrong = 0;
      if (wrong && !wrong_gate[p][c]) begin
        pgt_gate_model_pkg::pgt_gate_slot slot = pgt_gate_model_pkg::ports[p].slot_near(now);
        failures++;
        gate_since[p][c] = now;
        $error("port %0d class %0d gate %0b with %0d ns left at %0d ns, model %0b in entry %0d from %0d to %0d ns, opening at %0d ns",
               p, c, open[c], value, now, starts[c], slot.entry, slot.start, slot.stop,
               slot.open_at[c]);
      end
      if (!wrong && wrong_gate[p][c])
        $display("gate close checker: port %0d class %0d gate agrees again at %0d ns, after %0d ns",
                 p, c, now, now - gate_since[p][c]);
      wrong_gate[p][c] = wrong;

      // Close distance in whole ns, at most 1 ns short, saturated
      if (!(stable && starts[c] && open[c]) || (stale && value == 0)) begin
        wrong_late[p][c]  = 0;
        wrong_early[p][c] = 0;
        continue;
      end
      close_checks++;
      wrong = CHECK_CLOSE_LATE && value > high;
      if (wrong && !wrong_late[p][c]) begin
        failures++;
        $error("port %0d class %0d until_close %0d ns at %0d ns, model %0d ns", p, c, value, now,
               high);
      end
      wrong_late[p][c] = wrong;
      wrong = CHECK_CLOSE_EARLY && value + BOUND_SLACK < high;
      if (!wrong && wrong_early[p][c])
        $display("gate close checker: port %0d class %0d until_close agrees again at %0d ns, after %0d ns",
                 p, c, now, now - close_since[p][c]);
      if (wrong && !wrong_early[p][c]) begin
        failures++;
        close_since[p][c] = now;
        note_short($sformatf("port %0d class %0d until_close %0d ns", p, c, value), now, high);
        $error("port %0d class %0d until_close %0d ns at %0d ns, model %0d to %0d ns", p, c, value,
               now, low, high);
      end

      // Note every change of the shortfall within a run
      if (wrong && wrong_early[p][c] && high - value != close_short[p][c])
        $display("gate close checker: port %0d class %0d until_close %0d ns short at %0d ns", p, c,
                 high - value, now);
      close_short[p][c] = wrong ? high - value : 0;
      wrong_early[p][c] = wrong;
    end

    // Hold and LPI levels where the model holds them across the synchronizer lead
    hold_level = pgt_gate_model_pkg::ports[p].hold(now + sync);
    hold_stable = pgt_gate_model_pkg::ports[p].hold(now + sync - 3) == hold_level &&
        pgt_gate_model_pkg::ports[p].hold(now + sync + 4) == hold_level;
    lpi_level = pgt_gate_model_pkg::ports[p].lpi(now + sync);
    lpi_stable = pgt_gate_model_pkg::ports[p].lpi(now + sync - 3) == lpi_level &&
        pgt_gate_model_pkg::ports[p].lpi(now + sync + 4) == lpi_level;
    wrong = CHECK_HOLD && hold_stable && gsc_hold[p] != hold_level;
    if (wrong && !wrong_flag[p][0]) begin
      failures++;
      flag_since[p][0] = now;
      $error("port %0d hold %0b at %0d ns, model %0b", p, gsc_hold[p], now, hold_level);
    end
    if (!wrong && wrong_flag[p][0])
      $display("gate close checker: port %0d hold agrees again at %0d ns, after %0d ns", p, now,
               now - flag_since[p][0]);
    wrong_flag[p][0] = wrong;
    wrong = CHECK_LPI && lpi_stable && gsc_lpi[p] != lpi_level;
    if (wrong && !wrong_flag[p][1]) begin
      failures++;
      flag_since[p][1] = now;
      $error("port %0d lpi %0b at %0d ns, model %0b", p, gsc_lpi[p], now, lpi_level);
    end
    if (!wrong && wrong_flag[p][1])
      $display("gate close checker: port %0d lpi agrees again at %0d ns, after %0d ns", p, now,
               now - flag_since[p][1]);
    wrong_flag[p][1] = wrong;

    // Distance to the next hold rise while hold is low
    wrong = 0;
    if (!stale && hold_stable && !hold_level && !pgt_gate_model_pkg::ports[p].hold(
            now - 3
        ) && !gsc_hold[p]) begin
      longint value = longint'(gsc_until_hold[p*UNTIL_WIDTH+:UNTIL_WIDTH]);
      longint distance_hold = pgt_gate_model_pkg::ports[p].hold_distance(now);
      longint high = saturate(distance_hold);
      longint low = saturate(
          distance_hold == pgt_gate_model_pkg::NEVER ? pgt_gate_model_pkg::NEVER : distance_hold - 1
      );
      hold_checks++;
      wrong = (CHECK_HOLD_LATE && value > high) ||
          (CHECK_HOLD_EARLY && value + BOUND_SLACK < high);
      if (wrong && !wrong_flag[p][2]) begin
        failures++;
        flag_since[p][2] = now;
        if (value + BOUND_SLACK < high)
          note_short($sformatf("port %0d until_hold %0d ns", p, value), now, high);
        $error("port %0d until_hold %0d ns at %0d ns, model %0d to %0d ns", p, value, now, low,
               high);
      end
      if (wrong && wrong_flag[p][2] && high - value != hold_short[p])
        $display("gate close checker: port %0d until_hold %0d ns short at %0d ns", p,
                 high - value, now);
      hold_short[p] = wrong ? high - value : 0;
    end
    if (!wrong && wrong_flag[p][2])
      $display("gate close checker: port %0d until_hold agrees again at %0d ns, after %0d ns", p,
               now, now - flag_since[p][2]);
    wrong_flag[p][2] = wrong;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !rst_n_seen) begin
      empty_run  = 0;
      since_busy = 1000;
      for (int p = 0; p < 8; p++) settled[p] = 0;
    end else begin
      longint now;
      bit stale;
      now = pgt_gate_model_pkg::ptp_ns(ptp_time);

      // The scheduler may force its close times to 0 from the ninth idle cycle, and for 8
      // cycles after a queue fills again when all had been empty for 8 cycles or more. Each
      // bound keeps a cycle of slack.
      if (q_port_busy == 8'd0) begin
        if (empty_run < 1000) empty_run++;
      end else begin
        if (empty_run >= 7) since_busy = 0;
        else if (since_busy < 1000) since_busy++;
        empty_run = 0;
      end
      stale = empty_run >= 8 || since_busy < 10;
      for (int p = 0; p < 8; p++) check_port(p, now, stale);
    end
  end

  final begin
    $display(
        "gate close checker: %0d close distances, %0d hold distances, %0d gate states checked, %0d failures",
        close_checks,
        hold_checks,
        state_checks,
        failures
    );
    if (first_short_at >= 0)
      $display("gate close checker: %0d values more than %0d ns short, first at %0d ns (core cycle %0d): %s",
               bound_failures, BOUND_SLACK, first_short_at, first_short_cycle, first_short);
  end

endmodule
