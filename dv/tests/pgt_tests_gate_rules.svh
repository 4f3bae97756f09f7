// Top-level tests: rules of the gate scheduler rework

// Class 7 queue fills in PTP time, and client LPI spans in simulation time, which a time step
// does not move
real rules_queued[8][$];
pgt_gate_model_pkg::edge_span_t rules_lpi[8][$];
logic [7:0] rules_queue_q = '0;
logic [7:0] rules_lpi_q = '0;

always @(posedge clk) begin
  logic [7:0] level;
  level = {ge_tx_lpi_req, xg_tx_lpi_req};
  for (int port = 0; port < 8; port++) begin
    if (u_dut.q_nonempty[port*8+7] && !rules_queue_q[port])
      rules_queued[port].push_back(real'(u_tsu.now_ns()) - core_period);
    if (level[port] && !rules_lpi_q[port]) rules_lpi[port].push_back('{$realtime, 1.0e30});
    if (!level[port] && rules_lpi_q[port] && rules_lpi[port].size() != 0)
      rules_lpi[port][rules_lpi[port].size()-1].stop = $realtime;
    rules_queue_q[port] = u_dut.q_nonempty[port*8+7];
  end
  rules_lpi_q = level;
end

// Offset of PTP time over simulation time, from a time on, as time steps leave it
real rules_offset_from[$];
real rules_offset[$];

function automatic void rules_offset_mark();
  rules_offset_from.push_back($realtime);
  rules_offset.push_back(real'(u_tsu.now_ns()) - $realtime);
endfunction

// Simulation time of a PTP time, in the first or the last stretch between steps that holds it
function automatic real rules_sim_at(real ptp, bit last);
  real found = -1.0;
  foreach (rules_offset[i]) begin
    real sim = ptp - rules_offset[i];
    real stop = i + 1 < rules_offset.size() ? rules_offset_from[i+1] : 1.0e30;
    if (sim < rules_offset_from[i] - 2.0 || sim > stop + 2.0) continue;
    found = sim;
    if (!last) break;
  end
  return found;
endfunction

// Time step that the model and the monitors are told about
task automatic rules_step(longint offset);
  longint prior = ptp_now();
  gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0);
  u_tsu.step_by(offset);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
  rules_offset_mark();
  $display("[%0t] %s: time stepped by %0d ns", $time, test_name, offset);
endtask

// Time lpi_req was high at a client within a window of simulation time
function automatic real rules_lpi_within(int port, real from, real to);
  real covered = 0.0;
  foreach (rules_lpi[port][i]) begin
    real start = rules_lpi[port][i].start > from ? rules_lpi[port][i].start : from;
    real stop = rules_lpi[port][i].stop < to ? rules_lpi[port][i].stop : to;
    if (stop > start) covered += stop - start;
  end
  return covered;
endfunction

// LPI coverage in percent of every silent run of the model long enough for LPI, measured in
// simulation time so that a run cut by a step counts as it ran
function automatic real rules_lpi_coverage(int port, longint from, longint to, ref int runs);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  real worst = 100.0;
  runs = 0;
  model.build_range(from, to);
  foreach (model.slots[i]) begin
    pgt_gate_model_pkg::pgt_gate_slot slot = model.slots[i];
    real start;
    real stop;
    real share;
    if (slot.gates != 0 || slot.run_start != slot.start) continue;
    if (slot.run_start < from || slot.run_stop > to) continue;
    if (slot.run_stop - slot.run_start <= slot.wake_lead + slot.min_sleep) continue;
    start = rules_sim_at(real'(slot.run_start), 0);
    stop  = rules_sim_at(real'(slot.run_stop), 1);
    if (start < 0 || stop <= start) continue;
    share = 100.0 * rules_lpi_within(port, start, stop) / (stop - start);
    $display("[%0t] %s: port %0d silent run of %0.1f us from %0d ns, LPI %0.1f%%", $time,
             test_name, port, (stop - start) / 1000.0, slot.run_start, share);
    runs++;
    if (share < worst) worst = share;
  end
  return worst;
endfunction

// Presentation time of the first express frame of a port at or after a PTP time
function automatic real rules_presented(int port, real from);
  foreach (pgt_gate_model_pkg::express_first[port][i])
  if (pgt_gate_model_pkg::express_first[port][i] >= from)
    return pgt_gate_model_pkg::express_first[port][i];
  return -1.0;
endfunction

// Fill time of the class 7 queue of a port at or after a PTP time
function automatic real rules_queued_at(int port, real from);
  foreach (rules_queued[port][i]) if (rules_queued[port][i] >= from) return rules_queued[port][i];
  return -1.0;
endfunction

// A frame of 1G wire time queued at a PTP time: its reception starts that long before
task automatic rules_queue_at(int to_port, int from_port, int length, int pcp, longint at);
  wait_until(at - 8 * length - 150);
  rx_send(from_port, gate_frame(to_port, from_port, length, pcp));
endtask

// Tests

// A 1,518-byte frame queued late in a 15 us window of an idle switch waits for the next window.
// So does one whose window a step enters 12 us in, and one queued after a swap was armed whose
// base time cuts the window.
task automatic test_dr19_sleep_queue();
  longint base;
  longint cycle = 40_000;
  longint window = 15_000;
  longint opening[3];
  longint swap_base;
  real queued;
  real seen;
  int port = 3;
  learn_gate_stations();
  port_paths(port, 8'h00, 1);
  rules_offset_mark();
  base = ptp_now() + 30_000;
  gate_list(port, base, cycle, '{8'h80, 8'h01}, '{0, 0}, '{window, cycle - window});
  gate_opening_check = 1;

  // Queued 10 us into the window
  rules_queue_at(port, 2, 1518, 7, base + 10_000);
  wait_until(base + cycle + 20_000);
  queued = rules_queued_at(port, real'(base));
  seen   = rules_presented(port, real'(base));
  $display("[%0t] %s: frame queued %0.1f ns into the window, presented %0.1f ns after it opened",
           $time, test_name, queued - real'(base), seen - real'(base));
  if (queued < real'(base + 9000) || queued > real'(base + 11_000))
    fail($sformatf("frame queued %0.1f ns into the window, 10 us wanted", queued - real'(base)));
  if (seen < real'(base + cycle) - tolerance(port))
    fail($sformatf("frame presented %0.1f ns into a window of %0d ns", seen - real'(base), window));

  // A step to 12 us into the window, with a frame queued in the closed entry before it
  opening[0] = base + 2 * cycle;
  rules_queue_at(port, 2, 1518, 7, opening[0] - 10_000);
  wait_until(opening[0] - 5000);
  rules_step(17_000);
  wait_until(opening[0] + cycle + 20_000);
  seen = rules_presented(port, real'(opening[0]));
  $display(
      "[%0t] %s: after the step into the window, frame presented %0.1f ns after the next opening",
      $time, test_name, seen - real'(opening[0] + cycle));
  if (seen < real'(opening[0] + cycle) - tolerance(port))
    fail($sformatf(
         "frame presented %0.1f ns into the window that the step entered 12 us in",
         seen - real'(opening[0])
         ));

  // A swap armed 300 ns into the window, with its base time 10 us in and class 7 closed there
  opening[1] = opening[0] + 2 * cycle;
  swap_base  = opening[1] + 10_000;
  rules_queue_at(port, 2, 1518, 7, opening[1] + 2000);
  wait_until(opening[1] + 300);
  gate_list(port, swap_base, cycle, '{8'h01, 8'h80, 8'h01}, '{0, 0, 0}, '{6000, 20_000, 14_000});
  if (ptp_now() > opening[1] + 2000) fail("swap not armed before the frame was queued");
  opening[2] = swap_base + 6000;
  wait_until(opening[2] + 20_000);
  queued = rules_queued_at(port, real'(opening[1]));
  seen   = rules_presented(port, real'(opening[1]));
  $display(
      "[%0t] %s: frame queued %0.1f ns into the window cut at %0d ns, presented %0.1f ns after the new opening",
      $time, test_name, queued - real'(opening[1]), swap_base - opening[1],
      seen - real'(opening[2]));
  if (seen < real'(opening[2]) - tolerance(port))
    fail($sformatf(
         "frame presented %0.1f ns before the opening of the new list", real'(opening[2]) - seen));
  drain(100_000);
  check_gate_edges(8'h08, base);
endtask

// Full-size express frames through a 300 us window: the last one ends within a frame time of
// the close
task automatic test_dr20_long_window();
  longint base;
  longint cycle = 320_000;
  longint window = 300_000;
  real wire_time = pgt_gate_model_pkg::wire_ns(1518, 8.0);
  int port = 5;
  learn_gate_stations();
  port_paths(port, 8'h00, 1);
  base = ptp_now() + 30_000;
  gate_list(port, base, cycle, '{8'h80, 8'h01}, '{0, 0}, '{window, cycle - window});
  gate_stream(port, 4, 1518, 7, base + 2 * cycle - ptp_now());
  wait_until(base + 2 * cycle + 10_000);
  for (int round = 0; round < 2; round++) begin
    longint open_at = base + round * cycle;
    longint close_at = open_at + window;
    real last = -1.0;
    real previous = real'(open_at);
    real widest = 0.0;
    int count = 0;
    foreach (pgt_gate_model_pkg::express_first[port][i]) begin
      real at = pgt_gate_model_pkg::express_first[port][i];
      if (at < real'(open_at) - tolerance(port) || at >= real'(close_at)) continue;
      if (at - previous > widest) widest = at - previous;
      previous = at;
      last = at;
      count++;
    end
    $display(
        "[%0t] %s: window %0d, %0d frames, widest gap %0.1f ns, last ends %0.1f ns before the close",
        $time, test_name, round, count, widest, real'(close_at) - last - wire_time);
    if (count == 0) begin
      fail($sformatf("no frame sent in window %0d", round));
      continue;
    end
    if (widest > 2 * wire_time)
      fail($sformatf("window %0d: %0.1f ns between frame starts", round, widest));
    if (real'(close_at) - (last + wire_time) > wire_time + tolerance(port))
      fail($sformatf(
           "window %0d: last frame ends %0.1f ns before the close",
           round,
           real'(close_at) - (last + wire_time)
           ));
    if (last + wire_time > real'(close_at) + tolerance(port))
      fail($sformatf(
           "window %0d: last frame crosses the close by %0.1f ns",
           round,
           last + wire_time - real'(close_at)
           ));
  end
  drain(400_000);
  check_gate_edges(8'h20, base);
endtask

// An opening of a 10G port after 700 us with its class closed
task automatic test_dr22_long_closed();
  longint base;
  longint cycle = 710_000;
  int port = 0;
  learn_gate_stations();
  port_paths(port, 8'h00, 1);
  base = ptp_now() + 30_000;
  gate_list(port, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{700_000, 10_000});
  gate_opening_check = 1;
  for (int round = 0; round < 2; round++) begin
    wait_until(base + round * cycle + 680_000);
    rx_send(2, gate_frame(port, 2, 64, 7));
  end
  wait_until(base + 2 * cycle + 5000);
  drain(100_000);
  check_gate_edges(8'h01, base);
  if (gate_openings_measured < 2)
    fail($sformatf("%0d of 2 openings after the closed stretch measured", gate_openings_measured));
endtask

// An all-silent list on port 4 and a 70% silent list on port 6 under two steps, each in the
// middle of a silent run of port 6
task automatic test_dr23_all_silent();
  longint base;
  longint cycle = 100_000;
  longint steps[2] = '{-393, 2100};
  real start_sim;
  real covered;
  real worst;
  int runs;
  learn_gate_stations();
  min_sleep_write(10_000);
  port_paths(6, 8'h01, 1);
  phy_wake(4, 5000.0 - 32.0);
  phy_wake(6, 5000.0 - 32.0);
  rules_offset_mark();
  base = ptp_now() + 30_000;
  gate_list(4, base, cycle, '{8'h00, 8'h00, 8'h00}, '{0, 1, 2}, '{30_000, 30_000, 40_000}, 1000,
            5000);
  gate_list(6, base, cycle, '{8'h81, 8'h00}, '{0, 0}, '{30_000, 70_000}, 0, 5000);
  gate_opening_check = 1;
  wait_until(base);
  start_sim = $realtime;
  for (int round = 0; round < 3; round++) begin
    longint cycle_start = base + round * cycle;
    wait_until(cycle_start + 40_000);
    rx_send(7, gate_frame(6, 7, 300, 7));
    rx_send(3, gate_frame(6, 3, 1518, 0));
    if (round < 2) begin
      wait_until(cycle_start + 65_000);
      rules_step(steps[round]);
    end
  end
  wait_until(base + 3 * cycle + 40_000);

  // Port 4 never leaves its silent run
  covered = rules_lpi_within(4, start_sim, start_sim + 3.0 * cycle);
  $display("[%0t] %s: port 4, all silent, LPI covers %0.1f%% of three cycles, target 90%%", $time,
           test_name, 100.0 * covered / (3.0 * cycle));
  if (covered < 0.9 * 3.0 * cycle)
    fail($sformatf("LPI covers %0.1f%% of an all-silent list", 100.0 * covered / (3.0 * cycle)));

  // Port 6 silent 70% of its cycle
  worst = rules_lpi_coverage(6, base, ptp_now() - 20_000, runs);
  $display("[%0t] %s: port 6, LPI covers at least %0.1f%% of each of %0d silent runs, target 90%%",
           $time, test_name, worst, runs);
  if (runs < 3 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(200_000);
  check_gate_edges(8'h50, base);
endtask

// Set-gates entries around one silent entry: hold falls at the run's end, so preemptable frames
// go on after it
task automatic test_dr24_silent_hold();
  longint base;
  longint cycle = 25_000;
  int port = 7;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h01, 8'h81, 8'h00, 8'h01, 8'h03}, '{0, 0, 0, 0, 0},
            '{6000, 4000, 5000, 6000, 4000});
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (port * 8)), 32'd600);
  gate_stream(port, 2, 1518, 0, base + 8 * cycle - ptp_now());
  pgt_model_pkg::egress_log_enable = 1;
  wait_until(base + 8 * cycle);

  // A preemptable frame ends in the open stretch after every silent entry
  for (int round = 1; round < 7; round++) begin
    longint from = base + round * cycle + 15_000;
    int sent = 0;
    foreach (pgt_model_pkg::egress_log[i]) begin
      longint at = longint'(pgt_gate_model_pkg::ptp_at(
          real'(pgt_model_pkg::egress_log[i].time_ns)
      ));
      if (pgt_model_pkg::egress_log[i].port == port && pgt_model_pkg::egress_log[i].path == 1 &&
          at >= from && at < from + 20_000)
        sent++;
    end
    if (sent == 0)
      fail($sformatf("no preemptable frame after the silent entry of cycle %0d", round));
  end
  $display("[%0t] %s: preemptable frames checked after 6 silent entries", $time, test_name);
  drain(200_000);
  check_gate_edges(8'h80, base);
endtask

// Express frames into an idle switch with the gate open, on a 10G and a 1G port
task automatic test_idle_express();
  longint base;
  longint cycle = 80_000;
  int ports[2] = '{0, 3};
  int sources[2] = '{2, 4};
  real worst[2] = '{0.0, 0.0};
  int measured[2] = '{0, 0};
  learn_gate_stations();
  base = ptp_now() + 20_000;
  foreach (ports[i]) begin
    port_paths(ports[i], 8'h00, 1);
    gate_list(ports[i], base, cycle, '{8'hFF, 8'h01}, '{0, 0}, '{60_000, 20_000});
  end
  for (int round = 0; round < 8; round++) begin
    int index = round % 2;
    int port = ports[index];
    longint at = base + (round / 4) * cycle + 5000 + (round % 4) * 12_000 + 97 * round;
    real queued;
    real seen;
    real limit = 40.0 * 5.0 / 3.0 + 3.0 * (port < 2 ? 6.4 : 8.0);
    wait_until(at - 1500);
    rx_send(sources[index], gate_frame(port, sources[index], 64, 7));
    wait_until(at + 4000);
    queued = rules_queued_at(port, real'(at - 1500));
    seen   = rules_presented(port, real'(at - 1500));
    if (queued < 0 || seen < 0) begin
      fail($sformatf(
           "round %0d: express frame for port %0d not queued or not presented", round, port));
      continue;
    end
    measured[index]++;
    $display(
        "[%0t] %s: port %0d, express frame presented %0.1f ns after it was queued, limit %0.1f ns",
        $time, test_name, port, seen - queued, limit);
    if (seen - queued > worst[index]) worst[index] = seen - queued;
    if (seen - queued > limit)
      fail($sformatf(
           "port %0d: express frame presented %0.1f ns after it was queued, limit 40 Tc + 3 Tp = %0.1f ns",
           port,
           seen - queued,
           limit
           ));
  end
  $display("[%0t] %s: worst %0.1f ns at 10G and %0.1f ns at 1G over %0d and %0d frames", $time,
           test_name, worst[0], worst[1], measured[0], measured[1]);
  drain(100_000);
  check_gate_edges(8'h09, base);
endtask

// Silent first and last entries join into one run across the cycle start
task automatic test_wrap_silent_lpi();
  longint base;
  longint cycle = 100_000;
  int port = 2;
  int runs;
  real worst;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  min_sleep_write(10_000);
  phy_wake(port, 5000.0 - 32.0);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h00, 8'h81, 8'h00}, '{0, 0, 0}, '{30_000, 30_000, 40_000}, 0,
            5000);
  gate_opening_check = 1;
  for (int round = 0; round < 4; round++) begin
    wait_until(base + round * cycle + 70_000);
    rx_send(4, gate_frame(port, 4, 100, 7));
    rx_send(3, gate_frame(port, 3, 1200, 0));
  end
  wait_until(base + 4 * cycle + 40_000);
  worst = lpi_coverage(port, base + 50_000, ptp_now(), runs);
  $display("[%0t] %s: LPI covers at least %0.1f%% of each of %0d joined silent runs, target 90%%",
           $time, test_name, worst, runs);
  if (runs < 3 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(200_000);
  check_gate_edges(8'h04, base);
endtask

// A directed gate case read from dv/tests/gate_cases/<test>.txt: one port's list, its path map,
// timed frames and time steps, with hold and LPI edges after the last step judged within G
task automatic test_gate_case();
  string file_name = {"dv/tests/gate_cases/", test_name, ".txt"};
  string line;
  int file;
  int port = -1;
  longint cycle = 0;
  longint advance = 0;
  longint wake = 2000;
  longint sleep_ns = 10_000;
  longint lead = 30_000;
  longint run_ns = 100_000;
  longint base;
  longint last_step = 0;
  bit [7:0] preemptable = 0;
  int preemption = 1;
  bit [7:0] gates[$];
  int ops[$];
  longint intervals[$];
  longint frame_at[$];
  int frame_from[$];
  int frame_length[$];
  int frame_pcp[$];
  longint step_at[$];
  longint step_offset[$];
  file = $fopen(file_name, "r");
  if (file == 0) begin
    fail($sformatf("case file %s missing", file_name));
    return;
  end
  while ($fgets(
      line, file
  ) > 0) begin
    int values[5];
    string key;
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s", key) != 1) continue;
    case (key)
      "port": void'($sscanf(line, "port %d", port));
      "cycle": void'($sscanf(line, "cycle %d", cycle));
      "advance": void'($sscanf(line, "advance %d", advance));
      "wake": void'($sscanf(line, "wake %d", wake));
      "sleep": void'($sscanf(line, "sleep %d", sleep_ns));
      "lead": void'($sscanf(line, "lead %d", lead));
      "run": void'($sscanf(line, "run %d", run_ns));
      "paths": void'($sscanf(line, "paths %h %d", preemptable, preemption));
      "entry": begin
        void'($sscanf(line, "entry %h %d %d", values[0], values[1], values[2]));
        gates.push_back(8'(values[0]));
        ops.push_back(values[1]);
        intervals.push_back(longint'(values[2]));
      end
      "frame": begin
        void'($sscanf(line, "frame %d %d %d %d", values[0], values[1], values[2], values[3]));
        frame_at.push_back(longint'(values[0]));
        frame_from.push_back(values[1]);
        frame_length.push_back(values[2]);
        frame_pcp.push_back(values[3]);
      end
      "step": begin
        void'($sscanf(line, "step %d %d", values[0], values[1]));
        step_at.push_back(longint'(values[0]));
        step_offset.push_back(longint'(values[1]));
      end
      default: fail($sformatf("case file line not understood: %s", line));
    endcase
  end
  $fclose(file);
  if (port < 0 || gates.size() == 0 || cycle == 0) begin
    fail($sformatf("case file %s names no port, entry or cycle", file_name));
    return;
  end
  $display("[%0t] %s: port %0d, %0d entries, cycle %0d ns, %0d frames, %0d steps", $time,
           test_name, port, gates.size(), cycle, frame_at.size(), step_at.size());

  learn_gate_stations();
  min_sleep_write(int'(sleep_ns));
  port_paths(port, preemptable, preemption);
  phy_wake(port, real'(wake) - 2 * tolerance(port));
  rules_offset_mark();
  base = ptp_now() + lead;
  gate_list(port, base, cycle, gates, ops, intervals, advance, wake);

  // Frames and steps in time order, times from the base time before any step
  begin
    int frame = 0;
    int step = 0;
    longint shift = 0;
    while (frame < frame_at.size() || step < step_at.size()) begin
      if (step < step_at.size() && (frame >= frame_at.size() || step_at[step] <= frame_at[frame]))
      begin
        wait_until(base + step_at[step] + shift);
        rules_step(step_offset[step]);
        shift += step_offset[step];
        last_step = ptp_now();
        step++;
      end else begin
        wait_until(base + frame_at[frame] + shift);
        rx_send(frame_from[frame], gate_frame(
                port, frame_from[frame], frame_length[frame], frame_pcp[frame]));
        frame++;
      end
    end
    wait_until(base + run_ns + shift);
  end
  gate_dump(port);
  drain(200_000);
  check_gate_edges(8'(1 << port), last_step != 0 ? last_step + 3000 : base);
endtask

// One process per test

initial begin
  wait (test_started);
  if (test_name == "dr19_sleep_queue") begin
    test_found = 1;
    test_dr19_sleep_queue();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "dr20_long_window") begin
    test_found = 1;
    test_dr20_long_window();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "dr22_long_closed") begin
    test_found = 1;
    test_dr22_long_closed();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "dr23_all_silent") begin
    test_found = 1;
    test_dr23_all_silent();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "dr24_silent_hold") begin
    test_found = 1;
    test_dr24_silent_hold();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "idle_express") begin
    test_found = 1;
    test_idle_express();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "wrap_silent_lpi") begin
    test_found = 1;
    test_wrap_silent_lpi();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_back_lpi") begin
    test_found = 1;
    test_gate_case();
    test_finished = 1;
  end
end

// Print a port's lists as the model holds them, with the model's and the client's hold and LPI
// spans, when the run asks for it with +GATE_DUMP=port
function automatic void gate_dump(int port);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  longint from = ptp_now();
  longint to = ptp_now();
  foreach (model.phases[i]) begin
    pgt_gate_model_pkg::pgt_gate_list list = model.phases[i].list;
    $display("dump port %0d phase %0d: start %0d armed %0d", port, i, model.phases[i].start,
             model.phases[i].armed_at);
    if (list == null) continue;
    $display("dump   base %0d cycle %0d length %0d advance %0d wake %0d sleep %0d", list.base,
             list.cycle, list.length, list.hold_advance, list.wake_lead, list.min_sleep);
    for (int k = 0; k < list.length; k++)
    $display(
        "dump   entry %0d gates %02h op %0d interval %0d",
        k,
        list.gates[k],
        list.op[k],
        list.interval[k]
    );
  end
  foreach (pgt_gate_model_pkg::lpi_seen[port][i]) begin
    $display("dump seen lpi %0.1f to %0.1f", pgt_gate_model_pkg::lpi_seen[port][i].start,
             pgt_gate_model_pkg::lpi_seen[port][i].stop);
    if (longint'(pgt_gate_model_pkg::lpi_seen[port][i].start) < from)
      from = longint'(pgt_gate_model_pkg::lpi_seen[port][i].start);
  end
  foreach (pgt_gate_model_pkg::hold_seen[port][i])
  $display(
      "dump seen hold %0.1f to %0.1f",
      pgt_gate_model_pkg::hold_seen[port][i].start,
      pgt_gate_model_pkg::hold_seen[port][i].stop
  );
  model.build_range(from - 10_000, to);
  foreach (model.lpis[i])
  $display("dump model lpi %0d to %0d", model.lpis[i].start, model.lpis[i].stop);
  foreach (model.holds[i])
  $display("dump model hold %0d to %0d", model.holds[i].start, model.holds[i].stop);

  // Print the path map, the preemption status and every start taken at the port
  begin
    bit [7:0] preemptable = 0;
    bit active = port < PGT_XG_PORTS ? xg_tx_preempt_active[port] :
        ge_tx_preempt_active[port-PGT_XG_PORTS];
    for (int c = 0; c < 8; c++) preemptable[c] = pgt_model_pkg::calls::path_of(port, c) == 1;
    $display("dump preemptable classes %02h, preemption active %0d", preemptable, active);
  end
  foreach (pgt_tb_pkg::offers_taken[i])
    if (edges_offer_port(pgt_tb_pkg::offers_taken[i].where) == port)
      $display("dump start taken at %0.1f class %0d path %0d cycle %0d",
               pgt_gate_model_pkg::ptp_at(pgt_tb_pkg::offers_taken[i].at),
               pgt_tb_pkg::offers_taken[i].klass, pgt_tb_pkg::offers_taken[i].path,
               pgt_tb_pkg::offers_taken[i].cycle);
endfunction

final begin
  int port;
  if ($value$plusargs("GATE_DUMP=%d", port)) gate_dump(port);
end
