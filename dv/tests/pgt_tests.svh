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
  pgt_model_pkg::calls::reg_write(address, value);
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
  pgt_model_pkg::calls::core_reset(new_strap);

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
  if (!pgt_model_pkg::calls::hash_selftest())
    fail("model set index does not match the worked example");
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
  while ($time < deadline && (rx_busy() != 0 || pgt_model_pkg::calls::pending() != 0)) wait_ns(200);

  // Wait out replicas that may have passed their threshold. They are optional, so the design
  // can still hold them, and the buffer shows it in FREE_CELLS until they are sent.
  if (pgt_model_pkg::calls::uncertain_pending() != 0) begin
    logic [31:0] cells;
    logic [31:0] last = 0;
    int steady = 0;
    while ($time < deadline && steady < 40 && pgt_model_pkg::calls::uncertain_pending() != 0) begin
      reg_read(PGT_REG_FREE_CELLS, cells);
      if (cells[10:0] == 11'(pgt_model_pkg::calls::idle_free_cells())) break;
      steady = cells == last ? steady + 1 : 0;
      last = cells;
      wait_ns(500);
    end
  end
  wait_ns(settle_ns);
  $display("[%0t] %s: drained, %0d matched, %0d still expected", $time, test_name,
           pgt_model_pkg::matched, pgt_model_pkg::calls::pending());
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
  reg_check(PGT_REG_FREE_CELLS, 32'(pgt_model_pkg::calls::idle_free_cells()), 32'h7FF,
            "FREE_CELLS after drain");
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
  pgt_model_pkg::calls::report_missing();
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
  $display("[%0t] %s: %0d cycles of offers waiting for start_ready, %0d offers withdrawn", $time,
           test_name, pgt_tb_pkg::offer_waits.size(), pgt_tb_pkg::offers_withdrawn.size());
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

// Place one stream entry through the stream table driver
task automatic stream_write(bit [47:0] mac, bit [11:0] vid, bit [7:0] mask, bit [7:0] handle);
  bit placed;
  stream_place(mac, vid, mask, handle, placed);
  if (!placed) fail($sformatf("no room in the stream table for DA %012x VID %0d", mac, vid));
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
  pgt_model_pkg::calls::report_missing();
  pgt_model_pkg::calls::mark_all_optional();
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
  pgt_model_pkg::calls::mark_all_optional();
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
  pgt_model_pkg::calls::core_reset(strap);
  pgt_model_pkg::calls::mark_all_optional();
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

// Client valid of a port, either speed
function automatic bit tx_offered(int port);
  if (port < PGT_XG_PORTS) return xg_tx_e_valid[port] || xg_tx_p_valid[port];
  return ge_tx_e_valid[port-PGT_XG_PORTS] || ge_tx_p_valid[port-PGT_XG_PORTS];
endfunction

// Receive reset of one port in mid-traffic, cutting a long frame well after its start
task automatic reset_rx_port(int port);
  pgt_frame frame;
  $display("[%0t] %s: receive reset of port %0d", $time, test_name, port);
  while (rx_pending(port) != 0) wait_ns(100);
  frame = new;
  frame.data = case_frames[case_frames.size() - 8 + port].data;
  for (int i = frame.data.size(); i < 1000; i++) frame.data.push_back(8'(i));
  frame.truncated = 1;
  rx_ignore_reset(port, 1);
  rx_send(port, frame);
  repeat (port < PGT_XG_PORTS ? 40 : 200) rx_edge(port);
  #(0.7);
  rx_rst_n[port] = 0;
  repeat (8) rx_edge(port);

  // Release it while the tail is still arriving, which is not counted again
  rx_edge(port);
  rx_rst_n[port] <= 1;
  while (rx_pending(port) != 0) rx_edge(port);
  repeat (50) rx_edge(port);

  // Start a frame in the first cycle after a second reset
  $display("[%0t] %s: frame start in the first cycle after the reset", $time, test_name);
  #(0.7);
  rx_rst_n[port] = 0;
  repeat (8) rx_edge(port);

  // Queue the frame after the client model has taken this edge, so that its first beat goes
  // out with the release and not in the last cycle of the reset
  frame = case_frames[case_frames.size() - 8 + port].copy();
  #(0.3);
  rx_send(port, frame);
  rx_edge(port);
  rx_rst_n[port] <= 1;
  rx_edge(port);
  while (rx_pending(port) != 0) rx_edge(port);
  rx_ignore_reset(port, 0);
endtask

task automatic test_reset_rx();
  load_case("resets");
  learn_stations();
  traffic_then(1, 10_000);
  reset_rx_port(3);
  drain();
endtask

// Transmit reset of one port with frames piling up behind a stall and commits still arriving
task automatic reset_tx_port(int port);
  longint release_ns;
  longint first_ns = -1;
  longint limit_ns = port < PGT_XG_PORTS ? 406 + 13 : 411 + 16;
  pgt_model_pkg::aborts_allowed[port] = 1;
  tx_stall(port, 1);
  traffic_then(1, 15_000);

  // Cut the transmit side of the port
  $display("[%0t] %s: transmit reset of port %0d", $time, test_name, port);
  pgt_model_pkg::tx_uncertain[port] = 1;
  wait_ns(1000);
  pgt_model_pkg::calls::mark_port_optional(port);
  pgt_model_pkg::tx_down[port] = 1;
  pgt_model_pkg::calls::abort_port(port);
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
        if (tx_offered(port)) first_ns = $time;
      end
    end
    wait_ns(1000);
  join
  pgt_model_pkg::tx_uncertain[port] = 0;
  if (first_ns < 0)
    fail($sformatf("no frame offered on port %0d within 5 us of its transmit reset", port));
  else begin
    $display("[%0t] %s: first beat %0d ns after the release", $time, test_name,
             first_ns - release_ns);
    if (first_ns - release_ns > limit_ns)
      fail($sformatf("first beat %0d ns after the release, limit L_max", first_ns - release_ns));
  end
  while (rx_busy() != 0) wait_ns(500);
  drain();
  pgt_model_pkg::aborts_allowed[port] = 0;
endtask

task automatic test_reset_tx();
  load_case("resets");
  learn_stations();
  reset_tx_port(4);
  run_phase(2);
endtask

// Receive reset of a 10G port and transmit reset of the other, each in mid-traffic
task automatic test_reset_xg();
  load_case("resets");
  learn_stations();
  traffic_then(1, 10_000);
  reset_rx_port(0);
  drain();
  reset_tx_port(1);
  run_phase(2);
endtask

// Express beats transferred on one port's client
task automatic count_express_beats(int port, int beats);
  int seen = 0;
  while (seen < beats) begin
    tx_edge(port);
    if (port < 2 ? xg_tx_e_valid[port] && xg_tx_e_ready[port] :
                   ge_tx_e_valid[port-2] && ge_tx_e_ready[port-2])
      seen++;
  end
endtask

// Express client valid of a port, either speed
function automatic bit tx_express_valid(int port);
  return port < PGT_XG_PORTS ? xg_tx_e_valid[port] : ge_tx_e_valid[port-PGT_XG_PORTS];
endfunction

// Transmit and core resets with a frame half sent, each followed by an access in the first
// cycle after it ends. The transmit reset cuts a full frame on port, sent from source. The core
// reset cuts a full frame on cut_port, sent from cut_source, while cut_source receives a second
// one for far_port.
task automatic reset_mid_frame_on(int port, int source, int cut_port, int cut_source,
                                  int far_port);
  int aborted;
  int beats = port < PGT_XG_PORTS ? 1518 / 16 : 750;
  int cut_beats = cut_port < PGT_XG_PORTS ? 300 / 8 : 300;
  longint release_ns;
  longint first_ns = -1;
  longint limit_ns = port < PGT_XG_PORTS ? 406 + 13 : 411 + 8;
  power_learn();

  // Cut a full frame halfway on the port with a second frame queued behind it. The rest of the
  // cut frame does not fit in the transmit FIFO, so the second one cannot have started.
  $display("[%0t] %s: transmit reset of port %0d halfway through a full frame", $time, test_name,
           port);
  pgt_model_pkg::aborts_allowed[port] = 1;
  rx_send(source, power_frame(power_station(port), power_station(source), 1518, 7, 8'h10));
  rx_send(source, power_frame(power_station(port), power_station(source), 200, 7, 8'h20));
  count_express_beats(port, beats);
  pgt_model_pkg::calls::mark_port_optional(port);
  pgt_model_pkg::tx_down[port] = 1;
  pgt_model_pkg::calls::abort_port(port);
  #(0.2);
  tx_rst_n[port] = 0;
  repeat (20) tx_edge(port);

  // Release it with the MAC ready in the first cycle and time the queued frame
  tx_edge(port);
  tx_rst_n[port] <= 1;
  release_ns = $time;
  pgt_model_pkg::tx_down[port] = 0;
  while (first_ns < 0 && $time < release_ns + 5000) begin
    tx_edge(port);
    if (tx_express_valid(port)) first_ns = $time;
  end
  if (first_ns < 0) fail($sformatf("no frame on port %0d within 5 us of its transmit reset", port));
  else begin
    $display("[%0t] %s: queued frame offered %0d ns after the release", $time, test_name,
             first_ns - release_ns);
    if (first_ns - release_ns > limit_ns)
      fail($sformatf("queued frame %0d ns after the release, limit L_max", first_ns - release_ns));
  end
  drain(200_000);
  pgt_model_pkg::aborts_allowed[port] = 0;
  check_audit();

  // Core reset with a frame half sent on one port and another half received on its source
  $display("[%0t] %s: core reset halfway through a frame on port %0d and one into port %0d",
           $time, test_name, cut_port, cut_source);
  for (int p = 0; p < 8; p++) pgt_model_pkg::aborts_allowed[p] = 1;
  aborted = pgt_model_pkg::aborted_seen;
  rx_send(cut_source, power_frame(power_station(cut_port), power_station(cut_source), 1518, 7,
                                  8'h30));
  rx_send(cut_source, power_frame(power_station(far_port), power_station(cut_source), 1518, 7,
                                  8'h40));
  count_express_beats(cut_port, cut_beats);
  #(0.3);
  core_rst_n = 0;
  pgt_model_pkg::calls::core_reset(strap);
  pgt_model_pkg::calls::mark_all_optional();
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
  reg_check(PGT_REG_PORT_ENABLE, 0, 32'hFF, "PORT_ENABLE after core reset");

  // The cut frame ends with the error flag, and the rest of the received one is dropped
  while (rx_busy() != 0) wait_ns(500);
  wait_ns(2000);
  if (pgt_model_pkg::aborted_seen != aborted + 1)
    fail($sformatf("%0d frames ended with the error flag at the core reset, 1 expected",
                   pgt_model_pkg::aborted_seen - aborted));
  for (int p = 0; p < 8; p++) pgt_model_pkg::aborts_allowed[p] = 0;
  for (int p = 0; p < 8; p++)
    for (int index = 0; index < PGT_CNT_PER_PORT; index++)
      reg_check(counter_address(p, index), 0, 32'hFFFF_FFFF, "counter after core reset");
  check_audit();

  // The next frames are forwarded whole
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(500);
  power_learn();
  rx_send(cut_source, power_frame(power_station(cut_port), power_station(cut_source), 1518, 7,
                                  8'h50));
  rx_send(port, power_frame(power_station(source), power_station(port), 300, 2, 8'h60));
  drain(200_000);
endtask

task automatic test_reset_mid_frame();
  reset_mid_frame_on(4, 2, 5, 3, 6);
endtask

// The same on the 10G ports, each cut in both directions
task automatic test_reset_mid_frame_xg();
  reset_mid_frame_on(0, 1, 1, 0, 2);
endtask

// Cell audit after heavy mixed traffic with drops
task automatic test_audit();
  load_case("order");
  learn_stations();
  all_backpressure(50);
  for (int q = 0; q < 64; q++) reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * q), 32'd20);
  pgt_model_pkg::calls::mark_all_optional();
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
  stream_write(48'h0180_C200_1000, 12'd10, 8'h03, 8'd1);
  stream_write(48'h0180_C200_1001, 12'd10, 8'h20, 8'd2);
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

// First-beat times at every receive client, for the rate window
real rate_starts[8][$];
bit rate_monitor = 0;

for (genvar port = 0; port < PGT_XG_PORTS; port++) begin : g_rate_xg
  bit in_frame = 0;
  always @(posedge rx_clk[port]) begin
    if (xg_rx_valid[port] && !in_frame && rate_monitor) rate_starts[port].push_back($realtime);
    in_frame <= xg_rx_valid[port] && !xg_rx_last[port];
  end
end

for (genvar index = 0; index < PGT_GE_PORTS; index++) begin : g_rate_ge
  bit in_frame = 0;
  always @(posedge rx_clk[index+PGT_XG_PORTS]) begin
    if (ge_rx_valid[index] && !in_frame && rate_monitor)
      rate_starts[index+PGT_XG_PORTS].push_back($realtime);
    in_frame <= ge_rx_valid[index] && !ge_rx_last[index];
  end
end

// Lookup rate with minimum frames on every port at line rate
task automatic test_rate();
  real scale = 1.0 + 500.0e-6;
  real period = 672.0 / scale;
  real window_ns;
  real start_ns;
  int periods = 30;
  longint stream_ns;
  int offered = 0;
  int counted = 0;
  int missing = 0;
  real rate;
  bit forwarded[string];
  int templates[8][$];
  load_case("rate");
  learn_stations();
  void'($value$plusargs("RATE_PERIODS=%d", periods));
  foreach (case_frames[i]) if (case_frames[i].phase == 1) templates[case_frames[i].port].push_back(i);

  // Run every port clock 500 ppm fast, the top of its tolerance. At nominal clocks the
  // minimum-frame load of the eight ports is 38.69 Mpps, just under the 38.7 Mpps figure.
  for (int port = 0; port < 8; port++) begin
    rx_period[port] = (port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD) / scale;
    tx_period[port] = rx_period[port];
  end
  wait_ns(2000);

  // Keep every sender busy for the window and a margin on either side
  window_ns = periods * period;
  stream_ns = longint'(window_ns) + 6000;
  pgt_model_pkg::capture_enable = 8'hFF;
  rate_monitor = 1;
  for (int port = 0; port < 8; port++) begin
    pgt_frame list[$];
    foreach (templates[port][i]) list.push_back(case_frames[templates[port][i]]);
    rx_stream(port, list, $time + stream_ns);
  end
  wait_ns(stream_ns);
  while (rx_busy() != 0) wait_ns(100);
  rate_monitor = 0;
  drain();
  pgt_model_pkg::capture_enable = 0;

  // Every frame that was offered must have been forwarded
  for (int port = 0; port < 8; port++) begin
    foreach (pgt_model_pkg::captured[port][i]) begin
      pgt_frame frame = pgt_model_pkg::captured[port][i];
      forwarded[$sformatf("%0d/%0d", frame.data[10], {frame.data[14], frame.data[15]})] = 1;
    end
    offered += rate_starts[port].size();
  end
  for (int port = 0; port < 8; port++) begin
    foreach (rate_starts[port][turn]) begin
      if (!forwarded.exists($sformatf("%0d/%0d", port, turn))) begin
        missing++;
        if (missing <= 5) fail($sformatf("frame %0d of port %0d was not forwarded", turn, port));
      end
    end
  end

  // Place the window clear of every first beat, then count the frames that start in it
  start_ns = rate_starts[0][0] + 2000.0;
  for (int attempt = 0; attempt < 100; attempt++) begin
    bit clear = 1;
    for (int port = 0; port < 8; port++)
      foreach (rate_starts[port][i]) begin
        real offset = rate_starts[port][i] - start_ns;
        if ((offset > -0.05 && offset < 0.05) ||
            (offset - window_ns > -0.05 && offset - window_ns < 0.05)) clear = 0;
      end
    if (clear) break;
    start_ns += 0.37;
  end
  for (int port = 0; port < 8; port++)
    foreach (rate_starts[port][i])
      if (rate_starts[port][i] >= start_ns && rate_starts[port][i] < start_ns + window_ns)
        counted++;
  rate = counted * 1000.0 / window_ns;
  $display("[%0t] %s: %0d frames offered, %0d not forwarded, %0d started in a %.1f ns window",
           $time, test_name, offered, missing, counted, window_ns);
  $display("[%0t] %s: %.3f Mpps forwarded against 38.7 Mpps", $time, test_name, rate);
  if (missing != 0) fail($sformatf("%0d of %0d offered frames not forwarded", missing, offered));
  if (rate < 38.7) fail($sformatf("measured %.3f Mpps, below 38.7 Mpps", rate));
endtask

// Register map: writable bits of every read-write register
typedef struct {
  bit [15:0] address;
  bit [31:0] mask;
} reg_field_t;

function automatic void add_fields(ref reg_field_t list[$], input bit [15:0] address,
                                   input bit [31:0] mask);
  list.push_back('{address: address, mask: mask});
endfunction

function automatic void writable_fields(ref reg_field_t list[$]);
  add_fields(list, PGT_REG_CTRL, 32'h0000_0003);
  add_fields(list, PGT_REG_PORT_ENABLE, 32'h0000_00FF);
  add_fields(list, PGT_REG_PORT_ROLE, 32'h0000_00FF);
  add_fields(list, PGT_REG_IRQ_ENABLE, 32'h0000_1FFF);
  add_fields(list, PGT_REG_AGE_PERIOD, 32'h00FF_FFFF);
  add_fields(list, PGT_REG_BANK_MARKS, 32'h07FF_07FF);
  add_fields(list, PGT_REG_BANK_TIMING, 32'h00FF_00FF);
  add_fields(list, PGT_REG_FRER_TICK, 32'h00FF_FFFF);
  add_fields(list, PGT_REG_FRER_LATENT, 32'hFFFF_FFFF);
  add_fields(list, PGT_REG_MIN_SLEEP, 32'h00FF_FFFF);
  for (int p = 0; p < 8; p++) begin
    add_fields(list, PGT_REG_PORT_CFG + 16'(4 * p), 32'h01FF_7FFF);
    add_fields(list, PGT_REG_NONSTREAM_MASK + 16'(4 * p), 32'h0000_00FF);
  end
  for (int q = 0; q < 64; q++) add_fields(list, PGT_REG_QUEUE_THRESHOLD + 16'(4 * q), 32'h7FF);
  add_fields(list, PGT_REG_ATBL_DATA0, 32'hFFFF_FFFF);
  add_fields(list, PGT_REG_ATBL_DATA1, 32'h0FFF_FFFF);
  add_fields(list, PGT_REG_ATBL_DATA2, 32'h0000_07FF);
  add_fields(list, PGT_REG_STBL_DATA0, 32'hFFFF_FFFF);
  add_fields(list, PGT_REG_STBL_DATA1, 32'h8FFF_FFFF);
  add_fields(list, PGT_REG_STBL_DATA2, 32'h0000_FFFF);
  add_fields(list, PGT_REG_FRER_CFG, 32'hFFFF_1F03);
  for (int p = 0; p < 8; p++) begin
    bit [15:0] block = PGT_REG_GATE + 16'(p) * PGT_REG_GATE_STRIDE;
    add_fields(list, block + PGT_REG_GATE_BASE_NS, 32'hFFFF_FFFF);
    add_fields(list, block + PGT_REG_GATE_BASE_SEC_LO, 32'hFFFF_FFFF);
    add_fields(list, block + PGT_REG_GATE_BASE_SEC_HI, 32'h0000_FFFF);
    add_fields(list, block + PGT_REG_GATE_CYCLE, 32'hFFFF_FFFF);
    add_fields(list, block + PGT_REG_GATE_LENGTH, 32'h0000_007F);
    add_fields(list, block + PGT_REG_GATE_HOLD_ADVANCE, 32'hFFFF_FFFF);
    add_fields(list, block + PGT_REG_GATE_WAKE_LEAD, 32'hFFFF_FFFF);
    add_fields(list, block + PGT_REG_GATE_INDEX, 32'h0000_003F);
    add_fields(list, block + PGT_REG_GATE_ENTRY, 32'h0000_03FF);
  end
endfunction

// Every mapped address with its reset value under the current strap
function automatic void mapped_registers(ref bit [15:0] addresses[$]);
  for (int a = 0; a <= 'h3C; a += 4) addresses.push_back(16'(a));
  for (int a = 'h40; a < 'h80; a += 4) addresses.push_back(16'(a));
  for (int q = 0; q < 64; q++) addresses.push_back(PGT_REG_QUEUE_THRESHOLD + 16'(4 * q));
  for (int a = 'h200; a <= 'h20C; a += 4) addresses.push_back(16'(a));
  for (int a = 'h220; a <= 'h230; a += 4) addresses.push_back(16'(a));
  for (int a = 'h240; a <= 'h24C; a += 4) addresses.push_back(16'(a));
  for (int p = 0; p < 8; p++) begin
    for (int a = 0; a <= 'h10; a += 4) addresses.push_back(PGT_REG_ETS + 16'(p * 'h20 + a));
    for (int a = 0; a <= 'h2C; a += 4) addresses.push_back(PGT_REG_GATE + 16'(p * 'h40 + a));
    for (int k = 0; k < PGT_CNT_PER_PORT; k++) addresses.push_back(counter_address(p, k));
  end
endfunction

// Reset every domain, with an ID read whose access phase falls in the first core cycle
task automatic reset_with_access(logic [1:0] new_strap);
  strap = new_strap;
  #(0.1);
  core_rst_n = 0;
  rx_rst_n = '0;
  tx_rst_n = '0;
  pgt_model_pkg::calls::core_reset(new_strap);
  core_cycles(20);
  @(posedge clk);
  fork
    u_apb.check(PGT_REG_ID, {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, new_strap}, 32'hFFFF_FFFF,
                "ID read in the first cycle after the core reset");
    begin
      @(posedge clk);
      core_rst_n <= 1;
    end
  join

  // Read the bank status before any bank can fall asleep
  reg_check(PGT_REG_BANK_STATUS, 32'h0000_FF00, 32'hFFFF_FFFF, "BANK_STATUS after reset");
  for (int port = 0; port < 8; port++) begin
    rx_edge(port);
    rx_rst_n[port] <= 1;
    tx_edge(port);
    tx_rst_n[port] <= 1;
  end
  core_cycles(700);
endtask

// Reset values of every register under one strap
task automatic check_reset_values(logic [1:0] new_strap);
  bit [15:0] addresses[$];
  int errors_before = u_apb.errors;
  $display("[%0t] %s: reset values with strap %0d", $time, test_name, new_strap);
  reset_with_access(new_strap);
  mapped_registers(addresses);
  foreach (addresses[i]) begin
    if (addresses[i] == PGT_REG_BANK_STATUS) continue;
    reg_check(addresses[i], pgt_model_pkg::calls::reset_value(addresses[i]), 32'hFFFF_FFFF,
              $sformatf("reset value, strap %0d", new_strap));
  end
  if (u_apb.errors != errors_before)
    fail($sformatf("%0d reset values differ with strap %0d", u_apb.errors - errors_before, new_strap));
endtask

// Write ones, zeros and a pattern into every writable field and read them back
task automatic check_fields();
  reg_field_t fields[$];
  logic [31:0] value;
  writable_fields(fields);
  $display("[%0t] %s: %0d read-write registers", $time, test_name, fields.size());
  foreach (fields[i]) begin
    logic [31:0] pattern = $urandom;
    logic [31:0] original;
    reg_read(fields[i].address, original);
    for (int k = 0; k < 3; k++) begin
      logic [31:0] written;
      written = k == 0 ? 32'hFFFF_FFFF : k == 1 ? 32'h0 : pattern;
      reg_write(fields[i].address, written);
      if (fields[i].address == PGT_REG_FRER_TICK)
        written = pgt_model_pkg::calls::frer_tick_stored(written);
      reg_check(fields[i].address, written & fields[i].mask, 32'hFFFF_FFFF,
                "read back with reserved bits clear");
    end
    reg_write(fields[i].address, original);
  end

  // Clear every sticky interrupt bit and leave the waiting-record bits alone
  reg_write(PGT_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_check(PGT_REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after write 1 to clear");

  // Writing INTERVAL stores the entry and advances INDEX, wrapping from 63
  for (int p = 0; p < 8; p++) begin
    bit [15:0] block = PGT_REG_GATE + 16'(p) * PGT_REG_GATE_STRIDE;
    reg_write(block + PGT_REG_GATE_INDEX, 32'd63);
    reg_write(block + PGT_REG_GATE_ENTRY, 32'h2A5);
    reg_write(block + PGT_REG_GATE_INTERVAL, 32'h0001_0000 + p);
    reg_check(block + PGT_REG_GATE_INDEX, 32'd0, 32'hFFFF_FFFF, "INDEX after INTERVAL at 63");
    reg_check(block + PGT_REG_GATE_ENTRY, 32'h2A5, 32'hFFFF_FFFF, "ENTRY after INTERVAL");
    reg_check(block + PGT_REG_GATE_INTERVAL, 32'h0001_0000 + p, 32'hFFFF_FFFF,
              "INTERVAL read back");
    reg_write(block + PGT_REG_GATE_CTRL, 32'h1);
    reg_check(block + PGT_REG_GATE_CTRL, 32'h1, 32'h1, "gate enable");
    reg_write(block + PGT_REG_GATE_CTRL, 32'h0);
    reg_check(block + PGT_REG_GATE_CTRL, 32'h0, 32'hF, "gate disable");
  end
endtask

// Table and FRER commands through their data registers
task automatic check_commands();
  logic [31:0] value;
  int stream_location;
  bit stream_removed;
  int set = pgt_model_pkg::calls::set_index(12'd7, 48'h0200_0000_7777);
  $display("[%0t] %s: table and FRER commands", $time, test_name);

  // Address table write, read and find
  reg_write(PGT_REG_ATBL_DATA0, 32'h0000_7777);
  reg_write(PGT_REG_ATBL_DATA1, {4'd0, 12'd7, 16'h0200});
  reg_write(PGT_REG_ATBL_DATA2, 32'h0000_0310);
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_WRITE, 6'd0, 2'd2, 7'd0, 9'(set)});
  wait_command(PGT_REG_ATBL_CMD);
  for (int i = 0; i < 3; i++) reg_write(PGT_REG_ATBL_DATA0 + 16'(4 * i), 32'h0);
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_READ, 6'd0, 2'd2, 7'd0, 9'(set)});
  wait_command(PGT_REG_ATBL_CMD);
  reg_check(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_READ, 6'd0, 2'd2, 7'd0, 9'(set)}, 32'h8303_01FF,
            "ATBL_CMD after a read");
  reg_check(PGT_REG_ATBL_DATA0, 32'h0000_7777, 32'hFFFF_FFFF, "ATBL_DATA0 read");
  reg_check(PGT_REG_ATBL_DATA1, {4'd0, 12'd7, 16'h0200}, 32'hFFFF_FFFF, "ATBL_DATA1 read");
  reg_check(PGT_REG_ATBL_DATA2, 32'h0000_0310, 32'hFFFF_FFFF, "ATBL_DATA2 read");
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_FIND, 24'd0});
  wait_command(PGT_REG_ATBL_CMD);
  reg_check(PGT_REG_ATBL_CMD, {2'b01, 4'd0, PGT_TBL_OP_FIND, 6'd0, 2'd2, 7'd0, 9'(set)},
            32'hC303_01FF, "ATBL_CMD after a find hit");

  // Find miss clears the data and reports the key's set
  reg_write(PGT_REG_ATBL_DATA0, 32'h0000_7778);
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_FIND, 24'd0});
  wait_command(PGT_REG_ATBL_CMD);
  reg_check(PGT_REG_ATBL_CMD,
            {2'b00, 4'd0, PGT_TBL_OP_FIND, 6'd0, 2'd0, 7'd0,
             9'(pgt_model_pkg::calls::set_index(12'd7, 48'h0200_0000_7778))}, 32'hC303_01FF,
            "ATBL_CMD after a find miss");
  for (int i = 0; i < 3; i++)
    reg_check(PGT_REG_ATBL_DATA0 + 16'(4 * i), 32'h0, 32'hFFFF_FFFF, "ATBL data after a miss");

  // Stream table placement, a read of the way found and the removal
  stream_write(48'h0180_C200_3000, 12'd30, 8'hA5, 8'd77);
  stream_location = pgt_model_pkg::calls::stream_search(12'd30, 48'h0180_C200_3000);
  for (int i = 0; i < 3; i++) reg_write(PGT_REG_STBL_DATA0 + 16'(4 * i), 32'h0);
  reg_write(PGT_REG_STBL_CMD, stream_command_word(PGT_TBL_OP_READ, stream_location / 4,
                                                  stream_location % 4));
  wait_command(PGT_REG_STBL_CMD);
  reg_check(PGT_REG_STBL_DATA0, 32'hC200_3000, 32'hFFFF_FFFF, "STBL_DATA0 read");
  reg_check(PGT_REG_STBL_DATA1, {1'b1, 3'd0, 12'd30, 16'h0180}, 32'hFFFF_FFFF, "STBL_DATA1 read");
  reg_check(PGT_REG_STBL_DATA2, {16'd0, 8'd77, 8'hA5}, 32'hFFFF_FFFF, "STBL_DATA2 read");
  stream_remove(48'h0180_C200_3000, 12'd30, stream_removed);
  if (!stream_removed) fail("stream entry missing at its removal");

  // FRER configuration, state and the counter selects
  reg_write(PGT_REG_FRER_CFG, 32'h1234_1703);
  frer_command(99, 2, 0, value);
  reg_write(PGT_REG_FRER_CFG, 32'h0);
  for (int select = 0; select < 16; select++) begin
    frer_command(99, 1, select, value);
    if (value !== 0) fail($sformatf("FRER counter select %0d reads %0d", select, value));
    reg_check(PGT_REG_FRER_CFG, 32'h1234_1703, 32'hFFFF_FFFF, "FRER_CFG loaded by a read");
    reg_check(PGT_REG_FRER_STATE, 32'hFFFF_0000, 32'hFFFF_FFFF, "FRER_STATE loaded by a read");
  end
  reg_check(PGT_REG_FRER_CMD, {6'd0, 2'd1, 4'd0, 4'd15, 8'd0, 8'd99}, 32'h830F_00FF,
            "FRER_CMD after a read");
  frer_command(99, 3, 7, value);
  frer_command(99, 1, 7, value);
  if (value !== 1) fail($sformatf("RESETS reads %0d after a reset command", value));
  reg_write(PGT_REG_FRER_CFG, 32'h0);
  frer_command(99, 2, 0, value);
  frer_command(99, 0, 0, value);
endtask

task automatic wait_command(bit [15:0] address);
  logic [31:0] value;
  for (int i = 0; i < 100; i++) begin
    reg_read(address, value);
    if (!value[31]) return;
  end
  fail($sformatf("command at 0x%03x stays busy", address));
endtask

// Error responses without effect
task automatic check_errors();
  logic [31:0] value;
  bit [15:0] unmapped[$] = '{16'h0080, 16'h00FC, 16'h0210, 16'h021C, 16'h0234, 16'h023C,
      16'h0250, 16'h0300, 16'h07FC, 16'h0814, 16'h0818, 16'h081C, 16'h08F4, 16'h0900,
      16'h0C30, 16'h0C3C, 16'h0DF0, 16'h0E00, 16'h103C, 16'h11FC, 16'h1200, 16'h4000,
      16'h8000, 16'hFFFC};
  bit [15:0] unaligned[$] = '{16'h0001, 16'h0006, 16'h0043, 16'h0242, 16'h1001};
  logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE};
  $display("[%0t] %s: PSLVERR on unmapped, unaligned and partial accesses", $time, test_name);
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], value, 1);
    if (value !== 0) fail($sformatf("failed read of 0x%04x returns 0x%08x", unmapped[i], value));
    u_apb.write(unmapped[i], 32'hFFFF_FFFF, 1);
  end
  foreach (unaligned[i]) begin
    u_apb.read(unaligned[i], value, 1);
    if (value !== 0) fail($sformatf("failed read of 0x%04x returns 0x%08x", unaligned[i], value));
    u_apb.write(unaligned[i], 32'hFFFF_FFFF, 1);
  end
  reg_check(PGT_REG_CTRL, pgt_model_pkg::ctrl, 32'hFFFF_FFFF, "CTRL after unaligned writes");
  reg_check(PGT_REG_PORT_CFG, pgt_model_pkg::port_cfg[0], 32'hFFFF_FFFF,
            "PORT_CFG after unaligned writes");
  foreach (strobes[i]) begin
    u_apb.write(PGT_REG_AGE_PERIOD, 32'h0000_1234, 1, strobes[i]);
    reg_check(PGT_REG_AGE_PERIOD, 32'h0001_0000, 32'hFFFF_FFFF, "AGE_PERIOD after a partial write");
  end

  // Read-only registers ignore writes without an error
  u_apb.write(PGT_REG_ID, 32'h0);
  u_apb.write(PGT_REG_FREE_CELLS, 32'h0);
  u_apb.write(PGT_REG_LEARN_FAIL, 32'hFFFF_FFFF);
  u_apb.write(PGT_REG_FRER_STATE, 32'h0);
  u_apb.write(PGT_REG_ETS + PGT_REG_ETS_DATA3, 32'hFFFF_FFFF);
  u_apb.write(PGT_REG_GATE + PGT_REG_GATE_STATUS, 32'hFFFF_FFFF);
  u_apb.write(counter_address(3, PGT_CNT_RX_FRAMES), 32'hFFFF_FFFF);
  reg_check(PGT_REG_ID, {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, strap}, 32'hFFFF_FFFF,
            "ID after a write");
  reg_check(PGT_REG_FREE_CELLS, 32'(pgt_model_pkg::calls::idle_free_cells()), 32'hFFFF_FFFF,
            "FREE_CELLS after a write");
  reg_check(PGT_REG_LEARN_FAIL, 32'd0, 32'hFFFF_FFFF, "LEARN_FAIL after a write");
  reg_check(counter_address(3, PGT_CNT_RX_FRAMES), 32'd0, 32'hFFFF_FFFF, "counter after a write");
endtask

// A frame in the first receive cycle and a queued frame in the first transmit cycle
task automatic check_port_resets();
  pgt_frame learned[8];
  load_case("frer");
  foreach (case_frames[i]) if (case_frames[i].phase == 0) learned[case_frames[i].port] = case_frames[i];

  // Open every port to non-stream frames, which the zone strap confines to plane A
  for (int port = 0; port < 8; port++)
    reg_write(PGT_REG_NONSTREAM_MASK + 16'(4 * port), 32'hFF);
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(500);
  run_phase(0);
  for (int port = 0; port < 8; port++) begin
    int source = port == 2 ? 3 : 2;
    pgt_frame frame;
    longint release_ns;
    longint first_ns = -1;

    // Receive reset, with the first beat of a frame in the first cycle after it
    $display("[%0t] %s: receive reset of port %0d", $time, test_name, port);
    #(0.7);
    rx_rst_n[port] = 0;
    repeat (8) rx_edge(port);
    frame = learned[port].copy();
    for (int b = 0; b < 6; b++) frame.data[b] = learned[source].data[6+b];
    rx_ignore_reset(port, 1);

    // Queue the frame between two edges, so that its first beat goes out with the release
    #(0.3);
    rx_send(port, frame);
    rx_edge(port);
    rx_rst_n[port] <= 1;
    while (rx_pending(port) != 0) rx_edge(port);
    rx_ignore_reset(port, 0);
    drain(200_000, 1000);

    // Transmit reset with one frame cut on the client and one queued behind it. The cut
    // frame is too long for the transmit FIFO, so the second one cannot have started.
    $display("[%0t] %s: transmit reset of port %0d", $time, test_name, port);
    pgt_model_pkg::aborts_allowed[port] = 1;
    tx_stall(port, 1);
    for (int i = 0; i < 2; i++) begin
      frame = learned[source].copy();
      for (int b = 0; b < 6; b++) frame.data[b] = learned[port].data[6+b];
      frame.data[20] = 8'(i);
      while (i == 0 && frame.data.size() < 1500) frame.data.push_back(8'(frame.data.size()));
      rx_send(source, frame);
    end
    while (rx_busy() != 0) wait_ns(200);
    wait_ns(2000);
    pgt_model_pkg::calls::mark_port_optional(port);
    pgt_model_pkg::tx_down[port] = 1;
    pgt_model_pkg::calls::abort_port(port);
    #(0.2);
    tx_rst_n[port] = 0;
    wait_ns(500);
    tx_stall(port, 0);
    tx_edge(port);
    tx_rst_n[port] <= 1;
    release_ns = $time;
    pgt_model_pkg::tx_down[port] = 0;
    while (first_ns < 0 && $time < release_ns + 5000) begin
      tx_edge(port);
      if (port < 2 ? (xg_tx_e_valid[port] || xg_tx_p_valid[port]) :
                     (ge_tx_e_valid[port-2] || ge_tx_p_valid[port-2]))
        first_ns = $time;
    end
    if (first_ns < 0) fail($sformatf("no frame on port %0d within 5 us of its transmit reset", port));
    else if (first_ns - release_ns > 411 + 16)
      fail($sformatf("port %0d: first beat %0d ns after the transmit reset", port,
                     first_ns - release_ns));
    drain(200_000, 1000);
    pgt_model_pkg::aborts_allowed[port] = 0;
  end
endtask

// Register map, reset values for every strap, errors and resets of each domain
task automatic test_regs();
  for (int s = 0; s < 4; s++) check_reset_values(2'(s));
  check_reset_values(PGT_STRAP_ZONE);
  check_fields();
  check_commands();
  check_errors();
  check_port_resets();
endtask

// Receive client beat as the switch samples it at this edge
function automatic bit rx_beat(int port, output bit last);
  if (port < PGT_XG_PORTS) begin
    last = xg_rx_last[port];
    return xg_rx_valid[port];
  end
  last = ge_rx_last[port-PGT_XG_PORTS];
  return ge_rx_valid[port-PGT_XG_PORTS];
endfunction

// Receive reset of a number of port cycles, a number of cycles after the edge that takes the
// first or the last beat of a frame
task automatic rx_reset_pulse(int port, bit after_last, int delay, int length);
  bit last = 0;
  bit valid;
  do begin
    rx_edge(port);
    valid = rx_beat(port, last);
  end while (!(valid && (last || !after_last)));
  repeat (delay) rx_edge(port);
  #(0.7);
  rx_rst_n[port] = 0;
  repeat (length) rx_edge(port);
  rx_rst_n[port] <= 1;
endtask

// A short frame with a receive reset right behind it is either received or counted once in
// TRUNCATED
task automatic short_frame_reset(int port, int length, int delay, int pulse, bit must_receive);
  int destination = port ^ 1;
  int matched_before = pgt_model_pkg::matched;
  logic [31:0] frames;
  logic [31:0] cut;
  bit received;
  pgt_frame frame;
  frame = power_frame(power_station(destination), power_station(port), length, 5,
                      8'(16 * delay + pulse));
  rx_send(port, frame);
  rx_reset_pulse(port, 1, delay, pulse);
  wait_ns(4000);
  reg_read(counter_address(port, PGT_CNT_RX_FRAMES), frames);
  reg_read(counter_address(port, PGT_CNT_RX_TRUNCATED), cut);
  received = frames === pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES] &&
      cut === pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED];
  if (!received && !must_receive &&
      frames === pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES] - 1 &&
      cut === pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED] + 1) begin
    pgt_model_pkg::calls::withdraw_truncated(frame.id, port, length);
  end else if (!received) begin
    fail($sformatf("port %0d, %0d bytes, reset of %0d cycles %0d cycles behind: RX_FRAMES %0d and TRUNCATED %0d, model %0d and %0d%s",
                   port, length, pulse, delay, frames, cut,
                   pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES],
                   pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED],
                   must_receive ? "" : " or one truncation instead"));
    pgt_model_pkg::counters[port][PGT_CNT_RX_FRAMES] = frames;
    pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED] = cut;
  end
  drain(50_000, 500);
  $display("[%0t] %s: port %0d, %0d bytes, reset of %0d cycles %0d cycles behind the last beat: %s",
           $time, test_name, port, length, pulse, delay,
           received ? "received" : "truncated");
  if (received && pgt_model_pkg::matched != matched_before + 1)
    fail($sformatf("port %0d: frame counted as received but %0d delivered", port,
                   pgt_model_pkg::matched - matched_before));
endtask

// A frame cut by a short receive reset counts once, its tail not again
task automatic short_reset_cut(int port, int length, int beats, int pulse);
  pgt_frame frame;
  frame = power_frame(power_station(port ^ 1), power_station(port), length, 5, 8'(pulse));
  frame.truncated = 1;
  rx_ignore_reset(port, 1);
  rx_send(port, frame);
  rx_reset_pulse(port, 0, beats - 1, pulse);
  while (rx_pending(port) != 0) rx_edge(port);
  rx_ignore_reset(port, 0);
  drain(50_000, 1000);
  reg_check(counter_address(port, PGT_CNT_RX_TRUNCATED),
            pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED], 32'hFFFF_FFFF,
            $sformatf("TRUNCATED after a reset of %0d cycles %0d beats into a frame", pulse, beats));
  $display("[%0t] %s: port %0d, reset of %0d cycles %0d beats into a %0d-byte frame", $time,
           test_name, port, pulse, beats, length);
endtask

task automatic test_rx_reset_after_short();
  int ports[2] = '{0, 3};
  int delays[6] = '{0, 1, 2, 3, 5, 8};
  int pulses[3] = '{1, 2, 4};
  power_learn();
  foreach (ports[i]) begin
    int port = ports[i];

    // Reset right behind a whole short frame
    foreach (delays[d])
      foreach (pulses[k]) short_frame_reset(port, d % 2 == 0 ? 60 : 64, delays[d], pulses[k], 0);

    // Long after the frame, which has left the FIFO by then
    short_frame_reset(port, 64, 48, 2, 1);

    // Short resets inside a frame, well past the point where the core side has started it
    foreach (pulses[k])
      short_reset_cut(port, port < PGT_XG_PORTS ? 400 : 200, port < PGT_XG_PORTS ? 12 : 40,
                      pulses[k]);
  end

  // The next frame of every port is received whole
  for (int port = 0; port < 8; port++)
    rx_send(port, power_frame(power_station(port ^ 1), power_station(port), 100, 2, 8'h77));
  drain();
endtask

// Transmit client transfer as the MAC takes it at this edge
function automatic bit tx_transfer(int port, output bit last, output bit error);
  if (port < PGT_XG_PORTS) begin
    last = xg_tx_e_last[port];
    error = xg_tx_e_error[port];
    return xg_tx_e_valid[port] && xg_tx_e_ready[port];
  end
  last = ge_tx_e_last[port-PGT_XG_PORTS];
  error = ge_tx_e_error[port-PGT_XG_PORTS];
  return ge_tx_e_valid[port-PGT_XG_PORTS] && ge_tx_e_ready[port-PGT_XG_PORTS];
endfunction

// Core reset a number of port cycles before the last beat of an express frame transfers
task automatic core_reset_at_last(int source, int port, int length, int lead);
  int beats = port < PGT_XG_PORTS ? (length + 7) / 8 : length;
  int matched_before;
  int aborted_before;
  int strays = 0;
  bit last;
  bit error;
  longint reset_ns;
  longint last_ns = -1;

  // Enable the two ports, wait out the table clear, then learn them
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(1500);
  power_learn(8'((1 << source) | (1 << port)));
  matched_before = pgt_model_pkg::matched;
  aborted_before = pgt_model_pkg::aborted_seen;
  pgt_model_pkg::aborts_allowed[port] = 1;

  // Count edges from the first transfer, then reset the core
  rx_send(source, power_frame(power_station(port), power_station(source), length, 7,
                              8'(lead + 16)));
  do begin
    tx_edge(port);
  end while (!tx_transfer(port, last, error));
  fork
    begin
      repeat (beats - 1 - lead) tx_edge(port);
      #(0.3);
      core_rst_n = 0;
      reset_ns = $time;
      pgt_model_pkg::calls::core_reset(strap);
      pgt_model_pkg::calls::mark_all_optional();
      core_cycles(10);
      @(posedge clk);
      core_rst_n <= 1;
    end
    begin
      int edges = 0;
      while (!(tx_transfer(port, last, error) && last) && edges < beats + 100) begin
        tx_edge(port);
        edges++;
      end
      last_ns = $time;
    end
  join

  // Nothing more is presented while the port stays disabled
  repeat (300) begin
    tx_edge(port);
    if (tx_offered(port)) strays++;
  end
  $display("[%0t] %s: port %0d, core reset %0d ns before the last beat: %0d delivered, %0d ended with the error flag",
           $time, test_name, port, last_ns - reset_ns, pgt_model_pkg::matched - matched_before,
           pgt_model_pkg::aborted_seen - aborted_before);
  if (strays != 0) fail($sformatf("port %0d: valid high in %0d cycles after the core reset", port,
                                  strays));
  if (pgt_model_pkg::matched - matched_before + pgt_model_pkg::aborted_seen - aborted_before != 1)
    fail($sformatf("port %0d: %0d frames delivered and %0d ended with the error flag, 1 frame expected",
                   port, pgt_model_pkg::matched - matched_before,
                   pgt_model_pkg::aborted_seen - aborted_before));

  // Every counter reads 0 after the core reset, the frame's TX count among them
  for (int p = 0; p < 8; p++)
    for (int index = 0; index < PGT_CNT_PER_PORT; index++)
      reg_check(counter_address(p, index), 0, 32'hFFFF_FFFF,
                $sformatf("counter of port %0d after a core reset at the last beat", p));
  pgt_model_pkg::calls::counters_cleared();
  pgt_model_pkg::aborts_allowed[port] = 0;
endtask

// Transmit reset or disable of a port a number of port cycles before the last beat of an express
// frame transfers. The frame counts in TX_EXPRESS exactly when it ends without the error flag.
task automatic port_cut_at_last(int source, int port, int length, int lead, bit disable_port);
  int beats = port < PGT_XG_PORTS ? (length + 7) / 8 : length;
  int matched_before = pgt_model_pkg::matched;
  bit last;
  bit error;
  pgt_model_pkg::aborts_allowed[port] = 1;
  rx_send(source, power_frame(power_station(port), power_station(source), length, 7,
                              8'(lead + 48)));
  while (rx_pending(source) != 0) @(posedge clk);

  // Every frame still expected at the port may be cut, the new one behind an earlier cut one too
  for (int c = 0; c < 8; c++)
    foreach (pgt_model_pkg::expected[port][c][i]) pgt_model_pkg::expected[port][c][i].optional = 1;
  do begin
    tx_edge(port);
  end while (!tx_transfer(port, last, error));
  repeat (beats - 1 - lead) tx_edge(port);
  if (disable_port) begin
    reg_write(PGT_REG_PORT_ENABLE, 32'hFF & ~(32'd1 << port));
    pgt_model_pkg::calls::abort_port(port);
    wait_ns(2000);
    reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  end else begin
    #(0.3);
    pgt_model_pkg::tx_down[port] = 1;
    pgt_model_pkg::calls::abort_port(port);
    tx_rst_n[port] = 0;
    repeat (20) tx_edge(port);
    tx_rst_n[port] <= 1;
    pgt_model_pkg::tx_down[port] = 0;
  end
  wait_ns(2000);
  $display("[%0t] %s: port %0d %s %0d cycles before the last beat, frame %s", $time, test_name,
           port, disable_port ? "disabled" : "reset", lead,
           pgt_model_pkg::matched != matched_before ? "delivered" : "cut");
  reg_check(counter_address(port, PGT_CNT_TX_EXPRESS),
            pgt_model_pkg::counters[port][PGT_CNT_TX_EXPRESS], 32'hFFFF_FFFF,
            $sformatf("TX_EXPRESS after a %s %0d cycles before the last beat",
                      disable_port ? "disable" : "transmit reset", lead));
  pgt_model_pkg::aborts_allowed[port] = 0;
endtask

task automatic test_tx_count_at_reset();
  int leads[9] = '{-2, -1, 0, 1, 2, 3, 4, 6, 8};
  foreach (leads[i]) core_reset_at_last(2, 4, 300, leads[i]);
  foreach (leads[i]) core_reset_at_last(0, 1, 1000, leads[i]);

  // Frames after the last reset are counted from 0
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(1500);
  power_learn();
  rx_send(2, power_frame(power_station(4), power_station(2), 300, 7, 8'h31));
  rx_send(0, power_frame(power_station(1), power_station(0), 1000, 7, 8'h32));
  drain();

  // A transmit reset or a disable right behind the last beat
  for (int lead = -1; lead <= 1; lead++) begin
    port_cut_at_last(2, 4, 300, lead, 0);
    port_cut_at_last(0, 1, 1000, lead, 0);
    port_cut_at_last(2, 4, 300, lead + 2, 1);
    port_cut_at_last(0, 1, 1000, lead + 2, 1);
  end
  drain();
endtask

// First express offer at every client, in simulation time
real offer_times[8][$];

for (genvar port = 0; port < 8; port++) begin : g_offer_mon
  wire valid;
  bit offered = 0;
  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign valid = xg_tx_e_valid[port];
  end else begin : g_ge_port
    assign valid = ge_tx_e_valid[port-PGT_XG_PORTS];
  end
  always @(posedge tx_clk[port]) begin
    if (valid && !offered) offer_times[port].push_back($realtime);
    offered <= valid;
  end
end

// Steps of exactly two seconds while express frames are held for their opening
task automatic test_step_two_seconds();
  int ports[2] = '{1, 3};
  int sources[2] = '{0, 2};
  longint cycle = 8000;
  longint closed = 4000;
  longint base;
  power_learn();

  // Class 7 closed for the first half of every cycle on ports 1 and 3
  base = u_tsu.now_ns() + 20_000;
  foreach (ports[i])
    power_gate_list(ports[i], '{8'h7F, 8'hFF}, '{0, 0}, '{int'(closed), int'(cycle - closed)},
                    base);
  power_gate_swapped(8'h0A, base);
  for (int round = 0; round < 4; round++) begin
    longint start;
    longint opening;
    longint offset = round % 2 == 0 ? 64'sd2_000_000_000 : -64'sd2_000_000_000;
    real strobe;

    // Queue one class 7 frame per port while the gate is closed
    start = base + ((u_tsu.now_ns() - base) / cycle + 1) * cycle;
    opening = start + closed;
    while (u_tsu.now_ns() < start + 500) @(posedge clk);
    foreach (ports[i]) begin
      offer_times[ports[i]].delete();
      rx_send(sources[i], power_frame(power_station(ports[i]), power_station(sources[i]),
                                      64 + round, 7, 8'(round)));
    end

    // Step 150 ns before the opening, with both frames held for it
    while (u_tsu.now_ns() < opening - 150) @(posedge clk);
    foreach (ports[i])
      if (offer_times[ports[i]].size() != 0)
        fail($sformatf("port %0d: class 7 frame offered %0.1f ns before the step, gate closed",
                       ports[i], $realtime - offer_times[ports[i]][0]));
    $display("[%0t] %s: step by %0d ns, 150 ns before an opening", $time, test_name, offset);
    u_tsu.step_by(offset);
    strobe = $realtime;
    wait_ns(1000);

    // Both frames are presented at once, not at the opening
    foreach (ports[i]) begin
      real period = ports[i] < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD;
      real limit = 8 * period + 4 * CORE_PERIOD;
      if (offer_times[ports[i]].size() == 0)
        fail($sformatf("port %0d: held frame not presented within 1 us of the step", ports[i]));
      else begin
        real delay = offer_times[ports[i]][0] - strobe;
        $display("[%0t] %s: port %0d presented the held frame %0.1f ns after the strobe, limit %0.1f",
                 $time, test_name, ports[i], delay, limit);
        if (delay > limit)
          fail($sformatf("port %0d: held frame presented %0.1f ns after a step of %0d ns, limit %0.1f ns",
                         ports[i], delay, offset, limit));
      end
    end
    drain(50_000, 500);
  end
  foreach (ports[i]) reg_write(gate_address(ports[i], PGT_REG_GATE_CTRL), 0);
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
  if (test_name == "reset_mid_frame") begin
    test_found = 1;
    test_reset_mid_frame();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset_mid_frame_xg") begin
    test_found = 1;
    test_reset_mid_frame_xg();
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

initial begin
  wait (test_started);
  if (test_name == "reset_xg") begin
    test_found = 1;
    test_reset_xg();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rx_reset_after_short") begin
    test_found = 1;
    test_rx_reset_after_short();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "tx_count_at_reset") begin
    test_found = 1;
    test_tx_count_at_reset();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "step_two_seconds") begin
    test_found = 1;
    test_step_two_seconds();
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
