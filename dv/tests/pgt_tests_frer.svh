// Top-level tests: replication, elimination, registers and rate

localparam bit [47:0] FRER_TALKER_DA = 48'h0180_C200_2000;
localparam bit [11:0] FRER_VID = 12'd20;
localparam int FRER_TALKER = 1;
localparam int FRER_LISTENER = 2;
localparam int FRER_EDGE = 5;
localparam int FRER_CLASS = 6;
longint frer_slot_ns = 250;

typedef struct {
  int       slot;
  int       port;
  pgt_frame frame;
} frer_arrival_t;

frer_arrival_t frer_schedule[$];

// Restart the switch with another strap and every port enabled
task automatic restart(logic [1:0] new_strap, logic [7:0] ports = 8'hFF);
  $display("[%0t] %s: restart with strap %0d", $time, test_name, new_strap);
  reset_all(new_strap);
  reg_write(PGT_REG_PORT_ENABLE, {24'd0, ports});
  wait_ns(500);
endtask

// Let a new FRER_TICK take effect, which it does within one new period
task automatic wait_first_tick(longint period_ns);
  $display("[%0t] %s: waiting for the new tick period", $time, test_name);
  wait_ns(2 * period_ns);
endtask

task automatic frer_configure(int handle, bit generate_seq, bit recover, int history = 8,
                              int timeout = 0);
  logic [31:0] unused;
  reg_write(PGT_REG_FRER_CFG, {16'(timeout), 3'd0, 5'(history - 1), 6'd0, recover,
                               generate_seq});
  frer_command(handle, 2, 0, unused);
endtask

// Talker stream from edge port 2 to both planes with generation
task automatic setup_talker();
  stream_write(FRER_TALKER_DA, FRER_VID, 8'h03, 8'(FRER_TALKER));
  frer_configure(FRER_TALKER, 1, 0);
endtask

// Listener stream from both planes to edge port 5 with recovery
task automatic setup_listener(int history = 8, int timeout = 0);
  stream_write(FRER_TALKER_DA, FRER_VID, 8'(1 << FRER_EDGE), 8'(FRER_LISTENER));
  frer_configure(FRER_LISTENER, 0, 1, history, timeout);
endtask

// Number carried in the payload, which keeps its place at an edge port
function automatic bit [15:0] payload_number(pgt_frame frame);
  return {frame.data[18], frame.data[19]};
endfunction

// Talker frame number index, numbered in its payload
function automatic pgt_frame talker_frame(int index, int length = 0);
  pgt_frame frame;
  int count = 0;
  foreach (case_frames[i]) begin
    if (case_frames[i].phase != 1) continue;
    if (count++ == index % 64) frame = case_frames[i].copy();
  end
  frame.data[18] = 8'(index >> 8);
  frame.data[19] = 8'(index);
  while (frame.data.size() < length) frame.data.push_back(8'(frame.data.size()));
  return frame;
endfunction

// R-tagged plane frame with number seq in the tag and in the payload
function automatic pgt_frame tagged_frame(bit [15:0] seq, bit bad = 0, int length = 0);
  pgt_frame frame;
  foreach (case_frames[i]) if (case_frames[i].phase == 2) frame = case_frames[i].copy();
  while (frame.data.size() < length) frame.data.push_back(8'(frame.data.size()));
  frame.data[20] = seq[15:8];
  frame.data[21] = seq[7:0];
  frame.data[24] = seq[15:8];
  frame.data[25] = seq[7:0];
  frame.rx_error = bad;
  return frame;
endfunction

function automatic bit [15:0] rtag_number(pgt_frame frame);
  return {frame.data[20], frame.data[21]};
endfunction

// Arrivals on a slot grid, so that frames from the two planes never end close together
function automatic void schedule(int slot, int port, pgt_frame frame);
  frer_schedule.push_back('{slot: slot, port: port, frame: frame});
endfunction

task automatic play_schedule();
  longint start_ns = $time;
  frer_schedule.sort(a) with (a.slot);
  $display("[%0t] %s: %0d arrivals over %0d slots", $time, test_name, frer_schedule.size(),
           frer_schedule.size() == 0 ? 0 : frer_schedule[$].slot + 1);
  foreach (frer_schedule[i]) begin
    longint due = start_ns + frer_schedule[i].slot * frer_slot_ns;
    if (i > 0 && frer_schedule[i].slot == frer_schedule[i-1].slot)
      fail($sformatf("two arrivals in slot %0d", frer_schedule[i].slot));
    while ($time < due) @(posedge clk);
    rx_send(frer_schedule[i].port, frer_schedule[i].frame);
  end
  frer_schedule.delete();
  while (rx_busy() != 0) wait_ns(100);
endtask

// Numbers delivered at the listener, each expected exactly once
task automatic check_listener(int first, int count, int port = FRER_EDGE);
  int seen[int];
  foreach (pgt_model_pkg::captured[port][i]) begin
    int number = int'(payload_number(pgt_model_pkg::captured[port][i]));
    if (seen.exists(number)) seen[number]++;
    else seen[number] = 1;
  end
  for (int n = first; n < first + count; n++) begin
    int number = n % 65536;
    if (!seen.exists(number)) fail($sformatf("number %0d never reached port %0d", number, port));
    else if (seen[number] != 1)
      fail($sformatf("number %0d reached port %0d %0d times", number, port, seen[number]));
  end
  $display("[%0t] %s: port %0d received %0d frames for %0d numbers", $time, test_name, port,
           pgt_model_pkg::captured[port].size(), count);
  pgt_model_pkg::captured[port].delete();
endtask

task automatic expect_frer(int handle, int select, int value, string what);
  logic [31:0] count;
  frer_command(handle, 1, select, count);
  if (count !== 32'(value))
    fail($sformatf("handle %0d %s: FRER counter %0d reads %0d, expected %0d", handle, what,
                   select, count, value));
endtask

// Send the talker stream and keep what both planes carried
task automatic run_talker(int count, bit [7:0] capture = 8'h03);
  pgt_model_pkg::capture_enable = capture;
  for (int i = 0; i < count; i++) rx_send(2, talker_frame(i));
  while (rx_busy() != 0) wait_ns(500);
  drain();
  pgt_model_pkg::capture_enable = 0;
  $display("[%0t] %s: talker sent %0d frames, plane A carried %0d, plane B %0d", $time,
           test_name, count, pgt_model_pkg::captured[0].size(), pgt_model_pkg::captured[1].size());
  for (int plane = 0; plane < 2; plane++) begin
    foreach (pgt_model_pkg::captured[plane][i]) begin
      pgt_frame frame = pgt_model_pkg::captured[plane][i];
      if (pgt_model_pkg::calls::rtag_offset(frame) != 16 ||
          rtag_number(frame) !== {frame.data[24], frame.data[25]})
        fail($sformatf("plane %0d frame %0d carries number %0d", plane, i, rtag_number(frame)));
    end
  end
endtask

// End to end: generation and split at one instance, recovery at another
task automatic test_frer_end_to_end();
  pgt_frame plane_a[$];
  pgt_frame plane_b[$];
  int slot_of[int];
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  learn_stations();

  // Generate and split
  $display("[%0t] %s: talker stream at the zone instance", $time, test_name);
  setup_talker();
  tx_backpressure(0, 20);
  tx_backpressure(1, 30);
  run_talker(64);
  check_frer(FRER_TALKER);
  check_counters();
  plane_a = pgt_model_pkg::captured[0];
  plane_b = pgt_model_pkg::captured[1];
  pgt_model_pkg::captured[0].delete();
  pgt_model_pkg::captured[1].delete();
  if (plane_a.size() != 64 || plane_b.size() != 64)
    fail($sformatf("planes carried %0d and %0d frames, expected 64 each", plane_a.size(),
                   plane_b.size()));

  // Recover, with loss, duplication, reordering and delay on plane B
  restart(PGT_STRAP_ZONE);
  setup_listener(8);
  tx_backpressure(FRER_EDGE, 20);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  foreach (plane_b[n]) begin
    int slot = 3 * (n + 2) + 1;
    if (n % 11 == 6 && n + 1 < plane_b.size()) slot += 3;
    if (n % 11 == 7) slot -= 3;
    if (n % 7 == 3) continue;
    schedule(slot, 1, plane_b[n].copy());
    if (n % 5 == 1) schedule(slot + 1, 1, plane_b[n].copy());
    slot_of[n] = slot;
  end
  foreach (plane_a[n]) begin
    if (n % 9 == 4 && slot_of.exists(n)) continue;
    schedule(3 * n, 0, plane_a[n].copy());
  end
  play_schedule();
  drain();
  pgt_model_pkg::capture_enable = 0;
  check_listener(0, 64);
  check_frer(FRER_LISTENER);
endtask

// A 16-bit wrap while the stream is reset by command and by timeout
task automatic test_frer_wrap_reset();
  int slot = 0;
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  setup_listener(4, 2);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);

  // Step up to 0xFFFF on both planes and stay in step there
  for (int seq = 16'hFFFC; seq <= 16'hFFFF; seq++) begin
    schedule(slot++, 0, tagged_frame(16'(seq)));
    schedule(slot++, 1, tagged_frame(16'(seq)));
  end
  schedule(slot++, 1, tagged_frame(16'hFFFF));
  play_schedule();
  drain();
  check_listener(16'hFFFC, 4);
  expect_frer(FRER_LISTENER, 1, 5, "twins up to the wrap");

  // Reset by command and pass numbers that were passed before it
  $display("[%0t] %s: recovery reset by command at 0xFFFF", $time, test_name);
  begin
    logic [31:0] unused;
    frer_command(FRER_LISTENER, 3, 0, unused);
  end
  slot = 0;
  schedule(slot++, 0, tagged_frame(16'hFFFE));
  schedule(slot++, 1, tagged_frame(16'hFFFE));
  schedule(slot++, 0, tagged_frame(16'hFFFF));
  schedule(slot++, 0, tagged_frame(16'h0000));
  schedule(slot++, 1, tagged_frame(16'hFFFF));
  schedule(slot++, 1, tagged_frame(16'h0000));
  schedule(slot++, 0, tagged_frame(16'h0001));
  schedule(slot++, 1, tagged_frame(16'h0001));
  play_schedule();
  drain();
  check_listener(16'hFFFE, 4);
  expect_frer(FRER_LISTENER, 7, 1, "reset by command");

  // Let the timeout reset the stream just past the wrap
  $display("[%0t] %s: recovery reset by timeout after the wrap", $time, test_name);
  reg_write(PGT_REG_FRER_TICK, 32'd3000);
  wait_first_tick(5000);
  wait_ns(40_000);
  for (int i = 0; i < 4; i++) void'(pgt_model_pkg::calls::frer_scan(0));
  expect_frer(FRER_LISTENER, 7, 2, "reset by timeout");

  // Numbers from before the timeout pass again, once each
  slot = 0;
  schedule(slot++, 1, tagged_frame(16'hFFFF));
  schedule(slot++, 0, tagged_frame(16'hFFFF));
  schedule(slot++, 0, tagged_frame(16'h0000));
  schedule(slot++, 1, tagged_frame(16'h0001));
  schedule(slot++, 0, tagged_frame(16'h0001));
  schedule(slot++, 1, tagged_frame(16'h0000));
  schedule(slot++, 0, tagged_frame(16'h0002));
  play_schedule();
  drain(200_000, 500);
  check_listener(16'hFFFF, 4);

  // Let the stream time out again before the counters are compared
  wait_ns(40_000);
  for (int i = 0; i < 4; i++) void'(pgt_model_pkg::calls::frer_scan(0));
  check_frer(FRER_LISTENER);
endtask

// One replica dropped at a full queue while its twin is delivered, on both sides
task automatic test_frer_replica_drop();
  pgt_frame plane_a[$];
  pgt_frame plane_b[$];
  int slot = 0;
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  learn_stations();

  // Plane B queue takes one frame behind a stall and drops the rest. Frames of 12 cells
  // are used because a short frame leaves the queue count once it is read into the
  // transmit FIFO, even while the client is stalled.
  $display("[%0t] %s: talker with plane B held at a one-frame threshold", $time, test_name);
  setup_talker();
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (1 * 8 + FRER_CLASS)), 32'd12);
  tx_stall(1, 1);
  pgt_model_pkg::capture_enable = 8'h03;
  for (int i = 0; i < 8; i++) rx_send(2, talker_frame(i, 1500));
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(3000);
  tx_stall(1, 0);
  drain();
  pgt_model_pkg::capture_enable = 0;
  reg_check(PGT_REG_IRQ_STATUS, 32'h800, 32'h800, "buffer drop interrupt");
  reg_check(counter_address(1, PGT_CNT_DROP_QUEUE), 32'd7, 32'hFFFF_FFFF, "plane B drops");
  check_frer(FRER_TALKER);
  check_counters();
  plane_a = pgt_model_pkg::captured[0];
  plane_b = pgt_model_pkg::captured[1];
  pgt_model_pkg::captured[0].delete();
  pgt_model_pkg::captured[1].delete();
  if (plane_a.size() != 8 || plane_b.size() != 1)
    fail($sformatf("planes carried %0d and %0d frames, expected 8 and 1", plane_a.size(),
                   plane_b.size()));

  // The listener passes the lone replicas, and LOST counts only the empty history
  restart(PGT_STRAP_ZONE);
  setup_listener(8);
  frer_slot_ns = 2500;
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  foreach (plane_a[n]) schedule(2 * n, 0, plane_a[n].copy());
  foreach (plane_b[n]) schedule(2 * n + 1, 1, plane_b[n].copy());
  play_schedule();
  drain();
  check_listener(0, 8);
  expect_frer(FRER_LISTENER, 4, 7, "lone replicas after TakeAny");
  expect_frer(FRER_LISTENER, 1, 1, "lone replicas");

  // The passed replica is dropped at the listener queue, so its twin is discarded
  $display("[%0t] %s: listener queue held at a one-frame threshold", $time, test_name);
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (FRER_EDGE * 8 + FRER_CLASS)), 32'd12);
  tx_stall(FRER_EDGE, 1);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  for (int n = 8; n < 12; n++) begin
    schedule(slot++, 0, tagged_frame(16'(n), 0, 1500));
    schedule(slot++, 1, tagged_frame(16'(n), 0, 1500));
  end
  play_schedule();
  wait_ns(3000);
  tx_stall(FRER_EDGE, 0);
  drain();
  pgt_model_pkg::capture_enable = 0;
  check_listener(8, 1);
  reg_check(counter_address(FRER_EDGE, PGT_CNT_DROP_QUEUE), 32'd3, 32'hFFFF_FFFF,
            "listener drops");
  check_frer(FRER_LISTENER);
endtask

// Reset timeout after an idle stream, and a late replica after it
task automatic test_frer_timeout();
  int slot = 0;
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  reg_write(PGT_REG_FRER_TICK, 32'd6000);
  setup_listener(4, 2);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  wait_first_tick(10_000);

  // Twins well inside one tick are eliminated
  schedule(slot++, 0, tagged_frame(16'd10));
  schedule(slot++, 1, tagged_frame(16'd10));
  schedule(slot++, 0, tagged_frame(16'd11));
  play_schedule();
  drain(200_000, 500);
  check_listener(10, 2);
  expect_frer(FRER_LISTENER, 7, 0, "within the timeout");

  // After more than two ticks the stream is in TakeAny and the late twin passes again
  $display("[%0t] %s: idle for more than the timeout", $time, test_name);
  wait_ns(40_000);
  for (int i = 0; i < 4; i++) void'(pgt_model_pkg::calls::frer_scan(0));
  expect_frer(FRER_LISTENER, 7, 1, "after the timeout");
  slot = 0;
  schedule(slot++, 1, tagged_frame(16'd11));
  schedule(slot++, 1, tagged_frame(16'd12));
  schedule(slot++, 0, tagged_frame(16'd12));
  play_schedule();
  drain(200_000, 500);
  check_listener(11, 2);

  // An idle stream is reset once and not again
  wait_ns(40_000);
  for (int i = 0; i < 4; i++) void'(pgt_model_pkg::calls::frer_scan(0));
  expect_frer(FRER_LISTENER, 7, 2, "second idle period");
  wait_ns(40_000);
  for (int i = 0; i < 4; i++) void'(pgt_model_pkg::calls::frer_scan(0));
  expect_frer(FRER_LISTENER, 7, 2, "idle in TakeAny");
  check_frer(FRER_LISTENER);
endtask

// Latent error raised by one plane alone, then cleared, with IRQ_STATUS[9]
task automatic test_frer_latent();
  int slot = 0;
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  reg_write(PGT_REG_FRER_TICK, 32'd3000);
  reg_write(PGT_REG_FRER_LATENT, {16'd2, 16'd1});
  reg_write(PGT_REG_IRQ_ENABLE, 32'h200);
  setup_listener(8);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  wait_first_tick(5000);
  wait_ns(20_000);
  reg_check(PGT_REG_IRQ_STATUS, 32'h0, 32'h200, "latent error before traffic");

  // Five numbers on plane A alone, well inside two ticks
  for (int n = 0; n < 5; n++) schedule(slot++, 0, tagged_frame(16'(n)));
  play_schedule();
  wait_ns(20_000);
  pgt_model_pkg::frer[FRER_LISTENER].counts[pgt_model_pkg::FRER_LATENT]++;
  pgt_model_pkg::irq_status[9] = 1;
  reg_check(PGT_REG_IRQ_STATUS, 32'h200, 32'h200, "latent error raised");
  if (irq !== 1'b1) fail("irq low with a latent error enabled");
  expect_frer(FRER_LISTENER, 8, 1, "one plane alone");

  // Clear it, then run both planes
  $display("[%0t] %s: latent error cleared, both planes running", $time, test_name);
  reg_write(PGT_REG_IRQ_STATUS, 32'h200);
  reg_check(PGT_REG_IRQ_STATUS, 32'h0, 32'h200, "latent error cleared");
  core_cycles(2);
  if (irq !== 1'b0) fail("irq high after the latent error was cleared");
  slot = 0;
  for (int n = 5; n < 25; n++) begin
    schedule(slot++, 0, tagged_frame(16'(n)));
    schedule(slot++, 1, tagged_frame(16'(n)));
  end
  play_schedule();
  wait_ns(20_000);
  drain(200_000, 500);
  reg_check(PGT_REG_IRQ_STATUS, 32'h0, 32'h200, "healthy stream");
  expect_frer(FRER_LISTENER, 8, 1, "healthy stream");
  check_listener(0, 25);
  check_frer(FRER_LISTENER);
endtask

// A bad replica first, then its good twin, which must be delivered
task automatic test_bad_status_then_good_twin();
  int slot = 0;
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  setup_listener(8);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  for (int n = 0; n < 8; n++) begin
    schedule(slot++, 0, tagged_frame(16'(n), n % 2 == 1));
    schedule(slot++, 1, tagged_frame(16'(n)));
  end
  play_schedule();
  drain();
  check_listener(0, 8);
  expect_frer(FRER_LISTENER, 5, 12, "bad replicas bypass recovery");
  reg_check(counter_address(0, PGT_CNT_RX_ERROR), 32'd4, 32'hFFFF_FFFF, "bad replicas");
  check_frer(FRER_LISTENER);
endtask

initial begin
  wait (test_started);
  if (test_name == "frer_end_to_end") begin
    test_found = 1;
    test_frer_end_to_end();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "frer_wrap_reset") begin
    test_found = 1;
    test_frer_wrap_reset();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "frer_replica_drop") begin
    test_found = 1;
    test_frer_replica_drop();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "frer_timeout") begin
    test_found = 1;
    test_frer_timeout();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "frer_latent") begin
    test_found = 1;
    test_frer_latent();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "bad_status_then_good_twin") begin
    test_found = 1;
    test_bad_status_then_good_twin();
    test_finished = 1;
  end
end

// Core cycles from a pass to its stream's timeout reset
task automatic frer_reset_delay(bit [15:0] seq, longint limit_ns, output longint delay_ns);
  pgt_frame frame;
  logic [31:0] resets;
  logic [31:0] resets_before;
  frer_command(FRER_LISTENER, 1, 7, resets_before);
  frame = tagged_frame(seq);
  rx_send(0, frame);
  while (rx_pending(0) != 0) @(posedge clk);
  delay_ns = -1;
  do begin
    frer_command(FRER_LISTENER, 1, 7, resets);
    if (resets != resets_before) delay_ns = $time - frame.end_ns;
  end while (delay_ns < 0 && $time < frame.end_ns + limit_ns);
endtask

// FRER_TICK below its bound, then the timeout it gives
task automatic test_frer_tick_bound();
  logic [31:0] written[6] = '{32'd1, 32'd511, 32'd0, 32'd512, 32'd513, 32'd100};
  logic [31:0] stored[6] = '{32'd512, 32'd512, 32'd0, 32'd512, 32'd513, 32'd512};
  int timeout = 8;
  real tick_ns = 512 * CORE_PERIOD;
  longint delay;
  load_case("frer");
  restart(PGT_STRAP_ZONE);

  // Read-back of each value
  foreach (written[i]) begin
    reg_write(PGT_REG_FRER_TICK, written[i]);
    reg_check(PGT_REG_FRER_TICK, stored[i], 32'hFFFF_FFFF,
              $sformatf("FRER_TICK after a write of %0d", written[i]));
  end

  // A write of 100 ticks every 512 cycles, so the stream resets 7 to 8 ticks after its pass
  setup_listener(4, timeout);
  pgt_model_pkg::capture_enable = 8'(1 << FRER_EDGE);
  wait_first_tick(1000);
  frer_reset_delay(16'd40, 20_000, delay);
  $display("[%0t] %s: reset %0d ns after the pass, %0.1f to %0.1f ns for ticks of 512 cycles",
           $time, test_name, delay, (timeout - 1) * tick_ns, timeout * tick_ns);
  if (delay < 0) fail("no timeout reset within 20 us of the pass");
  else if (real'(delay) < (timeout - 1) * tick_ns || real'(delay) > timeout * tick_ns + 300.0)
    fail($sformatf("timeout reset %0d ns after the pass, ticks of 512 cycles give %0.1f to %0.1f ns",
                   delay, (timeout - 1) * tick_ns, timeout * tick_ns));
  for (int i = 0; i < timeout; i++) void'(pgt_model_pkg::calls::frer_scan(0));

  // A write of 0 stops the ticks, and 512 starts them again
  $display("[%0t] %s: ticks stopped", $time, test_name);
  reg_write(PGT_REG_FRER_TICK, 32'd0);
  frer_reset_delay(16'd90, 3 * timeout * 1000, delay);
  if (delay >= 0) fail($sformatf("timeout reset %0d ns after the pass with the ticks stopped", delay));
  reg_write(PGT_REG_FRER_TICK, 32'd512);
  wait_ns(2 * timeout * 1000);
  for (int i = 0; i < timeout; i++) void'(pgt_model_pkg::calls::frer_scan(0));
  expect_frer(FRER_LISTENER, 7, 2, "after the ticks restarted");
  drain(50_000, 500);
  pgt_model_pkg::capture_enable = 0;
  check_listener(40, 1);
  pgt_model_pkg::captured[FRER_EDGE].delete();
  check_frer(FRER_LISTENER);
endtask

initial begin
  wait (test_started);
  if (test_name == "frer_tick_bound") begin
    test_found = 1;
    test_frer_tick_bound();
    test_finished = 1;
  end
end

// Frame sent to the talker stream's address
function automatic bit talker_destined(pgt_frame frame);
  for (int b = 0; b < 6; b++) if (frame.data[b] != FRER_TALKER_DA[47-8*b-:8]) return 0;
  return 1;
endfunction

// Random lists and path maps with preemption on every port, the random traffic of the gate
// list, a talker stream split over both 10G ports, and one time step in the middle of it all
task automatic test_mix_random(int seed);
  longint base;
  longint stepped_at;
  longint offset;
  pgt_frame talker[$];
  pgt_frame traffic[$];
  int talker_count = 48;
  int sent_talker = 0;
  int plane_frames[2] = '{0, 0};
  real realign_ns = 100 * 8 * 5.0 / 3.0 + 500.0;
  void'($urandom(seed));
  $display("[%0t] %s: seed %0d", $time, test_name, seed);

  // Talker frames of the FRER list, generated and split at the zone strap
  load_case("frer");
  restart(PGT_STRAP_ZONE);
  learn_stations();
  for (int i = 0; i < talker_count; i++) talker.push_back(talker_frame(i));
  setup_talker();

  // Stations and random traffic of the gate list
  learn_gate_stations();
  foreach (case_frames[i]) if (case_frames[i].phase == 2) traffic.push_back(case_frames[i].copy());
  min_sleep_write($urandom_range(1000, 4000));
  base = ptp_now() + 30_000;
  for (int port = 0; port < 8; port++) begin
    bit [7:0] gates[$];
    int ops[$];
    longint intervals[$];
    longint total = 0;
    int length = $urandom_range(2, 8);
    longint advance = $urandom_range(0, 1500);
    port_paths(port, 8'($urandom), 1);

    // Entry 0 opens every class long enough for any frame and releases hold
    for (int k = 0; k < length; k++) begin
      gates.push_back(k == 0 ? 8'hFF : $urandom_range(0, 3) == 0 ? 8'h00 : 8'($urandom));
      ops.push_back(k == 0 ? 2 : $urandom_range(0, 5) < 4 ? 0 : $urandom_range(1, 2));
      intervals.push_back(k == 0 ? 15_000 : $urandom_range(800, 6000));
      total += intervals[k];
    end

    // Leave out a release inside the advance before a hold entry, whose order is not specified
    for (int k = 1; k < length; k++)
      if (ops[k] == 1 && ops[k-1] == 2 && intervals[k-1] <= advance + 64) ops[k-1] = 0;
    if (ops[0] == 2 && ops[length-1] == 1) ops[length-1] = 0;
    phy_wake(port, 1500.0 - 2 * tolerance(port));
    gate_list(port, base + $urandom_range(0, 5000), total, gates, ops, intervals, advance, 1500);
  end

  // Traffic with a talker frame after most frames and the step halfway
  pgt_model_pkg::capture_enable = 8'h03;
  wait_until(base);
  stepped_at = ptp_now();
  foreach (traffic[i]) begin
    pgt_frame frame = traffic[i].copy();
    longint pause = frame.gap;
    frame.gap = 0;
    rx_send(frame.port, frame);
    if (sent_talker < talker_count && $urandom_range(0, 3) != 0) rx_send(2, talker[sent_talker++]);
    if (i == traffic.size() / 2) begin
      longint prior = ptp_now();
      offset = $urandom_range(0, 1) ? longint'($urandom_range(300, 3000)) :
          -longint'($urandom_range(300, 3000));
      gate_stepped(realign_ns);
      u_tsu.step_by(offset);
      stepped_at = ptp_now();
      pgt_gate_model_pkg::step_all(prior, stepped_at);
      $display("[%0t] %s: time stepped by %0d ns after %0d frames", $time, test_name, offset,
               i + 1);
    end
    wait_ns(pause);
  end
  while (sent_talker < talker_count) rx_send(2, talker[sent_talker++]);
  wait_ns(60_000);
  drain(1_000_000);
  pgt_model_pkg::capture_enable = 0;

  // Every talker frame reached both planes, and the numbers match the model
  for (int plane = 0; plane < 2; plane++)
    foreach (pgt_model_pkg::captured[plane][i])
      if (talker_destined(pgt_model_pkg::captured[plane][i])) plane_frames[plane]++;
  $display("[%0t] %s: %0d talker frames, plane A carried %0d, plane B %0d", $time, test_name,
           talker_count, plane_frames[0], plane_frames[1]);
  if (plane_frames[0] != talker_count || plane_frames[1] != talker_count)
    fail($sformatf("planes carried %0d and %0d talker frames, %0d sent", plane_frames[0],
                   plane_frames[1], talker_count));
  check_frer(FRER_TALKER);
  check_gate_edges(8'hFF, stepped_at + 3000);
endtask

initial begin
  wait (test_started);
  if (test_name == "mix_random_1" || test_name == "mix_random_2") begin
    test_found = 1;
    test_mix_random(test_name == "mix_random_1" ? 1701 : 2903);
    test_finished = 1;
  end
end
