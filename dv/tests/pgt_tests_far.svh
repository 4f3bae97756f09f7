// Top-level tests: gate schedules with long times

localparam longint FAR_CYCLE = 64'h7FFF_FFFF;
localparam longint FAR_UNTIL_TOP = 64'd1 << (PGT_UNTIL_WIDTH - 1);
localparam longint FAR_PAST_CYCLE = 39_997;

// First beat of every frame presented at each client, in PTP time
real far_offers[8][2][$];

for (genvar port = 0; port < 8; port++) begin : g_far_offer
  wire [1:0] valid;
  wire [1:0] ready;
  wire [1:0] last;
  bit [1:0] open_frame = '0;
  bit [1:0] seen = '0;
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
    for (int path = 0; path < 2; path++) begin
      if (valid[path] && !open_frame[path] && !seen[path]) begin
        far_offers[port][path].push_back(pgt_gate_model_pkg::ptp_at($realtime));
        seen[path] = 1;
      end
      if (valid[path] && ready[path]) begin
        open_frame[path] = !last[path];
        if (last[path]) seen[path] = 0;
      end
    end
  end
end

function automatic int far_count(int port, int path, real from, real to);
  int count = 0;
  foreach (far_offers[port][path][i])
    if (far_offers[port][path][i] >= from && far_offers[port][path][i] < to) count++;
  return count;
endfunction

function automatic real far_first(int port, int path, real from);
  foreach (far_offers[port][path][i])
    if (far_offers[port][path][i] >= from) return far_offers[port][path][i];
  return -1.0;
endfunction

// Latest first beat after a step for a frame waiting in an open gate: the port's realignment
// bound, then L_max, with 150 ns for the selection to see the new gates
function automatic real far_due(int port);
  return 100.0 * (port + 1) * 5.0 / 3.0 + pgt_gate_model_pkg::port_model(port).lead_ns + 150.0;
endfunction

function automatic int far_source(int port);
  return port < 2 ? 1 - port : (port < 4 ? 1 : 0);
endfunction

// Queue tagged frames of one class for a port from its source
task automatic far_send(int port, int klass, int length, int count, int fill);
  int source = far_source(port);
  for (int i = 0; i < count; i++)
    rx_send(source, power_frame(power_station(port), power_station(source), length, klass,
                                fill + 16 * i));
endtask

task automatic far_ctrl(int port, output logic [31:0] value);
  reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
endtask

task automatic far_status(int port, output logic [31:0] value);
  reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
endtask

// A first beat within G of a PTP time
function automatic void far_at(int port, real first, longint at, string what);
  real error = first - real'(at);
  if (first < 0) begin
    fail($sformatf("port %0d: %s, no frame presented", port, what));
    return;
  end
  $display("[%0t] %s: port %0d, %s %0.1f ns from %0d ns", $time, test_name, port, what, error,
           at);
  if (error > tolerance(port) || error < -tolerance(port))
    fail($sformatf("port %0d: %s %0.1f ns from its time, limit 2 Tp", port, what, error));
endfunction

// Frames under a list of 2^31 - 1 ns whose class 7 close and hold rise lie 2^30 ns ahead, and
// after steps to where Uc and Uh are saturated, have their top bit and a few us, or lack it.
// Ports 2 and 4 keep both classes open and have no hold.
task automatic test_far_close();
  int ports[4] = '{3, 0, 5, 1};
  int paths[4] = '{0, 0, 1, 1};
  int never_ports[2] = '{2, 4};
  int never_paths[2] = '{0, 1};
  longint open_ge = (64'd1 << 30) + 20_000;
  longint shift_xg = 5600;
  longint advance = 1000;
  longint distances[5] = '{(64'd1 << PGT_UNTIL_WIDTH) + 3000, FAR_UNTIL_TOP + 7000,
                           FAR_UNTIL_TOP - 5000, 30_000, (64'd1 << 29) + 50_000};
  longint base;
  longint never_base;
  longint cycle_start;
  longint from;
  longint landed = 0;
  power_learn();
  foreach (ports[i]) port_paths(ports[i], 8'h01, 0);
  base = ptp_now() + 30_000;
  foreach (ports[i]) begin
    longint open = ports[i] < 2 ? open_ge - shift_xg : open_ge;
    gate_list(ports[i], base, FAR_CYCLE, '{8'h81, 8'h01}, '{2, 1}, '{open, FAR_CYCLE - open},
              advance, 2000);
  end
  cycle_start = base;

  // Start a cycle of the open list 12 us after the last step lands
  never_base = base + open_ge - distances[4] + 12_000;
  foreach (never_ports[i]) begin
    port_paths(never_ports[i], 8'h01, 0);
    gate_list(never_ports[i], never_base, FAR_CYCLE, '{8'h81}, '{0}, '{FAR_CYCLE}, 0, 2000);
  end

  // Send two frames per client right after the swap, with the close 2^30 ns away
  wait_until(base + 1000);
  from = ptp_now();
  foreach (ports[i]) far_send(ports[i], paths[i] ? 0 : 7, 1518, 2, 3 * i);
  wait_until(base + 32_000);
  foreach (ports[i]) begin
    int path = paths[i];
    int count = far_count(ports[i], path, real'(from), real'(ptp_now()));
    $display("[%0t] %s: port %0d, %0d of 2 frames presented in the 31 us after the swap", $time,
             test_name, ports[i], count);
    if (count != 2)
      fail($sformatf("port %0d: %0d of 2 frames presented in the 31 us after the swap", ports[i],
                     count));
  end
  schedule_step_to(cycle_start + open_ge + 50_000);

  foreach (distances[round]) begin
    longint close;
    int count = round == 3 ? 3 : 1;
    bit held = round == 4;

    // Queue the frames in entry 1, where class 7 is closed and hold is high
    if (!held) begin
      core_cycles(820);
      from = ptp_now();
      foreach (ports[i]) far_send(ports[i], paths[i] ? 0 : 7, 1518, count, 7 * round + i);
      while (rx_busy() != 0) wait_ns(200);
      wait_ns(1500);
      foreach (ports[i]) begin
        int path = paths[i];
        if (far_count(ports[i], path, real'(from), real'(ptp_now())) != 0)
          fail($sformatf("round %0d port %0d: frame presented in entry 1", round, ports[i]));
      end
    end

    // Step into the next entry 0, the round's distance before the 1G close
    cycle_start += FAR_CYCLE;
    close = cycle_start + open_ge;
    schedule_step_to(close - distances[round]);
    landed = ptp_now();
    $display("[%0t] %s: round %0d, class 7 closes %0d ns ahead at 1G, %0d ns at 10G, hold %0d ns earlier",
             $time, test_name, round, distances[round], distances[round] - shift_xg, advance);

    // Count what fits before a close 30 us away, else time the waiting frames
    if (round == 3) begin
      wait_until(close + 2000);
      foreach (ports[i]) begin
        int path = paths[i];
        int want = ports[i] < 2 ? 3 : 2;
        int seen = far_count(ports[i], path, real'(landed), real'(close));
        $display("[%0t] %s: port %0d, %0d of 3 frames presented before the close, %0d expected",
                 $time, test_name, ports[i], seen, want);
        if (seen != want)
          fail($sformatf("port %0d: %0d of 3 frames presented before the close, %0d expected",
                         ports[i], seen, want));
      end
      continue;
    end
    if (held) begin
      core_cycles(820);
      from = ptp_now();
      foreach (never_ports[i]) far_send(never_ports[i], never_paths[i] ? 0 : 7, 1518, 1, 40 + i);
    end
    wait_until(landed + 3000);
    foreach (ports[i]) begin
      int path = paths[i];
      real first;
      if (held && ports[i] < 2) continue;
      first = far_first(ports[i], path, real'(landed));
      if (first < 0) begin
        fail($sformatf("round %0d port %0d: waiting frame not presented within 3 us of the step",
                       round, ports[i]));
        continue;
      end
      $display("[%0t] %s: round %0d port %0d, waiting frame presented %0.1f ns after the step, limit %0.1f ns",
               $time, test_name, round, ports[i], first - real'(landed), far_due(ports[i]));
      if (first - real'(landed) > far_due(ports[i]))
        fail($sformatf("round %0d port %0d: waiting frame presented %0.1f ns after the step, limit %0.1f ns",
                       round, ports[i], first - real'(landed), far_due(ports[i])));
    end
    wait_until(landed + 15_000);
    if (round < 4) schedule_step_to(close + 50_000);
  end

  // Check that a class that never closes was not held for the cycle end 12 us after the step
  foreach (never_ports[i]) begin
    real first = far_first(never_ports[i], never_paths[i], real'(from));
    if (first < 0) begin
      fail($sformatf("port %0d: frame of a class that never closes not presented", never_ports[i]));
      continue;
    end
    $display("[%0t] %s: port %0d, frame of a class that never closes presented %0.1f ns after it was queued, %0.1f ns before the cycle end",
             $time, test_name, never_ports[i], first - real'(from), real'(landed + 12_000) - first);
    if (first > real'(landed + 8000))
      fail($sformatf("port %0d: frame of a class that never closes presented %0.1f ns after it was queued",
                     never_ports[i], first - real'(from)));
  end
  drain(100_000);
  check_gate_edges(8'h3F, landed + 3000);
endtask

// Swaps at base times 900 s past and 2^24 to 2^40 ns ahead of the commit write. Port 5 swaps to
// a list that keeps classes 7 and 0 open for 2^23 ns + 2 us, with frames started just before.
task automatic test_far_base();
  int past_ports[2] = '{0, 2};
  int future_ports[4] = '{4, 6, 1, 7};
  int exponents[4] = '{PGT_UNTIL_WIDTH, 31, 33, 40};
  longint future_base[4];
  longint written[4];
  logic bank[8];
  longint base;
  longint target;
  longint past_base;
  longint queued;
  longint landed = 0;
  power_learn();
  foreach (past_ports[i]) port_paths(past_ports[i], 8'h01, 1);
  foreach (future_ports[i]) port_paths(future_ports[i], 8'h01, 1);
  port_paths(5, 8'h01, 0);

  // Close class 7 on all six ports, and open it with class 0 on port 5
  base = ptp_now() + 20_000;
  foreach (past_ports[i]) gate_list(past_ports[i], base, 10_000, '{8'h01}, '{0}, '{10_000});
  foreach (future_ports[i]) gate_list(future_ports[i], base, 10_000, '{8'h01}, '{0}, '{10_000});
  gate_list(5, base, 10_000, '{8'h81}, '{0}, '{10_000});
  wait_until(base + 1000);
  queued = ptp_now();
  foreach (future_ports[i]) far_send(future_ports[i], 7, 64, 1, i);

  // Commit a base time 22,500,000 cycles before the swap wanted 40 us from now
  target = ptp_now() + 40_000;
  past_base = target - 64'd22_500_000 * FAR_PAST_CYCLE;
  foreach (past_ports[i]) begin
    logic [31:0] value;
    gate_list(past_ports[i], past_base, FAR_PAST_CYCLE, '{8'h81, 8'h01}, '{0, 0},
              '{8000, FAR_PAST_CYCLE - 8000});
    if (pgt_gate_model_pkg::port_model(past_ports[i]).armed_base() != target)
      fail($sformatf("port %0d: the model swaps at %0d ns, not at %0d ns", past_ports[i],
                     pgt_gate_model_pkg::port_model(past_ports[i]).armed_base(), target));
    far_ctrl(past_ports[i], value);
    if (!value[2]) fail($sformatf("port %0d: swap not armed for a base time 900 s past",
                                  past_ports[i]));
  end
  $display("[%0t] %s: base time %0d.%09d s moved on by whole cycles to %0d ns from now", $time,
           test_name, past_base / SCHEDULE_SECOND, past_base % SCHEDULE_SECOND,
           target - ptp_now());
  foreach (past_ports[i]) far_send(past_ports[i], 7, 64, 1, 4 + i);

  // Arm port 5's swap for the same time, and start two long frames 7.5 us before it
  gate_list(5, target, FAR_CYCLE, '{8'h81, 8'h01}, '{2, 1},
            '{FAR_UNTIL_TOP + 2000, FAR_CYCLE - FAR_UNTIL_TOP - 2000}, 1000);
  fork
    begin
      wait_until(target - 7500);
      far_send(5, 7, 1518, 1, 60);
      far_send(5, 0, 1518, 1, 61);
    end
  join_none
  begin
    longint low;
    longint high;
    bank_flip(2, target + 5000, low, high);
    $display("[%0t] %s: port 2 bank flip %0d to %0d ns from the wanted swap", $time, test_name,
             low - target, high - target);
    if (low < 0) fail("port 2: no swap after a base time 900 s past");
    else if (high < target - 16 || low > target + 16)
      fail($sformatf("port 2: swap %0d to %0d ns from the first cycle start after the lead",
                     low - target, high - target));
  end
  wait_until(target + 3000);
  foreach (past_ports[i])
    far_at(past_ports[i], far_first(past_ports[i], 0, real'(target - 1000)), target,
           "class 7 frame at the swap from a base time 900 s past");
  for (int path = 0; path < 2; path++) begin
    real first = far_first(5, path, real'(target - 7500));
    $display("[%0t] %s: port 5, %s frame presented %0.1f ns before the swap, its close and hold 2^23 ns after it",
             $time, test_name, path ? "preemptable" : "express", real'(target) - first);
    if (first < 0 || first > real'(target - 2000))
      fail($sformatf("port 5: %s frame not presented 2 us before the swap",
                     path ? "preemptable" : "express"));
  end

  // Commit the far base times, each 2^n ns and 30 us after its write
  foreach (future_ports[i]) begin
    logic [31:0] value;
    far_status(future_ports[i], value);
    bank[future_ports[i]] = value[8];
    future_base[i] = ptp_now() + (64'd1 << exponents[i]) + 30_000;
    gate_list(future_ports[i], future_base[i], 40_000, '{8'h81, 8'h01}, '{0, 0},
              '{10_000, 30_000});
    written[i] = ptp_now();
    $display("[%0t] %s: port %0d, base time 2^%0d + %0d ns after the commit write", $time,
             test_name, future_ports[i], exponents[i],
             future_base[i] - written[i] - (64'd1 << exponents[i]));
  end

  // Check that nothing swaps in the 45 us after the last commit
  wait_until(written[3] + 45_000);
  foreach (future_ports[i]) begin
    logic [31:0] value;
    far_ctrl(future_ports[i], value);
    if (!value[2]) fail($sformatf("port %0d: swap no longer armed 45 us after its commit",
                                  future_ports[i]));
    far_status(future_ports[i], value);
    if (value[8] != bank[future_ports[i]])
      fail($sformatf("port %0d: operating bank flipped 45 us after the commit", future_ports[i]));
    if (far_count(future_ports[i], 0, real'(queued), real'(ptp_now())) != 0)
      fail($sformatf("port %0d: class 7 frame presented before the base time", future_ports[i]));
  end

  // Step near each far base time, landing ports 0 and 2 in their closed entry
  foreach (future_ports[k]) begin
    int port = future_ports[k];
    longint opening;
    longint low;
    longint high;
    target = future_base[k] - 15_000;
    while ((target - past_base) % FAR_PAST_CYCLE < 9000 ||
           (target - past_base) % FAR_PAST_CYCLE > FAR_PAST_CYCLE - 6000)
      target -= 500;
    opening = target + FAR_PAST_CYCLE - (target - past_base) % FAR_PAST_CYCLE;
    schedule_step_to(target);
    landed = ptp_now();
    core_cycles(820);
    foreach (past_ports[i]) far_send(past_ports[i], 7, 64, 1, 8 * k + i);
    for (int j = k + 1; j < 4; j++) begin
      logic [31:0] value;
      far_ctrl(future_ports[j], value);
      if (!value[2])
        fail($sformatf("port %0d: swap no longer armed after a step %0d ns short of port %0d's base time",
                       future_ports[j], future_base[k] - landed, port));
    end
    bank_flip(port, future_base[k] + 5000, low, high);
    $display("[%0t] %s: port %0d bank flip %0d to %0d ns from its base time 2^%0d ns ahead of its commit",
             $time, test_name, port, low - future_base[k], high - future_base[k], exponents[k]);
    if (low < 0) fail($sformatf("port %0d: no swap at its base time", port));
    else if (high < future_base[k] - 16 || low > future_base[k] + 16)
      fail($sformatf("port %0d: swap %0d to %0d ns from its base time", port,
                     low - future_base[k], high - future_base[k]));
    wait_until((opening > future_base[k] ? opening : future_base[k]) + 3000);
    far_at(port, far_first(port, 0, real'(landed)), future_base[k],
           $sformatf("class 7 frame at a base time 2^%0d ns ahead", exponents[k]));
    foreach (past_ports[i])
      far_at(past_ports[i], far_first(past_ports[i], 0, real'(landed)), opening,
             "class 7 frame at the first opening after the step");
  end
  drain(100_000);
  check_gate_edges(8'hF7, landed + 3000);
endtask

// Ports asleep whose only next event is an armed swap, committed before or during the sleep.
// Port 7 swaps, asleep, to a list whose entry 0 is silent for 2^23 ns + 30 us.
task automatic test_far_lpi_commit();
  int ports[5] = '{0, 3, 4, 6, 7};
  int far_ports[3] = '{7, 4, 0};
  longint wake = 2000;
  longint base;
  longint run;
  longint swap[8];
  longint opens[8];
  longint queued;
  longint landed = 0;
  logic [31:0] value;
  power_learn();
  min_sleep_write(5000);
  foreach (ports[i]) begin
    port_paths(ports[i], 8'h01, 1);
    phy_wake(ports[i], real'(wake) - 2 * tolerance(ports[i]));
  end
  base = ptp_now() + 20_000;
  run = base + 20_000;
  foreach (ports[i]) begin
    if (ports[i] == 4 || ports[i] == 7)
      gate_list(ports[i], base, 5000, '{8'h00}, '{0}, '{5000}, 0, wake);
    else gate_list(ports[i], base, FAR_CYCLE, '{8'h80, 8'h00}, '{0, 0},
                   '{20_000, FAR_CYCLE - 20_000}, 0, wake);
  end

  // Commit on ports 0, 3 and 4 in entry 0, where port 4 already sleeps
  wait_until(base + 2000);
  foreach (ports[i]) begin
    int port = ports[i];
    if (port == 6 || port == 7) continue;
    far_status(port, value);
    $display("[%0t] %s: port %0d, STATUS reads %h before its commit", $time, test_name, port,
             value);
    if (value[9] != (port == 4))
      fail($sformatf("port %0d: LPI requested %0d at the commit write", port, value[9]));
    swap[port] = port == 3 ? run + 30_000 :
        ptp_now() + (64'd1 << (port == 4 ? PGT_UNTIL_WIDTH : 30)) + (port == 4 ? 50_000 : 60_000);
    opens[port] = swap[port];
    gate_list(port, swap[port], FAR_CYCLE, '{8'h80, 8'h01}, '{0, 0}, '{10_000, FAR_CYCLE - 10_000},
              0, wake);
  end

  // Queue class 7 frames in the silent run, then commit on ports 6 and 7 while they sleep
  wait_until(run + 3000);
  queued = ptp_now();
  foreach (ports[i]) far_send(ports[i], 7, 64, 1, i);
  wait_until(run + 5000);
  for (int port = 6; port < 8; port++) begin
    far_status(port, value);
    if (!value[9]) fail($sformatf("port %0d: LPI not requested 5 us into the silent run", port));
  end
  swap[6] = run + 35_000;
  opens[6] = swap[6];
  gate_list(6, swap[6], FAR_CYCLE, '{8'h80, 8'h01}, '{0, 0}, '{10_000, FAR_CYCLE - 10_000}, 0,
            wake);
  swap[7] = run + 20_000;
  opens[7] = swap[7] + FAR_UNTIL_TOP + 30_000;
  gate_list(7, swap[7], FAR_CYCLE, '{8'h00, 8'h80, 8'h01}, '{0, 0, 0},
            '{FAR_UNTIL_TOP + 30_000, 10_000, FAR_CYCLE - FAR_UNTIL_TOP - 40_000}, 0, wake);

  // Check that ports 3 and 6 woke for their swaps and that the others sleep on
  wait_until(run + 60_000);
  foreach (ports[i]) begin
    int port = ports[i];
    real rise = -1.0;
    real fall = -1.0;
    foreach (pgt_gate_model_pkg::lpi_seen[port][k])
      if (pgt_gate_model_pkg::lpi_seen[port][k].start < real'(opens[port] - wake - 3000) &&
          pgt_gate_model_pkg::lpi_seen[port][k].stop > real'(opens[port] - wake - 3000)) begin
        rise = pgt_gate_model_pkg::lpi_seen[port][k].start;
        fall = pgt_gate_model_pkg::lpi_seen[port][k].stop;
      end
    if (port == 0 || port == 4 || port == 7) begin
      far_ctrl(port, value);
      if (value[2] != (port != 7))
        fail($sformatf("port %0d: CTRL reads %h 60 us into the silent run", port, value));
      far_status(port, value);
      if (!value[9] || fall < 1.0e29)
        fail($sformatf("port %0d: awake 60 us into the silent run, class 7 opening %0d ns later",
                       port, opens[port] - ptp_now()));
      if (far_count(port, 0, real'(queued), real'(ptp_now())) != 0)
        fail($sformatf("port %0d: class 7 frame presented before its opening", port));
      if (port == 0 && (rise - real'(run) > tolerance(port) || real'(run) - rise > tolerance(port)))
        fail($sformatf("port 0: lpi_req rose %0.1f ns from the silent run", rise - real'(run)));
      continue;
    end
    $display("[%0t] %s: port %0d, lpi_req from %0.1f to %0.1f ns around the swap at %0d ns", $time,
             test_name, port, rise - real'(run), fall - real'(swap[port]), swap[port] - run);
    if (port == 3 && (rise - real'(run) > tolerance(port) || real'(run) - rise > tolerance(port)))
      fail($sformatf("port 3: lpi_req rose %0.1f ns from the silent run", rise - real'(run)));
    if (fall - real'(swap[port] - wake) > tolerance(port) ||
        real'(swap[port] - wake) - fall > tolerance(port))
      fail($sformatf("port %0d: lpi_req fell %0.1f ns from the wake lead before the swap", port,
                     fall - real'(swap[port] - wake)));
    far_at(port, far_first(port, 0, real'(run)), swap[port], "class 7 frame at the swap");
  end

  // Step to 25 us before each far opening in turn
  foreach (far_ports[i]) begin
    int port = far_ports[i];
    real fall = -1.0;
    schedule_step_to(opens[port] - 25_000);
    landed = ptp_now();
    core_cycles(820);
    for (int j = i + 1; j < 3; j++) begin
      far_ctrl(far_ports[j], value);
      if (!value[2])
        fail($sformatf("port %0d: swap no longer armed after the step for port %0d", far_ports[j],
                       port));
    end
    wait_until(opens[port] + 3000);
    foreach (pgt_gate_model_pkg::lpi_seen[port][k])
      if (pgt_gate_model_pkg::lpi_seen[port][k].start < real'(opens[port] - wake - 3000) &&
          pgt_gate_model_pkg::lpi_seen[port][k].stop > real'(opens[port] - wake - 3000))
        fall = pgt_gate_model_pkg::lpi_seen[port][k].stop;
    $display("[%0t] %s: port %0d, lpi_req fell %0.1f ns before class 7 opens, %0d ns expected",
             $time, test_name, port, real'(opens[port]) - fall, wake);
    if (fall < 0) fail($sformatf("port %0d: lpi_req low 3 us before the wake", port));
    else if (fall - real'(opens[port] - wake) > tolerance(port) ||
             real'(opens[port] - wake) - fall > tolerance(port))
      fail($sformatf("port %0d: lpi_req fell %0.1f ns from the wake lead before the opening",
                     port, fall - real'(opens[port] - wake)));
    far_at(port, far_first(port, 0, real'(landed)), opens[port], "class 7 frame at the far opening");
  end
  drain(100_000);
  check_gate_edges(8'hD9, landed + 3000);
endtask

// One process per test

initial begin
  wait (test_started);
  if (test_name == "far_close") begin
    test_found = 1;
    test_far_close();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "far_base") begin
    test_found = 1;
    test_far_base();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "far_lpi_commit") begin
    test_found = 1;
    test_far_lpi_commit();
    test_finished = 1;
  end
end
