// FRER unit tests

localparam int SEL_PASSED = 0;
localparam int SEL_DISCARDED = 1;
localparam int SEL_OUT_OF_ORDER = 2;
localparam int SEL_ROGUE = 3;
localparam int SEL_LOST = 4;
localparam int SEL_TAGGED = 5;
localparam int SEL_UNTAGGED = 6;
localparam int SEL_RESETS = 7;
localparam int SEL_LATENT = 8;

// Bad-status and non-stream commits leave untouched
task automatic test_pass_through();
  configure(1, 0, 1, 4, 0);
  configure(2, 1, 0, 1, 0);

  // Send non-stream commits with random fields
  for (int i = 0; i < 200; i++)
    send(3'($urandom % 6), 0, $urandom % 256, $urandom % 2, 16'($urandom), $urandom % 3);

  // Send every bad status on a recovered and a generating stream
  send_good(1, 100);
  for (int status = 1; status <= 5; status++) begin
    send(3'(status), 1, 1, 1, 101);
    send(3'(status), 1, 2, 0, 0);
    send(3'(status), 1, 1, 0, 0);
  end

  // Pass the good twin after its bad replica
  send_good(1, 101);
  send(PGT_STATUS_OK, 1, 2, 0, 0);
  send(PGT_STATUS_OK, 1, 3, 1, 77);
  send(PGT_STATUS_OK, 1, 3, 0, 0);
  drain();
  note("bad status and non-stream commits sent");
  expect_counter(1, SEL_TAGGED, 2, "after bad-status commits");
  expect_counter(1, SEL_PASSED, 2, "after bad-status commits");
  expect_counter(1, SEL_UNTAGGED, 0, "after bad-status commits");
  expect_state(2, 16'hFFFF, 16'd1, "one number generated");
  read_all(1);
  read_all(2);
  read_all(3);
endtask

// Untagged frames on recovered streams and R-tagged frames on talker streams
task automatic test_untagged_discard();
  configure(120, 0, 1, 8, 0);
  configure(121, 1, 1, 8, 0);
  configure(122, 1, 0, 8, 0);
  for (int i = 0; i < 40; i++) begin
    int handle = 120 + $urandom % 3;
    send(PGT_STATUS_OK, 1, handle, $urandom % 2, 16'(i / 2), $urandom % 2);
  end
  drain();
  note("untagged and tagged frames sent to three configurations");
  for (int h = 120; h <= 122; h++) read_all(h);
endtask

// Sequence generation under output backpressure
task automatic test_generate_numbers();
  configure(2, 1, 0, 1, 0);
  configure(3, 1, 1, 4, 0);
  out_ready_percent = 50;
  for (int i = 0; i < 400; i++) begin
    int handle = 2 + $urandom % 2;
    bit rtag = ($urandom % 5) == 0;
    send(PGT_STATUS_OK, 1, handle, rtag, 16'($urandom % 8), $urandom % 2);
  end
  drain();
  out_ready_percent = 0;
  note("400 commits on two talker streams");
  read_all(2);
  read_all(3);
endtask

// The generated number wraps from 0xFFFF to 0
task automatic test_generate_wrap();
  response_t response;
  configure(4, 1, 0, 1, 0);
  for (int i = 0; i < 65535; i++) send(PGT_STATUS_OK, 1, 4, 0, 0);
  drain(400000);
  expect_state(4, 16'hFFFF, 16'hFFFF, "after 65535 numbers");
  for (int i = 0; i < 5; i++) send(PGT_STATUS_OK, 1, 4, 0, 0);
  drain();
  expect_state(4, 16'hFFFF, 16'd4, "after the wrap");
  note("65540 numbers generated");
endtask

// Back-to-back commits of one stream, each seeing the state the one before left
task automatic test_back_to_back();
  configure(5, 0, 1, 4, 0);
  configure(6, 0, 1, 4, 0);
  configure(7, 0, 1, 2, 0);
  configure(8, 0, 1, 4, 5);
  configure(9, 0, 1, 8, 0);
  out_ready_percent = 40;

  // Send twins in consecutive cycles
  send_good(5, 0);
  send_good(5, 0);
  send_good(5, 1);
  send_good(5, 1);

  // Send 1, 2, 0 in consecutive cycles with a history of 2
  send_good(7, 1);
  send_good(7, 2);
  send_good(7, 0);

  // Send a bad replica right in front of its twin
  send(PGT_STATUS_RX_ERROR, 1, 6, 1, 40);
  send_good(6, 40);
  send(PGT_STATUS_TRUNCATED, 1, 6, 1, 41);
  send_good(6, 41);
  send_good(6, 41);

  // Interleave two streams
  for (int i = 0; i < 16; i++) begin
    send_good(5, 16'(2 + i / 2));
    send_good(6, 16'(42 + i / 2));
  end
  drain();

  // Tick right behind the first pass of a stream, then send its twin
  send_good(8, 500);
  pulse_tick();
  send_good(8, 500);
  drain();
  expect_counter(8, SEL_DISCARDED, 1, "twin after a scan visit");

  // Send random bursts near the recovery number
  for (int burst = 0; burst < 40; burst++) begin
    int base = 100 + burst * 3;
    for (int i = 0; i < 6; i++) send_good(9, 16'(base + $urandom % 10 - 3), 0);
    if (burst % 8 == 7) drain();
  end
  drain();
  out_ready_percent = 0;
  note("back-to-back bursts sent");
  for (int h = 5; h <= 9; h++) read_all(h);
endtask

// Window edges, out-of-order passes and losses for every history length
task automatic test_history_lengths();
  for (int history = 1; history <= 32; history++) configure(32 + history, 0, 1, history, 0);
  out_ready_percent = 20;
  for (int history = 1; history <= 32; history++) begin
    int handle = 32 + history;
    int center = 1000 * history;

    // Open the window and probe both of its edges
    send_good(handle, 16'(center));
    send_good(handle, 16'(center + history));
    send_good(handle, 16'(center - history));
    send_good(handle, 16'(center + history - 1));
    center += history - 1;
    send_good(handle, 16'(center - history + 1));
    send_good(handle, 16'(center - history));
    send_good(handle, 16'(center + history));

    // Walk forward with numbers scattered around the window
    for (int i = 0; i < 60; i++) begin
      send_good(handle, 16'(center + $urandom % (2 * history + 3) - history - 1), $urandom % 2);
      if ($urandom % 3 == 0) center += 1 + $urandom % history;
    end
  end
  drain();
  out_ready_percent = 0;
  note("history lengths 1 to 32 exercised");
  for (int history = 1; history <= 32; history++) read_all(32 + history);
endtask

// Recovery across the 16-bit wrap, with resets by command and by timeout
task automatic test_seq_wrap();
  response_t response;
  configure(70, 0, 1, 8, 0);
  configure(71, 0, 1, 4, 1);

  // Step through the wrap with a twin for every number
  for (int seq = 16'hFFFB; seq <= 16'hFFFF; seq++) begin
    send_good(70, 16'(seq));
    send_good(70, 16'(seq));
  end
  drain();
  expect_state(70, 16'hFFFF, 16'd0, "in step at 0xFFFF");

  // A stream in step at 0xFFFF is not in TakeAny
  send_good(70, 16'hFFFF);
  send_good(70, 16'h0000);
  send_good(70, 16'h0001);
  send_good(70, 16'hFFFE);
  send_good(70, 16'hFFF9);
  send_good(70, 16'h0001);
  drain();
  expect_counter(70, SEL_DISCARDED, 8, "twins across the wrap");
  expect_counter(70, SEL_ROGUE, 1, "behind the window across the wrap");

  // Reset by command, then pass numbers that were passed before the reset
  command(OP_RESET, 70, 0, 0, response);
  expect_state(70, 16'hFFFF, 16'd0, "after the reset command");
  send_good(70, 16'hFFFE);
  send_good(70, 16'hFFFF);
  send_good(70, 16'h0000);
  send_good(70, 16'h0001);
  send_good(70, 16'h0001);
  send_good(70, 16'h0003);
  drain();
  expect_counter(70, SEL_RESETS, 1, "one reset by command");
  read_all(70);

  // Time out at 0xFFFF and restart at the same number
  send_good(71, 16'hFFFF);
  drain();
  pulse_tick();
  drain();
  expect_counter(71, SEL_RESETS, 1, "timeout at 0xFFFF");
  send_good(71, 16'hFFFF);
  send_good(71, 16'h0000);
  send_good(71, 16'hFFFF);
  drain();
  note("wrap with resets sent");
  read_all(71);
endtask

// Reset timeout after the configured ticks, once per idle period
task automatic test_timeout_reset();
  response_t response;
  configure(72, 0, 1, 4, 3);
  configure(73, 0, 1, 4, 0);
  send_good(72, 10);
  send_good(73, 10);
  drain();

  // Two ticks leave the stream in step
  pulse_tick();
  drain();
  pulse_tick();
  drain();
  send_good(72, 10);
  drain();
  expect_counter(72, SEL_RESETS, 0, "two ticks after the pass");

  // The third tick resets it, and later ticks count nothing more
  pulse_tick();
  drain();
  expect_counter(72, SEL_RESETS, 1, "three ticks after the pass");
  send_good(72, 10);
  drain();
  for (int i = 0; i < 4; i++) begin
    pulse_tick();
    drain();
  end
  expect_counter(72, SEL_RESETS, 2, "second expiry after the pass in TakeAny");
  for (int i = 0; i < 4; i++) begin
    pulse_tick();
    drain();
  end
  expect_counter(72, SEL_RESETS, 2, "no expiry while in TakeAny");
  expect_counter(73, SEL_RESETS, 0, "timeout 0");

  // A pass re-arms the timer
  send_good(72, 20);
  drain();
  pulse_tick();
  drain();
  pulse_tick();
  drain();
  send_good(72, 21);
  drain();
  pulse_tick();
  drain();
  pulse_tick();
  drain();
  expect_counter(72, SEL_RESETS, 2, "re-armed by a pass");

  // A new configuration with the same history length keeps the state
  configure(72, 0, 1, 4, 5);
  expect_state(72, 16'd21, 16'd0, "after a configuration write");

  // Restart recovery on a new history length
  configure(72, 0, 1, 8, 5);
  expect_state(72, 16'hFFFF, 16'd0, "after a new history length");
  note("timeouts sent");
  read_all(72);
  read_all(73);
endtask

// Ticks in the middle of commit bursts on streams about to time out
task automatic test_scan_meets_commit();
  for (int h = 80; h < 84; h++) configure(h, 0, 1, 4, 1);
  for (int round = 0; round < 40; round++) begin
    int offset = $urandom % 8;
    bit [15:0] seq = 16'(round * 2);
    out_ready_percent = $urandom % 50;
    for (int h = 80; h < 84; h++) send_good(h, seq);
    drain();

    // Let the tick land somewhere inside the burst
    fork
      begin
        cycles(offset);
        pulse_tick();
      end
      begin
        send_good(80, seq + 1);
        send_good(81, seq);
        send_good(82, seq + 1);
        send_good(83, seq);
        send_good(80, seq + 2);
        send_good(81, seq + 1);
        send_good(82, seq);
        send_good(83, seq + 1);
      end
    join
    drain();
  end
  out_ready_percent = 0;
  note($sformatf("40 rounds, %0d commits with more than one legal outcome", ambiguous_commits));
  for (int h = 80; h < 84; h++) read_all(h);
endtask

// Wait for the commits that may sit on either side of the last command. Overlapping
// commands would multiply the orders the model has to keep.
task automatic settle_command();
  longint done_cycle = cycle;
  bit waiting = 1;
  while (waiting) begin
    waiting = 0;
    foreach (in_flight[i]) if (in_flight[i].in_cycle <= done_cycle) waiting = 1;
    if (waiting) @(posedge clk);
  end
endtask

// Commands on the same handles while commits flow
task automatic test_commands_in_traffic();
  int seq[4];
  for (int h = 0; h < 4; h++) begin
    configure(90 + h, h == 3, 1, 4 + 4 * h, 0);
    seq[h] = 300 * h;
  end
  out_ready_percent = 30;
  fork
    begin
      for (int i = 0; i < 600; i++) begin
        int h = $urandom % 4;
        send(PGT_STATUS_OK, 1, 90 + h, $urandom % 8 != 0, 16'(seq[h] + $urandom % 6 - 2),
             $urandom % 4);
        if ($urandom % 2) seq[h]++;
        while (to_send.size() > 8) @(posedge clk);
      end
    end
    begin
      response_t response;
      for (int i = 0; i < 150; i++) begin
        int h = 90 + $urandom % 4;
        int op = 1 + $urandom % 3;
        // Keep the history length, whose change on a live stream the specification leaves open
        if (op == OP_WRITE)
          configure(h, $urandom % 2, 1, 4 + 4 * (h - 90), 0);
        else if (op == OP_RESET && $urandom % 3 == 0)
          command(OP_RESET, h, 0, 0, response);
        else command(OP_READ, h, $urandom % 16, 0, response);
        settle_command();
        cycles($urandom % 6);
      end
    end
  join
  drain();
  out_ready_percent = 0;
  note("150 commands during 600 commits");
  for (int h = 90; h < 94; h++) read_all(h);
endtask

// Latent errors at the threshold and past it, and none with the test disabled
task automatic test_latent_errors();
  configure(100, 0, 1, 8, 0);
  configure(101, 0, 0, 8, 0);
  configure(102, 0, 1, 8, 0);
  cfg_frer_latent = {16'd3, 16'd1};
  cycles(2);

  // Five passes with no discard
  for (int seq = 0; seq < 5; seq++) send_good(100, 16'(seq));
  send(PGT_STATUS_OK, 1, 101, 1, 0);
  drain();
  pulse_tick();
  drain();
  expect_counter(100, SEL_LATENT, 1, "five passes without a discard");

  // Twins keep the difference at zero
  for (int seq = 5; seq < 15; seq++) begin
    send_good(100, 16'(seq));
    send_good(100, 16'(seq));
  end
  drain();
  pulse_tick();
  drain();
  expect_counter(100, SEL_LATENT, 1, "balanced twins");

  // Exactly the threshold raises nothing
  for (int seq = 15; seq < 18; seq++) send_good(100, 16'(seq));
  drain();
  pulse_tick();
  drain();
  expect_counter(100, SEL_LATENT, 1, "difference equal to the threshold");

  // Four discards alone raise one
  for (int seq = 14; seq < 18; seq++) send_good(100, 16'(seq));
  drain();
  pulse_tick();
  drain();
  expect_counter(100, SEL_LATENT, 2, "four discards without a pass");

  // No test with a period of 0
  cfg_frer_latent = {16'd3, 16'd0};
  cycles(2);
  for (int seq = 18; seq < 28; seq++) send_good(100, 16'(seq));
  drain();
  pulse_tick();
  drain();
  expect_counter(100, SEL_LATENT, 2, "test disabled");
  note($sformatf("%0d latent pulses", latent_pulses));
  for (int h = 100; h <= 102; h++) read_all(h);
endtask

// Two planes with loss, duplication, delay and reordering on several streams
typedef struct {
  int        due;
  int        handle;
  bit [15:0] seq;
  bit        bad;
} replica_t;

task automatic test_window_invariant();
  replica_t line[$];
  int next_seq[4];
  int history[4];
  int step = 0;
  for (int h = 0; h < 4; h++) begin
    history[h] = 2 + $urandom % 31;
    next_seq[h] = $urandom % 65536;
    configure(110 + h, 0, 1, history[h], h == 3 ? 2 : 0);
  end
  cfg_frer_latent = {16'(2 + $urandom % 8), 16'd1};
  out_ready_percent = 25;
  for (int round = 0; round < 1500; round++) begin
    int h = $urandom % 4;

    // Put both replicas of the next number on the delay line
    for (int plane = 0; plane < 2; plane++) begin
      int copies = ($urandom % 10 == 0) ? 0 : (($urandom % 10 == 0) ? 2 : 1);
      for (int c = 0; c < copies; c++) begin
        int delay = plane == 0 ? $urandom % 3 : $urandom % (history[h] + 3);
        line.push_back('{due: step + delay, handle: 110 + h, seq: 16'(next_seq[h]),
                         bad: $urandom % 25 == 0});
      end
    end
    next_seq[h]++;

    // Send what is due, oldest first
    step++;
    for (int i = 0; i < line.size(); i++) begin
      if (line[i].due <= step) begin
        send(line[i].bad ? PGT_STATUS_RX_ERROR : PGT_STATUS_OK, 1, line[i].handle, 1,
             line[i].seq, $urandom % 3);
        line.delete(i);
        i--;
      end
    end
    while (to_send.size() > 8) @(posedge clk);
    if (round % 100 == 99) begin
      drain();
      pulse_tick();
      drain();
    end
  end
  foreach (line[i]) send(PGT_STATUS_OK, 1, line[i].handle, 1, line[i].seq);
  drain();
  out_ready_percent = 0;
  note($sformatf("%0d passes and %0d discards on four streams", passes_seen, discards_seen));
  for (int h = 110; h < 114; h++) read_all(h);
endtask

// State RAM clear after reset, and a reset in mid-traffic
task automatic test_reset_clear();
  response_t response;

  // Read handles while the clear may still run
  for (int h = 255; h >= 0; h--) begin
    command(OP_READ, h, h % 9, 0, response);
    if (response.cfg !== 0 || response.state !== 32'hFFFF_0000 || response.count !== 0)
      fail($sformatf("handle %0d after reset: cfg %08h state %08h count %0d", h, response.cfg,
                     response.state, response.count));
  end

  // Run traffic, then reset in the middle of it
  configure(130, 1, 0, 1, 0);
  configure(131, 0, 1, 8, 0);
  out_ready_percent = 30;
  for (int i = 0; i < 200; i++) begin
    send(PGT_STATUS_OK, 1, 130, 0, 0, $urandom % 2);
    send_good(131, 16'(i / 2), $urandom % 2);
  end
  cycles(150);
  note("reset asserted in mid-traffic");
  #(0.3);
  rst_n = 1'b0;
  cycles(10);
  to_send.delete();
  in_flight.delete();
  command_open = 0;
  gap_left = -1;
  model_reset();

  // Present a commit and a command in the first cycle after the release
  @(posedge clk);
  rst_n <= 1'b1;
  send(PGT_STATUS_OK, 1, 130, 0, 0);
  command(OP_READ, 130, 0, 0, response);
  drain();
  note("reset released with a commit waiting");
  read_all(130);
  read_all(131);
  expect_state(130, 16'hFFFF, 16'd0, "generation after reset");
endtask

// Directed cases from the model checking of recovery
int case_handle = 140;

task automatic case_start(string name, int timeout = 0);
  case_handle++;
  note($sformatf("case %s on handle %0d", name, case_handle));
  configure(case_handle, 0, 1, 4, timeout);
endtask

// Send one event and let the unit empty
task automatic event_good(int seq);
  send_good(case_handle, 16'(seq));
  drain();
endtask

task automatic event_bad(int seq);
  send(PGT_STATUS_RX_ERROR, 1, case_handle, 1, 16'(seq));
  drain();
endtask

// Expire the reset timeout of 2 ticks
task automatic expire();
  repeat (2) begin
    pulse_tick();
    drain();
  end
endtask

task automatic case_check(int passed[$], int counts[9]);
  response_t response;
  bit same = pass_log[case_handle].size() == passed.size();
  foreach (passed[i]) if (same && pass_log[case_handle][i] != passed[i]) same = 0;
  if (!same) begin
    string text = "";
    foreach (pass_log[case_handle][i]) text = {text, $sformatf(" %0d", pass_log[case_handle][i])};
    fail($sformatf("handle %0d passed%s", case_handle, text));
  end
  for (int select = 0; select < 9; select++) begin
    command(OP_READ, case_handle, select, 0, response);
    if (response.count != counts[select])
      fail($sformatf("handle %0d counter %0d reads %0d, expected %0d", case_handle, select,
                     response.count, counts[select]));
  end
endtask

task automatic test_directed_cases();
  case_start("twins_in_order");
  event_good(100);
  event_good(100);
  event_good(101);
  event_good(101);
  case_check('{100, 101}, '{2, 2, 0, 0, 1, 4, 0, 0, 0});

  case_start("late_plane_in_window");
  event_good(200);
  event_good(202);
  event_good(201);
  event_good(200);
  event_good(202);
  event_good(201);
  case_check('{200, 202, 201}, '{3, 3, 2, 0, 2, 6, 0, 0, 0});

  case_start("replica_lost_twin_passes");
  event_good(300);
  event_good(301);
  event_good(301);
  event_good(302);
  event_good(303);
  event_good(303);
  case_check('{300, 301, 302, 303}, '{4, 2, 0, 0, 3, 6, 0, 0, 0});

  case_start("passed_replica_dropped_at_queue");
  event_good(310);
  event_good(310);
  case_check('{310}, '{1, 1, 0, 0, 0, 2, 0, 0, 0});

  case_start("bad_status_then_good_twin");
  event_good(600);
  event_good(600);
  event_bad(601);
  event_good(601);
  event_good(602);
  event_good(602);
  case_check('{600, 601, 602}, '{3, 2, 0, 0, 2, 5, 0, 0, 0});

  case_start("rogue_frame");
  event_good(500);
  event_good(500);
  event_good(504);
  event_good(496);
  event_good(501);
  event_good(501);
  case_check('{500, 501}, '{2, 2, 0, 2, 1, 6, 0, 0, 0});

  case_start("rogue_until_timeout", 2);
  event_good(700);
  event_good(704);
  event_good(704);
  event_good(705);
  expire();
  event_good(705);
  event_good(706);
  case_check('{700, 705, 706}, '{3, 0, 0, 3, 1, 6, 0, 1, 0});

  case_start("duplicate_after_reset", 2);
  event_good(400);
  expire();
  event_good(400);
  case_check('{400, 400}, '{2, 0, 0, 0, 0, 2, 0, 1, 0});

  case_start("seq_wrap_during_reset", 2);
  event_good(16'hFFFD);
  event_good(16'hFFFE);
  expire();
  event_good(16'hFFFE);
  event_good(16'hFFFF);
  event_good(16'hFFFF);
  event_good(16'h0000);
  event_good(16'h0000);
  event_good(16'hFFFD);
  event_good(16'h0001);
  case_check('{16'hFFFD, 16'hFFFE, 16'hFFFE, 16'hFFFF, 16'h0000, 16'hFFFD, 16'h0001},
             '{7, 2, 1, 0, 3, 9, 0, 1, 0});

  case_start("idle_stream_reset_once", 2);
  event_good(800);
  expire();
  expire();
  event_good(800);
  case_check('{800, 800}, '{2, 0, 0, 0, 0, 2, 0, 1, 0});

  // Cycle-exact cases, a bar being one cycle between commits
  case_start("twins_back_to_back");
  send_good(case_handle, 1000, 0);
  send_good(case_handle, 1000, 0);
  drain();
  case_check('{1000}, '{1, 1, 0, 0, 0, 2, 0, 0, 0});

  case_start("twins_two_cycles_apart");
  send_good(case_handle, 1100, 0);
  send_good(case_handle, 1100, 1);
  drain();
  case_check('{1100}, '{1, 1, 0, 0, 0, 2, 0, 0, 0});

  case_start("three_commits_back_to_back");
  send_good(case_handle, 1200, 0);
  send_good(case_handle, 1201, 0);
  send_good(case_handle, 1200, 0);
  drain();
  event_good(1201);
  case_check('{1200, 1201}, '{2, 2, 0, 0, 1, 4, 0, 0, 0});

  case_start("scan_behind_commit", 2);
  event_good(1299);
  pulse_tick();
  drain();
  fork
    send_good(case_handle, 1300, 0);
    begin
      while (!in_valid) @(posedge clk);
      pulse_tick();
    end
  join
  drain();
  event_good(1300);
  case_check('{1299, 1300}, '{2, 1, 0, 0, 1, 3, 0, 0, 0});

  case_start("scan_reset_then_commit", 1);
  event_good(1400);
  pulse_tick();
  drain();
  event_good(1500);
  event_good(1500);
  case_check('{1400, 1500}, '{2, 1, 0, 0, 0, 3, 0, 1, 0});

  // The commit right behind the tick may meet the visit on either side of it
  case_start("scan_reset_meets_commit", 1);
  event_good(1400);
  fork
    pulse_tick();
    begin
      cycles(1);
      send_good(case_handle, 1500, 1);
    end
  join
  drain();
  event_good(1500);
  read_all(case_handle);

  case_start("bad_status_between_commits");
  send_good(case_handle, 1600, 0);
  send(PGT_STATUS_RX_ERROR, 1, case_handle, 1, 1601, 0);
  send_good(case_handle, 1601, 0);
  drain();
  event_good(1600);
  case_check('{1600, 1601}, '{2, 1, 0, 0, 1, 3, 0, 0, 0});
endtask

// Verdict line
task automatic finish_test();
  int model_latent = 0;
  for (int h = 0; h < 256; h++) settle(h);
  for (int h = 0; h < 256; h++) model_latent += candidates[h][0].state.counts[SEL_LATENT];
  if (latent_pulses != model_latent)
    fail($sformatf("%0d latent pulses, model %0d", latent_pulses, model_latent));
  if (in_flight.size() != 0) fail($sformatf("%0d commits never left", in_flight.size()));
  note($sformatf("%0d commits checked, %0d passes, %0d discards, %0d with several legal outcomes",
                 commits_checked, passes_seen, discards_seen, ambiguous_commits));
  if (error_count == 0) $display("PASS %s", test_name);
  else $display("FAIL %s: %s", test_name, first_error);
  $finish;
endtask

task automatic run_test();
  case (test_name)
    "pass_through": test_pass_through();
    "untagged_discard": test_untagged_discard();
    "generate_numbers": test_generate_numbers();
    "generate_wrap": test_generate_wrap();
    "back_to_back": test_back_to_back();
    "history_lengths": test_history_lengths();
    "seq_wrap": test_seq_wrap();
    "timeout_reset": test_timeout_reset();
    "scan_meets_commit": test_scan_meets_commit();
    "commands_in_traffic": test_commands_in_traffic();
    "latent_errors": test_latent_errors();
    "window_invariant": test_window_invariant();
    "reset_clear": test_reset_clear();
    "directed_cases": test_directed_cases();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
