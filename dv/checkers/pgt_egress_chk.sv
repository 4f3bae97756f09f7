// Egress selection checker

module pgt_egress_chk #(
    parameter integer XG = 0,
    parameter integer UNTIL_WIDTH = 24,
    parameter integer GUARD_DEPTH = 8,
    localparam integer SCALED_WIDTH = UNTIL_WIDTH + 4,
    localparam integer TIME_WIDTH = (SCALED_WIDTH > 18 ? SCALED_WIDTH : 18) + 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              7:0] q_nonempty,
    input logic [         8*11-1:0] q_head_len,
    input logic [              7:0] q_head_rtag,
    input logic [              7:0] q_head_seq_valid,
    input logic [              1:0] ctx_busy,
    input logic                     start_valid,
    input logic                     start_ready,
    input logic [              2:0] start_class,
    input logic                     start_path,
    input logic                     start_timed,
    input logic [             77:0] start_release,
    input logic                     cfg_port_enable,
    input logic                     cfg_backbone,
    input logic [              7:0] cfg_path_map,
    input logic                     preempt_active,
    input logic                     abort,
    input logic [              7:0] gsc_open,
    input logic [              7:0] gsc_open_early,
    input logic [             30:0] gsc_open_time,
    input logic [8*UNTIL_WIDTH-1:0] gsc_until_close,
    input logic                     gsc_hold,
    input logic [  UNTIL_WIDTH-1:0] gsc_until_hold,
    input logic [              7:0] gsc_close_lpi,
    input logic [             79:0] ptp_time,
    input logic [   TIME_WIDTH-1:0] egr_room_s3
);

  `include "pgt_defs.vh"

  // Times in 1/15 ns
  localparam longint CYCLE = 25;
  localparam longint BYTE_TIME = XG != 0 ? 12 : 120;
  localparam longint PORT_CYCLE = XG != 0 ? 96 : 120;
  localparam longint TAIL = 123 * BYTE_TIME;
  localparam longint EDGE = 2 * PORT_CYCLE;
  localparam longint CUT = 24 * BYTE_TIME;

  // An express start or the fall of hold adds nothing to a preemptable
  // projection in the upper half of the selector's range
  localparam longint SIDE_CEILING = longint'(1) << (TIME_WIDTH - 1);
  localparam logic [TIME_WIDTH-1:0] ROOM_FAR = '1;

  // Cycles from a start until the selector's room stands on its landing
  localparam int ROOM_SETTLE = 6;

  // Longest start latency, 232 core cycles and 3 port cycles
  localparam longint LMAX = 232 * CYCLE + 3 * PORT_CYCLE;

  localparam logic PATH_EXPRESS = 1'(PGT_PATH_EXPRESS);
  localparam logic PATH_PREEMPT = 1'(PGT_PATH_PREEMPT);
  localparam longint RTAG_BYTES = longint'(PGT_RTAG_BYTES);
  localparam longint FRAME_MIN = longint'(PGT_FRAME_MIN);
  localparam longint OVERHEAD_BYTES = longint'(PGT_WIRE_OVERHEAD_BYTES);

  // Cycles that hold stays up at the client after gsc_hold falls, 16 ns (10G) or 19 ns (1G)
  localparam int HOLD_TAIL_CYCLES = XG != 0 ? 10 : 12;

  // Longest lead of gsc_hold over the rise that Uh forecasts, in ns
  localparam longint HOLD_LEAD_NS = XG != 0 ? 18 : 21;
  localparam longint RISE_FAR = longint'(1) << 40;

  wire accept = start_valid && start_ready;
  wire accept_express = accept && start_path == PATH_EXPRESS;

  function automatic longint wire_time(logic [2:0] cls);
    longint length = longint'(q_head_len[cls*11+:11]);
    if (cfg_backbone && q_head_seq_valid[cls] && !q_head_rtag[cls]) length += RTAG_BYTES;
    if (!cfg_backbone && q_head_rtag[cls]) length -= RTAG_BYTES;
    if (length < FRAME_MIN) length = FRAME_MIN;
    return (length + OVERHEAD_BYTES) * BYTE_TIME;
  endfunction

  // Take a saturated time as its value, which is a lower bound
  function automatic longint to_units(logic [UNTIL_WIDTH-1:0] ns);
    return longint'(ns) * 15;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // Hold at the client, shared by both projections. gsc_hold rises 13 to 19 ns
  // ahead of the schedule to cover the synchronizer, so hold is taken to rise
  // in the first cycle whose PTP time reaches the rise that Uh forecast while
  // gsc_hold is high, and to fall once gsc_hold's fall has reached the client.
  // A forecast that Uh undercuts by 1 ns is kept, so the rise can come one
  // cycle after Uh reaches 0. Uh may be 1 ns short, so that cycle can still be
  // the schedule's. This is the only tolerance, and it lowers Pp.
  logic   [79:0] ptp_last;
  longint        ptp_elapsed;
  logic          ptp_regular;
  longint        hold_rise;
  longint        hold_rise_now;
  longint        hold_lead;
  logic          hold_miss;
  int            hold_tail;
  wire           hold_late = gsc_hold || hold_tail != 0;
  logic          hold_client;
  logic          hold_client_q;
  wire           hold_fall = hold_client_q && !hold_client;

  always_comb begin
    // Measure the PTP time since the cycle before, irregular across a step or
    // a second more than one apart
    ptp_elapsed = 0;
    if (ptp_time[79:32] == ptp_last[79:32])
      ptp_elapsed = longint'(ptp_time[31:0]) - longint'(ptp_last[31:0]);
    else if (ptp_time[79:32] == ptp_last[79:32] + 48'd1)
      ptp_elapsed = longint'(ptp_time[31:0]) + 64'sd1_000_000_000 - longint'(ptp_last[31:0]);
    ptp_regular = ptp_elapsed >= 1 && ptp_elapsed <= 2;

    // Raise hold at the forecast rise. With no forecast, as when Uh is
    // saturated or not counting down into a silent run, hold is taken to rise
    // one longest lead after gsc_hold, the latest that the schedule's rise
    // can be, so that Pp never stands earlier than the specification lets it.
    hold_rise_now = hold_rise - ptp_elapsed;
    hold_miss = !hold_client_q && gsc_hold && hold_lead + ptp_elapsed > HOLD_LEAD_NS;
    hold_client = hold_client_q ? hold_late : gsc_hold && (hold_rise_now <= 0 || hold_miss);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptp_last      <= '0;
      hold_rise     <= RISE_FAR;
      hold_lead     <= 0;
      hold_tail     <= 0;
      hold_client_q <= 1'b0;
    end else begin
      // Forecast the next rise from Uh while hold is low, keeping a forecast
      // that Uh undercuts by 1 ns
      if (hold_client) hold_rise <= RISE_FAR;
      else if (!gsc_hold && (longint'(gsc_until_hold) > hold_rise_now ||
                             longint'(gsc_until_hold) < hold_rise_now - 1))
        hold_rise <= longint'(gsc_until_hold);
      else hold_rise <= hold_rise_now;

      hold_lead <= gsc_hold && !hold_client ? hold_lead + ptp_elapsed : 0;
      if (gsc_hold) hold_tail <= HOLD_TAIL_CYCLES;
      else if (hold_tail != 0) hold_tail <= hold_tail - 1;
      hold_client_q <= hold_client;
      ptp_last <= ptp_time;
    end
  end

  // Projected ends of the express and the preemptable frames, relative to now
  longint express_left;
  longint preempt_left;
  longint free_express;
  longint free_keep;
  longint free_preempt;
  longint frame_time;
  longint frame_deadline;
  longint frame_amount;
  logic   guard_ok;

  // Kept limits of the pending preemptable frames, oldest first: the time to
  // the limit, the wire time after the guarded part of the limit's own frame,
  // and that of the last frame joined to it, which ends the entry
  longint pending_limit[$];
  longint pending_after[$];
  longint pending_drain[$];
  longint room_least;
  logic   room_found;
  longint room_less;
  longint rule_room;
  logic   rule_found;
  logic   guard_join;

  longint preempt_now;

  // Resume the paused rest behind the express frames started before
  always_comb begin
    preempt_now = preempt_left;
    if (hold_fall && preempt_left > 0 && preempt_left < SIDE_CEILING)
      preempt_now = preempt_left + express_left;
  end

  always_comb begin
    frame_time = wire_time(start_class);
    free_preempt = max2(max2(LMAX, express_left), preempt_now);
    free_express = preempt_active ? max2(LMAX + min2(preempt_now, TAIL), express_left) :
        free_preempt;
    free_keep = preempt_active ? free_express : max2(LMAX, express_left);
    frame_deadline = to_units(gsc_until_close[start_class*UNTIL_WIDTH+:UNTIL_WIDTH]);
    room_least = 0;
    room_found = 1'b0;
    if (start_path == PATH_EXPRESS) begin
      frame_amount = frame_time;
      guard_ok = free_express + frame_amount + EDGE <= frame_deadline;

      // Keep the guarded part of every pending frame before its limit
      foreach (pending_limit[index]) begin
        if (preempt_now > pending_drain[index] && (!room_found ||
            pending_limit[index] - preempt_now + pending_after[index] < room_least)) begin
          room_least = pending_limit[index] - preempt_now + pending_after[index];
          room_found = 1'b1;
        end
      end
      if (room_found && free_keep + frame_amount + EDGE > room_least) guard_ok = 1'b0;
    end else begin
      frame_deadline = min2(frame_deadline, to_units(gsc_until_hold));
      frame_amount = (preempt_active && !gsc_close_lpi[start_class]) ? min2(frame_time, TAIL) :
          frame_time;
      guard_ok = free_preempt + frame_amount + EDGE <= frame_deadline;
    end
  end

  // Form the room of the rule as the selector keeps it. Without preemption
  // the selector takes the earlier of Pp and max(L_max, Ex) off the limits
  // and tests an end from the later of the two, which is the same test.
  always_comb begin
    room_less = preempt_active ? preempt_now : min2(preempt_now, max2(LMAX, express_left));
    rule_room = 0;
    rule_found = 1'b0;
    foreach (pending_limit[index]) begin
      if (preempt_now > pending_drain[index] && (!rule_found ||
          pending_limit[index] + pending_after[index] - room_less < rule_room)) begin
        rule_room = pending_limit[index] + pending_after[index] - room_less;
        rule_found = 1'b1;
      end
    end
    if (rule_room < 0) rule_room = 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_left <= 0;
      preempt_left <= 0;
      pending_limit.delete();
      pending_after.delete();
      pending_drain.delete();
      guard_join <= 1'b0;
    end else begin
      longint express_next;
      longint preempt_next;
      guard_join <= 1'b0;
      express_next = max2(express_left - CYCLE, 0);
      if (hold_client) preempt_next = preempt_now;
      else preempt_next = max2(preempt_now - CYCLE, 0);

      // An express start extends a preemptable projection that lies ahead
      // only while hold is low
      if (accept_express) begin
        express_next = free_express + frame_time - CYCLE;
        if (!hold_client && preempt_now > 0 && preempt_now < SIDE_CEILING)
          preempt_next = preempt_now + frame_time + (preempt_active ? CUT : 0) - CYCLE;
      end
      if (accept && start_path == PATH_PREEMPT) preempt_next = free_preempt + frame_time - CYCLE;

      // Drop the entries whose last guarded part has gone and count the limits
      // down
      while (pending_drain.size() > 0 && preempt_now <= pending_drain[0]) begin
        void'(pending_limit.pop_front());
        void'(pending_after.pop_front());
        void'(pending_drain.pop_front());
      end
      foreach (pending_limit[index]) pending_limit[index] -= CYCLE;

      // Drop the limits that a new start makes needless, then add it behind
      // the others, or join it to the newest when every entry is kept
      if (accept && start_path == PATH_PREEMPT) begin
        while (pending_limit.size() > 0 &&
               pending_limit[$] + pending_after[$] >= frame_deadline - CYCLE - frame_amount) begin
          void'(pending_limit.pop_back());
          void'(pending_after.pop_back());
          void'(pending_drain.pop_back());
        end
        foreach (pending_after[index]) begin
          pending_after[index] += frame_time;
          pending_drain[index] += frame_time;
        end
        if (pending_limit.size() == GUARD_DEPTH) begin
          pending_drain[$] = frame_time - frame_amount;
          guard_join <= 1'b1;
        end else begin
          pending_limit.push_back(frame_deadline - CYCLE);
          pending_after.push_back(frame_time - frame_amount);
          pending_drain.push_back(frame_time - frame_amount);
        end
      end
      express_left <= express_next;
      preempt_left <= preempt_next;
    end
  end

  // Check the start handshake
  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // The buffer takes an offer in its own cycle unless the port is disabled in
  // that cycle or was aborting in the cycle before, when the buffer's
  // registered abort refuses it
  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      start_valid && cfg_port_enable && !$past(
      abort
  ) |-> start_ready)
  else $error("offer of class %0d waits for start_ready", start_class);

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) start_valid |=> !start_valid)
  else $error("offer of class %0d held for a second cycle", $past(start_class));

  a_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) accept |-> cfg_port_enable && !abort)
  else $error("start accepted for a port that is disabled or aborting");

  a_start_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      accept |-> q_nonempty[start_class] && gsc_open[start_class])
  else $error("start of class %0d with an empty queue or a closed gate", start_class);

  a_start_path :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      accept |-> start_path == cfg_path_map[start_class] && !ctx_busy[start_path])
  else
    $error(
        "start of class %0d on path %0d against the map or a busy context", start_class, start_path
    );

  a_no_preempt_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      accept && start_path == PATH_PREEMPT |-> !gsc_hold)
  else $error("preemptable start of class %0d while hold is raised", start_class);

  // Check that an offer carries the release of a gate that is open only early,
  // placed in whole seconds within a second of the core time at the offer
  logic [ 7:0] open_early_past;
  logic [30:0] open_time_past;
  logic [79:0] time_past;
  logic [30:0] release_short;
  longint      release_gap;

  always_ff @(posedge clk) begin
    open_early_past <= gsc_open_early;
    open_time_past  <= gsc_open_time;
    time_past       <= ptp_time;
  end

  assign release_short = {start_release[30], start_release[29:0]};
  assign release_gap = (longint'(start_release[77:30]) - longint'(time_past[79:32])) *
      64'sd1_000_000_000 + longint'(start_release[29:0]) - longint'(time_past[29:0]);

  a_offer_release :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) start_valid && !$past(
      start_valid
  ) |-> start_timed == open_early_past[start_class] &&
      (!start_timed || (release_short == open_time_past &&
      release_gap > -64'sd1_000_000_000 && release_gap < 64'sd1_000_000_000)))
  else
    $error(
        "class %0d: offer timed %0d release %0h against an early gate %0d at %0h",
        start_class,
        start_timed,
        start_release,
        open_early_past[start_class],
        open_time_past
    );

  // Check the guard band at the decision, when the offer is made
  a_guard_band :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) start_valid && !$past(
      start_valid
  ) |-> guard_ok)
  else
    $error(
        "class %0d path %0d: %0d units from the wire-free time %0d pass the deadline %0d or the room %0d of %0d pending frames",
        start_class,
        start_path,
        frame_amount,
        start_path == PATH_EXPRESS ? free_express : free_preempt,
        frame_deadline,
        room_least,
        pending_limit.size()
    );

  // Check the selector's room against the rule's in every cycle once the
  // last start and the last fall of hold have landed. The room is
  // registered, so it is compared with the rule of the cycle before.
  int     room_age;
  longint rule_room_q;
  logic   rule_found_q;
  logic   rule_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_age     <= 0;
      rule_room_q  <= 0;
      rule_found_q <= 1'b0;
      rule_mode_q  <= 1'b0;
    end else begin
      if (accept || hold_fall) room_age <= 0;
      else if (room_age < ROOM_SETTLE) room_age <= room_age + 1;
      rule_room_q  <= rule_room;
      rule_found_q <= rule_found;
      rule_mode_q  <= preempt_active;
    end
  end

  a_guard_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      room_age >= ROOM_SETTLE && rule_found_q |->
      egr_room_s3 != ROOM_FAR && longint'(egr_room_s3) <= rule_room_q)
  else
    $error(
        "guard room %0d units over the rule's %0d with %0d kept limits, preemption %0d",
        egr_room_s3,
        rule_room_q,
        pending_limit.size(),
        rule_mode_q
    );

  // Offer check from projections of the rule's own, stepped by the PTP
  // time the core sees pass. Hold at the client falls up to 4 ns after the
  // schedule, which changes nothing while an express frame is still ahead,
  // so the check has no tolerance towards a correct selector.

  // L_max in whole ns, the lead at which an opening counts for selection
  localparam longint LMAX_NS = XG != 0 ? 406 : 411;

  // The selector offers nothing for about 13 cycles after hold falls at
  // the client, and for eight cycles after a start. Openings that come
  // that soon are not checked.
  localparam int HOLD_STAND = 16;
  localparam int OFFER_STAND = 9;

  longint             rule_express;
  longint             rule_preempt;
  logic               rule_exact;

  longint             rule_express_now;
  longint             rule_preempt_now;
  longint             open_ahead;
  logic   [      7:0] rule_open;
  logic   [      7:0] rule_open_q;
  logic   [      7:0] rule_ready;
  int                 low_age;
  int                 offer_age;
  longint             rule_amount    [8];
  longint             rule_slack     [8];
  logic   [      7:0] opening_past   [3];
  logic   [      7:0] offer_due;
  int                 due_class;

  always_comb begin
    // Step the projections to this cycle
    rule_express_now = max2(rule_express - 15 * ptp_elapsed, 0);
    rule_preempt_now = hold_client_q ? rule_preempt : max2(rule_preempt - 15 * ptp_elapsed, 0);

    // Resume the paused rest behind the express frames started before
    if (hold_fall && rule_preempt_now > 0)
      rule_preempt_now = rule_preempt_now + rule_express_now;

    // Gates open for selection. An opening counts from the first cycle
    // whose PTP time is at or after it less L_max, although gsc_open may
    // rise a cycle or two before that.
    open_ahead = longint'(gsc_open_time[29:0]) - longint'(ptp_time[29:0]);
    if (gsc_open_time[30] != ptp_time[32]) open_ahead = open_ahead + 64'sd1_000_000_000;
    rule_open = gsc_open & ~(gsc_open_early & {8{open_ahead > LMAX_NS}});

    // Preemptable heads that pass
    for (int index = 0; index < 8; index++) begin
      rule_amount[index] = wire_time(3'(index));
      if (preempt_active && !gsc_close_lpi[index])
        rule_amount[index] = min2(rule_amount[index], TAIL);
      rule_slack[index] = min2(to_units(gsc_until_close[index*UNTIL_WIDTH+:UNTIL_WIDTH]),
                               to_units(gsc_until_hold)) -
          (max2(max2(LMAX, rule_express_now), rule_preempt_now) + rule_amount[index] + EDGE);
      rule_ready[index] = cfg_path_map[index] == PATH_PREEMPT && rule_open[index] &&
          q_nonempty[index] && rule_slack[index] >= 0;
    end
    if (!rule_exact || !ptp_regular || !cfg_port_enable || abort || ctx_busy[PATH_PREEMPT] ||
        gsc_hold || hold_client || low_age < HOLD_STAND)
      rule_ready = '0;

    // Only an opening fixes the cycle of a decision, so only a head that
    // waits for one is checked, three cycles after the first cycle of it
    offer_due = rule_ready & opening_past[2];
    due_class = 0;
    for (int index = 0; index < 8; index++) if (offer_due[index]) due_class = index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_express <= 0;
      rule_preempt <= 0;
      rule_exact   <= 1'b0;
      opening_past <= '{default: '0};
      rule_open_q  <= '0;
      low_age      <= 0;
      offer_age    <= 0;
    end else begin
      longint express_next;
      longint preempt_next;
      express_next = rule_express_now;
      preempt_next = rule_preempt_now;

      // Take the starts of this cycle
      if (accept_express) begin
        express_next = (preempt_active ?
            max2(LMAX + min2(rule_preempt_now, TAIL), rule_express_now) :
            max2(max2(LMAX, rule_express_now), rule_preempt_now)) + frame_time;
        if (!hold_client && rule_preempt_now > 0)
          preempt_next = rule_preempt_now + frame_time + (preempt_active ? CUT : 0);
      end
      if (accept && start_path == PATH_PREEMPT)
        preempt_next = max2(max2(LMAX, rule_express_now), rule_preempt_now) + frame_time;

      // Trust the projections again once they are empty with hold low. A
      // forecast that runs out with gsc_hold low, or a rise without one,
      // leaves them unsure until then.
      if (!ptp_regular || hold_miss || abort || !cfg_port_enable ||
          preempt_next >= SIDE_CEILING || (hold_rise_now <= 0 && !hold_late && !hold_client_q))
        rule_exact <= 1'b0;
      else if (express_next == 0 && preempt_next == 0 && !hold_client && !hold_late)
        rule_exact <= 1'b1;

      rule_express <= express_next;
      rule_preempt <= preempt_next;
      rule_open_q  <= rule_open;
      low_age <= hold_late ? 0 : low_age + (low_age < HOLD_STAND ? 1 : 0);
      offer_age <= start_valid ? 1 : offer_age + (offer_age < OFFER_STAND ? 1 : 0);

      // Follow each opening with its head at the top of the queue
      opening_past[0] <= start_valid || offer_age < OFFER_STAND - 3 ? '0 :
          rule_ready & gsc_open_early & ~rule_open_q;
      opening_past[1] <= start_valid ? '0 : opening_past[0] & rule_ready;
      opening_past[2] <= start_valid ? '0 : opening_past[1] & rule_ready;
    end
  end

  a_guard_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) offer_due != 0 |-> start_valid)
  else
    $error(
        "class %0d passes the guard band by %0d units in the decision cycle of its opening and is not offered (Rp %0d, Ex %0d units)",
        due_class,
        rule_slack[due_class],
        rule_preempt_now,
        rule_express_now
    );

  c_express_start :
  cover property (@(posedge clk) accept && start_path == PATH_EXPRESS);

  c_preempt_start :
  cover property (@(posedge clk) accept && start_path == PATH_PREEMPT);

  c_timed_start :
  cover property (@(posedge clk) accept && start_timed);

  c_guard_join :
  cover property (@(posedge clk) guard_join);

endmodule

bind pgt_egress_select pgt_egress_chk #(
    .XG         (XG),
    .UNTIL_WIDTH(UNTIL_WIDTH),
    .GUARD_DEPTH(GUARD_DEPTH)
) u_egress_chk (.*);
