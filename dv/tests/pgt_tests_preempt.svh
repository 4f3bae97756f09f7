// Top-level tests: express bursts over queued preemptable frames

typedef struct {
  real start;
  real stop;
} burst_span_t;

// Watched 1G port, its preemptable frame starts and its idle wire runs while burst_watch is set
int burst_port = -1;
bit burst_watch = 0;
int burst_preempt_starts = 0;
burst_span_t burst_idle[$];

// Frames sent to the watched port, and the lengths of each class in the order of its queue
pgt_frame burst_sent[$];
int burst_lengths[8][$];

// PTP time of every core cycle while burst_watch is set, from burst_first_cycle on
longint burst_ptp[$];
longint unsigned burst_first_cycle = 0;

always @(negedge clk)
  if (burst_watch) begin
    if (burst_ptp.size() == 0) burst_first_cycle = u_tsu.cycle;
    burst_ptp.push_back(edges_ptp_in(u_tsu.cycle));
  end

// A wire cycle is idle when neither client transfers a beat and the merge model is past the gap
// of the last frame or cut
for (genvar index = 0; index < PGT_GE_PORTS; index++) begin : g_burst_watch
  bit in_frame = 0;
  bit idle_open = 0;
  real idle_from = 0.0;
  always @(posedge tx_clk[index+PGT_XG_PORTS]) begin
    bit express;
    bit preempt;
    bit idle;
    express = ge_tx_e_valid[index] && ge_tx_e_ready[index];
    preempt = ge_tx_p_valid[index] && ge_tx_p_ready[index];
    idle = !express && !preempt && g_ge[index].u_tx.gap_q == 0;
    if (burst_watch && burst_port == index + PGT_XG_PORTS) begin
      if (preempt && !in_frame) burst_preempt_starts++;
      if (preempt) in_frame = !ge_tx_p_last[index];
      if (idle && !idle_open) begin
        idle_open = 1;
        idle_from = $realtime;
      end
      if (!idle && idle_open) begin
        idle_open = 0;
        burst_idle.push_back('{idle_from, $realtime});
      end
    end
  end
end

// Queue one frame for the watched port
task automatic burst_send(int source, pgt_frame frame);
  burst_sent.push_back(frame);
  burst_lengths[frame.data[14][7:5]].push_back(frame.data.size());
  rx_send(source, frame);
endtask

task automatic burst_start(int port);
  burst_port = port;
  burst_sent.delete();
  burst_idle.delete();
  burst_ptp.delete();
  foreach (burst_lengths[c]) burst_lengths[c].delete();
  pgt_model_pkg::egress_log_enable = 1;
  burst_watch = 1;
endtask

// Wait for the next preemptable frame to begin on the watched client
task automatic burst_wait_preempt(int seen, longint limit_ns);
  longint deadline = longint'($time) + limit_ns;
  while (burst_preempt_starts <= seen && longint'($time) < deadline) wait_ns(20);
  if (burst_preempt_starts <= seen)
    fail($sformatf("no preemptable frame began on port %0d within %0d ns", burst_port, limit_ns));
endtask

// Every frame sent to the watched port reached it once, and none was dropped
task automatic burst_check_delivery();
  int delivered = 0;
  foreach (pgt_model_pkg::egress_log[i]) if (pgt_model_pkg::egress_log[i].port == burst_port) delivered++;
  $display("[%0t] %s: %0d of %0d frames delivered at port %0d, queue drops %0d, descriptor drops %0d",
           $time, test_name, delivered, burst_sent.size(), burst_port,
           pgt_model_pkg::counters[burst_port][PGT_CNT_DROP_QUEUE],
           pgt_model_pkg::counters[burst_port][PGT_CNT_DROP_DESC]);
  if (delivered != burst_sent.size())
    fail($sformatf("%0d of %0d frames delivered at port %0d", delivered, burst_sent.size(),
                   burst_port));
  if (pgt_model_pkg::counters[burst_port][PGT_CNT_DROP_QUEUE] != 0 ||
      pgt_model_pkg::counters[burst_port][PGT_CNT_DROP_DESC] != 0)
    fail($sformatf("frames dropped at port %0d", burst_port));
endtask

// Longest idle wire time, in port cycles, while a frame that could start had not ended. A frame
// can start L_max and the commit bound after the port sampled its last receive beat.
function automatic int burst_longest_idle(real source_period, output real at);
  real cycle = GE_PERIOD;
  real ready[$];
  real done[$];
  real finished[int];
  int longest = 0;
  at = 0.0;
  foreach (pgt_model_pkg::egress_log[i])
    if (pgt_model_pkg::egress_log[i].port == burst_port)
      finished[pgt_model_pkg::egress_log[i].id] = real'(pgt_model_pkg::egress_log[i].time_ns);
  foreach (burst_sent[i]) begin
    ready.push_back(real'(burst_sent[i].end_ns) + source_period + 232.0 * CORE_PERIOD +
                    3.0 * GE_PERIOD + real'(pgt_model_pkg::COMMIT_SPREAD_NS));
    done.push_back(finished.exists(burst_sent[i].id) ? finished[burst_sent[i].id] : 1.0e30);
  end
  foreach (burst_idle[r]) begin
    int run = 0;
    for (real t = burst_idle[r].start; t < burst_idle[r].stop - cycle / 2.0; t += cycle) begin
      bit waiting = 0;
      foreach (ready[i]) if (ready[i] <= t && t < done[i]) waiting = 1;
      run = waiting ? run + 1 : 0;
      if (run > longest) begin
        longest = run;
        at = t;
      end
    end
  end
  return longest;
endfunction

// The wire of the watched port is never idle for more than G while a frame could start
task automatic burst_check_idle(real source_period);
  real longest_at;
  int longest;
  longest = burst_longest_idle(source_period, longest_at);
  $display("[%0t] %s: longest idle wire with a frame waiting %0.1f ns (%0d port cycles) at %0.1f ns, limit G = 2 port cycles, %0d idle runs",
           $time, test_name, longest * GE_PERIOD, longest, longest_at, burst_idle.size());
  if (longest > 2)
    fail($sformatf("port %0d wire idle for %0.1f ns at %0.1f ns while a frame could start",
                   burst_port, longest * GE_PERIOD, longest_at));
endtask

// Express bursts over queued preemptable frames at 1G port 3, gate scheduler disabled. Each
// round sends 12 preemptable frames from 10G port 1, then, once the first of them is on the
// preemptable client, 16 express frames and 12 more preemptable frames from the same port.
task automatic test_preempt_burst();
  int port = 3;
  int source = 1;
  edges_learn();
  port_paths(port, 8'h0F, 1);
  burst_start(port);
  for (int round = 0; round < 3; round++) begin
    int seen = burst_preempt_starts;
    $display("[%0t] %s: round %0d, 12 preemptable frames queued", $time, test_name, round);
    for (int k = 0; k < 12; k++) burst_send(source, gate_frame_in(port, source, k % 4, 64, 463));
    burst_wait_preempt(seen, 20_000);
    $display("[%0t] %s: round %0d, first preemptable frame on the client, 16 express and 12 preemptable frames queued",
             $time, test_name, round);
    for (int k = 0; k < 16; k++) burst_send(source, gate_frame(port, source, 64, 4 + k % 4));
    for (int k = 0; k < 12; k++) burst_send(source, gate_frame_in(port, source, k % 4, 64, 463));
    drain(400_000, 500);
  end
  burst_watch = 0;
  burst_check_delivery();

  burst_check_idle(XG_PERIOD);
endtask

// Replay the guard model over the starts of the watched port that the offer monitor logged,
// with the limits and hold of the schedule model, and check every start against it. An express
// and a preemptable start in one cycle are taken express first, which only makes the model's
// preemptable projection the later of the two orders.
task automatic burst_replay(bit preemption, output int joins, output int joined_decisions);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(burst_port);
  pgt_model_pkg::pgt_guard guard = new(burst_port);
  pgt_tb_pkg::offer_event_t starts[$];
  int taken[8] = '{default: 0};
  int next_start = 0;
  int express_checked = 0;
  int preempt_checked = 0;
  int most_kept = 0;
  longint worst_express = 64'sd1 << 40;
  longint worst_preempt = 64'sd1 << 40;
  bit trace = $test$plusargs("BURST_TRACE");
  longint early = longint'($ceil(tolerance(burst_port)));
  joined_decisions = 0;

  // Starts of the port in decision order, express first within a cycle
  foreach (pgt_tb_pkg::offers_taken[i]) begin
    pgt_tb_pkg::offer_event_t offer = pgt_tb_pkg::offers_taken[i];
    if (offer.cycle >= burst_first_cycle && edges_offer_port(offer.where) == burst_port)
      starts.push_back(offer);
  end
  starts.sort(offer) with (2 * offer.cycle + longint'(offer.path));

  // Step the model one core cycle at a time. The scheduler evaluates hold edges early by their
  // synchronizer latency so that they reach the client within G, so hold counts as low from up
  // to G before the schedule's fall.
  for (int c = 0; c + 1 < burst_ptp.size(); c++) begin
    longint unsigned cycle = burst_first_cycle + longint'(c);
    longint now = burst_ptp[c];
    bit hold = model.hold(now) && model.hold(now + early);
    guard.hold_level(hold);
    while (next_start < starts.size() && starts[next_start].cycle <= cycle) begin
      pgt_tb_pkg::offer_event_t offer = starts[next_start];
      int length;
      next_start++;
      if (taken[offer.klass] >= burst_lengths[offer.klass].size()) begin
        fail($sformatf("port %0d: more class %0d starts than frames sent", burst_port,
                       offer.klass));
        continue;
      end
      length = burst_lengths[offer.klass][taken[offer.klass]++];
      if (offer.path == 0) begin
        longint slack = guard.limit_slack(length, preemption);
        longint close_room = 15 * model.until_close(offer.klass, now) -
            guard.need(1, length, preemption, 0);
        if (close_room < slack) slack = close_room;
        if (slack < worst_express) worst_express = slack;
        if (guard.joined() != 0) joined_decisions++;
        express_checked++;
        if (slack < 0)
          fail($sformatf("port %0d: class %0d express start in cycle %0d (%0d ns) fails the guard model by %0.2f ns, %0d limits kept, %0d joined",
                         burst_port, offer.klass, cycle, now, -real'(slack) / 15.0,
                         guard.pending(), guard.joined()));
        guard.start(1, length, preemption);
      end else begin
        longint limit = model.until_close(offer.klass, now);
        longint hold_limit = model.until_hold(now);
        bit whole = !preemption || model.close_lpi(offer.klass, now);
        longint room;
        if (model.hold(now) && !hold) begin
          hold_limit = model.until_hold(now + early) + early;
          if (hold_limit > pgt_gate_model_pkg::UNTIL_LIMIT) hold_limit = pgt_gate_model_pkg::UNTIL_LIMIT;
        end
        if (hold_limit < limit) limit = hold_limit;
        room = 15 * limit - guard.need(0, length, preemption, whole);
        if (room < worst_preempt) worst_preempt = room;
        preempt_checked++;
        if (hold || room < 0)
          fail($sformatf("port %0d: class %0d preemptable start in cycle %0d (%0d ns) fails the guard model by %0.2f ns%s",
                         burst_port, offer.klass, cycle, now, -real'(room) / 15.0,
                         hold ? " with hold high" : ""));
        guard.start(0, length, preemption, whole, limit);
      end
      if (guard.pending() > most_kept) most_kept = guard.pending();
      if (trace)
        $display("[%0t] %s: cycle %0d (%0d ns) class %0d %s start of %0d bytes, Rp %0.1f ns, Ex %0.1f ns, %0d limits kept, %0d joined, %0d joins",
                 $time, test_name, cycle, now, offer.klass, offer.path == 0 ? "express" : "preemptable",
                 length, real'(guard.preempt_left) / 15.0, real'(guard.express_left) / 15.0,
                 guard.pending(), guard.joined(), guard.joins);
    end
    guard.advance(hold, preemption, 15 * (burst_ptp[c+1] - now));
  end
  joins = guard.joins;
  $display("[%0t] %s: port %0d, guard model replayed over %0d express and %0d preemptable starts, least slack %0.2f ns and %0.2f ns",
           $time, test_name, burst_port, express_checked, preempt_checked,
           real'(worst_express) / 15.0, real'(worst_preempt) / 15.0);
  $display("[%0t] %s: port %0d, at most %0d limits kept, %0d joins, %0d express decisions while a joined entry binds",
           $time, test_name, burst_port, most_kept, joins, joined_decisions);
  if (express_checked + preempt_checked != burst_sent.size())
    fail($sformatf("port %0d: %0d starts logged for %0d frames", burst_port,
                   express_checked + preempt_checked, burst_sent.size()));
endtask

// Guard limits joined at 1G port 3 under a 60 us list that closes classes 1 to 3 for its last
// 10 us, while class 0 and the express classes 4 to 7 stay open. Frames of one class admitted
// against one close keep a single limit between them, so with an express class a 1G port keeps
// at most seven real closes and every join lands on a saturated limit of class 0.
//
// A saturated limit stays kept only while the next preemptable start comes more than that
// frame's wire time after it. Express frames of 64 bytes from 10G port 0, one every 1.3 us over
// a backlog of 64-byte class 0 frames from 10G port 1, make the wire alternate. A 64-byte frame
// cannot be cut, so each express frame moves Pp ahead of the wire by Nc, and after some 20 of
// them more than eight frames are pending and later starts join.
task automatic test_guard_join();
  int port = 3;
  int backlog = 90;
  int paced = 80;
  longint spacing = 1300;
  longint base;
  longint paced_from;
  int joins;
  int joined_decisions;
  int seen;
  edges_learn();
  port_paths(port, 8'h0F, 1);
  base = ptp_now() + 30_000;
  gate_list(port, base, 60_000, '{8'hFF, 8'hF1}, '{0, 0}, '{50_000, 10_000});
  burst_start(port);

  // Queue the class 0 backlog
  wait_until(base + 1000);
  seen = burst_preempt_starts;
  for (int k = 0; k < backlog; k++) burst_send(1, gate_frame(port, 1, 64, 0));
  burst_wait_preempt(seen, 20_000);
  $display("[%0t] %s: %0d class 0 frames of 64 bytes queued, the first on the preemptable client",
           $time, test_name, backlog);

  // Pace express frames over the backlog
  paced_from = ptp_now();
  for (int k = 0; k < paced; k++) begin
    burst_send(0, gate_frame(port, 0, 64, 4 + k % 4));
    wait_until(paced_from + (k + 1) * spacing);
    if (k % 20 == 19)
      $display("[%0t] %s: %0d express frames paced, %0d preemptable starts", $time, test_name,
               k + 1, burst_preempt_starts);
  end

  // Check delivery, the idle wire and the replayed guard model
  drain(200_000, 500);
  burst_watch = 0;
  burst_check_delivery();
  burst_check_idle(XG_PERIOD);
  burst_replay(1, joins, joined_decisions);
  if (joins == 0) fail("the guard model joined no limits, so the case is not reached");
  else if (joined_decisions == 0) fail("no express frame was decided while a joined entry binds");
  check_gate_edges(8'h08, base);
endtask

initial begin
  wait (test_started);
  if (test_name == "preempt_burst") begin
    test_found = 1;
    test_preempt_burst();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_join") begin
    test_found = 1;
    test_guard_join();
    test_finished = 1;
  end
end
