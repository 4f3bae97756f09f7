// Top-level tests: guard band edges, releases across steps, receive and port reset edges

// Count frame tails after a receive reset for the model. A frame whose first beat the port
// samples during its receive reset and that still runs in the first cycle after the reset counts
// once in TRUNCATED. The sample is taken at the edge, before the client models drive the next
// beat, so it is the one the switch sees.
for (genvar port = 0; port < 8; port++) begin : g_rx_tail
  wire valid;
  wire last;
  bit valid_q = 0;
  bit last_q = 0;
  bit reset_q = 0;
  bit start_in_reset = 0;
  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign valid = xg_rx_valid[port];
    assign last  = xg_rx_last[port];
  end else begin : g_ge_port
    assign valid = ge_rx_valid[port-PGT_XG_PORTS];
    assign last  = ge_rx_last[port-PGT_XG_PORTS];
  end
  always @(posedge rx_clk[port]) begin
    if (valid && (!valid_q || last_q)) start_in_reset = !rx_rst_n[port];
    if (rx_rst_n[port] && reset_q && valid && valid_q && !last_q && start_in_reset && core_rst_n)
      pgt_model_pkg::calls::rx_tail_cut(port);
    valid_q = valid;
    last_q  = last;
    reset_q = !rx_rst_n[port];
  end
end

// Teach the stations and key the frames of the edges list by source, destination and PCP
task automatic edges_learn();
  load_case("edges");
  gate_pool.delete();
  gate_turn.delete();
  foreach (case_frames[i]) begin
    pgt_frame frame = case_frames[i];
    if (frame.phase != 1 || frame.data.size() < 16) continue;
    gate_pool[gate_key(frame.port, frame.data[4], frame.data[14][7:5])].push_back(i);
  end
  run_phase(0);
  gate_window_start = ptp_now();
endtask

// PTP time of a core cycle from the time-sync model's state. Call it between clock edges, for the
// current cycle or a later one with no step between.
function automatic longint edges_ptp_in(longint unsigned at_cycle);
  longint unsigned ahead = at_cycle - u_tsu.cycle;
  return longint'(u_tsu.seconds) * 1_000_000_000 +
      longint'((u_tsu.femto + ahead * u_tsu.period_fs) / 1_000_000);
endfunction

// First core cycle whose PTP time is at or after a time
function automatic longint unsigned edges_cycle_at(longint at_ns);
  longint target = (at_ns - longint'(u_tsu.seconds) * 1_000_000_000) * 1_000_000;
  longint femto = longint'(u_tsu.femto);
  longint period = longint'(u_tsu.period_fs);
  if (target <= femto) return u_tsu.cycle;
  return u_tsu.cycle + longint'((target - femto + period - 1) / period);
endfunction

// Decision cycle of a frame that waits at the head of its queue for an opening
function automatic longint unsigned edges_decision(int port, longint opening);
  return edges_cycle_at(opening - (port < PGT_XG_PORTS ? 406 : 411)) + 3;
endfunction

// Port of an egress selector from the offer monitor's instance path
function automatic int edges_offer_port(string where);
  for (int i = 0; i + 5 < where.len(); i++)
    if (where.substr(i, i + 4) == "g_tx[") return int'(where[i+5]) - 48;
  return -1;
endfunction

// Decision cycle of the first start of a class and path at a port from a cycle on, 0 if none
function automatic longint unsigned edges_offer(int port, int klass, int path,
                                                longint unsigned from);
  foreach (pgt_tb_pkg::offers_taken[i]) begin
    pgt_tb_pkg::offer_event_t offer = pgt_tb_pkg::offers_taken[i];
    if (offer.cycle >= from && offer.klass == klass && offer.path == path &&
        edges_offer_port(offer.where) == port)
      return offer.cycle;
  end
  return 0;
endfunction

typedef longint longint_queue_t[$];

// Core cycle of the first such start from the simulation time of the edge that took it, as a
// check of the cycle count the monitor reads
function automatic longint unsigned edges_offer_by_time(int port, int klass, int path,
                                                        longint unsigned from, real zero_time,
                                                        longint unsigned zero_cycle);
  foreach (pgt_tb_pkg::offers_taken[i]) begin
    pgt_tb_pkg::offer_event_t offer = pgt_tb_pkg::offers_taken[i];
    if (offer.cycle >= from && offer.klass == klass && offer.path == path &&
        edges_offer_port(offer.where) == port)
      return zero_cycle + longint'((offer.at - zero_time) / CORE_PERIOD + 0.5) - 1 -
          longint'(offer.waited);
  end
  return 0;
endfunction

// One start of a guard band round, at the opening of its class
typedef struct {
  string name;
  int klass;
  bit express;
  int length;
  longint opening;
  longint deadline;
  bit whole;
} edges_start_t;

// Run the guard model of a port over a round. Each start is taken in the decision cycle of its
// opening, hold is high while the PTP time lies in [hold_from, hold_to), and the model stops at
// the decision of the last start. A start that the model does not pass, or a start in a hold
// edge's lead, is reported as a stimulus problem. Fall_express and fall_preempt return Ex - t
// and Rp in the cycle in which hold falls, before the fall moves Pp, or 0 with no fall.
function automatic pgt_model_pkg::pgt_guard edges_guard_run(int port, edges_start_t starts[$],
                                                            longint hold_from, longint hold_to,
                                                            bit preemption, ref string problem,
                                                            ref longint preempt_at[$],
                                                            ref longint express_at[$],
                                                            ref bit hold_at[$],
                                                            output longint fall_express,
                                                            output longint fall_preempt);
  pgt_model_pkg::pgt_guard guard = new(port);
  longint unsigned cycles[$];
  longint unsigned stop;
  foreach (starts[i]) cycles.push_back(edges_decision(port, starts[i].opening));
  stop = cycles[cycles.size()-1];
  preempt_at.delete();
  express_at.delete();
  hold_at.delete();
  fall_express = 0;
  fall_preempt = 0;
  for (int i = 0; i < starts.size(); i++) begin
    preempt_at.push_back(0);
    express_at.push_back(0);
    hold_at.push_back(0);
  end
  for (longint unsigned cycle = cycles[0]; cycle < stop; cycle++) begin
    longint now = edges_ptp_in(cycle);
    bit hold = now >= hold_from && now < hold_to;
    if (guard.held && !hold) begin
      fall_express = guard.express_left;
      fall_preempt = guard.preempt_left;
    end
    guard.hold_level(hold);
    for (int i = 0; i + 1 < starts.size(); i++) begin
      if (cycles[i] != cycle) continue;
      if (!guard.passes(starts[i].express, starts[i].length, preemption, starts[i].whole,
                        starts[i].deadline - now))
        problem = $sformatf("%s does not pass at its opening", starts[i].name);
      if ((now > hold_from - 60 && now < hold_from + 60) || (now > hold_to - 60 && now < hold_to + 60))
        problem = $sformatf("%s is decided within 60 ns of a hold edge", starts[i].name);
      preempt_at[i] = guard.preempt_left;
      express_at[i] = guard.express_left;
      hold_at[i] = hold;
      guard.start(starts[i].express, starts[i].length, preemption, starts[i].whole,
                  starts[i].deadline - now);
    end
    guard.advance(hold, preemption, 15 * (edges_ptp_in(cycle + 1) - now));
  end
  return guard;
endfunction

// Close of the last start's window: the earliest at which it fits at its decision with Uc 1 ns
// short, or the latest at which it fits in no cycle of the window with Uc exact. Margin returns,
// in 1/15 ns, how far the frame is from fitting in the closest cycle of a window it misses.
function automatic longint edges_boundary(pgt_model_pkg::pgt_guard guard, edges_start_t last,
                                          bit preemption, bit fits, longint unsigned decision,
                                          output longint margin);
  longint now = edges_ptp_in(decision);
  longint need = guard.need(last.express, last.length, preemption, last.whole);
  longint close = now + (need + 14) / 15 + (fits ? 1 : -1);
  margin = 15 * (close - now - 1) - need;
  if (fits) return close;
  forever begin
    pgt_model_pkg::pgt_guard probe = guard.copy();
    margin = 1 << 30;
    for (longint unsigned cycle = decision; edges_ptp_in(cycle) < close; cycle++) begin
      longint short = probe.need(last.express, last.length, preemption, last.whole) -
          15 * (close - edges_ptp_in(cycle));
      if (short < margin) margin = short;
      probe.advance(0, preemption, 15 * (edges_ptp_in(cycle + 1) - edges_ptp_in(cycle)));
    end
    if (margin > 0) return close;
    close--;
  end
endfunction

// Decision cycles of a round relative to its first one, the window's end and the PTP time of the
// first decision, to show that a later round meets the plan's cycles
function automatic longint_queue_t edges_pattern(int port, edges_start_t starts[$], longint shift,
                                                 longint close);
  longint_queue_t pattern;
  longint unsigned first = edges_decision(port, starts[0].opening + shift);
  foreach (starts[i])
    pattern.push_back(longint'(edges_decision(port, starts[i].opening + shift) - first));
  pattern.push_back(longint'(edges_cycle_at(close + shift) - first));
  pattern.push_back(edges_ptp_in(first) - starts[0].opening - shift);
  return pattern;
endfunction

function automatic bit edges_same(longint_queue_t a, longint_queue_t b);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// Guard band rounds at the boundary of the last frame of each round. Ports 0 and 2 get a window
// in which it just fits, ports 1 and 3 one in which it just does not and a later window for it.
// Offsets are from the first opening S of the round, which follows a 20 us entry for the arrivals.
task automatic edges_guard_rounds(string what, bit preemption, int rounds);
  longint base;
  longint pre = 20_000;
  longint cycle[4];
  longint close[4];
  longint late[4];
  longint hold_from[4];
  longint hold_to[4];
  longint hold_advance[4];
  longint unsigned first_cycle[4];
  longint pattern[4][$];
  edges_start_t plan[4][$];
  bit [7:0] gates[4][$];
  int ops[4][$];
  longint intervals[4][$];
  longint widen = 0;

  // Widen P2's window by +WIDEN ns where it fits, to measure how much more a failing selector needs
  void'($value$plusargs("WIDEN=%d", widen));
  edges_learn();
  for (int port = 0; port < 4; port++) port_paths(port, 8'h03, preemption);
  pgt_model_pkg::egress_log_enable = 1;
  base = ptp_now() + 30_000;
  @(negedge clk);

  // Plan each port's round from its own opening times
  for (int port = 0; port < 4; port++) begin
    bit xg = port < PGT_XG_PORTS;
    bit fits = port % 2 == 0;
    longint s = base + pre;
    edges_start_t start;
    pgt_model_pkg::pgt_guard guard;
    string problem = "";
    longint preempt_at[$];
    longint express_at[$];
    bit hold_at[$];
    longint opening_b;
    longint unsigned decision;
    longint margin;
    longint fall_express;
    longint fall_preempt;
    longint old_rule = 0;
    longint best_margin = 1 << 30;
    int best_shift = 0;
    int shift;

    // A frame that misses its window by less than a core cycle and the selector's 1 ns of spare
    // margin shows the fault best, so the opening of P2 is moved by 0 to 4 ns to the phase of the
    // PTP time with the smallest miss
    for (int attempt = 0; attempt <= 5; attempt++) begin
      if (fits && attempt < 5) continue;
      shift = attempt < 5 ? attempt : best_shift;
      plan[port].delete();
      if (what == "side_hold") begin
        longint e1 = xg ? 600 : 1500;
        longint e2 = xg ? 2500 : 4000;
        longint release_at = xg ? e2 + 512 : 5400;
        opening_b = (xg ? release_at + 512 : 6550) + shift;
        hold_advance[port] = xg ? 600 : 1500;
        hold_from[port] = s + e2 - hold_advance[port];
        hold_to[port] = s + release_at;

        // P2 is offered only once the last word of P1 has been read. At 10G E1 cuts P1 and hold
        // rises about 180 ns before P1 ends, so the paused rest already sits in the transmit
        // FIFO. E2 then goes first, and hold falls while it is still on the wire, so the rest
        // resumes behind it and Pp becomes Ex + Rp. E2 has 1,518 bytes so that this Pp leaves
        // P2 a window of over 512 ns after two entries of 512 ns. At 1G P1 ends before E1, and
        // the model's Pp is the projection alone. Class 7 stays open through P2's window, which
        // lasts at least 512 ns.
        plan[port].push_back('{"P1", 0, 0, xg ? 1518 : 200, s, hold_from[port], 0});
        plan[port].push_back('{"E1", 6, 1, xg ? 1000 : 200, s + e1, s + release_at, 0});
        plan[port].push_back('{"E2", 7, 1, xg ? 1518 : 100, s + e2, s + opening_b + 512, 0});
        plan[port].push_back('{"P2", 1, 0, 64, s + opening_b, 0, 0});
      end else begin
        longint e = xg ? 1080 : 2000;
        longint e_close;
        longint p1_close;
        opening_b = (xg ? 2030 : 10_100) + shift;
        e_close = xg ? opening_b : 6000;
        p1_close = xg ? opening_b + 600 : 2000;
        hold_advance[port] = 0;
        hold_from[port] = 0;
        hold_to[port] = 0;

        // At 10G the next hold is the long silent run after P2's window, which flags every close
        // for the whole-frame rule, so P1 gets a window for its whole frame. That window runs
        // past P2's opening so that the limit of P1 leaves E room over the rest of P1.
        //
        // P2 is offered only once the last word of P1 has been read, yet its decision must come
        // while Pp still lies beyond t + L_max. At 10G E therefore cuts P1 about 150 ns before
        // its end, so that the rest of P1 is already in the transmit FIFO, and P2 opens between
        // Ex and Pp. At 1G the FIFO frees the path over 500 ns before the end of P1, so P2 is
        // decided about 490 ns ahead of Pp.
        plan[port].push_back('{"P1", 0, 0, xg ? 1518 : 1000, s, s + p1_close, xg});
        plan[port].push_back('{"E", 7, 1, xg ? 1000 : 200, s + e, s + e_close, 0});
        plan[port].push_back('{"P2", 1, 0, xg ? 1518 : 200, s + opening_b, 0, xg});
      end
      guard = edges_guard_run(port, plan[port], hold_from[port], hold_to[port], preemption, problem,
                              preempt_at, express_at, hold_at, fall_express, fall_preempt);
      decision = edges_decision(port, s + opening_b);
      first_cycle[port] = edges_decision(port, s);

      // The case under test must be reached: an express start over a projected preemptable frame
      if (what == "side_hold" && (preempt_at[1] <= 0 || hold_at[1]))
        problem = "E1 is not decided with hold low over a projected preemptable frame";
      if (what == "side_hold" && (preempt_at[2] <= 0 || !hold_at[2]))
        problem = "E2 is not decided with hold high over a projected preemptable frame";

      // Require E2 ahead by more than G when hold falls, so that Pp becomes Ex + Rp for a fall
      // the selector sees up to G off the schedule's
      if (what == "side_hold" && (fall_preempt <= 0 || fall_express <= guard.edge_units()))
        problem = $sformatf("E2 is not ahead by more than G when hold falls over a projected preemptable rest (Rp %0d units, Ex %0d units)",
                            fall_preempt, fall_express);
      if (what == "side_hold" && edges_ptp_in(decision) < hold_to[port] + 60)
        problem = "P2 is decided within 60 ns of the fall of hold";
      if (what == "accept_idle" && (preempt_at[1] <= 0 || express_at[1] != 0))
        problem = "E is not decided over a projected preemptable frame with no express frame projected";
      if (guard.preempt_left <= guard.latency() || guard.preempt_left <= guard.express_left)
        problem = $sformatf("P2's wire-free time does not come from the preemptable projection (%0d units, L_max %0d, express %0d)",
                            guard.preempt_left, guard.latency(), guard.express_left);
      if (problem != "") begin
        $display("FAIL %s: stimulus of port %0d: %s", test_name, port, problem);
        $finish;
      end
      close[port] = edges_boundary(guard, plan[port][plan[port].size()-1], preemption, fits,
                                   decision, margin);
      if (fits) close[port] += widen;

      // A selector that still added E2's wire time and Nc under hold and let the rest resume at
      // the fall would project Pp later by that time less Ex - t at the fall, and by up to G
      // less if it saw the fall early. Where P2 fits, that must exceed its slack with Uc exact.
      if (what == "side_hold") begin
        old_rule = guard.wire_time(plan[port][2].length) + guard.cut_overhead() - fall_express -
            guard.edge_units();
        if (fits && old_rule <= margin + 15) begin
          $display("FAIL %s: stimulus of port %0d: a selector that adds E2 under hold would still fit P2 (%0d units later, slack %0d)",
                   test_name, port, old_rule, margin);
          $finish;
        end
      end
      if (attempt < 5 && margin < best_margin) begin
        best_margin = margin;
        best_shift = shift;
      end
    end
    pattern[port] = edges_pattern(port, plan[port], 0, close[port]);
    $display("[%0t] %s: port %0d, P2 at its decision needs %0.2f ns from the preemptable projection of %0.2f ns, window %0d ns, %s",
             $time, test_name, port,
             real'(guard.need(0, plan[port][plan[port].size()-1].length, preemption,
                              plan[port][plan[port].size()-1].whole)) / 15.0,
             real'(guard.preempt_left) / 15.0, close[port] - edges_ptp_in(decision),
             fits ? "fits with Uc 1 ns short" : "fits in no cycle");
    $display("[%0t] %s: port %0d, %s by %0.2f ns in the closest cycle", $time, test_name, port,
             fits ? "slack" : "miss", real'(margin) / 15.0);
    if (what == "side_hold")
      $display("[%0t] %s: port %0d, at the fall Rp is %0.2f ns and E2 ends %0.2f ns later, so Pp moves to Ex + Rp; adding E2 under hold would put Pp %0.2f ns or more later",
               $time, test_name, port, real'(fall_preempt) / 15.0, real'(fall_express) / 15.0,
               real'(old_rule) / 15.0);

    // List of the round, with a filler class in every entry that would otherwise be silent
    gates[port].delete();
    ops[port].delete();
    intervals[port].delete();
    if (what == "side_hold") begin
      longint e1 = plan[port][1].opening - s;
      longint e2 = plan[port][2].opening - s;
      longint release_at = hold_to[port] - s;
      late[port] = xg ? 10_000 : 12_000;
      gates[port] = '{8'h04, 8'h01, 8'h41, 8'hC0, 8'h80, 8'h82, 8'h04, 8'h02, 8'h04};
      ops[port] = '{0, 0, 0, 1, 2, 0, 0, 0, 0};
      intervals[port] = '{pre, e1, e2 - e1, release_at - e2, opening_b - release_at,
                          close[port] - s - opening_b, s + late[port] - close[port], 4000, 2000};
      if (!xg) intervals[port][8] = 4000;
    end else begin
      late[port] = xg ? 17_000 : 16_000;
      ops[port] = '{0, 0, 0, 0, 0, 0, 0, 0};
      if (xg) begin
        gates[port] = '{8'h04, 8'h01, 8'h81, 8'h03, 8'h02, 8'h00, 8'h02, 8'h04};
        intervals[port] = '{pre, plan[port][1].opening - s, s + opening_b - plan[port][1].opening,
                            plan[port][0].deadline - s - opening_b,
                            close[port] - plan[port][0].deadline, s + late[port] - close[port],
                            4000, 1000};
      end else begin
        gates[port] = '{8'h04, 8'h01, 8'h80, 8'h04, 8'h02, 8'h04, 8'h02, 8'h04};
        intervals[port] = '{pre, 2000, 4000, opening_b - 6000, close[port] - s - opening_b,
                            s + late[port] - close[port], 4000, 2000};
      end
    end
    cycle[port] = 0;
    foreach (intervals[port][i]) begin
      if (intervals[port][i] < 512) begin
        $display("FAIL %s: stimulus of port %0d: entry %0d lasts %0d ns", test_name, port, i,
                 intervals[port][i]);
        $finish;
      end
      cycle[port] += intervals[port][i];
    end
  end

  // Commit the lists, then run the rounds
  for (int port = 0; port < 4; port++)
    gate_list(port, base, cycle[port], gates[port], ops[port], intervals[port], hold_advance[port]);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned predicted[4][$];
    longint unsigned window_end[4];
    longint queued_at = base + round * cycle[3] + 1000;
    real zero_time;
    longint unsigned zero_cycle;
    wait_until(queued_at);
    @(negedge clk);
    zero_time = $realtime - CORE_PERIOD / 2.0;
    zero_cycle = u_tsu.cycle;
    for (int port = 0; port < 4; port++) begin
      longint s = base + round * cycle[port] + pre;
      longint shift = round * cycle[port];
      predicted[port].delete();
      foreach (plan[port][i]) predicted[port].push_back(edges_decision(port, plan[port][i].opening + shift));
      window_end[port] = edges_cycle_at(close[port] + shift);
      foreach (plan[port][i]) begin
        edges_start_t start = plan[port][i];
        rx_send(port ^ 1, gate_frame(port, port ^ 1, start.length, start.klass));
      end
      if (!edges_same(edges_pattern(port, plan[port], shift, close[port]), pattern[port]))
        fail($sformatf("port %0d: round %0d meets other decision cycles than the plan", port,
                       round));
    end
    wait_until(base + round * cycle[3] + pre + late[3] + 4500);

    // Decision cycles seen by the offer monitor against the plan
    for (int port = 0; port < 4; port++) begin
      bit fits = port % 2 == 0;
      int last = plan[port].size() - 1;
      foreach (plan[port][i]) begin
        edges_start_t start = plan[port][i];
        longint unsigned seen = edges_offer(port, start.klass, start.express ? 0 : 1,
                                            predicted[port][0] - 200);
        longint offset = longint'(seen) - longint'(predicted[port][i]);
        longint timed = longint'(edges_offer_by_time(port, start.klass, start.express ? 0 : 1,
                                                     predicted[port][0] - 200, zero_time,
                                                     zero_cycle)) - longint'(predicted[port][i]);
        if (i < last || fits) begin
          $display("[%0t] %s: round %0d port %0d: %s offered %0d cycles from its decision cycle (%0d by the edge time)",
                   $time, test_name, round, port, start.name, seen == 0 ? 99999 : offset, timed);
          if (seen == 0) fail($sformatf("round %0d port %0d: %s never offered", round, port,
                                        start.name));
          else if (offset != 0)
            fail($sformatf("round %0d port %0d: %s offered %0d cycles after the decision cycle the specification gives",
                           round, port, start.name, offset));
        end else begin
          $display("[%0t] %s: round %0d port %0d: %s offered %0d cycles from its decision cycle, window ends %0d cycles after it",
                   $time, test_name, round, port, start.name, seen == 0 ? 99999 : offset,
                   longint'(window_end[port]) - longint'(predicted[port][i]));
          if (seen == 0) fail($sformatf("round %0d port %0d: %s never offered", round, port,
                                        start.name));
          else if (seen < window_end[port])
            fail($sformatf("round %0d port %0d: %s started %0d cycles after its decision in a window where it does not fit",
                           round, port, start.name, offset));
        end
      end
    end
  end
  drain(200_000);
  check_gate_edges(8'h0F, base);
endtask

// With preemption, an express start while hold is high over the projected rest of a relaxed
// preemptable frame, still ahead when hold falls. Without preemption every preemptable frame is
// guarded whole up to its limit, which lies at or before the hold rise, so no express frame can
// pass over it under hold.
task automatic test_guard_side_hold();
  edges_guard_rounds("side_hold", 1, 2);
endtask

// With preemption, an express start while no express frame is projected
task automatic test_guard_accept_idle();
  edges_guard_rounds("accept_idle", 1, 2);
endtask

// Whether the last start fits at its decision with Uc 1 ns short (1), fits in no cycle of its
// window with Uc exact (0), or lies between the two (-1)
function automatic int edges_fit(pgt_model_pkg::pgt_guard guard, edges_start_t last,
                                 longint unsigned decision, longint close);
  pgt_model_pkg::pgt_guard probe = guard.copy();
  longint now = edges_ptp_in(decision);
  if (guard.need(last.express, last.length, 1, last.whole) <= 15 * (close - now - 1)) return 1;
  for (longint unsigned cycle = decision; edges_ptp_in(cycle) < close; cycle++) begin
    if (probe.need(last.express, last.length, 1, last.whole) <= 15 * (close - edges_ptp_in(cycle)))
      return -1;
    probe.advance(0, 1, 15 * (edges_ptp_in(cycle + 1) - edges_ptp_in(cycle)));
  end
  return 0;
endfunction

// One round of the side hold case with three frames each at 10G port 0 and 1G port 2. P1 is
// still projected when hold rises, E2 starts under hold and is still ahead when hold falls, and
// P2 is decided from Pp = Ex + Rp with its window closed where the guard model lets it just fit.
task automatic test_guard_side_hold_short();
  int ports[2] = '{0, 2};
  longint pre = 20_000;
  longint base;
  longint widen = 0;
  longint cycle[2];
  longint close[2];
  longint late[2];
  longint hold_from[2];
  longint hold_to[2];
  longint hold_advance[2];
  int fit[2];
  longint unsigned predicted[2][$];
  longint unsigned window_end[2];
  edges_start_t plan[2][$];
  bit [7:0] gates[2][$];
  int ops[2][$];
  longint intervals[2][$];

  // Move the close of P2's window by +WIDEN ns
  void'($value$plusargs("WIDEN=%d", widen));
  edges_learn();
  foreach (ports[p]) port_paths(ports[p], 8'h03, 1);
  pgt_model_pkg::egress_log_enable = 1;
  base = ptp_now() + 30_000;
  @(negedge clk);

  // Plan the round from the guard model
  foreach (ports[p]) begin
    int port = ports[p];
    bit xg = port < PGT_XG_PORTS;
    longint s = base + pre;
    longint rise = xg ? 1060 : 1700;
    longint e2;
    longint release_at;
    longint opening_b;
    longint unsigned decision;
    longint margin;
    longint fall_express;
    longint fall_preempt;
    longint preempt_at[$];
    longint express_at[$];
    bit hold_at[$];
    string problem = "";
    pgt_model_pkg::pgt_guard guard;

    // Hold rises about 180 ns (10G) or 100 ns (1G) before the projected end of P1. At 10G that
    // rest of P1 is paused and fits in the transmit FIFO, so the path is free for P2 once the
    // fall has passed. At 1G the rest is too short to cut, and only the projection remains.
    hold_advance[p] = xg ? 600 : 1500;
    e2 = rise + hold_advance[p];
    release_at = e2 + 512;
    opening_b = release_at + 512;
    hold_from[p] = s + rise;
    hold_to[p] = s + release_at;
    plan[p].delete();
    plan[p].push_back('{"P1", 0, 0, xg ? 1518 : 200, s, s + rise, 0});
    plan[p].push_back('{"E2", 7, 1, xg ? 1518 : 100, s + e2, s + opening_b + 512, 0});
    plan[p].push_back('{"P2", 1, 0, 64, s + opening_b, 0, 0});
    guard = edges_guard_run(port, plan[p], hold_from[p], hold_to[p], 1, problem, preempt_at,
                            express_at, hold_at, fall_express, fall_preempt);
    decision = edges_decision(port, s + opening_b);

    // Check that the stimulus reaches the case
    if (preempt_at[1] <= 0 || !hold_at[1])
      problem = "E2 is not decided with hold high over a projected preemptable frame";
    if (fall_preempt <= 0 || fall_express <= guard.edge_units())
      problem = $sformatf("E2 is not ahead by more than G when hold falls over a projected preemptable rest (Rp %0d units, Ex %0d units)",
                          fall_preempt, fall_express);
    if (edges_ptp_in(decision) < hold_to[p] + 60)
      problem = "P2 is decided within 60 ns of the fall of hold";
    if (guard.preempt_left <= guard.latency() || guard.preempt_left <= guard.express_left)
      problem = $sformatf("P2's wire-free time does not come from the preemptable projection (%0d units, L_max %0d, express %0d)",
                          guard.preempt_left, guard.latency(), guard.express_left);
    if (problem != "") begin
      $display("FAIL %s: stimulus of port %0d: %s", test_name, port, problem);
      $finish;
    end

    // Close P2's window where it just fits, moved by WIDEN
    close[p] = edges_boundary(guard, plan[p][2], 1, 1, decision, margin) + widen;
    fit[p] = edges_fit(guard, plan[p][2], decision, close[p]);
    if (fit[p] < 0) begin
      $display("FAIL %s: stimulus of port %0d: WIDEN=%0d leaves P2 within 1 ns of its boundary",
               test_name, port, widen);
      $finish;
    end
    $display("[%0t] %s: port %0d, Rp %0.2f ns at the fall with E2 %0.2f ns ahead, so Pp moves to Ex + Rp",
             $time, test_name, port, real'(fall_preempt) / 15.0, real'(fall_express) / 15.0);
    $display("[%0t] %s: port %0d, P2 at its decision needs %0.2f ns from Pp %0.2f ns ahead, window %0d ns, %s",
             $time, test_name, port, real'(guard.need(0, 64, 1, 0)) / 15.0,
             real'(guard.preempt_left) / 15.0, close[p] - edges_ptp_in(decision),
             fit[p] == 1 ? "fits with Uc 1 ns short" : "fits in no cycle");

    // List of the round, with a filler class in every entry that would otherwise be silent
    late[p] = xg ? 10_000 : 12_000;
    gates[p] = '{8'h04, 8'h01, 8'h80, 8'h80, 8'h82, 8'h04, 8'h02, 8'h04};
    ops[p] = '{0, 0, 1, 2, 0, 0, 0, 0};
    intervals[p] = '{pre, e2, release_at - e2, opening_b - release_at, close[p] - s - opening_b,
                     s + late[p] - close[p], 4000, xg ? 2000 : 4000};
    cycle[p] = 0;
    foreach (intervals[p][i]) begin
      if (intervals[p][i] < 512) begin
        $display("FAIL %s: stimulus of port %0d: entry %0d lasts %0d ns", test_name, port, i,
                 intervals[p][i]);
        $finish;
      end
      cycle[p] += intervals[p][i];
    end
    foreach (plan[p][i]) predicted[p].push_back(edges_decision(port, plan[p][i].opening));
    window_end[p] = edges_cycle_at(close[p]);
  end

  // Commit the lists and queue the frames
  foreach (ports[p])
    gate_list(ports[p], base, cycle[p], gates[p], ops[p], intervals[p], hold_advance[p]);
  wait_until(base + 1000);
  foreach (ports[p])
    foreach (plan[p][i])
      rx_send(ports[p] ^ 1, gate_frame(ports[p], ports[p] ^ 1, plan[p][i].length,
                                       plan[p][i].klass));
  wait_until(base + pre + late[1] + 4500);

  // Compare the decision cycles seen by the offer monitor with the plan
  foreach (ports[p]) begin
    int port = ports[p];
    foreach (plan[p][i]) begin
      edges_start_t start = plan[p][i];
      longint unsigned seen = edges_offer(port, start.klass, start.express ? 0 : 1,
                                          predicted[p][0] - 200);
      longint offset = longint'(seen) - longint'(predicted[p][i]);
      $display("[%0t] %s: port %0d: %s offered %0d cycles from its decision cycle, window ends %0d cycles after it",
               $time, test_name, port, start.name, seen == 0 ? 99999 : offset,
               longint'(window_end[p]) - longint'(predicted[p][i]));
      if (seen == 0)
        fail($sformatf("port %0d: %s never offered", port, start.name));
      else if ((i < 2 || fit[p] == 1) && offset != 0)
        fail($sformatf("port %0d: %s offered %0d cycles after the decision cycle the guard model gives",
                       port, start.name, offset));
      else if (i == 2 && fit[p] == 0 && seen < window_end[p])
        fail($sformatf("port %0d: %s started %0d cycles after its decision in a window where it does not fit",
                       port, start.name, offset));
    end
  end
  drain(200_000);
  check_gate_edges(8'h05, base);
endtask

// Hold rise that leaves a preemptable frame a chosen whole-frame margin at its decision, from
// the guard model stepped up to that decision. Margin returns the slack with Uh exact, in 1/15 ns.
function automatic longint fit_hold_rise(int port, edges_start_t plan[$], bit preemption,
                                         longint low_units, ref string problem,
                                         output longint margin, output longint need,
                                         output longint preempt_units);
  pgt_model_pkg::pgt_guard guard;
  edges_start_t last = plan[plan.size()-1];
  longint preempt_at[$];
  longint express_at[$];
  bit hold_at[$];
  longint fall_express;
  longint fall_preempt;
  longint now;
  longint rise;
  guard = edges_guard_run(port, plan, 0, 0, preemption, problem, preempt_at, express_at, hold_at,
                          fall_express, fall_preempt);
  now = edges_ptp_in(edges_decision(port, last.opening));
  need = guard.need(0, last.length, preemption, 1);
  preempt_units = guard.preempt_left;
  rise = now + (need + low_units + 14) / 15;
  margin = 15 * (rise - now) - need;
  return rise;
endfunction

// A preemptable frame just ahead of a hold rise: 1 to 1.5 ns of whole-frame slack on ports 0 and
// 2, so that it still fits with Uh 1 ns short, and 2.5 to 3.5 ns on ports 1 and 3. Part A has
// preemption off and the frame alone, part B has preemption on and the frame behind a
// preemptable frame whose projection an express frame pushes by its wire time and Nc.
task automatic test_guard_fit_margin();
  longint base;
  longint pre = 20_000;
  longint gap = 20_000;
  longint cycle[4];
  longint part_b[4];
  longint hold_advance[4];
  longint rise[4][2];
  edges_start_t plan[4][2][$];
  bit [7:0] gates[4][$];
  int ops[4][$];
  longint intervals[4][$];
  edges_learn();
  for (int port = 0; port < 4; port++) port_paths(port, 8'h43, 0);
  base = ptp_now() + 30_000;
  @(negedge clk);

  // Plan both parts of each port and place each hold rise from the guard model
  for (int port = 0; port < 4; port++) begin
    bit xg = port < PGT_XG_PORTS;
    longint low_units = port % 2 == 0 ? 8 : 38;
    longint far = base + 200_000;
    longint s = base + pre;
    longint e_at = xg ? 1080 : 600;
    longint p2_at = xg ? 1630 : 2900;
    longint margin;
    longint need;
    longint preempt_units;
    string problem = "";
    hold_advance[port] = xg ? 600 : 1000;

    // Part A: P alone under the whole-frame rule
    plan[port][0].delete();
    plan[port][0].push_back('{"P", 6, 0, xg ? 1000 : 200, s, far, 1});
    rise[port][0] = fit_hold_rise(port, plan[port][0], 0, low_units, problem, margin, need,
                                  preempt_units);
    plan[port][0][0].deadline = rise[port][0];
    if (margin < 15 || margin > 15 * (low_units / 15) + 23)
      problem = $sformatf("P's slack %0d units lies outside its range", margin);
    $display("[%0t] %s: port %0d part A, P needs %0.2f ns at its decision (%0d ns), hold rises %0d ns after it, slack %0.2f ns",
             $time, test_name, port, real'(need) / 15.0, edges_ptp_in(edges_decision(port, s)),
             rise[port][0] - edges_ptp_in(edges_decision(port, s)), real'(margin) / 15.0);

    // Part B: P1, then E while P1 is projected, then P2 from the projection P1 and E left. P2
    // is decided once P1 has been read out and while Pp still lies beyond t + L_max, as in
    // guard_accept_idle. The fraction of a ns in P2's need does not depend on the opening
    // times, so E is lengthened a byte at a time until the hold rise lands in range.
    part_b[port] = rise[port][0] - base + hold_advance[port] + 4000 + gap;
    s = base + part_b[port];
    for (int extra = 0; extra < 5; extra++) begin
      plan[port][1].delete();
      plan[port][1].push_back('{"P1", 0, 0, xg ? 1518 : 200, s, far, 0});
      plan[port][1].push_back('{"E", 7, 1, (xg ? 500 : 100) + extra, s + e_at, far, 0});
      plan[port][1].push_back('{"P2", 1, 0, 64, s + p2_at, far, 0});
      rise[port][1] = fit_hold_rise(port, plan[port][1], 1, low_units, problem, margin, need,
                                    preempt_units);
      if (margin >= 15 && margin <= 15 * (low_units / 15) + 23) break;
    end
    $display("[%0t] %s: port %0d part B, P2 needs %0.2f ns at its decision (%0d ns) from a preemptable projection of %0.2f ns, hold rises %0d ns after it, slack %0.2f ns",
             $time, test_name, port, real'(need) / 15.0,
             edges_ptp_in(edges_decision(port, s + p2_at)), real'(preempt_units) / 15.0,
             rise[port][1] - edges_ptp_in(edges_decision(port, s + p2_at)),
             real'(margin) / 15.0);
    if (margin < 15 || margin > 15 * (low_units / 15) + 23)
      problem = $sformatf("P2's slack %0d units lies outside its range", margin);
    if (preempt_units <= (xg ? 96 * 3 : 120 * 3) + 232 * 25)
      problem = "P2's wire-free time does not come from the preemptable projection";

    // Check P1 and E against their real limits
    foreach (plan[port][1][i]) plan[port][1][i].deadline = rise[port][1];
    begin
      longint preempt_at[$];
      longint express_at[$];
      bit hold_at[$];
      longint fall_express;
      longint fall_preempt;
      pgt_model_pkg::pgt_guard guard;
      guard = edges_guard_run(port, plan[port][1], rise[port][1], rise[port][1] + 1000, 1,
                              problem, preempt_at, express_at, hold_at, fall_express,
                              fall_preempt);
      if (preempt_at[1] <= 0)
        problem = "E is not decided over a projected preemptable frame";
    end
    if (problem != "") begin
      $display("FAIL %s: stimulus of port %0d: %s", test_name, port, problem);
      $finish;
    end

    // List of both parts, with a filler class in every entry
    gates[port] = '{8'h04, 8'h44, 8'h44, 8'h44, 8'h04, 8'h05, 8'h85, 8'h87, 8'h87, 8'h87, 8'h04};
    ops[port] = '{0, 0, 1, 2, 0, 0, 0, 0, 1, 2, 0};
    intervals[port] = '{pre, rise[port][0] + hold_advance[port] - base - pre, 1000, 3000,
                        part_b[port] - (rise[port][0] + hold_advance[port] - base) - 4000,
                        e_at, p2_at - e_at,
                        rise[port][1] + hold_advance[port] - base - part_b[port] - p2_at, 1000,
                        3000, 10_000};
    cycle[port] = 0;
    foreach (intervals[port][i]) begin
      if (intervals[port][i] < 512) begin
        $display("FAIL %s: stimulus of port %0d: entry %0d lasts %0d ns", test_name, port, i,
                 intervals[port][i]);
        $finish;
      end
      cycle[port] += intervals[port][i];
    end
  end

  // Commit the lists, then run part A with preemption off and part B with it on
  for (int port = 0; port < 4; port++)
    gate_list(port, base, cycle[port], gates[port], ops[port], intervals[port], hold_advance[port]);
  for (int part = 0; part < 2; part++) begin
    longint unsigned predicted[4][$];
    longint window[4];
    longint first_b = part_b[0];
    longint last_b = part_b[0];
    longint queue_at;
    foreach (part_b[port]) begin
      if (part_b[port] < first_b) first_b = part_b[port];
      if (part_b[port] > last_b) last_b = part_b[port];
    end
    queue_at = part == 0 ? base + 1000 : base + first_b - 15_000;
    wait_until(queue_at - 2000);
    if (part == 1) for (int port = 0; port < 4; port++) tx_preempt(port, 1);
    wait_until(queue_at);
    @(negedge clk);
    for (int port = 0; port < 4; port++) begin
      predicted[port].delete();
      window[port] = longint'(edges_cycle_at(rise[port][part]));
      foreach (plan[port][part][i]) begin
        edges_start_t start = plan[port][part][i];
        predicted[port].push_back(edges_decision(port, start.opening));
        rx_send(port ^ 1, gate_frame(port, port ^ 1, start.length, start.klass));
      end
    end
    wait_until(base + (part == 0 ? pre : last_b) + 12_000);

    // Decision cycles seen by the offer monitor against the model's
    for (int port = 0; port < 4; port++)
      foreach (plan[port][part][i]) begin
        edges_start_t start = plan[port][part][i];
        longint unsigned seen = edges_offer(port, start.klass, start.express ? 0 : 1,
                                            predicted[port][0] - 200);
        longint offset = longint'(seen) - longint'(predicted[port][i]);
        longint rise_in = window[port] - longint'(predicted[port][i]);
        string late = offset >= rise_in ? ", after hold rose" : "";
        $display("[%0t] %s: part %s port %0d: %s offered %0d cycles from its decision cycle %0d, hold rises %0d cycles after it",
                 $time, test_name, part == 0 ? "A" : "B", port, start.name,
                 seen == 0 ? 99999 : offset, predicted[port][i], rise_in);
        if (seen == 0)
          fail($sformatf("part %s port %0d: %s never offered", part == 0 ? "A" : "B", port,
                         start.name));
        else if (offset != 0)
          fail($sformatf("part %s port %0d: %s offered %0d cycles from the decision cycle of the model%s",
                         part == 0 ? "A" : "B", port, start.name, offset, late));
      end
  end
  drain(200_000);
  check_gate_edges(8'h0F, base);
endtask

// One express frame waits for a class 7 opening on a 10G and a 1G port, four openings at
// different phases of the PTP time. Its start must be offered in the decision cycle of the Guard
// bands section, where t + L_max lies 4 to 8 ns after the opening.
task automatic test_guard_offer_cycle();
  int ports[2] = '{0, 2};
  int lengths[2] = '{1000, 200};
  longint cycle = 30_017;
  longint base;
  bit [7:0] gates[$] = '{8'h04, 8'h84, 8'h04};
  int ops[$] = '{0, 0, 0};
  longint intervals[$] = '{20_000, 2_000, 8_017};
  edges_learn();
  foreach (ports[i]) port_paths(ports[i], 8'h00, 0);
  base = ptp_now() + 30_000;
  @(negedge clk);
  foreach (ports[i])
    gate_list(ports[i], base, cycle, gates, ops, intervals);

  for (int round = 0; round < 4; round++) begin
    longint opening = base + round * cycle + 20_000;
    longint unsigned predicted[2];
    longint ptp_near[2][$];
    wait_until(opening - 19_000);
    @(negedge clk);

    // Queue the frames and note the PTP time of the cycles around each decision
    foreach (ports[i]) begin
      predicted[i] = edges_decision(ports[i], opening);
      ptp_near[i].delete();
      for (int k = -4; k <= 4; k++)
        ptp_near[i].push_back(edges_ptp_in(longint'(predicted[i]) + k));
      rx_send(ports[i] ^ 1, gate_frame(ports[i], ports[i] ^ 1, lengths[i], 7));
    end
    wait_until(opening + 3000);

    // Compare each offer with its decision cycle
    foreach (ports[i]) begin
      real latency = ports[i] < PGT_XG_PORTS ? 232.0 * CORE_PERIOD + 19.2 :
          232.0 * CORE_PERIOD + 24.0;
      longint unsigned seen = edges_offer(ports[i], 7, 0, predicted[i] - 200);
      longint offset = longint'(seen) - longint'(predicted[i]);
      if (seen == 0) begin
        fail($sformatf("round %0d port %0d: express frame never offered", round, ports[i]));
        continue;
      end
      if (offset >= -4 && offset <= 4)
        $display("[%0t] %s: round %0d port %0d: offered %0d cycles from its decision cycle, t + L_max lies %0.2f ns after the opening (4 to 8 ns at the decision cycle)",
                 $time, test_name, round, ports[i], offset,
                 real'(ptp_near[i][offset + 4]) + latency - real'(opening));
      else
        $display("[%0t] %s: round %0d port %0d: offered %0d cycles from its decision cycle",
                 $time, test_name, round, ports[i], offset);
      if (offset != 0)
        fail($sformatf("round %0d port %0d: express frame offered %0d cycles after the decision cycle the specification gives",
                       round, ports[i], offset));
    end
  end
  drain(100_000);
  check_gate_edges(8'h05, base);
endtask

// First beat of every frame on each transmit client, in PTP ns, while push_watch is set
bit push_watch = 0;
real push_first[8][2][$];

for (genvar port = 0; port < 8; port++) begin : g_push_watch
  wire [1:0] valid;
  wire [1:0] ready;
  wire [1:0] last;
  bit [1:0] in_frame = 0;
  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign valid = {xg_tx_p_valid[port], xg_tx_e_valid[port]};
    assign ready = {xg_tx_p_ready[port], xg_tx_e_ready[port]};
    assign last  = {xg_tx_p_last[port], xg_tx_e_last[port]};
  end else begin : g_ge_port
    assign valid = {ge_tx_p_valid[port-PGT_XG_PORTS], ge_tx_e_valid[port-PGT_XG_PORTS]};
    assign ready = {ge_tx_p_ready[port-PGT_XG_PORTS], ge_tx_e_ready[port-PGT_XG_PORTS]};
    assign last  = {ge_tx_p_last[port-PGT_XG_PORTS], ge_tx_e_last[port-PGT_XG_PORTS]};
  end
  always @(posedge tx_clk[port]) begin
    for (int path = 0; path < 2; path++)
      if (push_watch && valid[path] && ready[path]) begin
        if (!in_frame[path])
          push_first[port][path].push_back(pgt_gate_model_pkg::ptp_at($realtime));
        in_frame[path] = !last[path];
      end
  end
end

// First beat at or after a PTP time, 0 if none
function automatic real push_beat(int port, int path, real from);
  foreach (push_first[port][path][i])
    if (push_first[port][path][i] >= from) return push_first[port][path][i];
  return 0.0;
endfunction

// One part of guard_express_push on a 10G and a 1G port. E1 (class 7) starts at an opening
// shared with class 6, where E2 (class 6) waits for the express path. P (class 1, preemptable)
// opens while E1 is on the wire and is admitted a few ns ahead of its close, under the
// whole-frame rule with preemption off and under the relaxed rule with it on. The express path
// is free for E2 once E1's last word has been read, after P's start and before P reaches the
// wire, and E2's wire time is longer than P's slack. E2 may start only when the guard model
// passes it against P's limit, and P's guarded part must end before class 1 closes.
task automatic edges_express_push(bit preemption, output longint base);
  int ports[2] = '{0, 2};
  longint pre = 20_000;
  longint p_at = 520;
  longint late = 3000;
  longint spare = 3;
  string part = preemption ? "B" : "A";
  longint cycle[2];
  longint close[2];
  longint first[2];
  longint unsigned decisions[2][2];
  longint ptp_table[2][$];
  int lengths[2][3];
  foreach (ports[i]) port_paths(ports[i], 8'h03, preemption);
  base = ptp_now() + 30_000;
  @(negedge clk);

  // Place each close of class 1 from the guard model stepped up to P's decision
  foreach (ports[i]) begin
    int port = ports[i];
    bit xg = port < PGT_XG_PORTS;
    longint s = base + pre;
    pgt_model_pkg::pgt_guard guard = new(port);
    longint need;
    bit [7:0] gates[$];
    int ops[$];
    longint intervals[$];
    lengths[i] = '{xg ? (preemption ? 1518 : 1000) : 200, xg ? 400 : 64, xg ? 1000 : 200};
    decisions[i][0] = edges_decision(port, s);
    decisions[i][1] = edges_decision(port, s + p_at);
    ptp_table[i].delete();
    for (int k = 0; k <= 3000; k++) ptp_table[i].push_back(edges_ptp_in(decisions[i][0] + k));
    for (longint unsigned at = decisions[i][0]; at < decisions[i][1]; at++) begin
      longint now = ptp_table[i][at - decisions[i][0]];
      if (at == decisions[i][0]) guard.start(1, lengths[i][0], preemption);
      guard.advance(0, preemption, 15 * (ptp_table[i][at - decisions[i][0] + 1] - now));
    end
    first[i] = ptp_table[i][decisions[i][1] - decisions[i][0]];
    need = guard.need(0, lengths[i][1], preemption, !preemption);
    close[i] = first[i] + (need + 14) / 15 + spare;
    $display("[%0t] %s: part %s port %0d, P of %0d bytes needs %0.2f ns at its decision (%0d ns) behind E1 of %0d bytes, class 1 closes at %0d ns, slack %0.2f ns",
             $time, test_name, part, port, lengths[i][1], real'(need) / 15.0, first[i],
             lengths[i][0], close[i], real'(15 * (close[i] - first[i]) - need) / 15.0);

    // Filler class 2 in every entry, classes 6 and 7 from S, class 1 from S + p_at to its close
    gates = '{8'h04, 8'hC4, 8'hC6, 8'hC4, 8'h04};
    ops = '{0, 0, 0, 0, 0};
    intervals = '{pre, p_at, close[i] - s - p_at, late, 4000};
    cycle[i] = 0;
    foreach (intervals[k]) begin
      if (intervals[k] < 512) begin
        $display("FAIL %s: stimulus of part %s port %0d: entry %0d lasts %0d ns", test_name,
                 part, port, k, intervals[k]);
        $finish;
      end
      cycle[i] += intervals[k];
    end
    gate_list(port, base, cycle[i], gates, ops, intervals);
  end

  // Queue E1, P and E2 in the closed entry and run one cycle of the lists
  wait_until(base + 1000);
  foreach (ports[i]) begin
    rx_send(ports[i] ^ 1, gate_frame(ports[i], ports[i] ^ 1, lengths[i][0], 7));
    rx_send(ports[i] ^ 1, gate_frame(ports[i], ports[i] ^ 1, lengths[i][1], 1));
    rx_send(ports[i] ^ 1, gate_frame(ports[i], ports[i] ^ 1, lengths[i][2], 6));
  end
  wait_until(base + pre - 2000);
  push_watch = 1;
  wait_until(base + pre + p_at + late + 6000);
  push_watch = 0;

  // Replay the guard model over the decision cycles seen, then judge P at its client
  foreach (ports[i]) begin
    int port = ports[i];
    real byte_ns = port < PGT_XG_PORTS ? 0.8 : 8.0;
    real tolerance_ns = tolerance(port);
    longint unsigned from = decisions[i][0];
    longint unsigned e1_seen = edges_offer(port, 7, 0, from - 200);
    longint unsigned p_seen = edges_offer(port, 1, 1, from - 200);
    longint unsigned e2_seen = edges_offer(port, 6, 0, from - 200);
    longint e2_close = close[i] + late;
    pgt_model_pkg::pgt_guard guard = new(port);
    real e1_wire;
    real e2_wire;
    real p_wire;
    real p_guarded;
    real p_end;
    bit e2_late;
    bit e2_due;
    longint unsigned last;
    $display("[%0t] %s: part %s port %0d: E1 offered %0d cycles, P %0d cycles from their decision cycles, E2 %0d cycles after P",
             $time, test_name, part, port, longint'(e1_seen) - longint'(decisions[i][0]),
             longint'(p_seen) - longint'(decisions[i][1]), longint'(e2_seen) - longint'(p_seen));
    if (e1_seen != decisions[i][0] || p_seen != decisions[i][1]) begin
      fail($sformatf("part %s port %0d: E1 or P not offered in the decision cycle of the model",
                     part, port));
      continue;
    end
    // E2 may wait past the replayed cycles only where the model passes it in none of them
    e2_late = e2_seen <= p_seen || e2_seen - from >= 3000;
    last = e2_late ? from + 2999 : e2_seen;
    e2_due = 0;
    for (longint unsigned at = from; at <= last; at++) begin
      longint now = ptp_table[i][at - from];
      if (at == from) guard.start(1, lengths[i][0], preemption);
      if (at == p_seen) begin
        if (!guard.passes(0, lengths[i][1], preemption, !preemption, close[i] - now))
          fail($sformatf("part %s port %0d: model does not pass P at its decision", part, port));
        guard.start(0, lengths[i][1], preemption, !preemption, close[i] - now);
      end
      if (e2_late && at > p_seen && !e2_due &&
          guard.passes(1, lengths[i][2], preemption, 0, e2_close - now)) begin
        fail($sformatf("part %s port %0d: model passes E2 %0d cycles after P, where it is not offered",
                       part, port, longint'(at) - longint'(p_seen)));
        e2_due = 1;
      end
      if (!e2_late && at == e2_seen) begin
        bit passes = guard.passes(1, lengths[i][2], preemption, 0, e2_close - now);
        int pending = guard.pending();
        longint slack = guard.limit_slack(lengths[i][2], preemption);
        $display("[%0t] %s: part %s port %0d: model %s E2 of %0d bytes at %0d ns, %0d preemptable frames pending, slack under their limits %0.2f ns",
                 $time, test_name, part, port, passes ? "passes" : "fails", lengths[i][2], now,
                 pending, pending == 0 ? 0.0 : real'(slack) / 15.0);
        if (!passes)
          fail($sformatf("part %s port %0d: E2 offered %0d cycles after P, where the model does not pass it",
                         part, port, longint'(e2_seen) - longint'(p_seen)));
        guard.start(1, lengths[i][2], preemption);
      end
      if (at < last) guard.advance(0, preemption, 15 * (ptp_table[i][at - from + 1] - now));
    end
    if (e2_late)
      $display("[%0t] %s: part %s port %0d: E2 waits past the replayed cycles, %s",
               $time, test_name, part, port,
               e2_due ? "although the model passes it in one" : "as the model passes it in none");

    // P's guarded part against the close of class 1, with E2 if it went ahead of that end
    e1_wire = push_beat(port, 0, real'(base + pre) - 500.0);
    e2_wire = e1_wire == 0.0 ? 0.0 : push_beat(port, 0, e1_wire + 1.0);
    p_wire = push_beat(port, 1, real'(base + pre) - 500.0);
    p_guarded = pgt_gate_model_pkg::wire_ns(lengths[i][1], byte_ns);
    if (preemption && p_guarded > 123.0 * byte_ns) p_guarded = 123.0 * byte_ns;
    p_end = p_wire + p_guarded;
    if (e2_wire >= p_wire && e2_wire < p_end)
      p_end += pgt_gate_model_pkg::wire_ns(lengths[i][2], byte_ns);
    $display("[%0t] %s: part %s port %0d: first beats E1 %0.1f ns, E2 %0.1f ns, P %0.1f ns after S; class 1 closes %0d ns after S, P's guarded %0.1f ns end %0.1f ns after it",
             $time, test_name, part, port, e1_wire - real'(base + pre),
             e2_wire - real'(base + pre), p_wire - real'(base + pre), close[i] - base - pre,
             p_guarded, p_end - real'(close[i]));
    if (e1_wire == 0.0 || (!e2_late && e2_wire == 0.0) || p_wire == 0.0) begin
      fail($sformatf("part %s port %0d: a frame of the case never reached its client", part,
                     port));
      continue;
    end
    if (p_wire > real'(close[i]) + tolerance_ns)
      fail($sformatf("part %s port %0d: P presented %0.1f ns after class 1 closes", part, port,
                     p_wire - real'(close[i])));
    else if (p_end > real'(close[i]) + tolerance_ns)
      fail($sformatf("part %s port %0d: P's guarded part ends %0.1f ns after class 1 closes",
                     part, port, p_end - real'(close[i])));
  end
endtask

// Preemptable frames pushed past their close by a later express start, part A with preemption
// off and part B with it on
task automatic test_guard_express_push();
  longint base;
  longint unused_base;
  edges_learn();
  edges_express_push(0, base);
  edges_express_push(1, unused_base);
  drain(100_000);
  check_gate_edges(8'h05, base);
endtask

// Express offers of every port in PTP ns, while armed_watch is set
bit armed_watch = 0;
real armed_offers[8][$];

for (genvar port = 0; port < 8; port++) begin : g_armed_watch
  wire valid;
  bit offered = 0;
  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign valid = xg_tx_e_valid[port];
  end else begin : g_ge_port
    assign valid = ge_tx_e_valid[port-PGT_XG_PORTS];
  end
  always @(posedge tx_clk[port]) begin
    if (armed_watch && valid && !offered)
      armed_offers[port].push_back(pgt_gate_model_pkg::ptp_at($realtime));
    offered <= valid;
  end
end

// PTP time of every core cycle while armed_watch is set, from armed_first_cycle on
longint armed_ptp[$];
longint unsigned armed_first_cycle = 0;

always @(negedge clk)
  if (armed_watch) begin
    if (armed_ptp.size() == 0) armed_first_cycle = u_tsu.cycle;
    armed_ptp.push_back(edges_ptp_in(u_tsu.cycle));
  end

// One port of express_after_armed: a first list, the list swapped in after it, the source of
// the preemptable frames and of the express frames, and the openings of class 7 found
class armed_port;
  int port;
  int source;
  int express_source;
  int frames;
  bit preemption;
  longint cycle[2];
  longint closed[2];
  int cycles[2];
  longint hold_advance;
  real limit;
  longint base[2];
  longint openings[$];
  int express_lengths[$];
endclass

// Replay the guard model of a port over the starts that the offer monitor logged, with the
// limits and hold of the schedule model. Every express start must pass against the limits of
// the pending preemptable frames, within the edge tolerance that the core's early hold and its
// whole-ns times leave. Reports how many openings found a frame pending at their decision.
task automatic armed_replay(armed_port plan);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(plan.port);
  pgt_model_pkg::pgt_guard guard = new(plan.port);
  pgt_tb_pkg::offer_event_t starts[$];
  longint unsigned decisions[$];
  longint lead = plan.port < PGT_XG_PORTS ? 406 : 411;
  longint allowed = longint'(15.0 * tolerance(plan.port));
  longint worst = 64'sd1 << 40;
  int next_start = 0;
  int next_express = 0;
  int next_opening = 0;
  int pending_openings = 0;
  int express_checked = 0;
  int waiting = -1;
  longint unsigned first_pass[$];

  // Starts of the port and decision cycles of the openings
  foreach (pgt_tb_pkg::offers_taken[i]) begin
    pgt_tb_pkg::offer_event_t offer = pgt_tb_pkg::offers_taken[i];
    if (offer.cycle >= armed_first_cycle && edges_offer_port(offer.where) == plan.port)
      starts.push_back(offer);
  end
  starts.sort(offer) with (offer.cycle);
  foreach (plan.openings[k]) begin
    longint unsigned found = 0;
    foreach (armed_ptp[c])
      if (armed_ptp[c] >= plan.openings[k] - lead) begin
        found = armed_first_cycle + longint'(c) + 3;
        break;
      end
    decisions.push_back(found);
  end

  // Step the model one core cycle at a time
  for (int c = 0; c + 1 < armed_ptp.size(); c++) begin
    longint unsigned cycle = armed_first_cycle + longint'(c);
    longint now = armed_ptp[c];
    guard.hold_level(model.hold(now));
    if (next_opening < decisions.size() && decisions[next_opening] == cycle) begin
      if (guard.pending() != 0) pending_openings++;
      waiting = next_opening;
      first_pass.push_back(0);
      next_opening++;
    end

    // First cycle from its decision in which the model passes the frame of an opening
    if (waiting >= 0 && waiting < plan.express_lengths.size() &&
        guard.passes(1, plan.express_lengths[waiting], plan.preemption, 0,
                     model.until_close(7, now))) begin
      first_pass[waiting] = cycle;
      waiting = -1;
    end
    while (next_start < starts.size() && starts[next_start].cycle <= cycle) begin
      pgt_tb_pkg::offer_event_t offer = starts[next_start];
      if (offer.path == 0) begin
        int length = next_express < plan.express_lengths.size() ?
            plan.express_lengths[next_express] : 60;
        longint slack = guard.limit_slack(length, plan.preemption);
        longint close_room = 15 * model.until_close(offer.klass, now) -
            guard.need(1, length, plan.preemption, 0);
        if (close_room < slack) slack = close_room;
        if (slack < worst) worst = slack;
        express_checked++;
        if (slack < -allowed)
          fail($sformatf("port %0d: express frame %0d offered in cycle %0d (%0d ns), where the guard model fails it by %0.1f ns with %0d preemptable frames pending",
                         plan.port, next_express, cycle, now, -real'(slack) / 15.0,
                         guard.pending()));
        if (next_express < first_pass.size() && first_pass[next_express] != 0)
          $display("[%0t] %s: port %0d, express frame %0d offered %0d cycles after the model first passes it, %0d ns before its opening and %0d cycles after its decision",
                   $time, test_name, plan.port, next_express,
                   longint'(cycle) - longint'(first_pass[next_express]),
                   plan.openings[next_express] -
                       armed_ptp[first_pass[next_express] - armed_first_cycle],
                   longint'(first_pass[next_express]) - longint'(decisions[next_express]));
        guard.start(1, length, plan.preemption);
        next_express++;
      end else begin
        longint limit = model.until_close(offer.klass, now);
        if (model.until_hold(now) < limit) limit = model.until_hold(now);
        guard.start(0, 1518, plan.preemption, model.close_lpi(offer.klass, now), limit);
      end
      next_start++;
    end
    guard.advance(model.hold(now), plan.preemption, 15 * (armed_ptp[c+1] - now));
  end
  $display("[%0t] %s: port %0d, guard model replayed over %0d starts: %0d of %0d openings find a preemptable frame pending at their decision, %0d express starts judged, least slack %0.1f ns",
           $time, test_name, plan.port, starts.size(), pending_openings, decisions.size(),
           express_checked, real'(worst) / 15.0);
  if (express_checked != plan.express_lengths.size())
    fail($sformatf("port %0d: %0d express starts logged for %0d express frames", plan.port,
                   express_checked, plan.express_lengths.size()));
endtask

// Write a list of two entries: classes 0 to 6 with a release, then every class with a hold
task automatic armed_entries(armed_port plan, int list);
  bit [7:0] gates[$] = '{8'h7F, 8'hFF};
  int ops[$] = '{2, 1};
  longint intervals[$];
  intervals = '{plan.closed[list], plan.cycle[list] - plan.closed[list]};
  gate_entries(plan.port, plan.cycle[list], gates, ops, intervals, plan.hold_advance, 0);
endtask

// Queue the preemptable frames of a port, classes 0 to 6 in turn
task automatic armed_preemptable(armed_port plan);
  for (int k = 0; k < plan.frames; k++)
    rx_send(plan.source, gate_frame(plan.port, plan.source, 1518, k % 7));
endtask

// Express frames after an armed first list on a busy preemptable path, at 10G ports 0 and 1,
// with preemption on and off, and at 1G port 2. Each port commits its first list 12 us ahead and
// at once gets its preemptable frames from its partner port, and a second list is swapped in
// while they are still in flight. Every express frame is queued 3 us before its opening and must
// be presented within the Performance figure at 10G, and within G at 1G, where the hold advance
// covers Np and the lead.
task automatic test_express_after_armed();
  armed_port plans[3];
  longint first_base;
  longint last_opening = 0;
  edges_learn();

  foreach (plans[i]) plans[i] = new;

  // 10G port 0: 151 ns of hold advance, so a preemptable frame can still be pending at the
  // express decision
  plans[0].port = 0;
  plans[0].source = 1;
  plans[0].express_source = 4;
  plans[0].frames = 60;
  plans[0].preemption = 1;
  void'($value$plusargs("ARMED_FRAMES=%d", plans[0].frames));
  plans[0].cycle = '{8000, 7000};
  plans[0].closed = '{6000, 4500};
  plans[0].cycles = '{7, 6};
  plans[0].hold_advance = 151;
  plans[0].limit = 40.0 * 5.0 / 3.0 + 3.0 * 6.4;

  // 1G port 2
  plans[1].port = 2;
  plans[1].source = 3;
  plans[1].express_source = 5;
  plans[1].frames = 10;
  plans[1].preemption = 1;
  plans[1].cycle = '{20_000, 15_000};
  plans[1].closed = '{14_000, 10_000};
  plans[1].cycles = '{4, 3};
  plans[1].hold_advance = 1100;
  plans[1].limit = 2.0 * 8.0;

  // 10G port 1 as port 0, with preemption off, so that every preemptable frame is guarded whole
  plans[2].port = 1;
  plans[2].source = 0;
  plans[2].express_source = 6;
  plans[2].frames = plans[0].frames;
  plans[2].preemption = 0;
  plans[2].cycle = plans[0].cycle;
  plans[2].closed = plans[0].closed;
  plans[2].cycles = plans[0].cycles;
  plans[2].hold_advance = plans[0].hold_advance;
  plans[2].limit = plans[0].limit;

  foreach (plans[i]) port_paths(plans[i].port, 8'h7F, plans[i].preemption);
  armed_watch = 1;

  // Commit each first list 12 us ahead and queue the preemptable frames right after it
  foreach (plans[i]) begin
    longint commit_at;
    armed_entries(plans[i], 0);
    commit_with_lead(plans[i].port, 12_000, plans[i].base[0], commit_at);
    armed_preemptable(plans[i]);
    plans[i].base[1] = plans[i].base[0] + plans[i].cycles[0] * plans[i].cycle[0];
    $display("[%0t] %s: port %0d, first list committed at %0d ns for base %0d ns, %0d frames of 1,518 bytes queued, second list from %0d ns",
             $time, test_name, plans[i].port, commit_at, plans[i].base[0], plans[i].frames,
             plans[i].base[1]);
  end
  first_base = plans[0].base[0];
  foreach (plans[i]) if (plans[i].base[0] < first_base) first_base = plans[i].base[0];

  // Openings of class 7 in both lists
  foreach (plans[i]) begin
    plans[i].openings.delete();
    for (int list = 0; list < 2; list++)
      for (int m = 0; m < plans[i].cycles[list]; m++)
        plans[i].openings.push_back(plans[i].base[list] + m * plans[i].cycle[list] +
                                    plans[i].closed[list]);
    if (plans[i].openings[$] > last_opening) last_opening = plans[i].openings[$];
  end

  // Queue an express frame 3 us before every opening, and commit each second list 12 us
  // before its base
  begin
    bit swapped[3] = '{0, 0, 0};
    int next[3] = '{0, 0, 0};
    forever begin
      longint soonest = 64'sd1 << 62;
      int which = -1;
      bit swap = 0;
      foreach (plans[i]) begin
        if (!swapped[i] && plans[i].base[1] - 12_000 < soonest) begin
          soonest = plans[i].base[1] - 12_000;
          which = i;
          swap = 1;
        end
        if (next[i] < plans[i].openings.size() && plans[i].openings[next[i]] - 3000 < soonest)
        begin
          soonest = plans[i].openings[next[i]] - 3000;
          which = i;
          swap = 0;
        end
      end
      if (which < 0) break;
      wait_until(soonest);
      if (swap) begin
        armed_entries(plans[which], 1);
        gate_write(plans[which].port, PGT_REG_GATE_BASE_NS,
                   32'(plans[which].base[1] % 1_000_000_000));
        gate_write(plans[which].port, PGT_REG_GATE_BASE_SEC_LO,
                   32'(plans[which].base[1] / 1_000_000_000));
        gate_write(plans[which].port, PGT_REG_GATE_CTRL, 32'h3);
        commit_wait(plans[which].port, plans[which].base[1]);
        $display("[%0t] %s: port %0d, second list committed for base %0d ns, %0d ns ahead",
                 $time, test_name, plans[which].port, plans[which].base[1],
                 plans[which].base[1] - ptp_now());
        swapped[which] = 1;
      end else begin
        armed_port plan = plans[which];
        pgt_frame frame = gate_frame_in(plan.port, plan.express_source, 7, 60, 260);
        plan.express_lengths.push_back(frame.data.size());
        rx_send(plan.express_source, frame);
        next[which]++;
      end
    end
  end
  wait_until(last_opening + 3000);

  // Each opening against the first express offer at or after its frame was queued
  foreach (plans[i]) begin
    armed_port plan = plans[i];
    int seen = 0;
    real worst = -1.0e9;
    foreach (plan.openings[k]) begin
      longint opening = plan.openings[k];
      real offer = 0.0;
      real delay;
      int list = opening < plan.base[1] ? 1 : 2;
      foreach (armed_offers[plan.port][j])
        if (armed_offers[plan.port][j] >= real'(opening - 3000)) begin
          offer = armed_offers[plan.port][j];
          break;
        end
      if (offer == 0.0) begin
        fail($sformatf("port %0d: express frame of the opening at %0d ns (list %0d) never presented",
                       plan.port, opening, list));
        continue;
      end
      delay = offer - real'(opening);
      if (delay > worst) worst = delay;
      $display("[%0t] %s: port %0d list %0d, opening at %0d ns, express frame presented %0.1f ns after it",
               $time, test_name, plan.port, list, opening, delay);
      if (delay > plan.limit || delay < -tolerance(plan.port))
        fail($sformatf("port %0d: express frame presented %0.1f ns from its opening at %0d ns (list %0d), limit %0.1f ns",
                       plan.port, delay, opening, list, plan.limit));
    end
    $display("[%0t] %s: port %0d, worst express delay %0.1f ns over %0d openings, limit %0.1f ns",
             $time, test_name, plan.port, worst, plan.openings.size(), plan.limit);
  end
  armed_watch = 0;
  foreach (plans[i]) armed_replay(plans[i]);
  drain(400_000);
  check_gate_edges(8'h07, first_base);
endtask

// Bound of each case of release_step_second, and the stage it has reached
longint edges_case_bound = 0;
string edges_case_stage = "";

initial begin
  wait (test_started);
  if (test_name == "release_step_second") begin
    forever begin
      #1000;
      if (edges_case_bound != 0 && $time > edges_case_bound) begin
        $display("FAIL %s: case not ended within its bound, stuck at: %s", test_name,
                 edges_case_stage);
        $finish;
      end
    end
  end
end

// Steps of whole seconds between the offer of a held express frame and the arrival of its
// header at the transmit bridge, from one cycle before the specification's decision cycle on.
// Ports 1 and 3 open class 7 halfway through a 10 us cycle, the 1G list 5 ns later, so that both
// frames are decided in one core cycle.
task automatic test_release_step_second();
  int ports[2] = '{1, 3};
  int sources[2] = '{0, 2};
  longint cycle = 10_000;
  longint closed = 5000;
  longint offsets[4] = '{64'sd1_000_000_000, 64'sd2_000_000_000, -64'sd1_000_000_000,
                         64'sd1_999_997_000};
  longint base;
  int checked = 0;
  edges_learn();
  base = ptp_now() + 30_000;
  foreach (ports[i])
    gate_list(ports[i], base + 5 * i, cycle, '{8'h7F, 8'hFF}, '{0, 0}, '{closed, cycle - closed});
  wait_until(base + 100);
  foreach (offsets[o]) begin
    for (int ahead = -1; ahead <= 4; ahead++) begin
      longint start;
      longint opening;
      longint prior;
      longint unsigned decision;
      longint unsigned strobe;
      real decision_sim;
      real strobe_sim;
      int first_index[2];

      // Queue one class 7 frame per port while the gate is closed
      edges_case_bound = $time + 100_000;
      start = base + ((ptp_now() - base) / cycle + 1) * cycle;
      if (start < ptp_now() + 2000) start += cycle;
      opening = start + closed;
      edges_case_stage = $sformatf("step by %0d ns %0d cycles after the decision, waiting for PTP time %0d ns to queue the frames (now %0d ns)",
                                   offsets[o], ahead, start + 500, ptp_now());
      $display("[%0t] %s: step by %0d ns %0d cycles after the decision, opening at %0d ns",
               $time, test_name, offsets[o], ahead, opening);
      wait_until(start + 500);
      foreach (ports[i]) begin
        first_index[i] = offer_times[ports[i]].size();
        rx_send(sources[i], gate_frame(ports[i], sources[i], 100, 7));
      end

      // Step the time a chosen number of cycles after the decision
      edges_case_stage = $sformatf("step by %0d ns %0d cycles after the decision, waiting for PTP time %0d ns before the step (now %0d ns)",
                                   offsets[o], ahead, opening - 2000, ptp_now());
      wait_until(opening - 2000);
      @(negedge clk);
      decision = edges_decision(ports[0], opening);
      if (decision != edges_decision(ports[1], opening + 5))
        fail($sformatf("decision cycles of ports %0d and %0d differ", ports[0], ports[1]));
      strobe = decision + longint'(ahead);
      prior = edges_ptp_in(strobe);
      fork
        u_tsu.step_on_cycle(strobe, offsets[o]);
      join_none
      edges_case_stage = $sformatf("step by %0d ns %0d cycles after the decision, waiting for the decision cycle %0d (now %0d)",
                                   offsets[o], ahead, decision, u_tsu.cycle);
      while (u_tsu.cycle < decision) @(negedge clk);
      decision_sim = $realtime - CORE_PERIOD / 2.0;
      while (u_tsu.cycle < strobe) @(negedge clk);
      strobe_sim = $realtime - CORE_PERIOD / 2.0;
      edges_case_stage = $sformatf("step by %0d ns %0d cycles after the decision, after the step in cycle %0d",
                                   offsets[o], ahead, strobe);
      pgt_gate_model_pkg::step_all(prior, prior + offsets[o]);
      gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0);
      wait_ns(5000);
      edges_case_stage = $sformatf("step by %0d ns %0d cycles after the decision, judging the presentations",
                                   offsets[o], ahead);

      // Each frame is presented at once, within its start latency or the follower's catch-up
      foreach (ports[i]) begin
        int port = ports[i];
        real period = port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD;
        real latency = 232 * CORE_PERIOD + 3 * period;
        real limit = decision_sim + latency;
        longint unsigned seen = edges_offer(port, 7, 0, decision - 20);
        if (strobe_sim + 8 * period + 4 * CORE_PERIOD > limit)
          limit = strobe_sim + 8 * period + 4 * CORE_PERIOD;
        if (seen == 0 || seen >= strobe) begin
          $display("[%0t] %s: port %0d, step by %0d ns in cycle %0d, offer in cycle %0d, not judged",
                   $time, test_name, port, offsets[o], strobe, seen);
          continue;
        end
        if (offer_times[port].size() <= first_index[i]) begin
          fail($sformatf("port %0d: frame not presented within 5 us of a step by %0d ns %0d cycles after its decision",
                         port, offsets[o], ahead));
          continue;
        end
        checked++;
        $display("[%0t] %s: port %0d, step by %0d ns %0d cycles after the offer: first beat %0.1f ns after the decision cycle, limit %0.1f ns",
                 $time, test_name, port, offsets[o], longint'(strobe - seen),
                 offer_times[port][first_index[i]] - decision_sim, limit - decision_sim);
        if (offer_times[port][first_index[i]] > limit)
          fail($sformatf("port %0d: frame held %0.1f ns past its limit after a step by %0d ns %0d cycles after its decision",
                         port, offer_times[port][first_index[i]] - limit, offsets[o], ahead));
      end
      edges_case_stage = $sformatf("step by %0d ns %0d cycles after the decision, draining",
                                   offsets[o], ahead);
      drain(50_000, 500);
    end
  end
  edges_case_bound = 0;
  $display("[%0t] %s: %0d presentations judged", $time, test_name, checked);
  if (checked < 24) fail($sformatf("only %0d of 48 presentations judged", checked));
  foreach (ports[i]) gate_write(ports[i], PGT_REG_GATE_CTRL, 0);
endtask

// Receive reset right behind a short frame, with the next frame starting during the reset and
// running past its end after a number of beats in it. Ports 0 and 3 send to their partners.
task automatic edges_short_then_tail(int port, int in_reset, bit short_first);
  int partner = port ^ 1;
  int tail_length = port < PGT_XG_PORTS ? 400 : 200;
  int tail_beats = port < PGT_XG_PORTS ? tail_length / 8 : tail_length;
  logic [31:0] frames;
  logic [31:0] cut;
  pgt_frame short_frame;
  pgt_frame tail;
  bit last;
  int beats = 0;
  rx_ignore_reset(port, 1);
  if (short_first) begin
    short_frame = gate_frame(partner, port, 64, 0);
    rx_send(port, short_frame);
    do begin
      rx_edge(port);
    end while (!(rx_beat(port, last) && last));
  end else begin
    rx_edge(port);
  end

  // Assert the reset for the next edge, then start the long frame inside it
  #(0.7);
  rx_rst_n[port] = 0;
  tail = gate_frame(partner, port, tail_length, 0);
  rx_send(port, tail);
  while (beats < in_reset) begin
    rx_edge(port);
    if (rx_beat(port, last)) beats++;
  end
  rx_rst_n[port] <= 1;
  while (rx_pending(port) != 0) rx_edge(port);
  rx_ignore_reset(port, 0);
  wait_ns(4000);

  // The short frame is received or counted once in TRUNCATED, the long one by its tail alone
  reg_read(counter_address(port, PGT_CNT_RX_FRAMES), frames);
  reg_read(counter_address(port, PGT_CNT_RX_TRUNCATED), cut);
  if (short_first && frames === pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES] - 1 &&
      cut === pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED] + 1)
    pgt_model_pkg::calls::withdraw_truncated(short_frame.id, port, 64);
  else if (frames !== pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES] ||
           cut !== pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED]) begin
    fail($sformatf("port %0d, %0d of %0d beats of a frame in the reset%s: RX_FRAMES %0d and TRUNCATED %0d, model %0d and %0d",
                   port, in_reset, tail_beats, short_first ? " behind a short frame" : "",
                   frames, cut, pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES],
                   pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED]));
    pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES] = frames;
    pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED] = cut;
  end
  $display("[%0t] %s: port %0d, %0d of %0d beats in the reset%s: RX_FRAMES %0d, TRUNCATED %0d",
           $time, test_name, port, in_reset, tail_beats, short_first ? " behind a short frame" : "",
           frames, cut);

  // The next frame is received whole
  rx_send(port, gate_frame(partner, port, 100, 0));
  drain(50_000, 500);
endtask

task automatic test_rx_reset_behind_short();
  int ports[2] = '{0, 3};
  edges_learn();
  foreach (ports[p]) begin
    int port = ports[p];
    int tail_beats = port < PGT_XG_PORTS ? 50 : 200;
    int spans[5] = '{1, 4, tail_beats - 2, tail_beats - 1, tail_beats};
    foreach (spans[s]) edges_short_then_tail(port, spans[s], 1);
    foreach (spans[s]) edges_short_then_tail(port, spans[s], 0);
  end
endtask

// APB accesses whose access phase falls in each of the first core cycles after a port receive
// reset or transmit reset ends, on a 10G and a 1G port. Each reads the port's counters and writes
// and reads back its NONSTREAM_MASK.
task automatic edges_access_after(int port, bit transmit, int delay);
  logic [15:0] mask_address = PGT_REG_NONSTREAM_MASK + 16'(4 * port);
  logic [31:0] mask = 32'h0000_00FF & ~(32'd1 << ((port + delay) % 8));
  logic [31:0] value;
  if (transmit) begin
    pgt_model_pkg::tx_down[port] = 1;
    #(0.2);
    tx_rst_n[port] = 0;
    repeat (8) tx_edge(port);
    tx_edge(port);
    tx_rst_n[port] <= 1;
    pgt_model_pkg::tx_down[port] = 0;
  end else begin
    #(0.7);
    rx_rst_n[port] = 0;
    repeat (8) rx_edge(port);
    rx_edge(port);
    rx_rst_n[port] <= 1;
  end

  // The bus process drives the setup phase at the next core edge and the access phase after it
  repeat (delay) @(posedge clk);
  u_apb.check(counter_address(port, PGT_CNT_RX_FRAMES),
              pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES], 32'hFFFF_FFFF,
              $sformatf("RX_FRAMES of port %0d %0d cycles after a %s reset", port, delay,
                        transmit ? "transmit" : "receive"));
  reg_write(mask_address, mask);
  reg_check(mask_address, mask, 32'hFF, $sformatf("NONSTREAM_MASK of port %0d after a %s reset",
                                                   port, transmit ? "transmit" : "receive"));
  reg_check(counter_address(port, PGT_CNT_TX_EXPRESS),
            pgt_model_pkg::counters[port][PGT_CNT_TX_EXPRESS], 32'hFFFF_FFFF,
            $sformatf("TX_EXPRESS of port %0d after a %s reset", port,
                      transmit ? "transmit" : "receive"));
endtask

task automatic test_access_after_port_reset();
  int ports[2] = '{1, 4};
  edges_learn();
  foreach (ports[p]) begin
    for (int delay = 0; delay < 8; delay++) begin
      edges_access_after(ports[p], 0, delay);
      edges_access_after(ports[p], 1, delay);
    end
    $display("[%0t] %s: port %0d, access phases from the second to the ninth core cycle after 8 receive and 8 transmit resets",
             $time, test_name, ports[p]);
    reg_write(PGT_REG_NONSTREAM_MASK + 16'(4 * ports[p]), 32'hFF);
  end

  // Both ports still receive and send
  foreach (ports[p]) begin
    rx_send(ports[p], gate_frame(ports[p] ^ 1, ports[p], 100, 0));
    rx_send(ports[p] ^ 1, gate_frame(ports[p], ports[p] ^ 1, 100, 0));
  end
  drain(50_000);
endtask

initial begin
  wait (test_started);
  if (test_name == "guard_side_hold") begin
    test_found = 1;
    test_guard_side_hold();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_side_hold_short") begin
    test_found = 1;
    test_guard_side_hold_short();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_accept_idle") begin
    test_found = 1;
    test_guard_accept_idle();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_fit_margin") begin
    test_found = 1;
    test_guard_fit_margin();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_offer_cycle") begin
    test_found = 1;
    test_guard_offer_cycle();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_express_push") begin
    test_found = 1;
    test_guard_express_push();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "express_after_armed") begin
    test_found = 1;
    test_express_after_armed();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "release_step_second") begin
    test_found = 1;
    test_release_step_second();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rx_reset_behind_short") begin
    test_found = 1;
    test_rx_reset_behind_short();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "access_after_port_reset") begin
    test_found = 1;
    test_access_after_port_reset();
    test_finished = 1;
  end
end

// First express offer of each frame per port, in simulation time and as ptp_time then, and the
// core edge that takes each ptp_step. The stepped time is already on ptp_time for one core cycle
// before that edge.
real release_offer_at[8][$];
longint release_offer_ptp[8][$];
real release_strobe = 0.0;

always @(posedge clk) if (ptp_step === 1'b1) release_strobe = $realtime;

for (genvar port = 0; port < 8; port++) begin : g_release_mon
  wire valid;
  bit offered = 0;
  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign valid = xg_tx_e_valid[port];
  end else begin : g_ge_port
    assign valid = ge_tx_e_valid[port-PGT_XG_PORTS];
  end
  always @(posedge tx_clk[port]) begin
    if (valid === 1'b1 && !offered) begin
      release_offer_at[port].push_back($realtime);
      release_offer_ptp[port].push_back(power_ptp_ns());
    end
    offered <= valid === 1'b1;
  end
end

// Backward steps near the opening for which a class 7 frame is held, on a 10G and a 1G port.
// Class 7 is closed for 4 us and open for 2 us, and each step falls in its own cycle. The step
// lands in the closed entry of the same cycle, so the opening lies at most 3,020 ns ahead, and
// the frame must be presented within G of the time at which the port's follower reaches it.
// Until 6 port cycles and 4 core cycles after the strobe the follower may still hold the time
// from before the step, so a frame presented by then may go by that time instead.
task automatic test_step_at_release();
  int ports[2] = '{1, 3};
  int sources[2] = '{0, 2};
  longint closed = 4000;
  longint cycle = 6000;
  longint sizes[3] = '{-1500, -800, -2600};
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  longint base;
  int round = 0;
  int judged = 0;
  int by_old_time = 0;
  longint first_lead = -420;
  longint last_lead = 40;
  longint lead_step = 20;

  // Take a finer or narrower sweep of the step times on request
  void'($value$plusargs("LEAD_FROM=%d", first_lead));
  void'($value$plusargs("LEAD_TO=%d", last_lead));
  void'($value$plusargs("LEAD_STEP=%d", lead_step));
  if (lead_step < 1) lead_step = 1;

  power_learn();
  base = ptp_now() + 20_000;
  foreach (ports[i])
    gate_list(ports[i], base, cycle, '{8'h7F, 8'hFF}, '{0, 0}, '{closed, cycle - closed}, 0, 0);
  wait_until(base + 100);

  for (longint lead = first_lead; lead <= last_lead; lead += lead_step) begin
    foreach (sizes[s]) begin
      longint start = next_start(base, cycle, 600);
      longint opening = start + closed;
      int first[2];
      int errors_before = pgt_error_count();
      string line = "";

      // Queue one class 7 frame per port while its gate is closed
      wait_until(start + 500);
      foreach (ports[i]) begin
        first[i] = release_offer_at[ports[i]].size();
        rx_send(sources[i], power_frame(power_station(ports[i]), power_station(sources[i]), 64,
                                        7, 8'(round)));
      end

      // Step back near the opening, then let the time pass the opening again
      wait_until(opening + lead);
      gate_stepped(realign_ns);
      u_tsu.step_by(sizes[s]);
      wait_until(opening + 1000);

      // Each frame presented once, within G of the opening by the new time or the old one
      foreach (ports[i]) begin
        int port = ports[i];
        real period = port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD;
        real catch_up = 6 * period + 4 * CORE_PERIOD;
        int count = release_offer_at[port].size() - first[i];
        longint error;
        longint old_error;
        bit old_allowed;
        if (count != 1) begin
          fail($sformatf("port %0d: %0d presentations of the held frame, step by %0d ns %0d ns from the opening",
                         port, count, sizes[s], lead));
          line = {line, $sformatf(", port %0d presented %0d times", port, count)};
          continue;
        end
        judged++;
        error = release_offer_ptp[port][first[i]] - opening;
        old_error = error - sizes[s];
        old_allowed = release_offer_at[port][first[i]] > release_strobe - CORE_PERIOD &&
            release_offer_at[port][first[i]] <= release_strobe + catch_up;
        if (real'(error) <= 2 * period && real'(error) >= -2 * period - CORE_PERIOD) begin
          line = {line, $sformatf(", port %0d %0d ns from the opening", port, error)};
        end else if (old_allowed && real'(old_error) <= 2 * period &&
                     real'(old_error) >= -2 * period - CORE_PERIOD) begin
          by_old_time++;
          line = {line, $sformatf(", port %0d %0d ns from the opening by the time before the step %0.1f ns after the strobe",
                                  port, old_error, release_offer_at[port][first[i]] - release_strobe)};
        end else begin
          line = {line, $sformatf(", port %0d %0d ns from the opening", port, error)};
          fail($sformatf("port %0d: held frame presented %0d ns from its opening (%0d ns by the time before the step, %0.1f ns after the strobe), step by %0d ns %0d ns from the opening",
                         port, error, old_error, release_offer_at[port][first[i]] - release_strobe,
                         sizes[s], lead));
        end
      end
      $display("[%0t] %s: step by %0d ns %0d ns from the opening%s, %0d assertion failures",
               $time, test_name, sizes[s], lead, line, pgt_error_count() - errors_before);
      if (pgt_error_count() != errors_before)
        fail($sformatf("%0d assertion failures with a step by %0d ns %0d ns from the opening",
                       pgt_error_count() - errors_before, sizes[s], lead));
      round++;
    end
  end
  drain(100_000);
  $display("[%0t] %s: %0d presentations judged in %0d cycles, %0d by the time before the step",
           $time, test_name, judged, round, by_old_time);
  foreach (ports[i]) gate_write(ports[i], PGT_REG_GATE_CTRL, 0);
endtask

initial begin
  wait (test_started);
  if (test_name == "step_at_release") begin
    test_found = 1;
    test_step_at_release();
    test_finished = 1;
  end
end
