// Top-level tests: gate schedule across seconds, commits and steps

localparam longint SCHEDULE_SECOND = 64'd1_000_000_000;

// First whole second after a time
function automatic longint second_after(longint at);
  return (at / SCHEDULE_SECOND + 1) * SCHEDULE_SECOND;
endfunction

// Base time at least lead ahead that puts a later time at a chosen position in its cycle
function automatic longint base_for(longint target, longint position, longint cycle,
                                    longint lead);
  longint base = target - position;
  longint earliest = ptp_now() + lead;
  return base - ((base - earliest) / cycle) * cycle;
endfunction

// First cycle start at or after a time
function automatic longint start_at_or_after(longint base, longint cycle, longint at);
  if (at <= base) return base;
  return base + ((at - base + cycle - 1) / cycle) * cycle;
endfunction

// Simulation time of a PTP time, valid while no step lies between it and now
function automatic real schedule_sim(longint at);
  return $realtime - real'(ptp_now() - at);
endfunction

// Judge every frame that a port starts after a step from a time on. A frame started before
// the step reaches its client within L_max, unless it is held for an opening. A port that
// could start nothing in the L_max before the step is judged from that time, one without an
// opening within L_max of the step from L_max later, and one with such an opening keeps the
// exemption of gate_stepped.
function automatic void schedule_exempt(int port, longint prior, real from_sim);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  longint lead = longint'($ceil(model.lead_ns));
  bit quiet = 1;
  bit near = 0;
  if (!model.enabled) return;
  for (int c = 0; c < 8; c++) begin
    if (model.gate(c, prior - lead) || model.opening(c, prior - lead) <= prior + lead) quiet = 0;
    if (!model.gate(c, prior) && model.opening(c, prior) <= prior + lead) near = 1;
  end
  if (near) return;
  pgt_gate_model_pkg::exempt_until[port] = quiet ? from_sim : from_sim + model.lead_ns +
      tolerance(port);
endfunction

// Every port of a test had frames judged against the schedule
function automatic void schedule_judged(bit [7:0] ports);
  for (int port = 0; port < 8; port++) begin
    if (!ports[port]) continue;
    $display("[%0t] %s: port %0d, %0d frames judged against the schedule", $time, test_name,
             port, pgt_gate_model_pkg::port_checks[port]);
    if (pgt_gate_model_pkg::port_checks[port] == 0)
      fail($sformatf("port %0d: no frame was judged against the schedule", port));
  end
endfunction

// Step the time to an absolute PTP time, with the model and the monitors told. No commit may
// run at the step, so that every port realigns at once.
task automatic schedule_step_to(longint at);
  longint prior = ptp_now();
  gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0);
  u_tsu.step_to(at / SCHEDULE_SECOND, at % SCHEDULE_SECOND);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
  for (int port = 0; port < 8; port++) schedule_exempt(port, prior, $realtime);
  rules_offset_mark();
  $display("[%0t] %s: time stepped from %0d.%09d s to %0d.%09d s", $time, test_name,
           prior / SCHEDULE_SECOND, prior % SCHEDULE_SECOND, at / SCHEDULE_SECOND,
           at % SCHEDULE_SECOND);
endtask

// Read STATUS with the model's entry at both ends of the read
task automatic status_entry(int port, output logic [31:0] value, output int first,
                            output int last);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  longint read_at = ptp_now();
  reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
  first = model.entry(read_at);
  last  = model.entry(ptp_now());
endtask

// Wait out a port's realignment after a step and check that it ended
task automatic realign_check(int port);
  logic [31:0] value;
  core_cycles(100 * (port + 1) + 10);
  reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
  if (value[3])
    fail($sformatf("port %0d still realigning %0d core cycles after the step", port,
                   100 * (port + 1) + 10));
endtask

// Check the entry in STATUS against the model and hold against an expected level
task automatic entry_check(int port, bit hold, string where);
  logic [31:0] value;
  int first;
  int last;
  status_entry(port, value, first, last);
  $display("[%0t] %s: port %0d %s, STATUS entry %0d bank %0d hold %0d, model entry %0d", $time,
           test_name, port, where, value[5:0], value[8], value[10], first);
  if (value[5:0] != 6'(first) && value[5:0] != 6'(last))
    fail($sformatf("port %0d %s: STATUS entry %0d, model entry %0d", port, where, value[5:0],
                   first));
  if (value[10] != hold)
    fail($sformatf("port %0d %s: STATUS hold %0d, %0d expected", port, where, value[10], hold));
endtask

// Tests

// A step 50 us into a silent run that lands 30 us after a second, so that the run began in the
// previous second on the new timescale. Express and preemptable frames follow in entry 0.
task automatic test_step_second_silent();
  longint cycle = 120_000;
  longint target;
  longint base;
  longint run_stop;
  int ports[2] = '{0, 3};
  int sources[2] = '{4, 6};
  learn_gate_stations();
  min_sleep_write(2000);
  rules_offset_mark();
  target = second_after(ptp_now()) + 30_000;
  base = base_for(target, 70_000, cycle, 30_000);
  foreach (ports[i]) begin
    port_paths(ports[i], 8'h02, 1);
    phy_wake(ports[i], 1000.0 - 2 * tolerance(ports[i]));
    gate_list(ports[i], base, cycle, '{8'hFF, 8'h00}, '{0, 0}, '{20_000, 100_000}, 0, 1000);
  end
  pgt_model_pkg::egress_log_enable = 1;

  // Step into the silent run
  wait_until(base + 70_000);
  schedule_step_to(target);
  run_stop = target + 50_000;
  foreach (ports[i]) realign_check(ports[i]);

  // LPI to the wake, then hold low and both frames sent in entry 0
  wait_until(run_stop + 1000);
  foreach (ports[i]) begin
    real from = schedule_sim(target + 2000);
    real to = schedule_sim(run_stop - 1100);
    real covered = rules_lpi_within(ports[i], from, to);
    $display("[%0t] %s: port %0d, LPI covers %0.1f%% of the run from the realignment to its wake",
             $time, test_name, ports[i], 100.0 * covered / (to - from));
    if (covered < 0.9 * (to - from))
      fail($sformatf("port %0d: LPI covers %0.1f%% of the silent run after the step", ports[i],
                     100.0 * covered / (to - from)));
    entry_check(ports[i], 0, "1 us after the silent run");
    rx_send(sources[i], gate_frame(ports[i], sources[i], 64, 0));
    rx_send(sources[i], gate_frame(ports[i], sources[i], 64, 1));
  end
  wait_until(run_stop + 20_000);
  foreach (ports[i]) begin
    int express = frames_sent_between(ports[i], 0, longint'(schedule_sim(run_stop)),
                                      longint'(schedule_sim(run_stop + 20_000)));
    int preemptable = frames_sent_between(ports[i], 1, longint'(schedule_sim(run_stop)),
                                          longint'(schedule_sim(run_stop + 20_000)));
    $display("[%0t] %s: port %0d, %0d express and %0d preemptable frames sent in entry 0", $time,
             test_name, ports[i], express, preemptable);
    if (express != 1 || preemptable != 1)
      fail($sformatf("port %0d: %0d express and %0d preemptable frames sent in entry 0, 1 each expected",
                     ports[i], express, preemptable));
  end
  wait_until(run_stop + cycle);
  drain(200_000);
  check_gate_edges(8'h09, target + 3000);
endtask

// A step into an open entry that began in the previous second, with three express frames
// waiting for it. The PHY model wakes at once, because a step out of a silent run opens the
// gates at the realignment with no wake lead.
task automatic test_step_second_open();
  longint cycle = 120_000;
  longint target;
  longint base;
  int ports[2] = '{0, 3};
  int sources[2] = '{4, 6};
  learn_gate_stations();
  min_sleep_write(2000);
  rules_offset_mark();
  target = second_after(ptp_now()) + 5000;
  base = base_for(target, 10_000, cycle, 30_000);
  foreach (ports[i]) begin
    port_paths(ports[i], 8'h02, 1);
    phy_wake(ports[i], 0.0);
    gate_list(ports[i], base, cycle, '{8'hFF, 8'h00}, '{0, 0}, '{20_000, 100_000}, 0, 1000);
  end
  pgt_model_pkg::egress_log_enable = 1;

  // Queue in the silent run, then step into entry 0
  wait_until(base + 60_000);
  foreach (ports[i])
  for (int k = 0; k < 3; k++) rx_send(sources[i], gate_frame(ports[i], sources[i], 64, 0));
  wait_until(base + 70_000);
  schedule_step_to(target);
  foreach (ports[i]) realign_check(ports[i]);
  foreach (ports[i]) entry_check(ports[i], 0, "after the realignment into entry 0");

  // Every waiting frame leaves in the rest of entry 0
  wait_until(target + 16_000);
  foreach (ports[i]) begin
    int sent = frames_sent_between(ports[i], 0, longint'(schedule_sim(target)),
                                   longint'(schedule_sim(target + 15_000)));
    $display("[%0t] %s: port %0d, %0d of 3 waiting express frames sent in entry 0", $time,
             test_name, ports[i], sent);
    if (sent != 3)
      fail($sformatf("port %0d: %0d of 3 waiting express frames sent in entry 0", ports[i], sent));
  end
  wait_until(target + cycle + 20_000);
  drain(200_000);
  check_gate_edges(8'h09, target + 3000);
  schedule_judged(8'h09);
endtask

// An armed swap taken at a realignment into its entry 0, which began in the previous second
task automatic test_step_second_swap();
  longint cycle = 120_000;
  longint target;
  longint old_base;
  longint base;
  logic bank[2];
  int ports[2] = '{0, 3};
  learn_gate_stations();
  min_sleep_write(2000);
  rules_offset_mark();
  old_base = ptp_now() + 30_000;
  target = second_after(ptp_now()) + 5000;
  base = target - 10_000;
  foreach (ports[i]) begin
    port_paths(ports[i], 8'h02, 1);
    phy_wake(ports[i], 0.0);
    gate_list(ports[i], old_base, cycle, '{8'hFF, 8'h00}, '{0, 0}, '{20_000, 100_000}, 0, 1000);
  end
  pgt_model_pkg::egress_log_enable = 1;

  // Arm the new list in the silent run, with class 7 frames waiting for it
  wait_until(old_base + 30_000);
  foreach (ports[i]) begin
    logic [31:0] value;
    gate_list(ports[i], base, cycle, '{8'h81, 8'h00, 8'h01}, '{0, 0, 0},
              '{20_000, 50_000, 50_000}, 0, 1000);
    reg_read(gate_address(ports[i], PGT_REG_GATE_STATUS), value);
    bank[i] = value[8];
    rx_send((ports[i] + 1) % 8, gate_frame(ports[i], (ports[i] + 1) % 8, 64, 7));
  end
  wait_until(old_base + 70_000);
  schedule_step_to(target);
  foreach (ports[i]) realign_check(ports[i]);

  // Swapped at the realignment, at (now - B) mod C
  foreach (ports[i]) begin
    logic [31:0] value;
    reg_read(gate_address(ports[i], PGT_REG_GATE_CTRL), value);
    if (value[2]) fail($sformatf("port %0d: swap still armed after the realignment", ports[i]));
    reg_read(gate_address(ports[i], PGT_REG_GATE_STATUS), value);
    if (value[8] == bank[i])
      fail($sformatf("port %0d: operating bank not flipped at the realignment", ports[i]));
    entry_check(ports[i], 0, "after the swap at the realignment");
  end
  wait_until(target + 12_000);
  foreach (ports[i]) begin
    int sent = frames_sent_between(ports[i], 0, longint'(schedule_sim(target)),
                                   longint'(schedule_sim(target + 10_000)));
    $display("[%0t] %s: port %0d, %0d of 1 waiting class 7 frame sent in new entry 0", $time,
             test_name, ports[i], sent);
    if (sent != 1)
      fail($sformatf("port %0d: the waiting class 7 frame not sent in new entry 0", ports[i]));
  end
  wait_until(target + cycle + 20_000);
  drain(200_000);
  check_gate_edges(8'h09, target + 3000);
  schedule_judged(8'h09);
endtask

// Base times from 200 us before the commit write to 6 us after it, with a cycle of 8 us
task automatic test_commit_lead_past();
  longint cycle = 8000;
  longint leads[6] = '{-200_000, -37_013, 0, 2000, 3204, 6000};
  longint start;
  bit [7:0] gates[$];
  int ops[$] = '{0, 0};
  longint intervals[$] = '{4000, 4000};
  int port = 4;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  start = ptp_now() + 20_000;
  gate_list(port, start, cycle, '{8'h81, 8'h01}, '{0, 0}, '{4000, 4000});
  wait_until(start + cycle);
  foreach (leads[round]) begin
    pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
    longint base;
    longint write_ns;
    longint started;
    longint commit_at;
    longint want;
    longint earliest;
    longint latest;
    longint low;
    longint high;
    gates.delete();
    gates.push_back(round % 2 == 0 ? 8'h01 : 8'h81);
    gates.push_back(round % 2 == 0 ? 8'h81 : 8'h01);
    gate_entries(port, cycle, gates, ops, intervals, 0, 2000);

    // Base registers, then the commit write
    started = ptp_now();
    gate_write(port, PGT_REG_GATE_BASE_SEC_HI, 32'd0);
    write_ns = ptp_now() - started;
    base = ptp_now() + 3 * write_ns + leads[round];
    gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base % SCHEDULE_SECOND));
    gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base / SCHEDULE_SECOND));
    started = ptp_now();
    gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
    commit_at = ptp_now();
    want = model.armed_base();
    earliest = start_at_or_after(base, cycle, started + pgt_gate_model_pkg::COMMIT_LEAD);
    latest = start_at_or_after(base, cycle, commit_at + pgt_gate_model_pkg::COMMIT_LEAD);
    bank_flip(port, commit_at + 4 * cycle + 20_000, low, high);
    $display("[%0t] %s: round %0d, base %0d ns after the commit write, swap wanted %0d ns after it, bank flip %0d to %0d ns",
             $time, test_name, round, base - commit_at, want - commit_at, low - commit_at,
             high - commit_at);
    if (low < 0) fail($sformatf("round %0d: no swap seen", round));
    else if (earliest != latest) begin
      $display("[%0t] %s: round %0d, lead ends within the write, not judged", $time, test_name,
               round);
      model.rebase(high < latest - cycle / 2 ? earliest : latest);
    end else if (high < want - 16 || low > want + 16)
      fail($sformatf("round %0d: swap %0d to %0d ns after the commit write, first cycle start after the lead %0d ns",
                     round, low - commit_at, high - commit_at, want - commit_at));
    rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, 64, 7));
    wait_until(ptp_now() + 2 * cycle);
  end
  wait_until(ptp_now() + 10_000);
  drain(100_000);
  check_gate_edges(8'h10, start);
endtask

// A set-and-hold entry 0 raises hold one hold advance before the base time, for the first list
// of a port and for a swap from a list without hold
task automatic test_hold_entry_first();
  longint cycle = 8000;
  longint advances[3] = '{2000, 1500, 2500};
  longint first_base = 0;
  int port = 6;
  learn_gate_stations();
  port_paths(port, 8'h0F, 1);
  gate_write(port, PGT_REG_GATE_CTRL, 32'h1);
  core_cycles(20);
  foreach (advances[round]) begin
    longint base = ptp_now() + (round == 0 ? 20_000 : 30_000);
    longint neutral;
    real rise = -1.0;
    if (round == 0) first_base = base;
    gate_list(port, base, cycle, '{8'hF0, 8'hFF}, '{1, 2}, '{4000, 4000}, advances[round]);
    wait_until(base - 5000);
    rx_send(7, gate_frame(port, 7, 300, 7));
    wait_until(base + 1000);
    foreach (pgt_gate_model_pkg::hold_seen[port][i])
    if (rise < 0 && pgt_gate_model_pkg::hold_seen[port][i].start >= real'(base - 10_000))
      rise = pgt_gate_model_pkg::hold_seen[port][i].start;
    $display("[%0t] %s: round %0d (%s), hold rose %0.1f ns before the base time, advance %0d ns",
             $time, test_name, round, round == 0 ? "first list" : "swap", real'(base) - rise,
             advances[round]);
    if (rise < 0 || rise - real'(base - advances[round]) > tolerance(port) ||
        real'(base - advances[round]) - rise > tolerance(port))
      fail($sformatf("round %0d: hold rose %0.1f ns before the base time, %0d ns expected",
                     round, real'(base) - rise, advances[round]));

    // Back to an open list without hold, swapped in inside entry 1
    if (round + 1 < 3) begin
      neutral = next_start(base, cycle, 10_000) + 5000;
      gate_list(port, neutral, cycle, '{8'hFF}, '{2}, '{8000});
      wait_until(neutral + 2000);
    end
  end
  wait_until(ptp_now() + 3 * cycle);
  drain(100_000);
  check_gate_edges(8'h40, first_base - 5000);
endtask

// A commit 500 ns after a swap that continued a silent run into new entry 0, with its base time
// 100 us ahead
task automatic test_commit_carried_run();
  longint silent_cycle = 20_000;
  longint widths[2] = '{4000, 5500};
  longint wakes[2] = '{1000, 1500};
  longint first_base;
  longint silent_base;
  int port = 5;
  learn_gate_stations();
  port_paths(port, 8'h00, 1);
  phy_wake(port, 1000.0 - 2 * tolerance(port));
  first_base = ptp_now() + 20_000;
  silent_base = first_base;
  gate_list(port, silent_base, silent_cycle, '{8'h00}, '{0}, '{silent_cycle}, 0, wakes[0]);
  gate_opening_check = 1;
  foreach (widths[round]) begin
    longint base;
    longint wake_at;
    real fall = -1.0;
    wait_until(silent_base + 30_000);
    base = ptp_now() + 30_000;
    gate_list(port, base, widths[round] + 20_000, '{8'h00, 8'h81}, '{0, 0},
              '{widths[round], 20_000}, 0, wakes[round]);
    wait_until(base - 3000);
    rx_send(6, gate_frame(port, 6, 64, 7));

    // The third list, armed far ahead
    wait_until(base + 500);
    silent_base = ptp_now() + 100_000;
    gate_list(port, silent_base, silent_cycle, '{8'h00}, '{0}, '{silent_cycle}, 0,
              wakes[(round+1)%2]);
    wake_at = base + widths[round] - wakes[round];
    wait_until(base + widths[round] + 1000);
    foreach (pgt_gate_model_pkg::lpi_seen[port][i])
    if (pgt_gate_model_pkg::lpi_seen[port][i].start <= real'(base + 300) &&
        pgt_gate_model_pkg::lpi_seen[port][i].stop > real'(base + 300))
      fall = pgt_gate_model_pkg::lpi_seen[port][i].stop;
    $display("[%0t] %s: round %0d, lpi_req fell %0.1f ns after the swap, wake at %0d ns", $time,
             test_name, round, fall - real'(base), wake_at - base);
    if (fall < 0) fail($sformatf("round %0d: lpi_req low 300 ns after the swap", round));
    else if (fall - real'(wake_at) > tolerance(port) || real'(wake_at) - fall > tolerance(port))
      fail($sformatf("round %0d: lpi_req fell %0.1f ns from the wake of the continued run",
                     round, fall - real'(wake_at)));
  end
  wait_until(silent_base + 30_000);
  drain(100_000);
  check_gate_edges(8'h20, first_base + 25_000);
endtask

// Steps past the base time of a list 0 to 9 and 40 to 49 core cycles after its commit write
task automatic test_step_early_commit();
  int port = 3;
  int delays[4] = '{3, 8, 42, 47};
  int counts[4] = '{8, 16, 24, 31};
  longint list_base;
  longint last_target = 0;
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  list_base = ptp_now() + 20_000;
  gate_list(port, list_base, 40_000, '{8'h81, 8'h01}, '{0, 0}, '{20_000, 20_000});
  foreach (delays[round]) begin
    bit [7:0] gates[$];
    int ops[$];
    longint intervals[$];
    longint cycle = 0;
    longint base;
    longint target;
    longint prior;
    longint write_cycle;
    logic [31:0] value;
    logic bank;
    if (round > 0) begin
      list_base = ptp_now() + 12_000;
      gate_list(port, list_base, 40_000, '{8'h81, 8'h01}, '{0, 0}, '{20_000, 20_000});
    end
    wait_until(list_base + 1000);
    for (int k = 0; k < counts[round]; k++) begin
      gates.push_back(k % 2 == 0 ? 8'h81 : 8'h01);
      ops.push_back(0);
      intervals.push_back(600 + (k * 743 + round * 311) % 2001);
      cycle += intervals[k];
    end
    gate_entries(port, cycle, gates, ops, intervals, 0, 2000);
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    bank = value[8];

    // Commit 2 to 4 us into an entry of the running list, then step past the new base time
    wait_until(next_start(list_base, 20_000, 1000) + 2000 + 500 * round);
    base = ptp_now() + 300_000;
    gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base % SCHEDULE_SECOND));
    gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base / SCHEDULE_SECOND));
    gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
    write_cycle = u_tsu.cycle;
    target = base + 50_000 + 30_000 * round;
    prior = ptp_now();
    gate_stepped(realign_ns + real'(pgt_gate_model_pkg::COMMIT_CYCLES) * 5.0 / 3.0);
    u_tsu.step_on_cycle(write_cycle + delays[round],
                        target - prior - longint'(delays[round] * 5.0 / 3.0));
    pgt_gate_model_pkg::step_all(prior, ptp_now());
    rules_offset_mark();
    last_target = ptp_now();
    $display("[%0t] %s: round %0d, %0d-entry commit, time stepped %0d ns past its base time %0d core cycles after the write",
             $time, test_name, round, counts[round], ptp_now() - base, delays[round]);

    // The commit ends, the port realigns and the swap happens there
    for (int i = 0; i < 400; i++) begin
      reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
      if (!value[1] && !value[3]) break;
    end
    $display("[%0t] %s: round %0d, CTRL reads %h %0d core cycles after the commit write", $time,
             test_name, round, value, u_tsu.cycle - write_cycle);
    if (value[1] || value[3])
      fail($sformatf("round %0d: commit or realignment still running", round));
    schedule_exempt(port, prior, $realtime);
    if (value[2]) begin
      fail($sformatf("round %0d: swap still armed after the commit and the realignment", round));
      gate_write(port, PGT_REG_GATE_CTRL, 32'h0);
      continue;
    end
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    if (value[8] == bank) fail($sformatf("round %0d: operating bank not flipped", round));
    entry_check(port, 0, $sformatf("round %0d after the realignment", round));
    rx_send(4, gate_frame(port, 4, 64, 7));
    wait_until(ptp_now() + 10_000);
  end
  wait_until(ptp_now() + 20_000);
  drain(100_000);
  check_gate_edges(8'h08, last_target + 6000);
  schedule_judged(8'h08);
endtask

// A step to 5 us past 2^31 - 1 ns after the base time of a list whose CYCLE reads 3 s, out of
// the silent run into entry 0, so the PHY model wakes at once
task automatic test_long_cycle_entry();
  longint cycle = 64'd3_000_000_000;
  longint used = pgt_gate_model_pkg::CYCLE_LIMIT;
  longint base;
  longint target;
  int port = 2;
  int sent;
  learn_gate_stations();
  min_sleep_write(10_000);
  port_paths(port, 8'h00, 1);
  phy_wake(port, 0.0);
  rules_offset_mark();
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h80, 8'h00}, '{0, 0}, '{20_000, 64'hFFFF_FFFF}, 0, 2000);
  pgt_model_pkg::egress_log_enable = 1;
  wait_until(base + 25_000);
  rx_send(3, gate_frame(port, 3, 64, 7));
  wait_until(base + 30_000);
  schedule_step_to(base + used + 5000);
  target = ptp_now();
  realign_check(port);
  entry_check(port, 0, "5 us into the second cycle");
  wait_until(base + used + 16_000);
  sent = frames_sent_between(port, 0, longint'(schedule_sim(target)),
                             longint'(schedule_sim(base + used + 20_000)));
  $display("[%0t] %s: %0d of 1 waiting class 7 frame sent in entry 0 of the second cycle", $time,
           test_name, sent);
  if (sent != 1) fail("the waiting class 7 frame not sent in entry 0 of the second cycle");
  wait_until(base + used + 40_000);
  drain(100_000);
  check_gate_edges(8'h04, target + 3000);
  schedule_judged(8'h04);
endtask

// Commits of a one-entry silent list on every port from 60 ns to a few ns before an entry
// starts, and a step 64 core cycles into a 24-entry commit. The list RAM checker judges.
task automatic test_commit_read_write();
  longint cycle = 4000;
  longint base;
  longint ahead[3] = '{60, 45, 52};
  bit [7:0] gates[$];
  int ops[$];
  longint intervals[$];
  longint prior;
  longint write_cycle;
  longint swap_base;
  learn_gate_stations();
  min_sleep_write(2000);
  for (int port = 0; port < 8; port++) phy_wake(port, 2000.0 - 2 * tolerance(port));
  base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, cycle, '{8'h33, 8'hCC}, '{0, 0}, '{1500, 2500});
  wait_until(base + cycle);
  foreach (ahead[round]) begin
    longint entry = next_start(base, cycle, 6000) + 1500;
    longint silent_base = entry + 10_000;
    longint offsets[8];
    for (int port = 0; port < 8; port++) begin
      gate_write(port, PGT_REG_GATE_BASE_NS, 32'(silent_base % SCHEDULE_SECOND));
      gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(silent_base / SCHEDULE_SECOND));
      gate_entries(port, 5000, '{8'h00}, '{0}, '{5000}, 0, 2000);
    end
    wait_until(entry - ahead[round]);
    for (int port = 0; port < 8; port++) begin
      gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
      offsets[port] = entry - ptp_now();
    end
    $display("[%0t] %s: round %0d, commit writes %0d to %0d ns before entry 1 starts", $time,
             test_name, round, offsets[7], offsets[0]);
    wait_until(silent_base + 2000);
    base = ptp_now() + 20_000;
    for (int port = 0; port < 8; port++)
      gate_list(port, base, cycle, '{8'h33, 8'hCC}, '{0, 0}, '{1500, 2500});
    wait_until(base + cycle);
  end

  // A step 64 core cycles into a 24-entry commit of port 7. Its class 7 entries are long enough
  // for the 64-byte frame sent to it.
  for (int k = 0; k < 24; k++) begin
    gates.push_back(k % 2 == 0 ? 8'h81 : 8'h01);
    ops.push_back(0);
    intervals.push_back(k % 2 == 0 ? 1000 : 600);
  end
  swap_base = ptp_now() + 100_000;
  gate_write(7, PGT_REG_GATE_BASE_NS, 32'(swap_base % SCHEDULE_SECOND));
  gate_write(7, PGT_REG_GATE_BASE_SEC_LO, 32'(swap_base / SCHEDULE_SECOND));
  gate_entries(7, 12 * 1600, gates, ops, intervals, 0, 2000);
  gate_write(7, PGT_REG_GATE_CTRL, 32'h3);
  write_cycle = u_tsu.cycle;
  prior = ptp_now();
  gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0 + real'(pgt_gate_model_pkg::COMMIT_CYCLES) * 5.0 / 3.0);
  u_tsu.step_on_cycle(write_cycle + 64, 3000);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
  rules_offset_mark();
  $display("[%0t] %s: time stepped by 3,000 ns 64 core cycles into the commit of port 7", $time,
           test_name);

  // Port 7 ends its commit and realignment within their bounds and swaps at its base time
  begin
    logic [31:0] value;
    longint low;
    longint high;
    longint bound = pgt_gate_model_pkg::COMMIT_CYCLES + 100 * 8;
    longint want = pgt_gate_model_pkg::port_model(7).armed_base();
    do reg_read(gate_address(7, PGT_REG_GATE_CTRL), value);
    while ((value[1] || value[3]) && u_tsu.cycle - write_cycle < bound + 20);
    $display("[%0t] %s: port 7 CTRL reads %h %0d core cycles after its commit write", $time,
             test_name, value, u_tsu.cycle - write_cycle);
    if (value[1] || value[3])
      fail($sformatf("port 7 CTRL reads %h %0d core cycles after its commit write", value,
                     u_tsu.cycle - write_cycle));
    if (!value[2]) fail("port 7 swap not armed after its commit and realignment");
    bank_flip(7, swap_base + 20_000, low, high);
    $display("[%0t] %s: port 7 bank flip %0d to %0d ns from its base time, model %0d ns", $time,
             test_name, low - swap_base, high - swap_base, want - swap_base);
    if (low < 0) fail("port 7 swap not seen");
    else if (high < want - 16 || low > want + 16)
      fail($sformatf("port 7 swap %0d to %0d ns from the model's base time", low - want,
                     high - want));
  end
  wait_until(swap_base + 20_000);
  for (int port = 0; port < 8; port++)
    rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, 64, 7));
  wait_until(ptp_now() + 20_000);
  drain(100_000);
  check_gate_edges(8'hFF, swap_base + 3000);
endtask

// The list stopped while its port realigns after a backward step, then started again
task automatic test_stop_in_realign();
  longint cycle = 20_000;
  longint steps[2] = '{-3000, -10_000};
  longint base;
  int ports[2] = '{7, 6};
  learn_gate_stations();
  base = ptp_now() + 20_000;
  foreach (ports[i])
    gate_list(ports[i], base, cycle, '{8'h81, 8'h01}, '{0, 0}, '{10_000, 10_000});
  foreach (steps[round]) begin
    wait_until(base + 15_000);
    rules_step(steps[round]);
    core_cycles(8);
    foreach (ports[i]) begin
      logic [31:0] value;
      reg_read(gate_address(ports[i], PGT_REG_GATE_CTRL), value);
      gate_write(ports[i], PGT_REG_GATE_CTRL, 32'h0);
      $display("[%0t] %s: round %0d, port %0d stopped with CTRL reading %h", $time, test_name,
               round, ports[i], value);
      if (!value[3])
        fail($sformatf("round %0d port %0d: realignment over before the list was stopped", round,
                       ports[i]));
    end
    core_cycles(900);
    foreach (ports[i]) begin
      logic [31:0] value;
      reg_read(gate_address(ports[i], PGT_REG_GATE_CTRL), value);
      if (value[3:0] != 4'd0)
        fail($sformatf("round %0d port %0d: CTRL reads %h after the stop", round, ports[i], value));
    end

    // Start again and send through entry 0
    base = ptp_now() + 20_000;
    foreach (ports[i])
      gate_list(ports[i], base, cycle, '{8'h81, 8'h01}, '{0, 0}, '{10_000, 10_000});
    wait_until(base + 2000);
    foreach (ports[i])
      rx_send((ports[i] + 1) % 8, gate_frame(ports[i], (ports[i] + 1) % 8, 64, 7));
  end
  wait_until(ptp_now() + 2 * cycle);
  drain(100_000);
  check_gate_edges(8'hC0, base);
endtask

// An express frame queued 1.3 us after an opening preempts a preemptable frame presented at it,
// on a 1G port silent for 70% of its cycle
task automatic test_preempt_lpi_run();
  longint cycle = 50_000;
  longint base;
  int port = 2;
  int runs;
  real worst;
  learn_gate_stations();
  min_sleep_write(5000);
  port_paths(port, 8'h0F, 1);
  phy_wake(port, 2000.0 - 2 * tolerance(port));
  rules_offset_mark();
  base = ptp_now() + 30_000;
  gate_list(port, base, cycle, '{8'hFF, 8'h00}, '{0, 0}, '{15_000, 35_000}, 0, 2000);
  for (int round = 0; round < 5; round++) begin
    longint opening = base + (round + 1) * cycle;
    wait_until(opening - 11_000);
    rx_send(3, gate_frame_in(port, 3, 1, 720, 880));
    rules_queue_at(port, 4, 1200 + 100 * (round % 3), 6, opening + 1300);
    $display("[%0t] %s: round %0d, preemptable and express frames queued for the opening", $time,
             test_name, round);
  end
  wait_until(base + 6 * cycle + 20_000);
  worst = rules_lpi_coverage(port, base + cycle, base + 6 * cycle, runs);
  $display("[%0t] %s: LPI covers at least %0.1f%% of each of %0d silent runs, target 90%%", $time,
           test_name, worst, runs);
  if (runs < 5 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(200_000);
  check_gate_edges(8'h04, base);
endtask

// A swap whose new entry 0 opens class 7 at or a few ns after a cycle start of a one-entry list
// that keeps class 0 open, so the cycle start opens nothing, on a 10G and a 1G port
task automatic test_swap_cycle_start();
  longint cycle = 10_000;
  longint offsets[4] = '{0, 5, 30, 150};
  longint neutral;
  longint first;
  int ports[2] = '{0, 6};
  learn_gate_stations();
  foreach (ports[i]) port_paths(ports[i], 8'h01, 1);
  neutral = ptp_now() + 20_000;
  first = neutral;
  foreach (ports[i]) gate_list(ports[i], neutral, cycle, '{8'h01}, '{0}, '{cycle});
  wait_until(neutral + 1000);
  gate_opening_check = 1;
  foreach (offsets[round]) begin
    longint base = next_start(neutral, cycle, 15_000) + offsets[round];
    foreach (ports[i]) gate_list(ports[i], base, cycle, '{8'h80, 8'h01}, '{0, 0}, '{3000, 7000});
    $display("[%0t] %s: round %0d, base time %0d ns, %0d ns after a cycle start of the open list",
             $time, test_name, round, base, offsets[round]);

    // Class 7 frames wait for the new entry 0
    wait_until(base - 6000);
    foreach (ports[i]) rx_send(2, gate_frame(ports[i], 2, 200, 7));
    wait_until(base + 5000);

    // Back to the open list inside entry 1, where it opens nothing
    neutral = next_start(base, cycle, 12_000) + 5000;
    foreach (ports[i]) gate_list(ports[i], neutral, cycle, '{8'h01}, '{0}, '{cycle});
    wait_until(neutral + 1000);
  end
  drain(100_000);
  check_gate_edges(8'h41, first);
  if (gate_openings_measured < 8)
    fail($sformatf("%0d of 8 openings at a base time measured", gate_openings_measured));
endtask

// A list with open entry 0 armed while a one-entry silent list runs, whose run never ends
// until that swap. lpi_req falls the old list's wake lead before the base time.
task automatic test_arm_endless_run();
  longint wakes[2] = '{2000, 1500};
  longint silent_base;
  longint first;
  int ports[2] = '{1, 5};
  learn_gate_stations();
  min_sleep_write(2000);
  foreach (ports[i]) begin
    port_paths(ports[i], 8'h00, 1);
    phy_wake(ports[i], 1000.0 - 2 * tolerance(ports[i]));
  end
  silent_base = ptp_now() + 20_000;
  first = silent_base;
  foreach (ports[i]) gate_list(ports[i], silent_base, 5000, '{8'h00}, '{0}, '{5000}, 0, wakes[0]);
  foreach (wakes[round]) begin
    longint base;
    wait_until(silent_base + 10_000);
    base = ptp_now() + 20_000;
    foreach (ports[i])
      gate_list(ports[i], base, 8000, '{8'h81, 8'h00}, '{0, 0}, '{4000, 4000}, 0, 1000);
    $display("[%0t] %s: round %0d, base time %0d ns armed in the endless run, old wake lead %0d ns",
             $time, test_name, round, base, wakes[round]);

    // A class 7 frame waits for the base time, and lpi_req falls one old wake lead before it
    wait_until(base - 3000);
    foreach (ports[i]) rx_send((ports[i] + 1) % 8, gate_frame(ports[i], (ports[i] + 1) % 8, 64, 7));
    wait_until(base + 1000);
    foreach (ports[i]) begin
      longint want = base - wakes[round];
      real fall = -1.0;
      foreach (pgt_gate_model_pkg::lpi_seen[ports[i]][k])
      if (pgt_gate_model_pkg::lpi_seen[ports[i]][k].start < real'(want - 3000) &&
          pgt_gate_model_pkg::lpi_seen[ports[i]][k].stop > real'(want - 3000))
        fall = pgt_gate_model_pkg::lpi_seen[ports[i]][k].stop;
      $display("[%0t] %s: round %0d port %0d, lpi_req fell %0.1f ns before the base time, %0d ns expected",
               $time, test_name, round, ports[i], real'(base) - fall, wakes[round]);
      if (fall < 0) fail($sformatf("round %0d port %0d: lpi_req low 3 us before the wake", round,
                                   ports[i]));
      else if (fall - real'(want) > tolerance(ports[i]) ||
               real'(want) - fall > tolerance(ports[i]))
        fail($sformatf("round %0d port %0d: lpi_req fell %0.1f ns from the old wake lead",
                       round, ports[i], fall - real'(want)));
    end

    // The endless silent list again, from the silent entry of the open list
    if (round + 1 < 2) begin
      silent_base = next_start(base, 8000, 10_000) + 4000;
      foreach (ports[i])
        gate_list(ports[i], silent_base, 5000, '{8'h00}, '{0}, '{5000}, 0, wakes[round+1]);
    end
  end
  wait_until(ptp_now() + 10_000);
  drain(100_000);
  check_gate_edges(8'h22, first + 1000);
endtask

// One process per test

initial begin
  wait (test_started);
  if (test_name == "step_second_silent") begin
    test_found = 1;
    test_step_second_silent();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_second_open") begin
    test_found = 1;
    test_step_second_open();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_second_swap") begin
    test_found = 1;
    test_step_second_swap();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "commit_lead_past") begin
    test_found = 1;
    test_commit_lead_past();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "hold_entry_first") begin
    test_found = 1;
    test_hold_entry_first();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "commit_carried_run") begin
    test_found = 1;
    test_commit_carried_run();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_early_commit") begin
    test_found = 1;
    test_step_early_commit();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "long_cycle_entry") begin
    test_found = 1;
    test_long_cycle_entry();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "commit_read_write") begin
    test_found = 1;
    test_commit_read_write();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "stop_in_realign") begin
    test_found = 1;
    test_stop_in_realign();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "preempt_lpi_run") begin
    test_found = 1;
    test_preempt_lpi_run();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_cycle_start") begin
    test_found = 1;
    test_swap_cycle_start();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "arm_endless_run") begin
    test_found = 1;
    test_arm_endless_run();
    test_finished = 1;
  end
end
