// Top-level tests: gates, hold, preemption and low-power idle

longint gate_window_start = 0;
real express_latency_limit = 0.0;
bit gate_opening_check = 0;
int gate_openings_measured = 0;
bit latency_feed = 0;

// Keep the monitor's map from simulation time to PTP time current
always @(posedge clk) pgt_gate_model_pkg::ptp_offset_ns = real'(u_tsu.now_ns()) - $realtime;

initial pgt_gate_model_pkg::reset();

function automatic longint ptp_now();
  return longint'(u_tsu.now_ns());
endfunction

// Gate register access mirrored into the schedule model
task automatic gate_write(int port, logic [15:0] offset, logic [31:0] value);
  logic [15:0] address = PGT_REG_GATE + 16'(port) * PGT_REG_GATE_STRIDE + offset;
  reg_write(address, value);
  pgt_gate_model_pkg::reg_write(address, value, ptp_now());
endtask

task automatic min_sleep_write(int value);
  reg_write(PGT_REG_MIN_SLEEP, 32'(value));
  pgt_gate_model_pkg::reg_write(PGT_REG_MIN_SLEEP, 32'(value), ptp_now());
endtask

// Write the admin list and its timing, all but the base time
task automatic gate_entries(int port, longint cycle, input bit [7:0] gates[$], input int ops[$],
                            input longint intervals[$], longint hold_advance, longint wake_lead);
  gate_write(port, PGT_REG_GATE_BASE_SEC_HI, 32'd0);
  gate_write(port, PGT_REG_GATE_CYCLE, 32'(cycle));
  gate_write(port, PGT_REG_GATE_LENGTH, 32'(gates.size()));
  gate_write(port, PGT_REG_GATE_HOLD_ADVANCE, 32'(hold_advance));
  gate_write(port, PGT_REG_GATE_WAKE_LEAD, 32'(wake_lead));
  gate_write(port, PGT_REG_GATE_INDEX, 32'd0);
  foreach (gates[k]) begin
    gate_write(port, PGT_REG_GATE_ENTRY, {22'd0, 2'(ops[k]), gates[k]});
    gate_write(port, PGT_REG_GATE_INTERVAL, 32'(intervals[k]));
  end
endtask

// Wait for the annotation pass of a commit
task automatic commit_wait(int port, longint base);
  logic [31:0] value;
  for (int i = 0; i < 1000; i++) begin
    reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
    if (!value[1]) break;
  end
  if (value[1]) fail($sformatf("port %0d commit still pending after 1,000 reads", port));
  if (!value[2] && base > ptp_now())
    fail($sformatf("port %0d swap not armed after its commit", port));
endtask

// Write a list and commit it; the admin list must be written whole before every commit
task automatic gate_list(int port, longint base, longint cycle, input bit [7:0] gates[$],
                         input int ops[$], input longint intervals[$], longint hold_advance = 0,
                         longint wake_lead = 2000, bit wait_commit = 1);
  gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base % 1_000_000_000));
  gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base / 1_000_000_000));
  gate_entries(port, cycle, gates, ops, intervals, hold_advance, wake_lead);
  gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
  if (wait_commit) commit_wait(port, base);
endtask

// Commit a written list with its base time a chosen lead after the commit write. Returns the
// base time and the time at which the commit write completed.
task automatic commit_with_lead(int port, longint lead, output longint base,
                                output longint commit_at);
  longint started = ptp_now();
  longint write_ns;
  gate_write(port, PGT_REG_GATE_BASE_SEC_HI, 32'd0);
  write_ns = ptp_now() - started;
  base = ptp_now() + 3 * write_ns + lead;
  gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base % 1_000_000_000));
  gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base / 1_000_000_000));
  gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
  commit_at = ptp_now();
endtask

// Poll the operating bank of a port until it flips. The flip lies between the start of the
// read before the one that saw it and the end of that read; -1 when none came by the deadline.
task automatic bank_flip(int port, longint deadline, output longint low, output longint high);
  logic [31:0] value;
  logic bank;
  longint previous;
  reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
  bank = value[8];
  low = -1;
  high = -1;
  previous = ptp_now();
  while (ptp_now() < deadline) begin
    longint started = ptp_now();
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    if (value[8] != bank) begin
      low = previous;
      high = ptp_now();
      return;
    end
    previous = started;
  end
endtask

// Forget the model's timeline after a step and leave frames around it unjudged
function automatic void gate_stepped(real realign_ns);
  pgt_gate_model_pkg::exempt(real'($realtime) + realign_ns + 500.0 + 411.0);
  foreach (pgt_gate_model_pkg::ports[p]) pgt_gate_model_pkg::ports[p].window_stop = -1;
endfunction

// Frames built by gen_frames.py: phase 0 teaches the stations, phase 1 is a pool keyed by
// source, destination and PCP, and phase 2 is the random traffic in file order
int gate_pool[string][$];
int gate_turn[string];

function automatic string gate_key(int from_port, int to_port, int pcp);
  return $sformatf("%0d/%0d/%0d", from_port, to_port, pcp);
endfunction

task automatic load_gate_frames();
  load_case("gate");
  gate_pool.delete();
  gate_turn.delete();
  foreach (case_frames[i]) begin
    pgt_frame frame = case_frames[i];
    if (frame.phase != 1 || frame.data.size() < 16) continue;
    gate_pool[gate_key(frame.port, frame.data[4], frame.data[14][7:5])].push_back(i);
  end
  $display("[%0t] %s: %0d frame keys in the gate pool", $time, test_name, gate_pool.num());
endtask

// A frame list that lacks a frame the test needs stops the test
function automatic void gate_pool_missing(string what);
  $display("FAIL %s: no frame %s in the gate list of gen_frames.py", test_name, what);
  $finish;
endfunction

// Next pool frame of one key with a length in a range, taking the lengths in turn
function automatic pgt_frame gate_frame_in(int to_port, int from_port, int pcp, int low, int high);
  string key = gate_key(from_port, to_port, pcp);
  int fits[$];
  int turn;
  if (!gate_pool.exists(key)) gate_pool_missing(key);
  foreach (gate_pool[key][i]) begin
    int length = case_frames[gate_pool[key][i]].data.size();
    if (length >= low && length <= high) fits.push_back(gate_pool[key][i]);
  end
  if (fits.size() == 0) gate_pool_missing($sformatf("%s of %0d to %0d bytes", key, low, high));
  turn = gate_turn.exists(key) ? gate_turn[key] : 0;
  gate_turn[key] = turn + 1;
  if (low != high) return case_frames[fits[$urandom_range(0, fits.size() - 1)]].copy();
  return case_frames[fits[turn % fits.size()]].copy();
endfunction

function automatic pgt_frame gate_frame(int to_port, int from_port, int length, int pcp);
  return gate_frame_in(to_port, from_port, pcp, length, length);
endfunction

// Teach the address table every station behind its port
task automatic learn_gate_stations();
  load_gate_frames();
  run_phase(0);
  gate_window_start = ptp_now();
endtask

// Send frames of one class at line rate from a source port for a time. Each frame is queued
// only when the sender is idle, so another frame queued on that port waits behind one at most.
task automatic gate_stream(int to_port, int from_port, int length, int pcp, longint until_ns);
  longint stop = longint'($time) + until_ns;
  fork
    begin
      while (longint'($time) < stop) begin
        if (rx_pending(from_port) == 0) rx_send(from_port, gate_frame(to_port, from_port, length,
                                                                      pcp));
        wait_ns(20);
      end
    end
  join_none
endtask

function automatic void phy_wake(int port, real ns);
  case (port)
    0: g_xg[0].u_tx.wake_ns = ns;
    1: g_xg[1].u_tx.wake_ns = ns;
    2: g_ge[0].u_tx.wake_ns = ns;
    3: g_ge[1].u_tx.wake_ns = ns;
    4: g_ge[2].u_tx.wake_ns = ns;
    5: g_ge[3].u_tx.wake_ns = ns;
    6: g_ge[4].u_tx.wake_ns = ns;
    default: g_ge[5].u_tx.wake_ns = ns;
  endcase
endfunction

task automatic port_paths(int port, bit [7:0] preemptable, bit preemption);
  reg_write(PGT_REG_PORT_CFG + 16'(4 * port), 32'h0100_0001 | (32'(preemptable) << 16));
  tx_preempt(port, preemption);
endtask

// Wait until a PTP time
task automatic wait_until(longint at);
  while (ptp_now() < at) @(posedge clk);
endtask

// A cycle start of a port's list at least lead ns ahead
function automatic longint next_start(longint base, longint cycle, longint lead);
  longint at = ptp_now() + lead;
  if (at <= base) return base;
  return base + ((at - base + cycle - 1) / cycle) * cycle;
endfunction

function automatic real tolerance(int port);
  return port < 2 ? 12.8 : 16.0;
endfunction

// Client edges of hold or LPI against the model's spans, worst error in ns
function automatic real edge_error(int port, bit which, longint from, longint to,
                                   ref int missing);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  pgt_gate_model_pkg::span_t spans[$];
  pgt_gate_model_pkg::edge_span_t seen[$];
  real worst = 0.0;
  model.build_range(from, to);
  spans = which ? model.lpis : model.holds;
  seen = which ? pgt_gate_model_pkg::lpi_seen[port] : pgt_gate_model_pkg::hold_seen[port];
  foreach (spans[i]) begin
    real best_start = 1.0e30;
    real best_stop = 1.0e30;
    bit check_start = spans[i].start > from && spans[i].start < to;
    bit check_stop = spans[i].stop > from && spans[i].stop < to;
    if (!check_start && !check_stop) continue;
    foreach (seen[j]) begin
      real start_error = seen[j].start - real'(spans[i].start);
      real stop_error = seen[j].stop - real'(spans[i].stop);
      if (start_error < 0) start_error = -start_error;
      if (stop_error < 0) stop_error = -stop_error;
      if (start_error < best_start) best_start = start_error;
      if (stop_error < best_stop) best_stop = stop_error;
    end
    if ((check_start && best_start > 1.0e6) || (check_stop && best_stop > 1.0e6)) begin
      missing++;
      continue;
    end
    if (check_start && best_start > worst) worst = best_start;
    if (check_stop && best_stop > worst) worst = best_stop;
  end
  return worst;
endfunction

// Every opening with a waiting express frame, and every hold and LPI edge, within G
task automatic check_gate_edges(bit [7:0] ports, longint from = 0);
  real worst_open = 0.0;
  real worst_port_open[8] = '{default: 0.0};
  real worst_port_excess[8] = '{default: 0.0};
  real worst_latency = 0.0;
  real worst_hold = 0.0;
  real worst_lpi = 0.0;
  int openings = 0;
  int missing = 0;
  longint to = ptp_now() - 2000;
  longint seen_opening[string];
  if (from == 0) from = gate_window_start;
  foreach (pgt_gate_model_pkg::express_starts[i]) begin
    pgt_gate_model_pkg::express_start_t start = pgt_gate_model_pkg::express_starts[i];
    string key = $sformatf("%0d/%0d", start.port, start.opening);
    real offset = start.offered - real'(start.opening);
    if (!ports[start.port] || start.opening == pgt_gate_model_pkg::NEVER) continue;
    if (start.opening < from || seen_opening.exists(key)) continue;
    seen_opening[key] = 1;
    if (offset > 2000.0) continue;
    openings++;

    // Another opening less than L_max before this one lets the frame start up to L_max less
    // the gap late, but never early
    begin
      pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(start.port);
      longint gap = model.opening_gap(start.opening);
      real allowed = tolerance(start.port);
      real excess;
      if (offset >= 0 && gap != pgt_gate_model_pkg::NEVER && model.lead_ns - real'(gap) > allowed)
        allowed = model.lead_ns - real'(gap);
      excess = (offset < 0 ? -offset : offset) - allowed;
      if (offset > tolerance(start.port) || offset < -tolerance(start.port))
        $display("[%0t] %s: port %0d class %0d opening at %0d ns, express frame offered %0.1f ns after it, %0.1f ns allowed",
                 $time, test_name, start.port, start.klass, start.opening, offset, allowed);
      if (excess > worst_port_excess[start.port]) worst_port_excess[start.port] = excess;
    end
    if (offset < 0) offset = -offset;
    if (offset > worst_open) worst_open = offset;
    if (offset > worst_port_open[start.port]) worst_port_open[start.port] = offset;
    if (start.offered - real'(start.opening) > worst_latency)
      worst_latency = start.offered - real'(start.opening);
  end
  for (int port = 0; port < 8; port++) begin
    real error;
    if (!ports[port]) continue;
    error = edge_error(port, 0, from, to, missing);
    if (error > tolerance(port)) fail($sformatf("port %0d hold edge %0.1f ns from the model", port, error));
    if (error > worst_hold) worst_hold = error;
    error = edge_error(port, 1, from, to, missing);
    if (error > tolerance(port)) fail($sformatf("port %0d LPI edge %0.1f ns from the model", port, error));
    if (error > worst_lpi) worst_lpi = error;
  end
  gate_openings_measured = openings;
  if (missing != 0) fail($sformatf("%0d hold or LPI spans of the model never seen at the clients", missing));
  $display("[%0t] %s: gate edges at the clients: %0d openings worst %0.1f ns, hold worst %0.1f ns, LPI worst %0.1f ns, limit 2 Tp",
           $time, test_name, openings, worst_open, worst_hold, worst_lpi);
  if (gate_opening_check) begin
    if (openings == 0) fail("no express frame waited for an opening");
    for (int port = 0; port < 8; port++)
      if (worst_port_excess[port] > 0.0)
        fail($sformatf("port %0d express start %0.1f ns from its opening, %0.1f ns beyond its limit",
                       port, worst_port_open[port], worst_port_excess[port]));
  end
  if (express_latency_limit > 0.0) begin
    $display("[%0t] %s: express latency worst %0.1f ns over %0d openings, target 40 Tc + 3 Tp = %0.1f ns",
             $time, test_name, worst_latency, openings, express_latency_limit);
    if (worst_latency > express_latency_limit)
      fail($sformatf("express latency %0.1f ns above %0.1f ns", worst_latency,
                     express_latency_limit));
  end
  $display("[%0t] %s: %0d wire intervals checked against the schedule, %0d violations, closest express end %0.1f ns before its close",
           $time, test_name, pgt_gate_model_pkg::wire_checks, client_errors(),
           pgt_gate_model_pkg::worst_close_margin);
  if (pgt_gate_model_pkg::wire_checks == 0) fail("no frame was checked against the schedule");
endtask

// LPI coverage of every long silent run of a port, in percent, worst run
function automatic real lpi_coverage(int port, longint from, longint to, ref int runs);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  real worst = 100.0;
  runs = 0;
  model.build_range(from, to);
  foreach (model.slots[i]) begin
    pgt_gate_model_pkg::pgt_gate_slot slot = model.slots[i];
    real covered = 0.0;
    real length;
    if (slot.gates != 0 || slot.run_start != slot.start) continue;
    if (slot.run_start < from || slot.run_stop > to) continue;
    length = real'(slot.run_stop - slot.run_start);
    if (length <= real'(slot.wake_lead + slot.min_sleep)) continue;
    foreach (pgt_gate_model_pkg::lpi_seen[port][j]) begin
      real start = pgt_gate_model_pkg::lpi_seen[port][j].start;
      real stop = pgt_gate_model_pkg::lpi_seen[port][j].stop;
      if (start < real'(slot.run_start)) start = real'(slot.run_start);
      if (stop > real'(slot.run_stop)) stop = real'(slot.run_stop);
      if (stop > start) covered += stop - start;
    end
    runs++;
    if (100.0 * covered / length < worst) worst = 100.0 * covered / length;
  end
  return worst;
endfunction

// Frames of a test sent within a window after their arrival
function automatic int frames_sent_between(int port, int path, longint from_sim, longint to_sim);
  int count = 0;
  foreach (pgt_model_pkg::egress_log[i])
    if (pgt_model_pkg::egress_log[i].port == port && pgt_model_pkg::egress_log[i].path == path &&
        pgt_model_pkg::egress_log[i].time_ns >= from_sim &&
        pgt_model_pkg::egress_log[i].time_ns < to_sim)
      count++;
  return count;
endfunction

// Tests

// All eight gates open at once with an express frame at every head
task automatic test_gate_all_open();
  longint base;
  longint cycle = 30_000;
  learn_gate_stations();
  for (int port = 0; port < 8; port++) port_paths(port, 8'h01, 1);
  base = ptp_now() + 30_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{20_000, 10_000});
  wait_until(base);

  // Keep the preemptable path busy and queue express frames in the closed half
  for (int port = 0; port < 8; port++) begin
    int source = port < 2 ? 1 - port : (port - 1) % 6 + 2;
    gate_stream(port, source, 1518, 0, 6 * cycle);
  end
  gate_opening_check = 1;
  for (int round = 0; round < 5; round++) begin
    wait_until(base + round * cycle + 500);
    for (int port = 0; port < 8; port++) begin
      int source = port < 2 ? 1 - port : (port - 1) % 6 + 2;
      rx_send(source, gate_frame(port, source, port < 2 ? 400 : 200, 7));
    end
  end
  wait_until(base + 6 * cycle);
  drain(200_000);
  check_gate_edges(8'hFF, base);
endtask

// Hold raised 2 us before a short express window on a saturated 1G port
task automatic test_guard_paused();
  longint base;
  longint cycle = 24_000;
  int port = 3;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  base = ptp_now() + 30_000;
  gate_list(port, base, cycle, '{8'h01, 8'h80}, '{2, 1}, '{22_000, 2000}, 2000);
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (port * 8)), 32'd600);
  gate_stream(port, 2, 1518, 0, 4 * cycle);
  pgt_model_pkg::egress_log_enable = 1;
  for (int round = 0; round < 6; round++) begin
    wait_until(base + round * cycle + 8000);
    rx_send(4, gate_frame(port, 4, 64, 7));
  end
  wait_until(base + 6 * cycle + 2000);

  // Every express frame went out in the window after its arrival
  if (frames_sent_between(port, 0, 0, longint'($time)) != 6)
    fail($sformatf("%0d of 6 express frames sent in their windows",
                   frames_sent_between(port, 0, 0, longint'($time))));
  drain(200_000);
  check_gate_edges(8'h08, base);
endtask

// An express frame ahead of a swap waits for the new list's reopening
task automatic test_swap_close();
  longint old_base;
  longint base;
  int port = 5;
  longint first_seen = -1;
  learn_gate_stations();
  old_base = ptp_now() + 20_000;
  gate_list(port, old_base, 10_000, '{8'hFF}, '{0}, '{10_000});
  base = old_base + 60_000;
  wait_until(old_base + 5000);
  gate_list(port, base, 40_000, '{8'h80, 8'h7F, 8'h80}, '{0, 0, 0}, '{2000, 10_000, 28_000});

  // The frame reaches the head 1 us before the base time
  wait_until(base - 13_350);
  pgt_model_pkg::egress_log_enable = 1;
  rx_send(4, gate_frame(port, 4, 1518, 7));
  wait_until(base + 40_000);
  foreach (pgt_model_pkg::egress_log[i])
    if (pgt_model_pkg::egress_log[i].port == port) first_seen = pgt_model_pkg::egress_log[i].time_ns;
  $display("[%0t] %s: express frame ended %0d ns after the base time", $time, test_name,
           longint'(pgt_gate_model_pkg::ptp_at(real'(first_seen))) - base);
  if (first_seen < 0) fail("express frame not sent in the new list's reopening");
  drain(100_000);
  check_gate_edges(8'h20, old_base);
endtask

// An old silent run spans the base time and the PHY is awake when entry 0 opens
task automatic test_swap_wake();
  longint old_base;
  longint base;
  int port = 6;
  learn_gate_stations();
  min_sleep_write(2000);
  phy_wake(port, 3000.0 - 2 * 16.0);
  old_base = ptp_now() + 20_000;
  gate_list(port, old_base, 50_000, '{8'h80, 8'h00}, '{0, 0}, '{5000, 45_000}, 0, 3000);
  base = old_base + 2 * 50_000 + 25_000;
  wait_until(old_base + 60_000);
  gate_list(port, base, 30_000, '{8'h80, 8'h00}, '{0, 0}, '{10_000, 20_000}, 0, 3000);
  wait_until(base - 8000);
  rx_send(7, gate_frame(port, 7, 300, 7));
  gate_opening_check = 1;
  wait_until(base + 3 * 30_000);
  drain(100_000);
  check_gate_edges(8'h40, old_base);
endtask

// An open entry and a silent entry, both plain set-gates, with preemptable class 0
task automatic test_silent_hold();
  longint base;
  longint cycle = 30_000;
  int port = 4;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h01, 8'h00}, '{0, 0}, '{20_000, 10_000});
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (port * 8)), 32'd600);
  gate_stream(port, 3, 1518, 0, base + 6 * cycle - ptp_now());
  pgt_model_pkg::egress_log_enable = 1;
  wait_until(base + 6 * cycle);

  // Preemptable frames flow again in every open entry after a silent one
  for (int round = 1; round < 6; round++) begin
    longint from = base + round * cycle;
    int sent = 0;
    foreach (pgt_model_pkg::egress_log[i]) begin
      longint at = longint'(pgt_gate_model_pkg::ptp_at(real'(pgt_model_pkg::egress_log[i].time_ns)));
      if (pgt_model_pkg::egress_log[i].port == port && at >= from && at < from + 20_000) sent++;
    end
    if (sent == 0) fail($sformatf("no preemptable frame in open entry %0d", round));
  end
  drain(200_000);
  check_gate_edges(8'h10, base);
endtask

// A set-and-hold window followed by a 700 us silent run on a saturated 1G port
task automatic test_hold_before_silence();
  longint base;
  longint cycle = 760_000;
  int port = 2;
  int runs;
  real worst;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  min_sleep_write(10_000);
  phy_wake(port, 5000.0 - 32.0);
  base = ptp_now() + 40_000;
  gate_list(port, base, cycle, '{8'h01, 8'h80, 8'h00}, '{2, 1, 0}, '{50_000, 10_000, 700_000},
            2000, 5000);
  for (int round = 0; round < 2; round++) begin
    wait_until(base + round * cycle - 30_000);
    for (int i = 0; i < 4; i++) rx_send(3, gate_frame(port, 3, 1200, 0));
    wait_until(base + round * cycle + 40_000);
    rx_send(4, gate_frame(port, 4, 100, 7));
  end
  wait_until(base + 2 * cycle + 1000);
  worst = lpi_coverage(port, base, ptp_now(), runs);
  $display("[%0t] %s: LPI covers at least %0.1f%% of %0d silent runs, target 90%%", $time,
           test_name, worst, runs);
  if (runs < 2 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(200_000);
  check_gate_edges(8'h04, base);
endtask

// Express frames behind a backlog and behind a long preemptable frame with preemption off
task automatic test_guard_close();
  longint base;
  longint cycle = 40_000;
  learn_gate_stations();
  port_paths(5, 8'h00, 0);
  port_paths(6, 8'h01, 0);
  base = ptp_now() + 30_000;

  // Port 5: a burst of express frames into a window that fits five of six
  gate_list(5, base, cycle, '{8'h00, 8'h80}, '{0, 0}, '{10_000, 30_000});

  // Port 6: a long class 0 frame runs into the class 7 window with preemption off
  gate_list(6, base, cycle, '{8'h01, 8'h81, 8'h00}, '{0, 0, 0}, '{20_000, 13_000, 7000});
  for (int round = 0; round < 4; round++) begin
    wait_until(base + round * cycle + 1000);
    for (int i = 0; i < 6; i++) rx_send(2, gate_frame(5, 2, 700, 7));
    rx_send(4, gate_frame(6, 4, 700, 7));
    if (round % 2 == 0) begin
      wait_until(base + round * cycle + 3500);
      rx_send(3, gate_frame(6, 3, 1518, 0));
    end
  end
  wait_until(base + 4 * cycle);
  drain(400_000);
  check_gate_edges(8'h60, base);
endtask

// A preemptable frame never starts while hold is high
task automatic test_guard_hold();
  longint base;
  longint cycle = 20_000;
  int port = 7;
  learn_gate_stations();
  port_paths(port, 8'h0F, 1);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h0F, 8'h8F, 8'h0F}, '{2, 1, 2}, '{9000, 3000, 8000}, 4000);
  for (int round = 0; round < 5; round++) begin
    wait_until(base + round * cycle + 2000);
    rx_send(4, gate_frame(port, 4, 128, 7));
    rx_send(6, gate_frame(port, 6, 1000, 1));
    rx_send(5, gate_frame(port, 5, 300, 2));
  end
  wait_until(base + 6 * cycle);
  drain(400_000);
  check_gate_edges(8'h80, base);
endtask

// Long opens over short entries, long silence of short entries, an advance over entries
task automatic test_long_open();
  longint base;
  bit [7:0] gates[$];
  int ops[$];
  longint intervals[$];
  int port = 3;
  int runs;
  real worst;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  min_sleep_write(2000);
  phy_wake(port, 1500.0 - 32.0);
  for (int k = 0; k < 24; k++) begin
    gates.push_back(8'h80 | 8'(1 << (k % 3 + 1)));
    ops.push_back(0);
    intervals.push_back(600 + 4 * k);
  end
  for (int k = 0; k < 16; k++) begin
    gates.push_back(8'h00);
    ops.push_back(0);
    intervals.push_back(640);
  end
  for (int k = 0; k < 6; k++) begin
    gates.push_back(8'h01);
    ops.push_back(k == 0 ? 2 : 0);
    intervals.push_back(700);
  end
  gates.push_back(8'h80);
  ops.push_back(1);
  intervals.push_back(1500);
  begin
    longint total = 0;
    foreach (intervals[k]) total += intervals[k];
    base = ptp_now() + 20_000;
    gate_list(port, base, total, gates, ops, intervals, 2500, 1500);

    // Long express frames fit only across the short entries
    for (int round = 0; round < 4; round++) begin
      wait_until(base + round * total + 16_000);
      rx_send(2, gate_frame(port, 2, 1518, 7));
    end
    wait_until(base + 5 * total);
    worst = lpi_coverage(port, base, ptp_now(), runs);
  end
  $display("[%0t] %s: LPI covers at least %0.1f%% of %0d silent runs of short entries", $time,
           test_name, worst, runs);
  if (runs == 0) fail("no silent run long enough for LPI");
  drain(200_000);
  check_gate_edges(8'h08, base);
endtask

// A preemptable frame before a long silent window must not keep the port awake
task automatic test_guard_silence();
  longint base;
  longint cycle = 120_000;
  int port = 5;
  int runs;
  real worst;
  learn_gate_stations();
  port_paths(port, 8'h03, 1);
  min_sleep_write(10_000);
  phy_wake(port, 4000.0 - 32.0);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h03, 8'h80, 8'h00}, '{0, 0, 0}, '{30_000, 5000, 85_000},
            0, 4000);
  for (int round = 0; round < 4; round++) begin
    wait_until(base + round * cycle - 14_000);
    rx_send(6, gate_frame(port, 6, 1518, 0));
    rx_send(6, gate_frame(port, 6, 1518, 0));
    rx_send(7, gate_frame(port, 7, 1200, 1));
    wait_until(base + round * cycle + 10_000);
    rx_send(4, gate_frame(port, 4, 400, 7));
  end
  wait_until(base + 4 * cycle);
  worst = lpi_coverage(port, base, ptp_now(), runs);
  $display("[%0t] %s: LPI covers at least %0.1f%% of %0d silent runs", $time, test_name, worst,
           runs);
  if (runs < 3 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(400_000);
  check_gate_edges(8'h20, base);
endtask

// Openings on a 10G port land within G although the start latency varies
task automatic test_edge_spread();
  longint base;
  longint cycle = 7_000;
  learn_gate_stations();
  port_paths(0, 8'h01, 1);
  base = ptp_now() + 20_000;
  gate_list(0, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{4000, 3000});
  gate_stream(0, 1, 1518, 0, 30 * cycle);
  gate_opening_check = 1;
  for (int round = 0; round < 28; round++) begin
    wait_until(base + round * cycle + 200 + 37 * round);
    rx_send(2 + round % 6, gate_frame(0, 2 + round % 6, 64 + 20 * (round % 7), 7));
  end
  wait_until(base + 30 * cycle);
  drain(200_000);
  check_gate_edges(8'h01, base);
endtask

// Every port swaps lists at one base time while frames are in flight
task automatic test_swap_all_ports();
  longint old_base;
  longint base;
  learn_gate_stations();
  for (int port = 0; port < 8; port++) port_paths(port, 8'h0F, 1);
  old_base = ptp_now() + 30_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, old_base, 10_000, '{8'hFF, 8'h0F}, '{0, 0}, '{7000, 3000});
  base = old_base + 50_000 + 6000;
  for (int port = 0; port < 8; port++) begin
    int source = port < 2 ? 1 - port : (port - 1) % 6 + 2;
    gate_stream(port, source, 1518, 1, base + 10_000 - ptp_now());
  end
  wait_until(old_base + 20_000);
  for (int port = 0; port < 8; port++)
    gate_list(port, base, 12_000, '{8'h80, 8'h0F, 8'hF0}, '{0, 0, 0}, '{1500, 6000, 4500});

  // Long express frames just ahead of the base time. A class 6 frame on a 1G port must fit
  // the 4.5 us window behind a preemptable tail, so it is kept to 300 bytes there.
  wait_until(base - 14_000);
  for (int port = 0; port < 8; port++) begin
    int source = (port + 3) % 8;
    rx_send(source, gate_frame(port, source, port < 2 ? 1518 : 300, 6));
    rx_send(source, gate_frame(port, source, 300, 7));
  end
  wait_until(base + 60_000);
  drain(400_000);
  check_gate_edges(8'hFF, old_base);
endtask

// Steps forward and backward across a gate edge
task automatic test_step_edge();
  longint base;
  longint cycle = 10_000;
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  longint last_step = 0;
  bit realign_seen;
  learn_gate_stations();
  for (int port = 0; port < 8; port++) port_paths(port, 8'h01, 1);
  base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, cycle, '{8'h81, 8'h01, 8'h00}, '{0, 0, 0}, '{3000, 4000, 3000});
  for (int round = 0; round < 8; round++) begin
    longint at = base + (round + 1) * cycle;
    longint offset = round % 2 == 0 ? 600 : -900;
    wait_until(at + 2700);
    for (int port = 0; port < 8; port++) begin
      rx_send((port + 5) % 8, gate_frame(port, (port + 5) % 8, port < 2 ? 1000 : 250, 7));
      rx_send((port + 3) % 8, gate_frame(port, (port + 3) % 8, 600, 0));
    end
    wait_until(at + (round % 2 == 0 ? 2800 : 3400));
    pgt_gate_model_pkg::exempt(real'($realtime) + realign_ns + 500.0 + 411.0);
    u_tsu.step_by(offset);
    $display("[%0t] %s: time stepped by %0d ns across the close of class 7", $time, test_name,
             offset);
    foreach (pgt_gate_model_pkg::ports[p]) pgt_gate_model_pkg::ports[p].window_stop = -1;
    last_step = ptp_now();
    realign_seen = 0;
    for (int i = 0; i < 12; i++) begin
      logic [31:0] value;
      reg_read(PGT_REG_GATE + 16'h0007 * PGT_REG_GATE_STRIDE, value);
      if (value[3]) realign_seen = 1;
      if (i == 11 && value[3]) fail("port 7 still realigning after 1.33 us");
      wait_ns(150);
    end
    if (!realign_seen) $display("[%0t] %s: port 7 realignment not seen by polling", $time,
                                test_name);
  end
  wait_until(ptp_now() + 20_000);
  drain(400_000);
  check_gate_edges(8'hFF, last_step + 3000);
endtask

// A frame arrives for a port that is just entering low-power idle
task automatic test_lpi_arrival();
  longint base;
  longint cycle = 60_000;
  int port = 7;
  learn_gate_stations();
  min_sleep_write(5000);
  phy_wake(port, 4000.0 - 32.0);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h80, 8'h00}, '{0, 0}, '{15_000, 45_000}, 0, 4000);
  pgt_model_pkg::egress_log_enable = 1;
  gate_opening_check = 1;
  for (int round = 0; round < 4; round++) begin
    longint silent = base + round * cycle + 15_000;

    // Arrive a few hundred ns either side of the start of the silent run
    wait_until(silent - 2600 + 600 * round);
    rx_send(6, gate_frame(port, 6, 160, 7));
  end
  wait_until(base + 5 * cycle);
  drain(100_000);
  check_gate_edges(8'h80, base);
endtask

// Random lists on every port with random traffic
task automatic test_gate_random();
  longint base;
  int dump_port;
  learn_gate_stations();
  min_sleep_write($urandom_range(1000, 4000));
  base = ptp_now() + 30_000;
  for (int port = 0; port < 8; port++) begin
    bit [7:0] gates[$];
    int ops[$];
    longint intervals[$];
    longint total = 0;
    int length = $urandom_range(2, 10);
    longint advance = $urandom_range(0, 1500);
    port_paths(port, 8'($urandom), $urandom_range(0, 1));

    // Entry 0 opens every class long enough for any frame and releases hold
    for (int k = 0; k < length; k++) begin
      gates.push_back(k == 0 ? 8'hFF : $urandom_range(0, 3) == 0 ? 8'h00 : 8'($urandom));
      ops.push_back(k == 0 ? 2 : $urandom_range(0, 5) < 4 ? 0 : $urandom_range(1, 2));
      intervals.push_back(k == 0 ? 15_000 : $urandom_range(800, 6000));
      total += intervals[k];
    end

    // A release inside the advance before a hold entry is left out, because the order of
    // the two edges there is not specified
    for (int k = 1; k < length; k++)
      if (ops[k] == 1 && ops[k-1] == 2 && intervals[k-1] <= advance + 64) ops[k-1] = 0;
    if (ops[0] == 2 && ops[length-1] == 1) ops[length-1] = 0;
    phy_wake(port, 1500.0 - 2 * tolerance(port));
    gate_list(port, base + $urandom_range(0, 5000), total, gates, ops, intervals, advance, 1500);
  end
  foreach (case_frames[i]) begin
    pgt_frame frame;
    if (case_frames[i].phase != 2) continue;

    // The gap field holds the wait after the frame here, not idle cycles ahead of it
    frame = case_frames[i].copy();
    frame.gap = 0;
    rx_send(frame.port, frame);
    wait_ns(case_frames[i].gap);
  end
  wait_ns(60_000);
  drain(1_000_000);
  if ($value$plusargs("GATE_DUMP=%d", dump_port)) gate_dump(dump_port);
  check_gate_edges(8'hFF, base);
endtask

// Express latency over a quarter of the openings on a 10G port saturated with preemptable
// 1,518-byte frames. Each part starts the preemptable stream at its own phase to the list, and
// the random express lengths keep moving that phase from one opening to the next.
task automatic test_express_latency(int part);
  longint base;
  longint cycle = 3600;
  longint closed = 2600;
  int openings = 250;
  int late = 0;
  int idle = 0;
  real lead_ns = 232.0 * 5.0 / 3.0 + 3.0 * 6.4;
  learn_gate_stations();
  port_paths(0, 8'h01, 1);
  void'($value$plusargs("OPENINGS=%d", openings));
  express_latency_limit = 40.0 * 5.0 / 3.0 + 3.0 * 6.4;
  repeat (1000 * part) void'($urandom);

  // Keep three or four full preemptable frames for port 0 in the switch from here on
  latency_feed = 1;
  fork
    while (latency_feed) begin
      if (rx_pending(1) == 0 && pgt_model_pkg::expected[0][0].size() < 4)
        rx_send(1, gate_frame(0, 1, 1518, 0));
      wait_ns(20);
    end
  join_none
  base = ptp_now() + 20_000 + 311 * part;
  gate_list(0, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{closed, cycle - closed});
  $display("[%0t] %s: part %0d of 4, %0d openings of class 7 on port 0 every %0d ns", $time,
           test_name, part, openings, cycle);
  gate_opening_check = 1;

  // One express frame from a 1G port early in every closed window
  for (int round = 0; round < openings; round++) begin
    int source = 2 + round % 6;
    longint opening = base + round * cycle + closed;
    pgt_frame frame;
    wait_until(base + round * cycle + $urandom_range(0, 200));
    frame = gate_frame_in(0, source, 7, 64, 160);
    rx_send(source, frame);

    // The frame must be stored before the opening is evaluated, with the preemptable path busy
    wait_until(opening);
    if (frame.end_ns == 0 || real'(frame.end_ns) + lead_ns + 300.0 > $realtime) late++;
    if (pgt_model_pkg::expected[0][0].size() == 0) idle++;
    if (round % 50 == 49) $display("[%0t] %s: %0d openings", $time, test_name, round + 1);
  end
  latency_feed = 0;
  wait_until(base + (openings + 1) * cycle);
  drain(400_000);
  check_gate_edges(8'h01, base);
  $display("[%0t] %s: part %0d, %0d openings measured, %0d express frames late, %0d openings with no preemptable frame",
           $time, test_name, part, gate_openings_measured, late, idle);
  if (late != 0) fail($sformatf("%0d express frames were not stored ahead of their opening", late));
  if (idle != 0) fail($sformatf("the preemptable path of port 0 was empty at %0d openings", idle));
  if (gate_openings_measured != openings)
    fail($sformatf("%0d of %0d openings measured", gate_openings_measured, openings));
endtask

// Express latency behind bursts of three preemptable frames of 1,200 to 1,518 bytes, queued
// with the express frame from port 1 at a random phase in every cycle. This load has shown
// preemptable starts with no time left before a close.
task automatic test_express_latency_mixed();
  longint base;
  longint cycle = 4000;
  int openings = 250;
  learn_gate_stations();
  port_paths(0, 8'h01, 1);
  void'($value$plusargs("OPENINGS=%d", openings));
  express_latency_limit = 40.0 * 5.0 / 3.0 + 3.0 * 6.4;
  base = ptp_now() + 20_000;
  gate_list(0, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{3000, 1000});
  gate_opening_check = 1;
  for (int round = 0; round < openings; round++) begin
    wait_until(base + round * cycle + $urandom_range(0, 1000));
    rx_send(1, gate_frame_in(0, 1, 7, 64, 300));
    for (int i = 0; i < 3; i++) rx_send(1, gate_frame_in(0, 1, 0, 1200, 1518));
    if (round % 50 == 49) $display("[%0t] %s: %0d openings", $time, test_name, round + 1);
  end
  wait_until(base + (openings + 1) * cycle);
  drain(400_000);
  check_gate_edges(8'h01, base);
endtask

// Small time steps swept across the early evaluation of an opening on all eight ports, with
// preemptable traffic on each, so that a step lands while starts are offered and the
// realignment closes their gates
task automatic test_step_at_offer();
  longint base;
  longint cycle = 4000;
  longint closed = 2000;
  int rounds = 150;
  longint last_step = 0;
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  learn_gate_stations();
  for (int port = 0; port < 8; port++) port_paths(port, 8'h01, 1);
  base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{closed, cycle - closed});

  // Short preemptable frames from 1G ports keep starts coming on every port
  for (int port = 0; port < 8; port++) begin
    int source = port < 2 ? 4 + port : 2 + (port + 1) % 6;
    gate_stream(port, source, 64, 0, base + (rounds + 1) * cycle - ptp_now());
  end

  for (int round = 0; round < rounds + 2; round++) begin
    longint opening = base + round * cycle + closed;

    // One short express frame for every port, stored before the opening
    wait_until(base + round * cycle);
    for (int port = 0; port < 8; port++) begin
      int source = (port + 1) % 8;
      rx_send(source, gate_frame(port, source, 64, 7));
    end
    if (round >= rounds) continue;

    // Step by 3 ns at 460 ns to 311 ns before the opening, 1 ns later every round
    wait_until(opening - 460 + round);
    pgt_gate_model_pkg::exempt(real'($realtime) + realign_ns + 500.0 + 411.0);
    u_tsu.step_by(round % 2 == 0 ? 3 : -3);
    foreach (pgt_gate_model_pkg::ports[p]) pgt_gate_model_pkg::ports[p].window_stop = -1;
    last_step = ptp_now();
    if (round % 25 == 24)
      $display("[%0t] %s: %0d steps, the last %0d ns before an opening", $time, test_name,
               round + 1, 460 - round);
  end
  wait_until(base + (rounds + 2) * cycle);
  drain(200_000);
  check_gate_edges(8'hFF, last_step + 3000);
endtask

// LPI over a 1G port silent for 70% of its cycle, with no scheduled frame delayed
task automatic test_lpi_coverage();
  longint base;
  longint cycle = 100_000;
  int port = 4;
  int runs;
  real worst;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  min_sleep_write(10_000);
  phy_wake(port, 5000.0 - 32.0);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h81, 8'h00}, '{0, 0}, '{30_000, 70_000}, 0, 5000);
  gate_opening_check = 1;
  for (int round = 0; round < 5; round++) begin
    wait_until(base + round * cycle + 40_000);
    rx_send(5, gate_frame(port, 5, 300, 7));
    for (int i = 0; i < 2; i++) rx_send(2, gate_frame(port, 2, 1200, 0));
  end
  wait_until(base + 5 * cycle + 40_000);
  worst = lpi_coverage(port, base, ptp_now(), runs);
  $display("[%0t] %s: LPI covers at least %0.1f%% of each of %0d silent runs, target 90%%", $time,
           test_name, worst, runs);
  if (runs < 4 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(200_000);
  check_gate_edges(8'h10, base);
endtask

// Swaps armed inside silent runs of the old list whose new entry 0 opens class 7. A run that
// ends at the base time keeps the old list's wake lead, and one shortened below the LPI
// threshold drops lpi_req at the arming.
task automatic test_swap_in_silence();
  longint old_base;
  longint silent;
  longint base;
  longint write_at;
  longint armed_low;
  longint armed_high;
  longint wake[3] = '{2500, 5000, 2500};
  logic [31:0] value;
  int port = 5;
  int measured = 0;
  int runs;
  real worst;
  learn_gate_stations();
  min_sleep_write(2000);
  phy_wake(port, 2500.0 - 2 * tolerance(port));
  old_base = ptp_now() + 20_000;
  gate_list(port, old_base, 50_000, '{8'h80, 8'h00}, '{0, 0}, '{5000, 45_000}, 0, 3000);
  gate_opening_check = 1;
  silent = old_base + 50_000 + 5000;
  for (int round = 0; round < 3; round++) begin
    pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);

    // Round 1 asks for a base time inside the lead that LPI lengthens, and round 2 for one
    // that leaves the run too short for LPI under a long minimum sleep
    if (round == 1) min_sleep_write(30_000);
    wait_until(silent + (round == 2 ? 3000 : 8000));
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    if (!value[9]) fail($sformatf("round %0d: LPI not requested when the swap is armed", round));
    write_at = ptp_now();
    base = round == 1 ? write_at + pgt_gate_model_pkg::COMMIT_LEAD + wake[0] - 1000 :
        round == 2 ? write_at + pgt_gate_model_pkg::COMMIT_LEAD + wake[1] + 1000 :
        silent + 22_000;
    gate_list(port, base, 50_000, '{8'h80, 8'h00}, '{0, 0}, '{5000, 45_000}, 0, wake[round], 0);

    // The arming lies between the last read that saw the commit pending and the first that
    // saw it armed
    armed_low = ptp_now();
    armed_high = -1;
    for (int i = 0; i < 1000 && armed_high < 0; i++) begin
      longint started = ptp_now();
      reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
      if (value[1]) armed_low = started;
      else armed_high = ptp_now();
    end
    if (armed_high < 0 || !value[2]) fail($sformatf("round %0d: swap not armed", round));
    model.armed_seen(armed_low);
    rx_send(6, gate_frame(port, 6, 300, 7));
    $display("[%0t] %s: round %0d, base time %0d ns after the commit write, swap at %0d ns",
             $time, test_name, round, base - write_at, model.armed_base() - write_at);
    if (round == 1 && model.armed_base() != base + 50_000)
      fail("the model does not move a base time inside the lead with LPI up");

    // A run cut below its threshold drops lpi_req at the arming, within the crossing time
    if (round == 2) begin
      real fall;
      wait_ns(300);
      fall = pgt_gate_model_pkg::lpi_seen[port].size() == 0 ? 1.0e30 :
          pgt_gate_model_pkg::lpi_seen[port][pgt_gate_model_pkg::lpi_seen[port].size()-1].stop;
      $display("[%0t] %s: LPI fell %0.1f ns after the commit write, armed by %0d ns", $time,
               test_name, fall - real'(write_at), armed_high - write_at);
      if (fall > real'(armed_high) + 3 * tolerance(port) || fall < real'(write_at))
        fail($sformatf("LPI fell %0.1f ns after the commit write, armed within %0d ns",
                       fall - real'(write_at), armed_high - write_at));
    end
    wait_until(model.armed_base() + 30_000);
    if (round < 2) begin
      check_gate_edges(8'h20, round == 0 ? old_base : silent - 5000);
      measured += gate_openings_measured;
    end
    silent = next_start(model.armed_base(), 50_000, 10_000) + 5000;
  end
  wait_until(ptp_now() + 60_000);
  worst = lpi_coverage(port, silent - 55_000, ptp_now(), runs);
  $display("[%0t] %s: LPI covers at least %0.1f%% of each of %0d later silent runs, target 90%%",
           $time, test_name, worst, runs);
  if (runs < 1 || worst < 90.0) fail($sformatf("LPI coverage %0.1f%% over %0d runs", worst, runs));
  drain(100_000);
  check_gate_edges(8'h20, base - 1000);
  measured += gate_openings_measured;
  if (measured < 3) fail($sformatf("%0d frames due at a base time measured", measured));
endtask

// A swap whose new entry 0 is set-and-hold raises hold one hold advance before the base time
task automatic test_swap_hold_entry();
  longint old_base;
  longint base;
  int port = 6;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  old_base = ptp_now() + 20_000;
  gate_list(port, old_base, 10_000, '{8'h01}, '{0}, '{10_000});
  gate_stream(port, 3, 1518, 0, 140_000);
  gate_opening_check = 1;
  for (int round = 0; round < 3; round++) begin
    wait_until(old_base + 10_000 + 40_000 * round);
    base = ptp_now() + 20_000 + 130 * round;
    if (round % 2 == 0)
      gate_list(port, base, 10_000, '{8'h80, 8'h01}, '{1, 2}, '{3000, 7000}, 2000);
    else gate_list(port, base, 10_000, '{8'h01, 8'h01}, '{2, 0}, '{5000, 5000});
    $display("[%0t] %s: round %0d, base time %0d ns, %0d ns after a cycle start of the first list",
             $time, test_name, round, base, (base - old_base) % 10_000);
    wait_until(base - 6000);
    if (round % 2 == 0) rx_send(2, gate_frame(port, 2, 200, 7));
    wait_until(base + 3000);
  end
  wait_until(ptp_now() + 30_000);
  drain(200_000);
  check_gate_edges(8'h40, old_base);
  if (gate_openings_measured < 2)
    fail($sformatf("%0d of 2 frames due at a set-and-hold base time measured",
                   gate_openings_measured));
endtask

// Operating bank flips of several ports, polled in turn. Each flip lies between the start of
// the port's previous read and the end of the read that saw it, or stays -1.
task automatic bank_flips(bit [7:0] ports, longint deadline, output longint low[8],
                          output longint high[8]);
  logic [31:0] value;
  logic bank[8];
  longint previous[8];
  bit [7:0] waiting = ports;
  for (int port = 0; port < 8; port++) begin
    low[port] = -1;
    high[port] = -1;
    if (!ports[port]) continue;
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    bank[port] = value[8];
    previous[port] = ptp_now();
  end
  while (waiting != 0 && ptp_now() < deadline) begin
    for (int port = 0; port < 8; port++) begin
      longint started = ptp_now();
      if (!waiting[port]) continue;
      reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
      if (value[8] != bank[port]) begin
        low[port] = previous[port];
        high[port] = ptp_now();
        waiting[port] = 0;
      end
      previous[port] = started;
    end
  end
endtask

// Base times just inside and just outside the commit lead on all eight ports at once, while
// every port runs entries of the minimum interval, then steps while the swaps are armed
task automatic test_base_time_lead();
  longint cycle = 4096;
  longint start;
  longint offsets[8] = '{-300, 300, -30, 30, -100, 100, -20, 20};
  longint write_ns;
  longint commit_at[8];
  longint base[8];
  longint armed[8];
  longint low[8];
  longint high[8];
  longint strobe = 0;
  longint worst_commit = 0;
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  bit [7:0] fast[$];
  int plain[$];
  longint intervals[$];
  learn_gate_stations();
  for (int port = 0; port < 8; port++) port_paths(port, 8'h01, 1);
  for (int k = 0; k < 8; k++) begin
    fast.push_back((k < 4 ? 8'h80 : 8'h00) | 8'h01 | 8'(2 << (k % 3)));
    plain.push_back(0);
    intervals.push_back(512);
  end
  start = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++) gate_list(port, start, cycle, fast, plain, intervals);
  wait_until(start);

  // Round 0 places the base times around the lead, round 1 steps forward with the swaps armed
  // and round 2 steps back
  for (int round = 0; round < 3; round++) begin
    bit [7:0] other[$];
    longint started;
    longint step = round == 1 ? 3000 : round == 2 ? -3000 : 0;
    logic [31:0] value;
    bit [7:0] pending = 8'hFF;
    longint busy_since[8];
    foreach (fast[k]) other.push_back(round % 2 == 0 ? fast[k] ^ 8'h80 : fast[k]);
    for (int port = 0; port < 8; port++) gate_entries(port, cycle, other, plain, intervals, 0, 2000);

    // Base registers first, then the eight commit writes back to back
    started = ptp_now();
    gate_write(0, PGT_REG_GATE_INDEX, 32'd0);
    write_ns = ptp_now() - started;
    started = ptp_now();
    for (int port = 0; port < 8; port++) begin
      longint lead = round == 0 ? pgt_gate_model_pkg::COMMIT_LEAD + offsets[port] :
          round == 1 && port % 2 == 0 ? pgt_gate_model_pkg::COMMIT_LEAD + 2000 :
          pgt_gate_model_pkg::COMMIT_LEAD + (round == 1 ? 6000 : 2000);
      base[port] = started + (16 + port + 1) * write_ns + lead;
      gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base[port] % 1_000_000_000));
      gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base[port] / 1_000_000_000));
    end
    for (int port = 0; port < 8; port++) begin
      gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
      commit_at[port] = ptp_now();
      busy_since[port] = commit_at[port];
      armed[port] = pgt_gate_model_pkg::port_model(port).armed_base();
    end

    // CTRL bit 1 falls within the commit bound of each commit write
    while (pending != 0 && ptp_now() < commit_at[7] + 20_000) begin
      for (int port = 0; port < 8; port++) begin
        longint read_at = ptp_now();
        if (!pending[port]) continue;
        reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
        if (value[1]) busy_since[port] = read_at;
        else pending[port] = 0;
      end
    end
    for (int port = 0; port < 8; port++) begin
      if (pending[port]) fail($sformatf("round %0d port %0d: commit still pending after 20 us",
                                        round, port));
      if (busy_since[port] - commit_at[port] > worst_commit)
        worst_commit = busy_since[port] - commit_at[port];
    end
    $display("[%0t] %s: round %0d, commit bit seen high up to %0d ns after the write, limit %0d cycles",
             $time, test_name, round, worst_commit, pgt_gate_model_pkg::COMMIT_CYCLES);
    if (real'(worst_commit) > real'(pgt_gate_model_pkg::COMMIT_CYCLES) * 5.0 / 3.0)
      fail($sformatf("commit pending %0d ns after its write", worst_commit));

    // A step with the swaps armed moves the time towards the base times or back from them
    if (step != 0) begin
      longint prior;
      wait_until(commit_at[7] + 1000);
      gate_stepped(realign_ns);
      prior = ptp_now();
      u_tsu.step_by(step);
      strobe = ptp_now();
      pgt_gate_model_pkg::step_all(prior, strobe);
      $display("[%0t] %s: time stepped by %0d ns with eight swaps armed", $time, test_name, step);
    end
    bank_flips(8'hFF, commit_at[7] + 3 * cycle + 20_000, low, high);

    // Compare every flip with the base time the model took, or with the realignment
    for (int port = 0; port < 8; port++) begin
      pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
      longint lead = base[port] - commit_at[port];
      longint want = model.armed_base();
      bit realigned = want != armed[port];
      $display("[%0t] %s: round %0d port %0d, base %0d ns after the commit write, model swap %0d ns after it, bank flip %0d to %0d ns, model swap at %0d ns",
               $time, test_name, round, port, lead, want - commit_at[port], low[port] - commit_at[port],
               high[port] - commit_at[port], want);
      if (low[port] < 0) begin
        fail($sformatf("round %0d port %0d: no swap seen", round, port));
        continue;
      end
      if (lead > pgt_gate_model_pkg::COMMIT_LEAD - 8 && lead < pgt_gate_model_pkg::COMMIT_LEAD + 8) begin
        $display("[%0t] %s: port %0d lead within 8 ns of the limit, not judged", $time,
                 test_name, port);
        model.rebase(high[port] > base[port] + cycle / 2 ? base[port] + cycle : base[port]);
        continue;
      end
      if (realigned) begin
        if (real'(high[port] - strobe) > 100.0 * (port + 1) * 5.0 / 3.0 + 40.0 ||
            low[port] < strobe - 40)
          fail($sformatf("round %0d port %0d: swap %0d ns after the step, limit %0d cycles",
                         round, port, high[port] - strobe, 100 * (port + 1)));
      end else if (high[port] < want - 16 || low[port] > want + 16)
        fail($sformatf("round %0d port %0d: swap %0d to %0d ns from the model's %0d ns after the commit",
                       round, port, low[port] - want, high[port] - want, want - commit_at[port]));
    end
    for (int port = 0; port < 8; port++) rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, 64, 7));
    wait_until(ptp_now() + 4000);
  end
  wait_until(ptp_now() + 20_000);
  drain(200_000);
  check_gate_edges(8'hFF, strobe + 3000);
endtask

// A 10G swap 30 ns after an old entry starts, with hold up and a preemptable stream. The old
// entry opens class 6, so the class 7 opening of new entry 0 is shown only once that one is due,
// and its express frame may start up to L_max less 30 ns late.
task automatic test_swap_near_entry_xg();
  longint old_base;
  longint cycle = 8000;
  longint base = 0;
  longint bases[4];
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(0);
  learn_gate_stations();
  port_paths(0, 8'h01, 1);
  old_base = ptp_now() + 20_000;
  gate_list(0, old_base, cycle, '{8'h01, 8'h41}, '{2, 1}, '{4000, 4000}, 1000);
  gate_stream(0, 1, 1518, 0, 120_000);
  gate_opening_check = 1;

  // Start the rounds with the first list in force, because a commit is ignored while a swap
  // is armed
  wait_until(old_base);
  for (int round = 0; round < 4; round++) begin
    longint entry;

    // Aim at the set-and-hold entry of the old list or of the list swapped in last round. Class
    // 0 has hold low from the opening of the new entry 1 until 1 us before entry 2.
    wait_until(ptp_now() + 3000);
    entry = round == 0 ? next_start(old_base, cycle, 14_000) + 4000 :
        next_start(base, cycle, 14_000) + 5000;
    base = entry + 30;
    bases[round] = base;
    gate_list(0, base, cycle, '{8'h80, 8'h01, 8'h41}, '{2, 0, 1}, '{2000, 3000, 3000}, 1000);
    if (!model.armed(ptp_now()) || model.armed_base() != base)
      fail($sformatf("round %0d: the commit of base time %0d ns was not taken", round, base));
    $display("[%0t] %s: round %0d, base time %0d ns, 30 ns after an entry starts", $time,
             test_name, round, base);
    wait_until(base - 3000);
    rx_send(2, gate_frame(0, 2, 200, 7));
    wait_until(base + 2 * cycle);
  end
  wait_until(ptp_now() + 10_000);
  drain(200_000);
  check_gate_edges(8'h01, old_base);

  // Every base time must have had its express frame judged
  foreach (bases[round]) begin
    bit measured = 0;
    foreach (pgt_gate_model_pkg::express_starts[i])
      if (pgt_gate_model_pkg::express_starts[i].port == 0 &&
          pgt_gate_model_pkg::express_starts[i].opening == bases[round])
        measured = 1;
    if (!measured)
      fail($sformatf("round %0d: no express frame measured at the opening of base time %0d ns",
                     round, bases[round]));
  end
endtask

// A step that lands in entry 63 while a 64-entry commit pass runs
task automatic test_step_in_commit();
  longint cycle = 64 * 512;
  longint start;
  longint target;
  longint strobe_cycle;
  int commit_port = 7;
  longint prior;
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  bit [7:0] gates[$];
  int ops[$];
  longint intervals[$];
  logic [31:0] value;
  learn_gate_stations();
  min_sleep_write(2000);
  for (int port = 0; port < 8; port++) begin
    port_paths(port, 8'h01, 1);
    phy_wake(port, 1500.0 - 2 * tolerance(port));
  end
  for (int k = 0; k < 64; k++) begin
    gates.push_back(k >= 40 && k < 60 ? 8'h00 : k % 4 < 2 ? 8'h81 : 8'h01);
    ops.push_back(k == 61 ? 1 : k == 0 ? 2 : 0);
    intervals.push_back(512);
  end
  start = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, start, cycle, gates, ops, intervals, 600, 1500);
  wait_until(start + cycle + 5000);
  for (int port = 0; port < 8; port++) rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, 64, 7));

  // Commit a second list on port 7, then step into entry 63 of the lists in force
  foreach (gates[k]) gates[k] = ~gates[k] & 8'h81;
  gate_write(commit_port, PGT_REG_GATE_BASE_NS, 32'((start + 20 * cycle) % 1_000_000_000));
  gate_write(commit_port, PGT_REG_GATE_BASE_SEC_LO, 32'((start + 20 * cycle) / 1_000_000_000));
  gate_entries(commit_port, cycle, gates, ops, intervals, 600, 1500);
  gate_write(commit_port, PGT_REG_GATE_CTRL, 32'h3);
  target = next_start(start, cycle, 10_000) + 63 * 512 + 200;
  gate_stepped(realign_ns + real'(pgt_gate_model_pkg::COMMIT_CYCLES) * 5.0 / 3.0);
  prior = ptp_now();
  strobe_cycle = u_tsu.cycle + 2;
  u_tsu.step_on_cycle(strobe_cycle, target - longint'(u_tsu.now_ns()) - 2);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
  $display("[%0t] %s: time stepped into entry 63 during the commit of port %0d", $time, test_name,
           commit_port);
  reg_read(gate_address(commit_port, PGT_REG_GATE_CTRL), value);
  if (!value[1]) fail("the commit pass had ended before the step");

  // Each port realigned within 100 (p + 1) core cycles of the strobe
  for (int port = 0; port < 7; port++) begin
    while (u_tsu.cycle + 2 < strobe_cycle + 100 * (port + 1)) @(posedge clk);
    reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
    if (value[3]) fail($sformatf("port %0d still realigning %0d core cycles after the step", port,
                                 100 * (port + 1)));
  end
  while (u_tsu.cycle + 2 < strobe_cycle + pgt_gate_model_pkg::COMMIT_CYCLES +
         100 * (commit_port + 1))
    @(posedge clk);
  reg_read(gate_address(commit_port, PGT_REG_GATE_CTRL), value);
  if (value[3] || value[1])
    fail($sformatf("port %0d commit or realignment still running %0d cycles after the step",
                   commit_port, pgt_gate_model_pkg::COMMIT_CYCLES + 100 * (commit_port + 1)));
  if (!value[2]) fail($sformatf("port %0d swap no longer armed after the step", commit_port));
  for (int round = 0; round < 6; round++) begin
    wait_until(ptp_now() + cycle / 2);
    for (int port = 0; port < 8; port++)
      rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, 64, 7));
  end
  wait_until(ptp_now() + 2 * cycle);
  drain(200_000);
  check_gate_edges(8'hFF, target + 6000);
endtask

// Express frames at the guard band's limit on all eight ports, whose class 7 windows open at
// one instant so that starts wait for the buffer. A start for an opening at O is decided with
// t + L_max from 4 ns to 8 ns after O, and Uc may be 1 ns short, so each window is the wire time
// and G plus 9 ns. Every such frame must start in the first window, and a 1G frame a byte
// longer, which cannot fit for any decision cycle after O - L_max, must wait for the long
// window. At 10G a byte is shorter than a core cycle, so those ports send only frames that fit.
task automatic test_guard_wait_limit();
  longint base;
  longint cycle = 40_000;
  longint window[8];
  int length[8];
  learn_gate_stations();
  for (int port = 0; port < 8; port++) begin
    real wire_time;
    port_paths(port, 8'h00, 1);
    length[port] = port < 2 ? 1000 : 200;
    wire_time = pgt_gate_model_pkg::wire_ns(length[port], port < 2 ? 0.8 : 8.0);
    window[port] = longint'($ceil(wire_time + tolerance(port))) + 9;
  end
  base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, cycle, '{8'h01, 8'h81, 8'h01, 8'h81}, '{0, 0, 0, 0},
              '{10_000, window[port], 5000, 25_000 - window[port]});
  pgt_model_pkg::egress_log_enable = 1;
  gate_opening_check = 1;

  // Round 0 sends the frames that fit, round 1 the 1G frames a byte longer
  for (int round = 0; round < 2; round++) begin
    longint opening = base + round * cycle + 10_000;

    // Send early enough for the 1,000-byte frame of port 1, which comes from 1G port 2 and
    // takes 8.2 us to arrive
    wait_until(base + round * cycle + 200);
    for (int port = 0; port < 8; port++) begin
      int extra = round == 1 && port >= 2 ? 1 : 0;
      rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, length[port] + extra, 7));
    end
    wait_until(base + (round + 1) * cycle);
    for (int port = 0; port < 8; port++) begin
      int first = 0;
      int later = 0;
      foreach (pgt_model_pkg::egress_log[i]) begin
        real at = pgt_gate_model_pkg::ptp_at(real'(pgt_model_pkg::egress_log[i].time_ns));
        if (pgt_model_pkg::egress_log[i].port != port || pgt_model_pkg::egress_log[i].path != 0)
          continue;
        if (at >= real'(opening) && at <= real'(opening + window[port]) + tolerance(port)) first++;
        if (at >= real'(opening + window[port] + 5000) && at < real'(base + (round + 1) * cycle))
          later++;
      end
      if (round == 0 || port < 2) begin
        if (first != 1) fail($sformatf("round %0d port %0d: frame of %0d bytes not sent in its %0d ns window",
                                       round, port, length[port], window[port]));
      end else if (first != 0 || later != 1)
        fail($sformatf("port %0d: frame of %0d bytes sent %0d times in the %0d ns window and %0d times in the long one",
                       port, length[port] + 1, first, window[port], later));
    end
    $display("[%0t] %s: round %0d, %s", $time, test_name, round,
             round == 0 ? "every frame at the limit sent in its window" :
             "1G frames a byte longer held for the long window");
  end
  drain(100_000);
  check_gate_edges(8'hFF, base);
endtask

// Step the time to an absolute PTP time and tell the model
task automatic gate_step_to(longint at);
  longint prior = ptp_now();
  gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0);
  u_tsu.step_to(at / 1_000_000_000, at % 1_000_000_000);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
endtask

// Time lpi_req was seen high at the client within a window of PTP time
function automatic real lpi_seen_within(int port, real from, real to);
  real covered = 0.0;
  foreach (pgt_gate_model_pkg::lpi_seen[port][i]) begin
    real start = pgt_gate_model_pkg::lpi_seen[port][i].start;
    real stop = pgt_gate_model_pkg::lpi_seen[port][i].stop;
    if (start < from) start = from;
    if (stop > to) stop = to;
    if (stop > start) covered += stop - start;
  end
  return covered;
endfunction

// A CYCLE of 3 s, which the commit takes as 2^31 - 1 ns, with class 7 open for 0.9 s on a 1G
// port. Seconds of core cycles are too slow to simulate, so the test steps the time to 30 us
// before the silent run and to 60 us before its end, and judges LPI over the times it ran
// after each realignment.
task automatic test_long_cycle_lpi();
  longint base;
  longint cycle = 64'd3_000_000_000;
  longint used = pgt_gate_model_pkg::CYCLE_LIMIT;
  longint open_ns = 900_000_000;
  longint run_start;
  longint run_stop;
  longint resume;
  real realign_ns = 100 * 8 * 5.0 / 3.0;
  real observed;
  real covered;
  real share;
  logic [31:0] value;
  int port = 4;
  learn_gate_stations();
  min_sleep_write(10_000);
  phy_wake(port, 5000.0 - 2 * tolerance(port));
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h80, 8'h00}, '{0, 0}, '{open_ns, cycle - open_ns}, 0, 5000);
  reg_read(gate_address(port, PGT_REG_GATE_CYCLE), value);
  $display("[%0t] %s: CYCLE reads %0d after a write of %0d, the commit uses %0d ns", $time,
           test_name, value, cycle, used);
  if (value != 32'(cycle)) fail($sformatf("CYCLE reads %0d, %0d written", value, cycle));
  run_start = base + open_ns;
  run_stop = base + used;
  share = 100.0 * real'(run_stop - run_start) / real'(used);
  gate_opening_check = 1;
  rx_send(5, gate_frame(port, 5, 300, 7));
  wait_until(base + 20_000);

  // Into the silent run
  gate_step_to(run_start - 30_000);
  $display("[%0t] %s: time stepped to 30 us before the silent run of %0d ns (%0.1f%% of the cycle)",
           $time, test_name, run_stop - run_start, share);
  wait_until(run_start + 60_000);
  observed = 60_000.0;
  covered = lpi_seen_within(port, real'(run_start), real'(run_start + 60_000));

  // Out of it, with a frame due at the second cycle start
  gate_step_to(run_stop - 60_000);
  resume = ptp_now() + longint'(realign_ns) + 100;
  rx_send(5, gate_frame(port, 5, 300, 7));
  $display("[%0t] %s: time stepped to 60 us before the cycle ends", $time, test_name);
  wait_until(run_stop + 20_000);
  observed += real'(run_stop - resume);
  covered += lpi_seen_within(port, real'(resume), real'(run_stop));
  $display("[%0t] %s: LPI covers %0.1f%% of the %0.1f us of the silent run simulated after each realignment, target 90%%",
           $time, test_name, 100.0 * covered / observed, observed / 1000.0);
  if (covered < 0.9 * observed)
    fail($sformatf("LPI coverage %0.1f%% of the silent run", 100.0 * covered / observed));
  drain(100_000);
  check_gate_edges(8'h10, base);
  if (gate_openings_measured < 1)
    fail("the opening at 2^31 - 1 ns after the base time was not measured");
endtask

// Every entry silent: LPI and hold stay up across every cycle start
task automatic test_all_silent();
  longint base;
  longint cycle = 20_000;
  int port = 4;
  learn_gate_stations();
  min_sleep_write(2000);
  phy_wake(port, 1500.0 - 2 * tolerance(port));
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h00, 8'h00, 8'h00}, '{0, 1, 2}, '{5000, 7000, 8000}, 1000,
            1500);

  // One frame goes out while every gate is still open
  rx_send(5, gate_frame(port, 5, 300, 7));
  wait_until(base + 6 * cycle + 3000);
  if (pgt_gate_model_pkg::lpi_seen[port].size() != 1)
    fail($sformatf("LPI rose %0d times over six cycles of an all-silent list",
                   pgt_gate_model_pkg::lpi_seen[port].size()));
  else begin
    real rise = pgt_gate_model_pkg::lpi_seen[port][0].start;
    real fall = pgt_gate_model_pkg::lpi_seen[port][0].stop;
    $display("[%0t] %s: LPI rose %0.1f ns after the base time and %s", $time, test_name,
             rise - real'(base), fall < 1.0e29 ? "fell" : "stayed up");
    if (fall < 1.0e29) fail($sformatf("LPI fell %0.1f ns after the base time", fall - real'(base)));
    if (rise - real'(base) > tolerance(port))
      fail($sformatf("LPI rose %0.1f ns after the base time, limit 2 Tp", rise - real'(base)));
  end
  drain(20_000);
  check_gate_edges(8'h10, base - 15_000);
endtask

// Express frames on all eight ports wait for one opening, first with the buffer quiet, then
// with a broadcast from every port committed around the opening's evaluation, and then also
// with a 1 ns time step on one of the cycles around the offers, so that the realignment can
// close a gate as an offer is made. The buffer must take every offer in the cycle it is made.
task automatic test_withdrawn_offer();
  longint base;
  longint cycle = 6000;
  longint closed = 3000;
  int quiet = 4;
  int stop = 2 * quiet + 16;
  int late = 0;
  int waits;
  int withdrawn;
  pgt_frame broadcasts[8];
  int first_waits = pgt_tb_pkg::offer_waits.size();
  int first_withdrawn = pgt_tb_pkg::offers_withdrawn.size();
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  real lead_ns = 232.0 * 5.0 / 3.0 + 3.0 * 8.0;
  learn_gate_stations();
  foreach (case_frames[i]) if (case_frames[i].phase == 0) broadcasts[case_frames[i].port] = case_frames[i];
  for (int port = 0; port < 8; port++) port_paths(port, 8'h01, 1);
  base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, cycle, '{8'h01, 8'h81}, '{0, 0}, '{closed, cycle - closed});
  for (int round = 0; round < stop + 2; round++) begin
    longint opening = base + round * cycle + closed;
    longint strobe = -1;
    longint unsigned evaluated;
    longint unsigned when = 0;
    int waits_before;
    int first[8];
    bit stepped = round >= 2 * quiet && round < stop;
    bit with_burst = round >= quiet && round < stop;

    // Eight express frames stored well before the opening
    wait_until(base + round * cycle + 300);
    for (int port = 0; port < 8; port++) begin
      first[port] = pgt_gate_model_pkg::express_first[port].size();
      rx_send((port + 1) % 8, gate_frame(port, (port + 1) % 8, 64, 7));
    end
    if (round >= stop) continue;
    wait_until(opening - 1500);
    evaluated = u_tsu.cycle_of(opening - longint'(lead_ns));
    waits_before = pgt_tb_pkg::offer_waits.size();

    // Broadcasts whose commits spread from just before the evaluation to 250 ns after it
    if (with_burst) begin
      for (int port = 0; port < 8; port++) begin
        automatic int source = port;
        automatic longint at = opening - longint'(lead_ns) -
            (source < 2 ? 100 - 80 * source : 600 - 50 * (source - 2));
        fork
          begin
            wait_until(at);
            rx_send(source, broadcasts[source].copy());
          end
        join_none
      end
    end

    // Step by 1 ns either way, from 8 cycles after the evaluation to 7 cycles before it
    if (stepped) begin
      int index = round - 2 * quiet;
      longint prior;
      when = longint'(evaluated) + 8 - index;
      gate_stepped(realign_ns);
      prior = ptp_now();
      u_tsu.step_on_cycle(when, index % 2 == 0 ? 1 : -1);
      strobe = ptp_now();
      pgt_gate_model_pkg::step_all(prior, strobe);
    end
    wait_until(opening + 2500);

    for (int i = waits_before; i < pgt_tb_pkg::offer_waits.size(); i++)
      $display("[%0t] %s: round %0d, offer of class %0d waited in cycle %0d, %0d cycles from the evaluation (%s)",
               $time, test_name, round, pgt_tb_pkg::offer_waits[i].klass,
               pgt_tb_pkg::offer_waits[i].cycle,
               longint'(pgt_tb_pkg::offer_waits[i].cycle) - longint'(evaluated),
               pgt_tb_pkg::offer_waits[i].where);

    // Each frame is presented once, at the opening or after its port's realignment when the
    // step came before its start
    for (int port = 0; port < 8; port++) begin
      real port_lead = port < 2 ? 232.0 * 5.0 / 3.0 + 3.0 * 6.4 : lead_ns;
      real latest = real'(opening);
      if (stepped && real'(strobe) + 100.0 * (port + 1) * 5.0 / 3.0 + port_lead > latest)
        latest = real'(strobe) + 100.0 * (port + 1) * 5.0 / 3.0 + port_lead;
      if (pgt_gate_model_pkg::express_first[port].size() != first[port] + 1) begin
        fail($sformatf("round %0d port %0d: %0d express frames presented, 1 expected", round, port,
                       pgt_gate_model_pkg::express_first[port].size() - first[port]));
        continue;
      end
      begin
        real seen = pgt_gate_model_pkg::express_first[port][first[port]];
        if (seen < real'(opening) - tolerance(port) || seen > latest + tolerance(port))
          fail($sformatf("round %0d port %0d: express frame presented %0.1f ns from the opening, step %0d ns before it",
                         round, port, seen - real'(opening), opening - strobe));
        if (seen > real'(opening) + tolerance(port)) late++;
      end
    end
    if (round % 8 == 7)
      $display("[%0t] %s: %0d openings, %0d frames presented after their opening, %0d offer waits",
               $time, test_name, round + 1, late, pgt_tb_pkg::offer_waits.size() - first_waits);
  end
  waits = pgt_tb_pkg::offer_waits.size() - first_waits;
  withdrawn = pgt_tb_pkg::offers_withdrawn.size() - first_withdrawn;
  $display("[%0t] %s: %0d of %0d express frames started after the realignment, %0d cycles of offers waiting, %0d offers withdrawn",
           $time, test_name, late, 8 * stop, waits, withdrawn);
  if (waits != 0 || withdrawn != 0)
    fail($sformatf("%0d cycles in which an offer waited for start_ready, %0d offers withdrawn",
                   waits, withdrawn));
  wait_until(base + (stop + 2) * cycle);
  drain(200_000);
  check_gate_edges(8'hFF, base + stop * cycle);
endtask

// One process per test

initial begin
  wait (test_started);
  if (test_name == "gate_all_open") begin
    test_found = 1;
    test_gate_all_open();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_paused") begin
    test_found = 1;
    test_guard_paused();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_close") begin
    test_found = 1;
    test_swap_close();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_wake") begin
    test_found = 1;
    test_swap_wake();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "silent_hold") begin
    test_found = 1;
    test_silent_hold();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "hold_before_silence") begin
    test_found = 1;
    test_hold_before_silence();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_close") begin
    test_found = 1;
    test_guard_close();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_hold") begin
    test_found = 1;
    test_guard_hold();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "long_open") begin
    test_found = 1;
    test_long_open();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_silence") begin
    test_found = 1;
    test_guard_silence();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "edge_spread") begin
    test_found = 1;
    test_edge_spread();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_all_ports") begin
    test_found = 1;
    test_swap_all_ports();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_edge") begin
    test_found = 1;
    test_step_edge();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "lpi_arrival") begin
    test_found = 1;
    test_lpi_arrival();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "gate_random") begin
    test_found = 1;
    test_gate_random();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name.len() == 17 && test_name.substr(0, 15) == "express_latency_" &&
      test_name[16] >= 8'h31 && test_name[16] <= 8'h34) begin
    test_found = 1;
    test_express_latency(int'(test_name[16]) - 8'h30);
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "lpi_coverage") begin
    test_found = 1;
    test_lpi_coverage();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_at_offer") begin
    test_found = 1;
    test_step_at_offer();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "express_latency_mixed") begin
    test_found = 1;
    test_express_latency_mixed();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_in_silence") begin
    test_found = 1;
    test_swap_in_silence();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_hold_entry") begin
    test_found = 1;
    test_swap_hold_entry();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "base_time_lead") begin
    test_found = 1;
    test_base_time_lead();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "swap_near_entry_xg") begin
    test_found = 1;
    test_swap_near_entry_xg();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_in_commit") begin
    test_found = 1;
    test_step_in_commit();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "all_silent") begin
    test_found = 1;
    test_all_silent();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "withdrawn_offer") begin
    test_found = 1;
    test_withdrawn_offer();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "long_cycle_lpi") begin
    test_found = 1;
    test_long_cycle_lpi();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_wait_limit") begin
    test_found = 1;
    test_guard_wait_limit();
    test_finished = 1;
  end
end
