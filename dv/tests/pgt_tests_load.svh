// Top-level tests: steady preemptable load

localparam real LOAD_COMMIT_NS = 100.0;
localparam int LOAD_CYCLE = 4000;
localparam int LOAD_CLOSED = 2000;

// Wire monitor state, by egress port
bit load_watch = 0;
bit load_express = 0;
real load_blocked_until[8];
real load_idle_run[8];
real load_idle_worst[8];
real load_idle_worst_at[8];
real load_idle_clean[8];
int load_queued_worst[8];
int load_queued_clean[8];

// L_max of a port in ns
function automatic real load_lead(int port);
  return 232.0 * CORE_PERIOD + 3.0 * (port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD);
endfunction

function automatic real load_edge(int port);
  return 2.0 * (port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD);
endfunction

// Sources of the class 0 stream and the express frame of each egress port. Each 10G port feeds
// the other and each 1G port the one below it, so every stream has an ingress line of its own
// rate. The 10G ports carry four express frames a cycle each besides, which keeps them at 95%.
function automatic int load_source(int port);
  return port < PGT_XG_PORTS ? 1 - port : 2 + (port - 1) % 6;
endfunction

function automatic int load_express_source(int port);
  return port == 0 || port >= 5 ? 1 : 0;
endfunction

function automatic pgt_frame load_frame(int port, int source, int pcp, int serial,
                                        int length = 64);
  pgt_frame frame = power_frame(power_station(port), power_station(source, 2), length, pcp,
                                port * 16 + pcp);
  frame.data[18] = 8'(serial >> 8);
  frame.data[19] = 8'(serial);
  return frame;
endfunction

// A frame is waiting when it could start: L_max and the commit bound have passed since its
// last beat was sampled, and it is not the frame open on its client. Optional frames may be
// gone from the switch, so they do not count.
function automatic bit load_waiting(int port, bit preempt_open, bit express_open);
  if ($realtime < load_blocked_until[port]) return 0;
  for (int klass = 0; klass < 8; klass += 7) begin
    int ready = 0;
    int needed = 1 + (klass == 0 ? int'(preempt_open) : int'(express_open));
    if (klass == 7 && !load_express) break;
    foreach (pgt_model_pkg::expected[port][klass][i]) begin
      pgt_frame frame = pgt_model_pkg::expected[port][klass][i];
      real due = real'(frame.end_ns) + rx_period[frame.source] + LOAD_COMMIT_NS + load_lead(port);
      if (frame.optional || due > $realtime) continue;
      ready++;
      if (ready >= needed) return 1;
    end
  end
  return 0;
endfunction

// The model still follows the switch: no scoreboard error and no frame dropped
function automatic bit load_model_clean();
  if (pgt_model_pkg::errors != 0) return 0;
  for (int port = 0; port < 8; port++)
    if (pgt_model_pkg::counters[port][PGT_CNT_RX_NO_CELL] != 0 ||
        pgt_model_pkg::counters[port][PGT_CNT_DROP_QUEUE] != 0 ||
        pgt_model_pkg::counters[port][PGT_CNT_DROP_DESC] != 0)
      return 0;
  return 1;
endfunction

// One port cycle: busy when a beat transfers, the MAC model counts out a gap or it cuts a frame
function automatic void load_sample(int port, bit busy, bit preempt_open, bit express_open);
  int queued = pgt_model_pkg::expected[port][0].size();
  if (load_express) queued += pgt_model_pkg::expected[port][7].size();
  if (queued > load_queued_worst[port]) load_queued_worst[port] = queued;
  if (queued > load_queued_clean[port] && load_model_clean())
    load_queued_clean[port] = queued;
  if (busy || !load_waiting(port, preempt_open, express_open)) begin
    load_idle_run[port] = 0.0;
    return;
  end
  load_idle_run[port] += tx_period[port];
  if (load_idle_run[port] > load_idle_worst[port]) begin
    load_idle_worst[port] = load_idle_run[port];
    load_idle_worst_at[port] = pgt_gate_model_pkg::ptp_at($realtime);
  end
  if (load_idle_run[port] > load_idle_clean[port] && load_model_clean())
    load_idle_clean[port] = load_idle_run[port];
endfunction

// Sample between edges, where the client and MAC model values of the next edge are settled
for (genvar port = 0; port < 8; port++) begin : g_load_wire
  if (port < PGT_XG_PORTS) begin : g_port
    always @(negedge tx_clk[port])
      if (load_watch)
        load_sample(port, xg_tx_e_valid[port] && xg_tx_e_ready[port] ||
                          xg_tx_p_valid[port] && xg_tx_p_ready[port] ||
                          g_xg[port].u_tx.gap_q != 0 || g_xg[port].u_tx.preempt_now,
                    g_xg[port].u_tx.p_open, g_xg[port].u_tx.e_open);
  end else begin : g_port
    always @(negedge tx_clk[port])
      if (load_watch)
        load_sample(port, ge_tx_e_valid[port-PGT_XG_PORTS] && ge_tx_e_ready[port-PGT_XG_PORTS] ||
                          ge_tx_p_valid[port-PGT_XG_PORTS] && ge_tx_p_ready[port-PGT_XG_PORTS] ||
                          g_ge[port-PGT_XG_PORTS].u_tx.gap_q != 0 ||
                          g_ge[port-PGT_XG_PORTS].u_tx.preempt_now,
                    g_ge[port-PGT_XG_PORTS].u_tx.p_open, g_ge[port-PGT_XG_PORTS].u_tx.e_open);
  end
end

function automatic void load_monitor_clear();
  for (int port = 0; port < 8; port++) begin
    load_blocked_until[port] = 0.0;
    load_idle_run[port] = 0.0;
    load_idle_worst[port] = 0.0;
    load_idle_worst_at[port] = 0.0;
    load_idle_clean[port] = 0.0;
    load_queued_worst[port] = 0;
    load_queued_clean[port] = 0;
  end
endfunction

// Class 0 frames for one port at a fixed period until a PTP time
task automatic load_feed(int port, longint stop);
  int source = load_source(port);
  real period = port < PGT_XG_PORTS ? 80.0 : 1000.0;
  fork
    begin
      int serial = 0;
      while (ptp_now() < stop) begin
        rx_send(source, load_frame(port, source, 0, serial));
        serial++;
        #(period);
      end
    end
  join_none
endtask

function automatic string load_queue_text();
  string text = "";
  for (int port = 0; port < 8; port++)
    text = {text, $sformatf(" %0d", pgt_model_pkg::expected[port][0].size())};
  return text;
endfunction

// Longest idle wire with a frame waiting, and the largest queue, by port. Once a frame is
// dropped the model may have kept a frame that the switch dropped, or the other way round, so
// the figures before the first drop or scoreboard error are given as well.
function automatic void load_report(string what, bit [7:0] ports);
  for (int port = 0; port < 8; port++) begin
    if (!ports[port]) continue;
    $display("[%0t] %s: port %0d, longest idle wire with a frame waiting %0.1f ns (at %0.1f ns), %0.1f ns before the first drop or scoreboard error, limit %0.1f ns, at most %0d frames queued (%0d before then)",
             $time, test_name, port, load_idle_worst[port], load_idle_worst_at[port],
             load_idle_clean[port], load_edge(port), load_queued_worst[port],
             load_queued_clean[port]);
    if (load_idle_worst[port] > load_edge(port))
      fail($sformatf("port %0d %s: wire idle for %0.1f ns with a frame waiting, limit %0.1f ns", port,
                     what, load_idle_worst[port], load_edge(port)));
  end
endfunction

// Every counter of a dropped or cut frame reads zero
task automatic load_check_drops();
  int indices[$] = '{PGT_CNT_RX_ERROR, PGT_CNT_RX_RUNT, PGT_CNT_RX_OVERSIZE, PGT_CNT_RX_TRUNCATED,
                     PGT_CNT_RX_NO_CELL, PGT_CNT_DROP_QUEUE, PGT_CNT_DROP_DESC,
                     PGT_CNT_TX_UNDERRUN, PGT_CNT_FILTERED, PGT_CNT_DROP_NO_PORT};
  string names[$] = '{"RX_ERROR", "RUNT", "OVERSIZE", "TRUNCATED", "NO_CELL", "DROP_QUEUE",
                      "DROP_DESC", "TX_UNDERRUN", "FILTERED", "DROP_NO_PORT"};
  int nonzero = 0;
  for (int port = 0; port < 8; port++) begin
    foreach (indices[k]) begin
      logic [31:0] value;
      reg_read(counter_address(port, indices[k]), value);
      if (value != 0) begin
        nonzero++;
        fail($sformatf("port %0d %s reads %0d", port, names[k], value));
      end
    end
  end
  $display("[%0t] %s: drop counters read, %0d not zero", $time, test_name, nonzero);
endtask

// Every port with class 0 preemptable and class 7 express under the list [0x01, 2 us][0x81,
// 2 us], a steady class 0 stream and one express frame a cycle waiting for its opening, with
// or without a step of 3 ns before every opening
task automatic load_run(bit stepped);
  longint base;
  int cycles = 150;
  longint last_step = 0;
  real realign_ns = 100 * 8 * CORE_PERIOD + 500.0;
  void'($value$plusargs("CYCLES=%d", cycles));
  power_learn();
  for (int port = 0; port < 8; port++) port_paths(port, 8'h01, 1);
  base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, base, LOAD_CYCLE, '{8'h01, 8'h81}, '{0, 0},
              '{LOAD_CLOSED, LOAD_CYCLE - LOAD_CLOSED});
  $display("[%0t] %s: %0d cycles of %0d ns from %0d ns, class 0 every 80 ns (10G) or 1,000 ns (1G)%s",
           $time, test_name, cycles, LOAD_CYCLE, base,
           stepped ? ", a step of 3 ns before every opening" : "");

  // Start the streams a cycle early, so that the queues are settled at the base time
  wait_until(base - LOAD_CYCLE);
  for (int port = 0; port < 8; port++) load_feed(port, base + cycles * LOAD_CYCLE);
  wait_until(base);
  load_monitor_clear();
  load_watch = 1;

  for (int round = 0; round < cycles; round++) begin
    longint opening = base + round * LOAD_CYCLE + LOAD_CLOSED;

    // One express frame for every port at the cycle start
    wait_until(base + round * LOAD_CYCLE);
    for (int port = 0; port < 8; port++) begin
      int source = load_express_source(port);
      rx_send(source, load_frame(port, source, 7, round));
    end

    // Step 460 to 311 ns before the opening. The gates stay closed until each port has
    // realigned, so no frame counts as waiting until L_max after the bound of its port.
    if (stepped) begin
      wait_until(opening - 460 + round);
      pgt_gate_model_pkg::exempt(real'($realtime) + realign_ns + 500.0 + 411.0);
      u_tsu.step_by(round % 2 == 0 ? 3 : -3);
      foreach (pgt_gate_model_pkg::ports[p]) pgt_gate_model_pkg::ports[p].window_stop = -1;
      for (int port = 0; port < 8; port++)
        load_blocked_until[port] = $realtime + 100.0 * (port + 1) * CORE_PERIOD + load_lead(port);
      last_step = ptp_now();
    end
    if (round % 25 == 24)
      $display("[%0t] %s: %0d cycles, class 0 frames queued by port%s", $time, test_name,
               round + 1, load_queue_text());
  end
  wait_until(base + cycles * LOAD_CYCLE);
  $display("[%0t] %s: after %0d cycles, class 0 frames queued by port%s", $time, test_name,
           cycles, load_queue_text());
  drain(400_000);
  load_watch = 0;
  load_report("under load", 8'hFF);
  load_check_drops();
  check_gate_edges(8'hFF, stepped ? last_step + 3000 : base);
endtask

task automatic test_preempt_load();
  load_run(0);
endtask

task automatic test_preempt_load_step();
  load_run(1);
endtask

initial begin
  wait (test_started);
  if (test_name == "preempt_load") begin
    test_found = 1;
    test_preempt_load();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "preempt_load_step") begin
    test_found = 1;
    test_preempt_load_step();
    test_finished = 1;
  end
end

// A frame still in the model's list of a port and class
function automatic bit load_listed(int port, int klass, int id);
  foreach (pgt_model_pkg::expected[port][klass][i])
    if (pgt_model_pkg::expected[port][klass][i].id == id) return 1;
  return 0;
endfunction

// Release the model's replicas of frames that a transmit reset aborted. They left the model's
// list when a later frame of their source was sent, and the switch has returned their cells.
function automatic void load_forget_aborted(int port);
  for (int c = 0; c < 8; c++) begin
    int q = port * 8 + c;
    for (int i = pgt_model_pkg::queued[q].size() - 1; i >= 0; i--)
      if (!load_listed(port, c, pgt_model_pkg::queued[q][i].frame.id)) begin
        pgt_model_pkg::release_replica(pgt_model_pkg::queued[q][i]);
        pgt_model_pkg::queued[q].delete(i);
      end
  end
  for (int path = 0; path < 2; path++) begin
    pgt_model_pkg::pgt_replica replica = pgt_model_pkg::in_progress[port][path];
    if (replica == null || load_listed(port, replica.queue % 8, replica.frame.id)) continue;
    pgt_model_pkg::release_replica(replica);
    pgt_model_pkg::in_progress[port][path] = null;
    pgt_model_pkg::start_next(port, path);
  end
endfunction

// Transmit resets of 1G port 4 under class 0 preemptable and class 7 express traffic with
// preemption active and no list. Each round builds a backlog from two class 0 sources, puts an
// express frame on the wire near the reset, and cuts the port at a random moment. The frames
// at the head of each queue may have been started and aborted, so the first five of each
// (the four descriptors and the frame being read) become optional. After the release the
// wire may stay idle for L_max, and then for no more than G while a frame waits.
task automatic test_preempt_tx_reset();
  int port = 4;
  int sources[2] = '{2, 5};
  int express_source = 3;
  int rounds = 12;
  int serial = 0;
  void'($value$plusargs("ROUNDS=%d", rounds));
  power_learn();
  port_paths(port, 8'h01, 1);
  load_monitor_clear();
  load_express = 1;
  load_watch = 1;
  pgt_model_pkg::aborts_allowed[port] = 1;

  for (int round = 0; round < rounds; round++) begin
    longint reset_at;
    longint hold_ns;
    int waiting = 0;
    int lost_before = pgt_model_pkg::optional_dropped;
    real worst_before;
    real worst_before_at;
    real release_ns;
    real first_ns;
    pgt_frame frame;

    // Backlog of class 0 frames with express frames among them
    for (int i = 0; i < 10; i++)
      foreach (sources[s])
        rx_send(sources[s], load_frame(port, sources[s], 0, serial++, $urandom_range(64, 600)));
    for (int i = 0; i < 6; i++) begin
      frame = load_frame(port, express_source, 7, serial++, $urandom_range(64, 300));
      frame.gap = $urandom_range(100, 500);
      rx_send(express_source, frame);
    end
    while (rx_busy() != 0) wait_ns(100);

    // An express frame whose last beat ends 300 to 1,100 ns before the reset
    reset_at = longint'($time) + 3000 + $urandom_range(0, 2000);
    frame = load_frame(port, express_source, 7, serial++, $urandom_range(64, 200));
    wait_ns(reset_at - longint'($time) - 300 - 8 * frame.data.size() - $urandom_range(0, 800));
    rx_send(express_source, frame);
    wait_ns(reset_at - longint'($time));

    // Cut the transmit side
    for (int c = 0; c < 8; c++)
      foreach (pgt_model_pkg::expected[port][c][i]) begin
        if (i < 5) pgt_model_pkg::expected[port][c][i].optional = 1;
        else waiting++;
      end
    pgt_model_pkg::tx_down[port] = 1;
    pgt_model_pkg::calls::abort_port(port);
    load_blocked_until[port] = 1.0e30;
    worst_before = load_idle_worst[port];
    worst_before_at = load_idle_worst_at[port];
    load_idle_worst[port] = 0.0;
    #(0.2);
    tx_rst_n[port] = 0;
    hold_ns = 500 + $urandom_range(0, 2500);
    wait_ns(hold_ns);

    // Release and watch the wire while the queue drains
    tx_edge(port);
    tx_rst_n[port] <= 1;
    pgt_model_pkg::tx_down[port] = 0;
    release_ns = $realtime;
    load_blocked_until[port] = release_ns + load_lead(port);
    first_ns = -1.0;
    while (first_ns < 0 && $realtime < release_ns + 20_000.0) begin
      tx_edge(port);
      if (tx_offered(port)) first_ns = $realtime - release_ns;
    end
    while (pgt_model_pkg::calls::pending() != 0 && longint'($time) < reset_at + 200_000)
      wait_ns(200);
    load_forget_aborted(port);
    $display("[%0t] %s: round %0d, reset of %0d ns released at %0.1f ns, %0d frames certain to wait, %0d optional frames lost, first beat %0.1f ns after the release, longest idle wire with a frame waiting %0.1f ns",
             $time, test_name, round, hold_ns, pgt_gate_model_pkg::ptp_at(release_ns), waiting,
             pgt_model_pkg::optional_dropped - lost_before, first_ns, load_idle_worst[port]);
    if (load_idle_worst[port] > load_edge(port))
      fail($sformatf("round %0d: wire idle for %0.1f ns after the reset with a frame waiting, limit %0.1f ns",
                     round, load_idle_worst[port], load_edge(port)));
    if (waiting == 0) fail($sformatf("round %0d: no frame certain to wait at the reset", round));
    if (worst_before > load_idle_worst[port]) begin
      load_idle_worst[port] = worst_before;
      load_idle_worst_at[port] = worst_before_at;
    end
  end
  drain();
  load_watch = 0;
  load_report("around transmit resets", 8'(1 << port));
  load_check_drops();
  pgt_model_pkg::aborts_allowed[port] = 0;
endtask

initial begin
  wait (test_started);
  if (test_name == "preempt_tx_reset") begin
    test_found = 1;
    test_preempt_tx_reset();
    test_finished = 1;
  end
end
