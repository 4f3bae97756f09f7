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

// Step the time to an absolute PTP time, with the model and the monitors told
task automatic schedule_step_to(longint at);
  longint prior = ptp_now();
  gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0);
  u_tsu.step_to(at / SCHEDULE_SECOND, at % SCHEDULE_SECOND);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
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
// waiting for it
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
    phy_wake(ports[i], 1000.0 - 2 * tolerance(ports[i]));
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
    phy_wake(ports[i], 1000.0 - 2 * tolerance(ports[i]));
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
