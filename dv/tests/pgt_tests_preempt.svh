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

// Simulation time at which the watch began, with both paths of the port idle
real burst_from = 0.0;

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
  burst_openings.delete();
  foreach (burst_lengths[c]) burst_lengths[c].delete();
  pgt_model_pkg::egress_log_enable = 1;
  burst_from = $realtime;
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

// Every preemptable frame of the watched port presented behind the express frames started
// before it
task automatic burst_check_order();
  int judged;
  real least_lead;
  real express_taken[$];
  real preempt_taken[$];
  string problem;
  foreach (pgt_tb_pkg::offers_taken[i]) begin
    pgt_tb_pkg::offer_event_t offer = pgt_tb_pkg::offers_taken[i];
    if (offer.at < burst_from || edges_offer_port(offer.where) != burst_port) continue;
    if (offer.path == 0) express_taken.push_back(offer.at);
    else preempt_taken.push_back(offer.at);
  end
  problem = pgt_gate_model_pkg::check_order(burst_port, burst_from, express_taken, preempt_taken,
                                            judged, least_lead);
  $display("[%0t] %s: port %0d, %0d preemptable frames judged against the express frames started before them, least lead %0.1f ns",
           $time, test_name, burst_port, judged, least_lead);
  if (problem != "") fail($sformatf("port %0d: %s", burst_port, problem));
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
  burst_check_order();

  burst_check_idle(XG_PERIOD);
endtask

// Class 7 openings of the watched port at whose decision the express frame at the head must be
// offered whenever the guard model passes it
longint burst_openings[$];

// Replay the guard model over the starts of the watched port that the offer monitor logged,
// with the limits and hold of the schedule model, and check every start against it. An express
// and a preemptable start in one cycle are taken express first, which only makes the model's
// preemptable projection the later of the two orders.
task automatic burst_replay(bit preemption, output int joins, output int joined_decisions);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(burst_port);
  pgt_model_pkg::pgt_guard guard = new(burst_port);
  pgt_tb_pkg::offer_event_t starts[$];
  longint unsigned decisions[$];
  longint lead = burst_port < PGT_XG_PORTS ? 406 : 411;
  longint early = longint'($ceil(tolerance(burst_port)));
  int taken[8] = '{default: 0};
  int next_start = 0;
  int next_opening = 0;
  int openings_passed = 0;
  int openings_offered = 0;
  int express_checked = 0;
  int preempt_checked = 0;
  int most_kept = 0;
  longint worst_express = 64'sd1 << 40;
  longint worst_preempt = 64'sd1 << 40;
  bit trace = $test$plusargs("BURST_TRACE");
  joined_decisions = 0;

  // Starts of the port in decision order, express first within a cycle
  foreach (pgt_tb_pkg::offers_taken[i]) begin
    pgt_tb_pkg::offer_event_t offer = pgt_tb_pkg::offers_taken[i];
    if (offer.cycle >= burst_first_cycle && edges_offer_port(offer.where) == burst_port)
      starts.push_back(offer);
  end
  starts.sort(offer) with (2 * offer.cycle + longint'(offer.path));

  // Decision cycle of each opening, three cycles after the gate counts as open
  foreach (burst_openings[k]) begin
    longint unsigned found = 0;
    foreach (burst_ptp[c])
      if (burst_ptp[c] >= burst_openings[k] - lead) begin
        found = burst_first_cycle + longint'(c) + 3;
        break;
      end
    decisions.push_back(found);
  end

  // Step the model one core cycle at a time. The scheduler evaluates hold edges early by their
  // synchronizer latency so that they reach the client within G, so hold counts as low from up
  // to G before the schedule's fall.
  for (int c = 0; c + 1 < burst_ptp.size(); c++) begin
    longint unsigned cycle = burst_first_cycle + longint'(c);
    longint now = burst_ptp[c];
    bit hold = model.hold(now) && model.hold(now + early);
    guard.hold_level(hold);

    // An express frame that the model passes at the decision of its opening is offered in it
    while (next_opening < decisions.size() && decisions[next_opening] <= cycle) begin
      bit offered = 0;
      bit passes;
      if (decisions[next_opening] < cycle || taken[7] >= burst_lengths[7].size()) begin
        fail($sformatf("opening %0d at %0d ns has no decision cycle or no express frame left",
                       next_opening, burst_openings[next_opening]));
        next_opening++;
        continue;
      end
      passes = guard.passes(1, burst_lengths[7][taken[7]], preemption, 0,
                            model.until_close(7, now));
      for (int i = next_start; i < starts.size() && starts[i].cycle <= cycle; i++)
        if (starts[i].path == 0 && starts[i].klass == 7) offered = 1;
      if (passes) openings_passed++;
      if (passes && offered) openings_offered++;
      if (passes && !offered)
        fail($sformatf("port %0d: the express frame at the opening at %0d ns passes the guard model in its decision cycle %0d but is not offered",
                       burst_port, burst_openings[next_opening], cycle));
      next_opening++;
    end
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
  if (decisions.size() != 0)
    $display("[%0t] %s: port %0d, %0d openings, the guard model passes the express frame at %0d of their decisions, %0d of them offered there",
             $time, test_name, burst_port, decisions.size(), openings_passed, openings_offered);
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
  burst_check_order();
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

// Idle wire of the watched port while the schedule has hold low and a class 0 frame could start.
// Each run is kept with its bound, L_max + min(D, Np) + G of the frame at the head plus the 1 ns
// by which Uh may fall short: a frame that fails its guard test at the first decision after the
// path frees has hold rise within that time of the wire's end.
typedef struct {
  real start;
  real stop;
  real bound;
} resume_idle_t;

int resume_port = -1;
bit resume_watch = 0;
resume_idle_t resume_idle[$];
real resume_from = -1.0;
real resume_bound = 0.0;
real resume_rise = 1.0e30;

// Class 0 frames sent to the watched port, by length in queue order
int resume_lengths[$];

// The class 0 frame that could start: the first behind the one open on the preemptable client,
// once L_max and the commit bound have passed since the port sampled its last receive beat
function automatic bit resume_waiting(int port, bit preempt_open, output int length);
  int skip = int'(preempt_open);
  length = 0;
  foreach (pgt_model_pkg::expected[port][0][i]) begin
    pgt_frame frame = pgt_model_pkg::expected[port][0][i];
    real due;
    if (frame.optional) continue;
    if (skip > 0) begin
      skip--;
      continue;
    end
    due = real'(frame.end_ns) + rx_period[frame.source] +
        real'(pgt_model_pkg::COMMIT_SPREAD_NS) + load_lead(port);
    length = frame.data.size();
    return due <= $realtime;
  end
  return 0;
endfunction

// Bound of an idle run in ns, from the guard model's constants
function automatic real resume_limit(int port, int length);
  pgt_model_pkg::pgt_guard guard = new(port);
  return real'(guard.latency() + guard.amount(0, length, 0) + guard.edge_units()) / 15.0 + 1.0;
endfunction

// One port cycle, sampled between edges for the wire slot that starts at the next edge
function automatic void resume_sample(int port, bit busy, bit preempt_open);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  real slot = $realtime + tx_period[port] / 2.0;
  longint now = longint'(pgt_gate_model_pkg::ptp_at($realtime));
  bit hold = model.hold(now);
  int length;
  bit waiting = !hold && resume_waiting(port, preempt_open, length);
  if (!busy && waiting) begin
    longint hold_in = model.until_hold(now);
    if (resume_from < 0) begin
      resume_from = slot;
      resume_bound = resume_limit(port, length);
    end
    resume_rise = hold_in < pgt_gate_model_pkg::UNTIL_LIMIT ?
        real'(now + hold_in) - pgt_gate_model_pkg::ptp_offset_ns : 1.0e30;
  end else if (resume_from >= 0) begin
    real stop = hold && resume_rise < slot ? resume_rise : slot;
    resume_idle.push_back('{resume_from, stop, resume_bound});
    resume_from = -1.0;
    resume_rise = 1.0e30;
  end
endfunction

for (genvar port = 0; port < 8; port++) begin : g_resume_wire
  if (port < PGT_XG_PORTS) begin : g_port
    always @(negedge tx_clk[port])
      if (resume_watch && resume_port == port)
        resume_sample(port, xg_tx_e_valid[port] && xg_tx_e_ready[port] ||
                            xg_tx_p_valid[port] && xg_tx_p_ready[port] ||
                            g_xg[port].u_tx.gap_q != 0 || g_xg[port].u_tx.preempt_now,
                      g_xg[port].u_tx.p_open);
  end else begin : g_port
    always @(negedge tx_clk[port])
      if (resume_watch && resume_port == port)
        resume_sample(port, ge_tx_e_valid[port-PGT_XG_PORTS] && ge_tx_e_ready[port-PGT_XG_PORTS] ||
                            ge_tx_p_valid[port-PGT_XG_PORTS] && ge_tx_p_ready[port-PGT_XG_PORTS] ||
                            g_ge[port-PGT_XG_PORTS].u_tx.gap_q != 0 ||
                            g_ge[port-PGT_XG_PORTS].u_tx.preempt_now,
                      g_ge[port-PGT_XG_PORTS].u_tx.p_open);
  end
end

// Destination of the watched port, placed by a static entry that sends it there alone
function automatic bit [47:0] resume_station(int port);
  return {8'h02, 8'h00, 8'h00, 8'h60, 8'(port), 8'h01};
endfunction

function automatic pgt_frame resume_frame(int port, int source, int pcp, int length);
  pgt_frame frame = power_frame(resume_station(port), power_station(source, 2), length, pcp,
                                source * 16 + pcp);
  frame.data[18] = 8'(burst_sent.size() >> 8);
  frame.data[19] = 8'(burst_sent.size());
  return frame;
endfunction

task automatic resume_send(int port, int source, int pcp, int length);
  if (pcp == 0) resume_lengths.push_back(length);
  burst_send(source, resume_frame(port, source, pcp, length));
endtask

// Wire time in ns of the class 0 frames sent to the watched port and not yet sent by it. The
// frame on the wire counts whole.
function automatic real resume_backlog(int port);
  pgt_model_pkg::pgt_guard guard = new(port);
  int sent = 0;
  real total = 0.0;
  foreach (pgt_model_pkg::egress_log[i])
    if (pgt_model_pkg::egress_log[i].port == port && pgt_model_pkg::egress_log[i].klass == 0) sent++;
  for (int i = sent; i < resume_lengths.size(); i++)
    total += real'(guard.wire_time(resume_lengths[i])) / 15.0;
  return total;
endfunction

// Class 0 length: one frame in three of 64 to 263 bytes, the others of 700 to 1,518 bytes
function automatic int resume_length(int serial);
  return serial % 3 == 0 ? $urandom_range(64, 263) : $urandom_range(700, 1518);
endfunction

// Set up the watched port: classes 0 to 6 preemptable with preemption active, class 7 express
task automatic resume_setup(int port, int threshold);
  port_paths(port, 8'h7F, 1);
  ports_static_station(resume_station(port), port, 0);
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (port * 8)), 32'(threshold));
  resume_lengths.delete();
  resume_idle.delete();
  resume_from = -1.0;
  resume_port = port;
  burst_start(port);
  resume_watch = 1;
endtask

// Check the gate edges, stop the list, drain, and check the figures of the watched port: every
// frame sent and none dropped, the idle wire within its bound (when asked), every start against
// the replayed guard model, and every preemptable frame presented behind the express frames
// started before it
task automatic resume_finish(bit check_idle, longint base);
  int port = burst_port;
  logic [31:0] drop_queue;
  logic [31:0] drop_desc;
  real longest = 0.0;
  real longest_bound = 0.0;
  real longest_at = 0.0;
  real worst_excess = -1.0e30;
  int over = 0;
  int joins;
  int joined_decisions;
  check_gate_edges(8'(1 << port), base);

  // Stop the list, keeping the schedule model's past for the replay
  pgt_gate_model_pkg::port_model(port).stop(ptp_now());
  reg_write(gate_address(port, PGT_REG_GATE_CTRL), 0);
  drain(1_000_000, 2000);
  resume_watch = 0;
  burst_watch = 0;
  if (resume_from >= 0) begin
    resume_idle.push_back('{resume_from, $realtime, resume_bound});
    resume_from = -1.0;
  end

  // Idle wire with hold low while a class 0 frame waits
  foreach (resume_idle[i]) begin
    real run = resume_idle[i].stop - resume_idle[i].start;
    if (run > longest) begin
      longest = run;
      longest_bound = resume_idle[i].bound;
      longest_at = pgt_gate_model_pkg::ptp_at(resume_idle[i].start);
    end
    if (run - resume_idle[i].bound > worst_excess) worst_excess = run - resume_idle[i].bound;
    if (run > resume_idle[i].bound) begin
      over++;
      if (check_idle && over <= 12)
        fail($sformatf("port %0d wire idle for %0.1f ns from %0.1f ns with hold low and a class 0 frame waiting, bound %0.1f ns",
                       port, run, pgt_gate_model_pkg::ptp_at(resume_idle[i].start),
                       resume_idle[i].bound));
    end
  end
  $display("[%0t] %s: port %0d, longest idle wire with hold low while a class 0 frame waits %0.1f ns at %0.1f ns (bound %0.1f ns), %0d of %0d idle runs over their bound%s",
           $time, test_name, port, longest, longest_at, longest_bound, over, resume_idle.size(),
           check_idle ? "" : ", not judged here");

  // Drops counted by the switch and the worst express frame against its close
  reg_read(counter_address(port, PGT_CNT_DROP_QUEUE), drop_queue);
  reg_read(counter_address(port, PGT_CNT_DROP_DESC), drop_desc);
  $display("[%0t] %s: port %0d, DROP_QUEUE %0d, DROP_DESC %0d, worst express margin to its close %0.1f ns (%0.1f ns over it, G = %0.1f ns)",
           $time, test_name, port, drop_queue, drop_desc, pgt_gate_model_pkg::worst_close_margin,
           pgt_gate_model_pkg::worst_close_margin < 0 ? -pgt_gate_model_pkg::worst_close_margin : 0.0,
           tolerance(port));
  if (drop_queue != 0 || drop_desc != 0)
    fail($sformatf("port %0d dropped %0d frames at its queue threshold and %0d for descriptors",
                   port, drop_queue, drop_desc));
  burst_check_delivery();

  // Start order at the clients and the guard model over the starts seen
  burst_check_order();
  burst_replay(1, joins, joined_decisions);
endtask

// Hold windows at a port saturated with class 0 frames. Entry 0 opens classes 0 and 7 with hold
// set for held ns and entry 1 opens class 0 and releases hold for 30 us, HOLD_ADVANCE 1,200 ns,
// so hold is low for 28.8 us of each cycle. 3 us before each cycle start express_count class 7
// frames of 64 bytes arrive from express_source and wait for the opening. 1 us after it, class 0
// frames from source top up the port's class 0 backlog to more than the 28.8 us plus one
// 1,518-byte frame, so that a class 0 frame is on the wire at every hold rise and is paused.
task automatic resume_run(int port, int express_source, int source, longint held,
                          int express_count);
  pgt_model_pkg::pgt_guard guard = new(port);
  longint cycle = held + 30_000;
  longint low = 30_000 - 1200;
  real target = real'(low) + real'(guard.wire_time(1518)) / 15.0;
  int cycles = 14;
  int serial = 0;
  longint base;
  void'($value$plusargs("CYCLES=%d", cycles));
  resume_setup(port, 'h7FF);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h81, 8'h01}, '{1, 2}, '{held, 30_000}, 1200);
  $display("[%0t] %s: port %0d, %0d cycles of %0d ns from %0d ns, hold low %0d ns a cycle, class 0 backlog topped up to %0.1f ns of wire time",
           $time, test_name, port, cycles, cycle, base, low, target);
  for (int k = 0; k < cycles; k++) begin
    longint start = base + k * cycle;
    real backlog;
    int added = 0;
    wait_until(start - 3000);
    for (int i = 0; i < express_count; i++) resume_send(port, express_source, 7, 64);
    wait_until(start + 1000);
    backlog = resume_backlog(port);
    while (resume_backlog(port) <= target) begin
      resume_send(port, source, 0, resume_length(serial++));
      added++;
    end
    $display("[%0t] %s: cycle %0d, %0d express frames queued, class 0 backlog %0.1f ns, %0d frames added",
             $time, test_name, k, express_count, backlog, added);
  end
  wait_until(base + cycles * cycle);
  resume_finish(1, base);
endtask

// 1G port 3, 12 express frames in a 10 us held window of a 40 us cycle, from 10G ports 0 and 1
task automatic test_guard_hold_resume();
  resume_run(3, 0, 1, 10_000, 12);
endtask

// 10G port 0, 100 express frames in a 30 us held window of a 60 us cycle, all from 10G port 1
task automatic test_guard_hold_resume_xg();
  resume_run(0, 1, 1, 30_000, 100);
endtask

// 10G port 0 at half load under the list of guard_hold_resume_xg, with the class 0 queue at its
// reset threshold. 40 us before each held window 25 class 7 frames of 64 bytes arrive from each
// of 1G ports 2 to 5. Class 0 frames of 700 to 1,518 bytes arrive evenly in time from 10G port
// 1, 80% of the 28.8 us of wire time with hold low in each cycle.
task automatic test_guard_hold_load_xg();
  int port = 0;
  int source = 1;
  int cycles = 20;
  longint cycle = 60_000;
  real share = 0.8 * 28_800.0 / 60_000.0;
  longint base;
  longint stop;
  void'($value$plusargs("CYCLES=%d", cycles));
  resume_setup(port, 256);
  base = ptp_now() + 50_000;
  stop = base + cycles * cycle;
  gate_list(port, base, cycle, '{8'h81, 8'h01}, '{1, 2}, '{30_000, 30_000}, 1200);
  $display("[%0t] %s: port %0d, %0d cycles of %0d ns from %0d ns, class 0 at %0.1f%% of the line",
           $time, test_name, port, cycles, cycle, base, 100.0 * share);

  // Class 0 stream, each frame followed by its wire time over the share
  fork
    begin
      pgt_model_pkg::pgt_guard guard = new(port);
      longint next = base - cycle;
      while (next < stop) begin
        int length = $urandom_range(700, 1518);
        wait_until(next);
        resume_send(port, source, 0, length);
        next += longint'(real'(guard.wire_time(length)) / 15.0 / share);
      end
    end
  join_none

  // Express frames from the 1G ports
  for (int k = 0; k < cycles; k++) begin
    longint start = base + k * cycle;
    wait_until(start - 40_000);
    for (int source_port = 2; source_port <= 5; source_port++)
      for (int i = 0; i < 25; i++) resume_send(port, source_port, 7, 64);
    $display("[%0t] %s: cycle %0d, 100 express frames queued, class 0 backlog %0.1f ns",
             $time, test_name, k, resume_backlog(port));
  end
  wait_until(stop);
  resume_finish(1, base);
endtask

// An express frame behind a later preemptable frame, at 1G port 3 under the set-gates list
// [0x01, 4,000 ns][0x81, 730 ns][0x01, 3,270 ns]. Class 7 opens for D + G + 10 ns of a 64-byte
// frame at O. About 3 us before O a 64-byte class 7 frame arrives from 10G port 0, and a
// 120-byte class 0 frame arrives from 10G port 1 with its first byte at O - 740 ns in the first
// cycle and 10 ns later in each later cycle, until it passes O - 300 ns. A class 0 frame started
// after the express frame must wait at its client for the express frame's first beat.
task automatic test_guard_express_order();
  int port = 3;
  int cycles = 46;
  longint cycle = 8000;
  longint base;
  resume_setup(port, 256);
  base = ptp_now() + 20_000;
  gate_list(port, base, cycle, '{8'h01, 8'h81, 8'h01}, '{0, 0, 0}, '{4000, 730, 3270});
  $display("[%0t] %s: port %0d, %0d cycles of %0d ns from %0d ns, class 7 open 730 ns at each opening",
           $time, test_name, port, cycles, cycle, base);
  for (int k = 0; k < cycles; k++) begin
    longint opening = base + k * cycle + 4000;
    burst_openings.push_back(opening);
    wait_until(opening - 3000);
    resume_send(port, 0, 7, 64);
    wait_until(opening - 740 + 10 * k);
    resume_send(port, 1, 0, 120);
    if (k % 10 == 9)
      $display("[%0t] %s: cycle %0d, class 0 first byte at O - %0d ns", $time, test_name, k,
               740 - 10 * k);
  end
  wait_until(base + cycles * cycle);
  resume_finish(0, base);
endtask

initial begin
  wait (test_started);
  if (test_name == "guard_hold_resume") begin
    test_found = 1;
    test_guard_hold_resume();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_hold_resume_xg") begin
    test_found = 1;
    test_guard_hold_resume_xg();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_hold_load_xg") begin
    test_found = 1;
    test_guard_hold_load_xg();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "guard_express_order") begin
    test_found = 1;
    test_guard_express_order();
    test_finished = 1;
  end
end
