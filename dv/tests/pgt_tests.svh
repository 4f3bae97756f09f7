// Top-level tests

string out_dir = "build/top";
string case_dir = "dv/tests/cases";
string script = "dv/scripts/check_pcap.py";
pgt_frame case_frames[$];
int error_count = 0;
int reset_errors = 0;
bit pcap_check = 1;

// Report a test failure
function automatic void fail(string text);
  error_count++;
  $display("ERROR %s: %s", test_name, text);
endfunction

// APB access mirrored into the model
task automatic reg_write(logic [15:0] address, logic [31:0] value);
  u_apb.write(address, value);
  pgt_model_pkg::reg_write(address, value);
endtask

task automatic reg_read(logic [15:0] address, output logic [31:0] value);

  u_apb.read(address, value);
endtask

task automatic reg_check(logic [15:0] address, logic [31:0] expected,
                         logic [31:0] mask = 32'hFFFF_FFFF, string what = "");

  u_apb.check(address, expected, mask, what);
endtask

function automatic logic [15:0] counter_address(int port, int index);
  return PGT_REG_COUNTERS + 16'(port * 'h40 + index * 4);
endfunction

// Wait in core cycles or nanoseconds
task automatic core_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_ns(longint count);

  longint deadline = $time + count;
  while ($time < deadline) @(posedge clk);
endtask

// Reset every domain with random state, then release the core and ports
task automatic reset_all(logic [1:0] new_strap);
  strap = new_strap;

  // Assert with an edge so that the asynchronous resets act before the first clock
  #(0.1);
  core_rst_n = 0;
  rx_rst_n = '0;
  tx_rst_n = '0;
  core_cycles(20);
  @(posedge clk);
  core_rst_n <= 1;
  pgt_model_pkg::core_reset(new_strap);

  // Release the port domains one after another, each on its own clock
  for (int port = 0; port < 8; port++) begin
    rx_edge(port);
    rx_rst_n[port] <= 1;
    tx_edge(port);
    tx_rst_n[port] <= 1;
  end
  core_cycles(700);
endtask

// Open the output folder, the pcap files and the expected list
task automatic open_outputs();
  string folder = {out_dir, "/", test_name};
  void'($system({"mkdir -p ", folder}));
  for (int port = 0; port < 8; port++) begin
    for (int path = 0; path < 2; path++) begin
      string name;
      name = $sformatf("port%0d_%s.pcap", port, path == 0 ? "express" : "preempt");
      pgt_model_pkg::pcap_name[port][path] = name;
      pgt_model_pkg::pcap_fd[port][path] = pcap_open({folder, "/", name});
    end
  end
  pgt_model_pkg::list_fd = $fopen({folder, "/expected.txt"}, "w");
  $fwrite(pgt_model_pkg::list_fd, "# client dst vid pcp seq\n");
endtask

// Common start: reset, identify, enable ports
task automatic begin_test(logic [1:0] new_strap = PGT_STRAP_PLANE_A, logic [7:0] ports = 8'hFF);
  logic [31:0] value;
  $display("[%0t] %s: start, strap %0d", $time, test_name, new_strap);
  if (!$value$plusargs("OUT=%s", out_dir)) out_dir = "build/top";
  if (!$value$plusargs("CASES=%s", case_dir)) case_dir = "dv/tests/cases";
  if (!$value$plusargs("CHECK_PCAP=%s", script)) script = "dv/scripts/check_pcap.py";
  if ($test$plusargs("NO_PCAP_CHECK")) pcap_check = 0;
  pgt_model_pkg::trace = $test$plusargs("TRACE");
  if (!pgt_model_pkg::hash_selftest()) fail("model set index does not match the worked example");
  open_outputs();
  reset_all(new_strap);
  reg_read(PGT_REG_ID, value);
  if (value !== {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, new_strap})
    fail($sformatf("ID reads 0x%08x", value));
  reg_write(PGT_REG_PORT_ENABLE, {24'd0, ports});
  wait_ns(500);
  reset_errors = pgt_error_count();
  if (reset_errors != 0)
    $display("[%0t] %s: %0d assertion failures during the first reset", $time, test_name,
             reset_errors);
endtask

// Load a frame list written by gen_frames.py
task automatic load_case(string name);
  case_frames.delete();
  if (read_frames({case_dir, "/", name, ".txt"}, case_frames) <= 0)
    fail($sformatf("frame list %s is missing or empty", name));
  else $display("[%0t] %s: loaded %0d frames from %s", $time, test_name, case_frames.size(), name);
endtask

// Queue the frames of one phase on their ports
task automatic send_phase(int phase);
  int count = 0;
  foreach (case_frames[i]) begin
    if (case_frames[i].phase == phase) begin
      rx_send(case_frames[i].port, case_frames[i].copy());
      count++;
    end
  end
  $display("[%0t] %s: phase %0d, %0d frames queued", $time, test_name, phase, count);
endtask

function automatic int rx_busy();
  int total = 0;
  for (int port = 0; port < 8; port++) total += rx_pending(port);
  return total;
endfunction

// Wait deadline every sender is idle and the model expects nothing more
task automatic drain(longint limit_ns = 2_000_000, longint settle_ns = 2000);
  longint deadline = $time + limit_ns;
  while ($time < deadline && (rx_busy() != 0 || pgt_model_pkg::pending() != 0)) wait_ns(200);
  wait_ns(settle_ns);
  $display("[%0t] %s: drained, %0d matched, %0d still expected", $time, test_name,
           pgt_model_pkg::matched, pgt_model_pkg::pending());
endtask

task automatic run_phase(int phase, longint limit_ns = 2_000_000);

  send_phase(phase);
  drain(limit_ns);
endtask

// Compare every port counter with the model
task automatic check_counters();
  int mismatches = 0;
  for (int port = 0; port < 8; port++) begin
    for (int index = 0; index < PGT_CNT_PER_PORT; index++) begin
      logic [31:0] value;
      reg_read(counter_address(port, index), value);
      if (pgt_model_pkg::counter_ignore[port][index]) continue;
      if (value !== pgt_model_pkg::counters[port][index]) begin
        mismatches++;
        if (mismatches <= 12)
          fail($sformatf("counter %0d of port %0d reads %0d, model %0d", index, port, value,
                         pgt_model_pkg::counters[port][index]));
      end
    end
  end
  $display("[%0t] %s: counters read, %0d mismatches", $time, test_name, mismatches);
endtask

// Free cells and descriptors after the buffer has drained
task automatic check_audit();
  reg_check(PGT_REG_FREE_CELLS, 32'd1016, 32'h7FF, "FREE_CELLS after drain");
  reg_check(PGT_REG_FREE_DESC, 32'd2048, 32'hFFF, "FREE_DESC after drain");
endtask

function automatic int client_errors();
  int total = 0;
  for (int port = 0; port < 8; port++) total += tx_errors(port);
  return total;
endfunction

// Final checks and the verdict line
task automatic end_test(bit counters = 1, bit audit = 1);
  int status;
  pgt_model_pkg::report_missing();
  if (counters) check_counters();
  if (audit) check_audit();
  for (int port = 0; port < 8; port++) begin
    $fclose(pgt_model_pkg::pcap_fd[port][0]);
    $fclose(pgt_model_pkg::pcap_fd[port][1]);
    pgt_model_pkg::pcap_fd[port][0] = 0;
    pgt_model_pkg::pcap_fd[port][1] = 0;
  end
  $fclose(pgt_model_pkg::list_fd);
  pgt_model_pkg::list_fd = 0;
  if (pcap_check) begin
    $display("[%0t] %s: decoding the pcap files", $time, test_name);
    $fflush();
    status = $system({"python3 ", script, " ", out_dir, "/", test_name});
    if (status != 0) fail("pcap check failed");
  end
  if (reset_errors != 0) fail($sformatf("%0d assertion failures in the first reset", reset_errors));
  if (pgt_error_count() != reset_errors)
    fail($sformatf("%0d assertion failures after the first reset",
                   pgt_error_count() - reset_errors));
  if (client_errors() != 0) fail($sformatf("%0d transmit client rule violations", client_errors()));
  if (u_apb.errors != 0) fail($sformatf("%0d APB errors", u_apb.errors));
  if (pgt_model_pkg::errors != 0) fail($sformatf("%0d scoreboard errors", pgt_model_pkg::errors));
  $display("[%0t] %s: %0d frames matched, %0d optional not sent, %0d aborted", $time, test_name,
           pgt_model_pkg::matched, pgt_model_pkg::optional_dropped, pgt_model_pkg::aborted_seen);
  if (error_count == 0) $display("PASS %s", test_name);
  else $display("FAIL %s: %0d errors, first listed above", test_name, error_count);
endtask

// Learning phase shared by most tests
task automatic learn_stations();
  run_phase(0);
endtask

task automatic all_backpressure(int percent);

  for (int port = 0; port < 8; port++) tx_backpressure(port, percent);
endtask

// Program one stream entry
task automatic stream_write(int index, bit [47:0] mac, bit [11:0] vid, bit [7:0] mask,
                            bit [7:0] handle);
  logic [31:0] value;
  reg_write(PGT_REG_STBL_DATA0, mac[31:0]);
  reg_write(PGT_REG_STBL_DATA1, {1'b1, 3'd0, vid, mac[47:32]});
  reg_write(PGT_REG_STBL_DATA2, {16'd0, handle, mask});
  reg_write(PGT_REG_STBL_CMD, {6'd0, PGT_TBL_OP_WRITE, 16'd0, 8'(index)});
  for (int i = 0; i < 100; i++) begin
    reg_read(PGT_REG_STBL_CMD, value);
    if (!value[31]) break;
  end
  if (value[31]) fail("stream table write stays busy");
endtask

task automatic frer_command(int handle, int operation, int select, output logic [31:0] count);

  logic [31:0] value;
  reg_write(PGT_REG_FRER_CMD, {6'd0, 2'(operation), 4'd0, 4'(select), 8'd0, 8'(handle)});
  for (int i = 0; i < 100; i++) begin
    reg_read(PGT_REG_FRER_CMD, value);
    if (!value[31]) break;
  end
  if (value[31]) fail("FRER command stays busy");
  reg_read(PGT_REG_FRER_COUNT, count);
endtask

// Compare the FRER counters of one handle with the model
task automatic check_frer(int handle);
  logic [31:0] value;
  for (int select = 0; select < 9; select++) begin
    frer_command(handle, 1, select, value);
    if (value !== pgt_model_pkg::frer[handle].counts[select])
      fail($sformatf("FRER handle %0d counter %0d reads %0d, model %0d", handle, select, value,
                     pgt_model_pkg::frer[handle].counts[select]));
  end
  frer_command(handle, 1, 0, value);
  reg_read(PGT_REG_FRER_STATE, value);
  if (value[15:0] !== pgt_model_pkg::frer[handle].generated)
    fail($sformatf("FRER handle %0d next number %0d, model %0d", handle, value[15:0],
                   pgt_model_pkg::frer[handle].generated));
endtask

// Tests
task automatic test_smoke();
  load_case("smoke");
  run_phase(0);
  run_phase(1);
endtask

task automatic test_flood();

  load_case("flood");
  all_backpressure(20);
  run_phase(0);
  run_phase(1);
  run_phase(2);
endtask

task automatic test_xg();

  load_case("xg");
  learn_stations();
  tx_backpressure(0, 25);
  tx_backpressure(1, 40);
  run_phase(1);
endtask

// Check strict priority on one path after a stall
task automatic check_priority(int port, int path, int first_id, input int order_class[$],
                               input int order_id[$]);
  for (int i = 1; i < order_class.size(); i++) begin
    if (order_class[i] > order_class[i-1] && order_id[i-1] != first_id)
      fail($sformatf("port %0d path %0d: class %0d frame sent after class %0d", port, path,
                     order_class[i], order_class[i-1]));
  end
endtask

task automatic test_vlan_pcp();

  int order_class[2][$];
  int order_id[2][$];
  int first[2];
  load_case("vlan_pcp");
  learn_stations();

  // Map classes 0 to 3 of port 5 to the preemptable path
  reg_write(PGT_REG_PORT_CFG + 4 * 5, 32'h0100_0001 | (32'h0F << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 2, 32'h0100_0001 | (32'd3 << 12));
  reg_write(PGT_REG_PORT_CFG + 4 * 3, 32'h0100_0001 | (32'd6 << 12));
  tx_preempt(5, 1);

  // Queue everything behind a stalled port 5
  tx_stall(5, 1);
  pgt_model_pkg::egress_log_enable = 1;
  send_phase(1);
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(3000);
  tx_stall(5, 0);
  drain();

  // Strict priority after the frame in progress
  for (int path = 0; path < 2; path++) begin
    foreach (pgt_model_pkg::egress_log[i]) begin
      if (pgt_model_pkg::egress_log[i].port == 5 && pgt_model_pkg::egress_log[i].path == path) begin
        order_class[path].push_back(pgt_model_pkg::egress_log[i].klass);
        order_id[path].push_back(pgt_model_pkg::egress_log[i].id);
      end
    end
    $display("[%0t] %s: port 5 path %0d sent %0d frames after the stall", $time, test_name, path,
             order_class[path].size());
    if (order_class[path].size() < 2) fail($sformatf("port 5 path %0d sent too few frames", path));
    else check_priority(5, path, order_id[path][0], order_class[path], order_id[path]);
  end
endtask

task automatic test_errors();

  int index = 0;
  load_case("errors");
  learn_stations();

  // Flag the second frame of the phase as received with an error
  foreach (case_frames[i]) begin
    if (case_frames[i].phase == 1) begin
      if (index == 1) case_frames[i].rx_error = 1;
      index++;
    end
  end
  tx_backpressure(3, 30);
  run_phase(1);
  reg_check(PGT_REG_IRQ_STATUS, 32'h1000, 32'h1000, "receive error interrupt");
endtask

// Queue threshold, descriptor and cell limits behind stalled ports
task automatic test_limits();
  logic [31:0] value;
  load_case("limits");
  learn_stations();

  // Drop replicas at port 4 while port 3 takes their twins
  $display("[%0t] %s: queue threshold with a stalled port 4", $time, test_name);
  reg_write(PGT_REG_QUEUE_THRESHOLD + 4 * (4 * 8 + 0), 32'd9);
  tx_stall(4, 1);
  send_phase(1);
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(3000);
  tx_stall(4, 0);
  drain(200_000);
  pgt_model_pkg::report_missing();
  pgt_model_pkg::mark_all_optional();
  reg_check(PGT_REG_IRQ_STATUS, 32'h800, 32'h800, "buffer drop interrupt");
  reg_write(PGT_REG_IRQ_STATUS, 32'h1F00);

  // Exhaust the cells with full-size frames into a stalled port 1
  $display("[%0t] %s: cell exhaustion", $time, test_name);
  reg_write(PGT_REG_QUEUE_THRESHOLD + 4 * (1 * 8 + 0), 32'd2047);
  tx_stall(1, 1);
  send_phase(2);
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(3000);
  reg_read(PGT_REG_FREE_CELLS, value);
  $display("[%0t] %s: %0d free cells with port 1 stalled, model %0d", $time, test_name, value,
           pgt_model_pkg::free_cells);
  if (value[10:0] !== 11'(pgt_model_pkg::free_cells))
    fail($sformatf("FREE_CELLS reads %0d with port 1 stalled, model %0d", value[10:0],
                   pgt_model_pkg::free_cells));
  tx_stall(1, 0);
  drain(400_000);
endtask

task automatic test_descriptors();

  logic [31:0] value;
  int offered = 0;
  int dropped = 0;
  int sent_before;
  int sent;
  int limit_low;
  load_case("descriptors");
  learn_stations();
  for (int q = 0; q < 64; q++) reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * q), 32'd2047);
  for (int port = 0; port < 8; port++) tx_stall(port, 1);
  offered = pgt_model_pkg::offered_replicas;

  // The point of exhaustion may move by one replica per stalled path
  pgt_model_pkg::desc_slack = 8;

  // Broadcasts from port 0 deadline the descriptors run out
  send_phase(1);
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(3000);
  reg_read(PGT_REG_FREE_DESC, value);
  $display("[%0t] %s: %0d free descriptors with every port stalled, model %0d", $time,
           test_name, value[11:0], pgt_model_pkg::free_desc);
  if (value[11:0] > 12'd7)
    fail($sformatf("FREE_DESC reads %0d after the flood, expected 7 or fewer", value[11:0]));
  for (int port = 0; port < 8; port++) begin
    pgt_model_pkg::counter_ignore[port][PGT_CNT_DROP_DESC] = 1;
    pgt_model_pkg::counter_ignore[port][PGT_CNT_TX_EXPRESS] = 1;
  end
  pgt_model_pkg::mark_all_optional();
  sent_before = pgt_model_pkg::matched;
  for (int port = 0; port < 8; port++) tx_stall(port, 0);

  // Every frame is optional now, so wait for the descriptors to come back instead
  for (int i = 0; i < 2000; i++) begin
    wait_ns(1000);
    reg_read(PGT_REG_FREE_DESC, value);
    if (value[11:0] == 12'd2048) break;
  end

  // Descriptors return at dequeue, so let the transmit FIFOs empty before counting
  drain(10_000, 20_000);
  for (int port = 0; port < 8; port++) begin
    reg_read(counter_address(port, PGT_CNT_DROP_DESC), value);
    dropped += value;
  end
  offered = pgt_model_pkg::offered_replicas - offered;
  sent = pgt_model_pkg::matched - sent_before;
  $display("[%0t] %s: %0d replicas offered, %0d dropped for descriptors, %0d sent", $time,
           test_name, offered, dropped, sent);
  limit_low = pgt_model_pkg::desc_drops - 8;
  if (dropped < limit_low || dropped > pgt_model_pkg::desc_drops + 8)
    fail($sformatf("%0d descriptor drops, model %0d +/- 8", dropped, pgt_model_pkg::desc_drops));
  if (dropped + sent != offered)
    fail($sformatf("%0d sent and %0d dropped do not add up to %0d offered", sent, dropped,
                   offered));
endtask

task automatic test_replicate();

  load_case("replicate");
  all_backpressure(15);
  run_phase(0);
endtask

task automatic test_order();

  load_case("order");
  learn_stations();
  all_backpressure(30);
  reg_write(PGT_REG_PORT_CFG + 4 * 0, 32'h0100_0001 | (32'h33 << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 6, 32'h0100_0001 | (32'hF0 << 16));
  tx_preempt(0, 1);
  tx_preempt(6, 1);
  run_phase(1, 5_000_000);
endtask

// Domain resets in mid-traffic
task automatic traffic_then(int phase, longint delay_ns);
  send_phase(phase);
  wait_ns(delay_ns);
endtask

task automatic test_reset_core();

  load_case("resets");
  learn_stations();
  for (int port = 0; port < 8; port++) pgt_model_pkg::aborts_allowed[port] = 1;
  traffic_then(1, 20_000);

  // Assert the core reset alone in mid-traffic
  $display("[%0t] %s: core reset asserted", $time, test_name);
  #(0.3);
  core_rst_n = 0;
  pgt_model_pkg::core_reset(strap);
  pgt_model_pkg::mark_all_optional();
  core_cycles(10);

  // Put the access phase of an ID read in the first cycle after the release
  @(posedge clk);
  fork
    u_apb.check(PGT_REG_ID, {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, strap}, 32'hFFFF_FFFF,
                "ID read across the core reset release");
    begin
      @(posedge clk);
      core_rst_n <= 1;
    end
  join
  $display("[%0t] %s: core reset released", $time, test_name);
  reg_check(PGT_REG_PORT_ENABLE, 0, 32'hFF, "PORT_ENABLE after core reset");

  // Frames still arriving are dropped uncounted while every port is disabled
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(20_000);
  for (int port = 0; port < 8; port++) pgt_model_pkg::aborts_allowed[port] = 0;
  for (int port = 0; port < 8; port++) begin
    for (int index = 0; index < PGT_CNT_PER_PORT; index++)
      reg_check(counter_address(port, index), 0, 32'hFFFF_FFFF, "counter after core reset");
  end
  check_audit();
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(500);
  run_phase(0);
  run_phase(2);
endtask

task automatic test_reset_rx();

  int port = 3;
  pgt_frame frame;
  load_case("resets");
  learn_stations();
  traffic_then(1, 10_000);

  // Cut a long frame on port 3 well after its start
  $display("[%0t] %s: receive reset of port %0d", $time, test_name, port);
  while (rx_pending(port) != 0) wait_ns(100);
  frame = new;
  frame.data = case_frames[case_frames.size() - 8 + port].data;
  for (int i = frame.data.size(); i < 1000; i++) frame.data.push_back(8'(i));
  frame.truncated = 1;
  rx_ignore_reset(port, 1);
  rx_send(port, frame);
  repeat (200) rx_edge(port);
  #(0.7);
  rx_rst_n[port] = 0;
  repeat (8) rx_edge(port);

  // Release it while the tail is still arriving, which counts the tail once more
  rx_edge(port);
  rx_rst_n[port] <= 1;
  while (rx_pending(port) != 0) rx_edge(port);
  pgt_model_pkg::expect_count(port, PGT_CNT_RX_TRUNCATED, 1);
  repeat (50) rx_edge(port);

  // Start a frame in the first cycle after a second reset
  $display("[%0t] %s: frame start in the first cycle after the reset", $time, test_name);
  #(0.7);
  rx_rst_n[port] = 0;
  repeat (8) rx_edge(port);
  frame = case_frames[case_frames.size() - 8 + port].copy();
  rx_send(port, frame);
  rx_edge(port);
  rx_rst_n[port] <= 1;
  rx_edge(port);
  while (rx_pending(port) != 0) rx_edge(port);
  rx_ignore_reset(port, 0);
  drain();
endtask

task automatic test_reset_tx();

  int port = 4;
  longint release_ns;
  longint first_ns = -1;
  load_case("resets");
  learn_stations();
  pgt_model_pkg::aborts_allowed[port] = 1;

  // Let frames for port 4 pile up behind a stall
  tx_stall(port, 1);
  traffic_then(1, 15_000);

  // Cut the transmit side of port 4 with commits still arriving
  $display("[%0t] %s: transmit reset of port %0d", $time, test_name, port);
  pgt_model_pkg::tx_uncertain[port] = 1;
  wait_ns(1000);
  pgt_model_pkg::mark_port_optional(port);
  pgt_model_pkg::tx_down[port] = 1;
  pgt_model_pkg::abort_port(port);
  #(0.2);
  tx_rst_n[port] = 0;
  wait_ns(1000);
  pgt_model_pkg::tx_uncertain[port] = 0;
  tx_stall(port, 0);
  wait_ns(3000);

  // Release it and time the first beat offered after the release
  pgt_model_pkg::tx_uncertain[port] = 1;
  tx_edge(port);
  tx_rst_n[port] <= 1;
  release_ns = $time;
  pgt_model_pkg::tx_down[port] = 0;
  fork
    begin
      while (first_ns < 0 && $time < release_ns + 5000) begin
        tx_edge(port);
        if (ge_tx_e_valid[port-2] || ge_tx_p_valid[port-2]) first_ns = $time;
      end
    end
    wait_ns(1000);
  join
  pgt_model_pkg::tx_uncertain[port] = 0;
  if (first_ns < 0) fail("no frame offered on port 4 within 5 us of its transmit reset");
  else begin
    $display("[%0t] %s: first beat %0d ns after the release", $time, test_name,
             first_ns - release_ns);
    if (first_ns - release_ns > 411 + 16)
      fail($sformatf("first beat %0d ns after the release, limit L_max", first_ns - release_ns));
  end
  while (rx_busy() != 0) wait_ns(500);
  drain();
  pgt_model_pkg::aborts_allowed[port] = 0;
  run_phase(2);
endtask

// Cell audit after heavy mixed traffic with drops
task automatic test_audit();
  load_case("order");
  learn_stations();
  all_backpressure(50);
  for (int q = 0; q < 64; q++) reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * q), 32'd20);
  pgt_model_pkg::mark_all_optional();
  pgt_model_pkg::audit_mode = 1;
  for (int port = 0; port < 8; port++)
    for (int index = PGT_CNT_TX_EXPRESS; index <= PGT_CNT_DROP_DESC; index++)
      pgt_model_pkg::counter_ignore[port][index] = 1;
  send_phase(1);
  while (rx_busy() != 0) wait_ns(1000);
  all_backpressure(0);
  drain(2_000_000, 20_000);
endtask

// R-tag insertion and removal by port role at the zone instance
task automatic test_rtag();
  logic [31:0] value;
  load_case("rtag");
  learn_stations();

  // Talker stream to both planes, listener stream from them
  stream_write(0, 48'h0180_C200_1000, 12'd10, 8'h03, 8'd1);
  stream_write(1, 48'h0180_C200_1001, 12'd10, 8'h20, 8'd2);
  reg_write(PGT_REG_FRER_CFG, 32'h0000_0001);
  frer_command(1, 2, 0, value);
  reg_write(PGT_REG_FRER_CFG, {16'd0, 3'd0, 5'd7, 6'd0, 2'b10});
  frer_command(2, 2, 0, value);
  tx_backpressure(0, 20);
  tx_backpressure(5, 20);
  run_phase(1);
  check_frer(1);
  check_frer(2);
endtask

// Lookup rate with minimum frames on every port at line rate
task automatic test_rate();
  longint start_ns;
  longint stop_ns;
  longint window_ns = 20_000;
  int received_before;
  int frames = 0;
  real rate;
  int templates[8][$];
  load_case("rate");
  learn_stations();
  void'($value$plusargs("WINDOW_NS=%d", window_ns));
  foreach (case_frames[i]) if (case_frames[i].phase == 1) templates[case_frames[i].port].push_back(i);

  // Keep every sender busy for the window
  received_before = pgt_model_pkg::matched;
  start_ns = $time;
  for (int port = 0; port < 8; port++) begin
    pgt_frame list[$];
    foreach (templates[port][i]) list.push_back(case_frames[templates[port][i]]);
    rx_stream(port, list, start_ns + window_ns);
  end
  wait_ns(window_ns);
  stop_ns = $time;
  while (rx_busy() != 0) wait_ns(100);
  frames = pgt_model_pkg::frame_serial;
  drain();
  frames = pgt_model_pkg::matched - received_before;
  rate = frames * 1000.0 / (stop_ns - start_ns);
  $display("[%0t] %s: %0d frames forwarded in %0d ns, %.2f Mpps against 38.7 Mpps", $time,
           test_name, frames, stop_ns - start_ns, rate);
  if (rate < 38.7 * 0.97) fail($sformatf("measured %.2f Mpps, below 38.7 Mpps", rate));
endtask

// Register reset values and error responses
task automatic test_regs();
  logic [31:0] value;
  logic [15:0] addresses[$] = '{PGT_REG_CTRL, PGT_REG_PORT_ENABLE, PGT_REG_PORT_ROLE,
      PGT_REG_IRQ_STATUS, PGT_REG_IRQ_ENABLE, PGT_REG_AGE_PERIOD, PGT_REG_LEARN_FAIL,
      PGT_REG_BANK_MARKS, PGT_REG_BANK_TIMING, PGT_REG_FRER_TICK,
      PGT_REG_FRER_LATENT, PGT_REG_FREE_CELLS, PGT_REG_FREE_DESC, PGT_REG_MIN_SLEEP,
      PGT_REG_PORT_CFG + 16'd4, PGT_REG_NONSTREAM_MASK + 16'd4, PGT_REG_QUEUE_THRESHOLD + 16'd8};
  foreach (addresses[i])
    reg_check(addresses[i], pgt_model_pkg::reset_value(addresses[i]), 32'hFFFF_FFFF,
              "reset value");

  // An idle buffer with the reset marks keeps banks 0 and 1 awake once the
  // sleep hold-off has passed
  wait_ns(200);
  reg_check(PGT_REG_BANK_STATUS, 32'h0000_03FC, 32'hFFFF_FFFF, "BANK_STATUS of an idle buffer");

  // Error responses without effect
  u_apb.write(PGT_REG_CTRL, 32'h0, 1, 4'h3);
  reg_check(PGT_REG_CTRL, 32'h3, 32'hFFFF_FFFF, "CTRL after a partial write");
  u_apb.write(16'h0002, 32'h0, 1);
  u_apb.read(16'h0400, value, 1);
  if (value !== 0) fail($sformatf("failed read returns 0x%08x", value));
  u_apb.read(PGT_REG_COUNTERS + 16'h3C, value, 1);
  u_apb.read(PGT_REG_ETS + 16'h14, value, 1);

  // Read-only registers ignore writes
  u_apb.write(PGT_REG_FREE_CELLS, 32'h0);
  reg_check(PGT_REG_FREE_CELLS, 32'd1016, 32'hFFFF_FFFF, "FREE_CELLS after a write");
  reg_write(PGT_REG_PORT_CFG + 16'd12, 32'hFFFF_FFFF);
  reg_check(PGT_REG_PORT_CFG + 16'd12, 32'h01FF_7FFF, 32'hFFFF_FFFF, "PORT_CFG reserved bits");
endtask

// One process per test keeps each test body in its own coroutine
bit test_started = 0;
bit test_found = 0;
bit test_finished = 0;

initial begin
  wait (test_started);
  if (test_name == "smoke") begin
    test_found = 1;
    test_smoke();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "flood") begin
    test_found = 1;
    test_flood();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "xg") begin
    test_found = 1;
    test_xg();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "vlan_pcp") begin
    test_found = 1;
    test_vlan_pcp();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "errors") begin
    test_found = 1;
    test_errors();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "limits") begin
    test_found = 1;
    test_limits();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "descriptors") begin
    test_found = 1;
    test_descriptors();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "replicate") begin
    test_found = 1;
    test_replicate();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "order") begin
    test_found = 1;
    test_order();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset_core") begin
    test_found = 1;
    test_reset_core();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset_rx") begin
    test_found = 1;
    test_reset_rx();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset_tx") begin
    test_found = 1;
    test_reset_tx();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "audit") begin
    test_found = 1;
    test_audit();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rtag") begin
    test_found = 1;
    test_rtag();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rate") begin
    test_found = 1;
    test_rate();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "regs") begin
    test_found = 1;
    test_regs();
    test_finished = 1;
  end
end

task automatic run_test(string name);
  logic [1:0] test_strap = PGT_STRAP_PLANE_A;
  logic [7:0] ports = 8'hFF;
  if (name == "rtag" || name == "regs") test_strap = PGT_STRAP_ZONE;
  if (name == "regs") ports = 8'h00;
  begin_test(test_strap, ports);
  test_started = 1;
  core_cycles(2);
  if (!test_found) fail("no such test");
  else wait (test_finished);
  end_test();
endtask
