// Port, reset, register and power tests

// Access phases against the release of the core reset
longint ports_rise_cycle = 0;
longint ports_access_cycle = 0;
int ports_access_waits = 0;
bit ports_access_open = 0;
logic ports_reset_last = 1'b0;

always @(posedge clk) begin
  if (core_rst_n === 1'b1 && ports_reset_last !== 1'b1) ports_rise_cycle = cycles;
  ports_reset_last = core_rst_n;
  if (psel === 1'b1 && penable === 1'b1) begin
    if (!ports_access_open) begin
      ports_access_cycle = cycles;
      ports_access_waits = 0;
    end
    ports_access_open = pready !== 1'b1;
    if (pready !== 1'b1) ports_access_waits++;
  end else begin
    ports_access_open = 0;
  end
end

// Time of the last rising core edge
realtime ports_core_rise = 0.0;

always @(posedge clk) ports_core_rise = $realtime;

// Transmit frames open at each client, and the error beats that end them
bit ports_tx_open[8][2];
int ports_tx_errors[8][2];

for (genvar port = 0; port < 8; port++) begin : g_ports_tx_mon
  wire [1:0] valid;
  wire [1:0] ready;
  wire [1:0] last;
  wire [1:0] error;

  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign valid = {xg_tx_p_valid[port], xg_tx_e_valid[port]};
    assign ready = {xg_tx_p_ready[port], xg_tx_e_ready[port]};
    assign last = {xg_tx_p_last[port], xg_tx_e_last[port]};
    assign error = {xg_tx_p_error[port], xg_tx_e_error[port]};
  end else begin : g_ge_port
    assign valid = {ge_tx_p_valid[port-PGT_XG_PORTS], ge_tx_e_valid[port-PGT_XG_PORTS]};
    assign ready = {ge_tx_p_ready[port-PGT_XG_PORTS], ge_tx_e_ready[port-PGT_XG_PORTS]};
    assign last = {ge_tx_p_last[port-PGT_XG_PORTS], ge_tx_e_last[port-PGT_XG_PORTS]};
    assign error = {ge_tx_p_error[port-PGT_XG_PORTS], ge_tx_e_error[port-PGT_XG_PORTS]};
  end

  always @(posedge tx_clk[port]) begin
    for (int path = 0; path < 2; path++) begin
      if (!tx_rst_n[port]) ports_tx_open[port][path] = 0;
      else if (valid[path] === 1'b1 && ready[path] === 1'b1) begin
        ports_tx_open[port][path] = last[path] !== 1'b1;
        if (last[path] === 1'b1 && error[path] === 1'b1) ports_tx_errors[port][path]++;
      end
    end
  end
end

function automatic bit ports_clock_enabled(int port);
  return port_clk_en[port] === 1'b1;
endfunction

// Counter of one port against the model, then the model set to the read value
task automatic ports_counter_check(int port, int index, string what, output bit matched);
  logic [31:0] value;
  reg_read(counter_address(port, index), value);
  matched = value === pgt_model_pkg::counters[port][index];
  if (!matched) begin
    fail($sformatf("%s: counter %0d of port %0d reads %0d, model %0d", what, index, port, value,
                   pgt_model_pkg::counters[port][index]));
    pgt_model_pkg::counters[port][index] = value;
  end
endtask

// Reset the core with one access whose setup phase falls in the last cycle of the reset, so
// that its access phase falls in the first cycle after it
task automatic ports_access_at_release(bit write, logic [15:0] address, logic [31:0] value,
                                       logic [1:0] new_strap, output logic [31:0] result,
                                       output bit slave_error);
  strap = new_strap;
  #(0.1);
  core_rst_n = 0;
  pgt_model_pkg::calls::core_reset(new_strap);
  core_cycles(20);

  // Queue the access between edges, so that the bus model drives its setup phase at the next
  // edge, one edge before the reset is released
  @(negedge clk);
  fork
    u_apb.transfer(write, address, value, write ? 4'hF : 4'h0, result, slave_error);
    begin
      @(posedge clk);
      @(posedge clk);
      core_rst_n <= 1;
    end
  join
  if (ports_access_cycle != ports_rise_cycle)
    fail($sformatf("access to 0x%04x began %0d cycles after the reset, not in the first cycle",
                   address, ports_access_cycle - ports_rise_cycle));
  if (ports_access_waits != 1)
    fail($sformatf("access to 0x%04x in the first cycle after reset waited %0d cycles, expected 1",
                   address, ports_access_waits));
  if (write) pgt_model_pkg::calls::reg_write(address, value);
  $display("[%0t] %s: %s 0x%04x in the first cycle after reset: data 0x%08x, pslverr %b, %0d wait",
           $time, test_name, write ? "write" : "read", address, write ? value : result,
           slave_error, ports_access_waits);
endtask

task automatic ports_first_read(logic [15:0] address, logic [1:0] new_strap,
                                logic [31:0] expected, bit expect_error);
  logic [31:0] value;
  bit slave_error;
  ports_access_at_release(0, address, 0, new_strap, value, slave_error);
  if (value !== expected || slave_error !== expect_error)
    fail($sformatf("read of 0x%04x in the first cycle after reset: 0x%08x pslverr %b, expected 0x%08x pslverr %b",
                   address, value, slave_error, expected, expect_error));
endtask

task automatic test_apb_first_cycle();
  logic [31:0] value;
  bit slave_error;

  // Reads of mapped registers
  ports_first_read(PGT_REG_ID, PGT_STRAP_PLANE_A, {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, 2'd0}, 0);
  ports_first_read(PGT_REG_ID, PGT_STRAP_ZONE, {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, 2'd2}, 0);
  ports_first_read(PGT_REG_CTRL, PGT_STRAP_PLANE_A, 32'h0000_0003, 0);
  ports_first_read(PGT_REG_FREE_DESC, PGT_STRAP_PLANE_A, 32'h0000_0800, 0);

  // Reads that fail return 0 with PSLVERR
  ports_first_read(16'h0090, PGT_STRAP_PLANE_A, 32'h0, 1);
  ports_first_read(PGT_REG_CTRL + 16'd2, PGT_STRAP_PLANE_A, 32'h0, 1);

  // A write in the same slot takes effect
  ports_access_at_release(1, PGT_REG_CTRL, 32'h0000_0001, PGT_STRAP_PLANE_A, value, slave_error);
  if (slave_error !== 1'b0) fail("write of CTRL in the first cycle after reset: PSLVERR");
  reg_check(PGT_REG_CTRL, 32'h0000_0001, 32'hFFFF_FFFF, "CTRL written in the first cycle");

  // Leave the switch as the other tests find it
  reg_write(PGT_REG_CTRL, 32'h0000_0003);
  reg_check(PGT_REG_ID, {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, 2'd0}, 32'hFFFF_FFFF,
            "ID after the first cycle");
endtask

initial begin
  wait (test_started);
  if (test_name == "apb_first_cycle") begin
    test_found = 1;
    test_apb_first_cycle();
    test_finished = 1;
  end
end

// Wait for the port edge that takes the first beat of a frame
task automatic ports_first_beat(int port);
  bit last;
  bit valid;
  do begin
    rx_edge(port);
    valid = rx_beat(port, last);
  end while (!valid);
endtask

// One frame cut by a receive reset a fraction of a port cycle after its first beat, then the
// next frame right behind the release
task automatic ports_cut_after_first(int port, int destination, int length, real offset_ns,
                                     int turn, ref int lost);
  pgt_frame frame;
  bit matched;
  frame = power_frame(power_station(destination), power_station(port), length, 5, 8'(turn));
  frame.truncated = 1;
  rx_ignore_reset(port, 1);
  rx_send(port, frame);
  ports_first_beat(port);

  // Assert the reset after the edge, and hold it until 10 to 30 cycles after the last beat
  #(offset_ns);
  rx_rst_n[port] = 0;
  while (rx_pending(port) != 0) rx_edge(port);
  repeat (10 + $urandom % 21) rx_edge(port);
  rx_rst_n[port] <= 1;
  rx_ignore_reset(port, 0);
  rx_send(port, power_frame(power_station(destination), power_station(port), 64, 5,
                            8'(turn + 128)));

  core_cycles(600);
  ports_counter_check(port, PGT_CNT_RX_TRUNCATED,
                      $sformatf("port %0d, reset %.2f ns after the first beat", port, offset_ns),
                      matched);
  if (!matched) lost++;
  $display("[%0t] %s: port %0d, reset %.2f ns after the edge of the first beat: %s", $time,
           test_name, port, offset_ns, matched ? "counted" : "not counted");
  drain(50_000, 200);
endtask

task automatic test_rx_reset_after_first_beat();
  int pairs[2][2] = '{'{3, 2}, '{0, 1}};
  power_learn();
  foreach (pairs[i]) begin
    int port = pairs[i][0];
    int lost = 0;
    for (int turn = 0; turn < 32; turn++)
      ports_cut_after_first(port, pairs[i][1], port < PGT_XG_PORTS ? 90 : 64, 0.25 + 0.5 * turn,
                            turn, lost);
    $display("[%0t] %s: port %0d, %0d of 32 cuts not counted", $time, test_name, port, lost);
  end
  drain();
endtask

initial begin
  wait (test_started);
  if (test_name == "rx_reset_after_first_beat") begin
    test_found = 1;
    test_rx_reset_after_first_beat();
    test_finished = 1;
  end
end

// Records of a port left unread while its two paths send in random order
task automatic test_ets_full_order();
  int port = 3;
  int sources[2] = '{2, 4};
  int classes[4] = '{1, 2, 5, 6};
  longint firsts[$];
  longint last_stamp = -1;
  int records = 0;
  logic [31:0] value;

  // Map classes 0 to 3 to the preemptable path and give both clients random ready
  power_learn();
  power_ets_clear();
  reg_write(PGT_REG_PORT_CFG + 4 * port, 32'h0100_0001 | (32'h0F << 16));
  tx_backpressure(port, 50);
  for (int p = 0; p < 2; p++) power_tx_first[port][p].delete();

  // Send frames of both paths from two ports at once
  for (int i = 0; i < 12; i++) begin
    foreach (sources[s])
      rx_send(sources[s], power_frame(power_station(port), power_station(sources[s]),
                                      64 + $urandom % 200, classes[$urandom % 4], 8'(16 * s + i)));
  end
  drain(400_000, 3000);
  tx_backpressure(port, 0);

  // Every first beat of the port in time order
  for (int p = 0; p < 2; p++) foreach (power_tx_first[port][p][i]) firsts.push_back(power_tx_first[port][p][i]);
  firsts.sort();
  $display("[%0t] %s: %0d frames started at port %0d, reading its records", $time, test_name,
           firsts.size(), port);

  // Read every record, which must come oldest first
  do begin
    wait_ns(200);
    reg_read(ets_address(port, PGT_REG_ETS_STATUS), value);
    if (value[0]) begin
      logic [31:0] data[4];
      longint stamp;
      longint distance;
      for (int i = 0; i < 4; i++) reg_read(ets_address(port, PGT_REG_ETS_DATA0 + 16'(4 * i)), data[i]);
      stamp = longint'({data[2][15:0], data[1]}) * 64'd1_000_000_000 + longint'(data[0]);
      $display("[%0t] %s: record %0d, egress %0d ns, path %0d", $time, test_name, records, stamp,
               data[2][19]);
      if (stamp <= last_stamp)
        fail($sformatf("record %0d at %0d ns read after a record at %0d ns", records, stamp,
                       last_stamp));
      if (records < 5 && records < firsts.size()) begin
        distance = stamp - firsts[records];
        if (distance > 7 || distance < -7)
          fail($sformatf("record %0d at %0d ns, first beat %0d at %0d ns", records, stamp,
                         records, firsts[records]));
      end
      last_stamp = stamp;
      records++;
    end
  end while (value[0] && records < 16);
  if (records < 5 || records > 7)
    fail($sformatf("%0d records read at port %0d, expected 5 to 7", records, port));
  reg_write(PGT_REG_PORT_CFG + 4 * port, 32'h0100_0001);
endtask

initial begin
  wait (test_started);
  if (test_name == "ets_full_order") begin
    test_found = 1;
    test_ets_full_order();
    test_finished = 1;
  end
end

// Disable a port while its preemptable client is paused inside a frame
task automatic test_disable_paused_frame();
  int port = 4;
  int source = 2;
  logic [31:0] enable = 32'hFF & ~(32'd1 << port);
  longint write_cycle;
  longint fall_cycle = -1;
  int errors_before;
  bit last;
  bit error;

  // Send every class of the port on the preemptable path
  power_learn();
  reg_write(PGT_REG_PORT_CFG + 4 * port, 32'h0100_0001 | (32'hFF << 16));
  pgt_model_pkg::aborts_allowed[port] = 1;
  rx_send(source, power_frame(power_station(port), power_station(source), 1000, 3, 8'h5A));

  // Pause the frame 200 beats in
  wait (ports_tx_open[port][1]);
  repeat (200) tx_edge(port);
  #(1.0);
  tx_preempt_stall(port, 1);
  wait_ns(20);
  if (!ports_tx_open[port][1]) fail("preemptable frame ended before the pause");
  pgt_model_pkg::calls::mark_all_optional();

  // Disable the port and hold the client for 2 us
  errors_before = ports_tx_errors[port][1];
  write_cycle = cycles;
  reg_write(PGT_REG_PORT_ENABLE, enable);
  $display("[%0t] %s: port %0d disabled with its preemptable frame paused", $time, test_name,
           port);
  for (int i = 0; i < 1200; i++) begin
    @(posedge clk);
    if (!ports_clock_enabled(port) && fall_cycle < 0) fall_cycle = cycles;
  end
  if (fall_cycle >= 0)
    fail($sformatf("port_clk_en[%0d] fell %0d core cycles after the disabling write, with the paused frame still open",
                   port, fall_cycle - write_cycle));

  // Release the client, after which the error beat must come before the fall
  tx_preempt_stall(port, 0);
  for (int i = 0; i < 2000 && ports_tx_open[port][1]; i++) @(posedge clk);
  if (ports_tx_open[port][1]) fail("paused frame still open 2000 core cycles after its release");
  if (ports_tx_errors[port][1] != errors_before + 1)
    fail($sformatf("paused frame ended with %0d error beats, expected 1",
                   ports_tx_errors[port][1] - errors_before));
  wait_ns(1000);
  if (ports_clock_enabled(port)) fail("port_clk_en stays high after the frame ended");
  $display("[%0t] %s: port_clk_en[%0d] %s during the pause", $time, test_name, port,
           fall_cycle >= 0 ? "fell" : "stayed high");

  // Enable the port again and send through it
  pgt_model_pkg::calls::abort_port(port);
  power_wait_empty(100_000);
  power_model_flush();
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(1000);
  power_learn();
  rx_send(source, power_frame(power_station(port), power_station(source), 300, 3, 8'h5B));
  drain();
  reg_write(PGT_REG_PORT_CFG + 4 * port, 32'h0100_0001);
  pgt_model_pkg::aborts_allowed[port] = 0;
endtask

initial begin
  wait (test_started);
  if (test_name == "disable_paused_frame") begin
    test_found = 1;
    test_disable_paused_frame();
    test_finished = 1;
  end
end

// Stop the clocks of a disabled port, start them again, then enable the port
task automatic ports_clock_stop(int port, int stop_cycles);
  int errors_before = pgt_error_count();
  logic [31:0] enable = 32'hFF & ~(32'd1 << port);
  logic rx_level;
  logic tx_level;
  int peer = port ^ 1;
  reg_write(PGT_REG_PORT_ENABLE, enable);
  for (int i = 0; i < 2000 && ports_clock_enabled(port); i++) @(posedge clk);
  if (ports_clock_enabled(port)) fail($sformatf("port_clk_en[%0d] high after the disable", port));

  // Stop both clocks and check that they stay still
  clock_stop[port] = 1;
  wait_ns(20);
  rx_level = rx_clk[port];
  tx_level = tx_clk[port];
  core_cycles(stop_cycles);
  if (rx_clk[port] !== rx_level || tx_clk[port] !== tx_level)
    fail($sformatf("clocks of port %0d moved while stopped", port));
  if (ports_clock_enabled(port)) fail($sformatf("port_clk_en[%0d] rose while stopped", port));

  // Start the clocks, enable the port and send through it both ways
  clock_stop[port] = 0;
  wait_ns(100);
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(port < PGT_XG_PORTS ? 200 : 250);
  rx_send(port, power_frame(power_station(peer), power_station(port), 80, 4, 8'(stop_cycles)));
  rx_send(peer, power_frame(power_station(port), power_station(peer), 80, 4, 8'(stop_cycles)));
  drain(100_000, 2000);
  $display("[%0t] %s: port %0d clocks stopped for %0d core cycles, %0d assertion failures",
           $time, test_name, port, stop_cycles, pgt_error_count() - errors_before);
endtask

task automatic test_clock_stop_restart();
  int ports[4] = '{3, 0, 6, 1};
  power_learn();
  for (int round = 0; round < 8; round++)
    ports_clock_stop(ports[round % 4], 1000 + $urandom % 19_001);
endtask

initial begin
  wait (test_started);
  if (test_name == "clock_stop_restart") begin
    test_found = 1;
    test_clock_stop_restart();
    test_finished = 1;
  end
end

// Static address table entry for a station behind one port
task automatic ports_static_station(bit [47:0] mac, int port, int way);
  logic [31:0] value;
  int set = pgt_model_pkg::calls::set_index(12'd1, mac);
  reg_write(PGT_REG_ATBL_DATA0, mac[31:0]);
  reg_write(PGT_REG_ATBL_DATA1, {4'd0, 12'd1, mac[47:32]});
  reg_write(PGT_REG_ATBL_DATA2, {21'd0, 1'b0, 1'b1, 1'b1, 8'(1 << port)});
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_WRITE, 6'd0, 2'(way), 7'd0, 9'(set)});
  do reg_read(PGT_REG_ATBL_CMD, value); while (value[31]);
endtask

// Stamps of the one record waiting at a port against the time at the frame's first beats
task automatic ports_record_check(int port, longint egress_time, longint ingress_time,
                                  string what);
  logic [31:0] data[4];
  logic [31:0] value;
  longint egress;
  longint ingress;
  longint lag;
  reg_read(ets_address(port, PGT_REG_ETS_STATUS), value);
  if (!value[0]) begin
    fail($sformatf("%s: no record at port %0d", what, port));
    return;
  end
  for (int i = 0; i < 4; i++) reg_read(ets_address(port, PGT_REG_ETS_DATA0 + 16'(4 * i)), data[i]);
  egress = longint'({data[2][15:0], data[1]}) * 64'd1_000_000_000 + longint'(data[0]);
  ingress = longint'(data[3]);
  $display("[%0t] %s: %s: port %0d record, egress stamp %0d ns from the time, ingress stamp %0d ns from the time",
           $time, test_name, what, port, egress - egress_time,
           ingress - ingress_time % 1_000_000_000);
  if (egress - egress_time > 7 || egress_time - egress > 7)
    fail($sformatf("%s: port %0d egress stamp %0d ns, time at the first beat %0d ns", what, port,
                   egress, egress_time));

  // Compare the ingress nanoseconds across a second boundary
  lag = ingress_time % 1_000_000_000 - ingress;
  if (lag > 500_000_000) lag -= 1_000_000_000;
  if (lag < -500_000_000) lag += 1_000_000_000;
  if (lag > 7 || lag < -7)
    fail($sformatf("%s: ingress stamp %0d ns in the record at port %0d, time at the first beat %0d ns, %0d ns behind",
                   what, ingress, port, ingress_time % 1_000_000_000, lag));
  reg_read(ets_address(port, PGT_REG_ETS_STATUS), value);
  if (value[0]) fail($sformatf("%s: a second record waits at port %0d", what, port));
endtask

// Stop both clocks of a disabled port for a number of core cycles, restart them as the port is
// enabled again, and send a frame each way 18 port cycles after the enabling write
task automatic ports_short_stop(int port, int peer, int stop_cycles, int round);
  logic [31:0] enable = 32'hFF & ~(32'd1 << port);
  longint stopped;
  longint restarted = 0;
  string what;

  // Disable the port and stop its clocks once port_clk_en is low
  reg_write(PGT_REG_PORT_ENABLE, enable);
  for (int i = 0; i < 2000 && ports_clock_enabled(port); i++) @(posedge clk);
  if (ports_clock_enabled(port)) fail($sformatf("port_clk_en[%0d] high after the disable", port));
  clock_stop[port] = 1;
  stopped = cycles;

  // Enable it so that port_clk_en rises at the end of the stop, and restart the clocks then
  core_cycles(stop_cycles > 8 ? stop_cycles - 4 : 4);
  fork
    reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
    begin
      do @(posedge clk); while (!ports_clock_enabled(port));
      clock_stop[port] = 0;
      restarted = cycles;
    end
  join
  what = $sformatf("round %0d, port %0d stopped for %0d core cycles", round, port,
                   restarted - stopped);

  // Send one 64-byte frame each way, the first beats 18 port cycles after the write
  power_rx_first[port].delete();
  power_rx_first[peer].delete();
  for (int path = 0; path < 2; path++) begin
    power_tx_first[port][path].delete();
    power_tx_first[peer][path].delete();
  end
  repeat (17) rx_edge(port);
  #(1.0);
  rx_send(port, power_frame(power_station(peer), power_station(port), 64, -1, 8'(round)));
  rx_send(peer, power_frame(power_station(port), power_station(peer), 64, -1, 8'(16 + round)));
  drain(100_000, 2000);
  if (power_rx_first[port].size() != 1 || power_rx_first[peer].size() != 1 ||
      power_tx_first[port][0].size() != 1 || power_tx_first[peer][0].size() != 1) begin
    fail($sformatf("%s: first beats seen at ports %0d and %0d, %0d and %0d received, %0d and %0d sent",
                   what, port, peer, power_rx_first[port].size(), power_rx_first[peer].size(),
                   power_tx_first[port][0].size(), power_tx_first[peer][0].size()));
    power_ets_clear();
    return;
  end

  // Check both records
  ports_record_check(peer, power_tx_first[peer][0][0], power_rx_first[port][0], what);
  ports_record_check(port, power_tx_first[port][0][0], power_rx_first[peer][0], what);
endtask

// Short and long stops of both clocks of a 10G and a 1G port, each followed by stamped frames
task automatic test_clock_stop_short();
  int ports[2] = '{0, 3};
  int peers[2] = '{1, 2};
  int stops[8] = '{24, 60, 96, 120, 140, 170, 200, 216};
  foreach (ports[i]) begin
    ports_static_station(power_station(ports[i]), ports[i], 2 * i);
    ports_static_station(power_station(peers[i]), peers[i], 2 * i + 1);
  end
  foreach (stops[round])
    ports_short_stop(ports[round % 2], peers[round % 2], stops[round] + $urandom_range(0, 4),
                     round);
endtask

initial begin
  wait (test_started);
  if (test_name == "clock_stop_short") begin
    test_found = 1;
    test_clock_stop_short();
    test_finished = 1;
  end
end

// Receive reset pulse around one port edge, with no core edge inside it
task automatic ports_pulse_between_edges(int port, int beats, int length, int turn);
  pgt_frame frame;
  real period = rx_period[port];
  real phase;
  realtime next_edge;
  longint asserted_cycle;
  logic [31:0] value;
  logic [31:0] model;
  frame = power_frame(power_station(port ^ 1), power_station(port), length, 5, 8'(turn));
  frame.truncated = 1;
  rx_ignore_reset(port, 1);
  rx_send(port, frame);
  ports_first_beat(port);
  repeat (beats) rx_edge(port);

  // Find a port edge at least 0.4 ns from every core edge
  do begin
    rx_edge(port);
    next_edge = $realtime + period;
    phase = next_edge - ports_core_rise;
    while (phase >= core_period) phase -= core_period;
  end while (phase < 0.4 || phase > core_period - 0.4);

  // Assert 0.3 ns before that edge and release 0.3 ns after it
  #(next_edge - 0.3 - $realtime);
  asserted_cycle = cycles;
  rx_rst_n[port] = 0;
  rx_edge(port);
  #(0.3);
  rx_rst_n[port] = 1;
  if (cycles != asserted_cycle) fail("receive reset pulse spans a core edge");
  while (rx_pending(port) != 0) rx_edge(port);
  rx_ignore_reset(port, 0);
  drain(50_000, 1000);

  // A partial frame left in the receive FIFO when the reset ends is counted when the next frame
  // starts, so the count may be one short until then. The end of the test compares it exactly.
  reg_read(counter_address(port, PGT_CNT_RX_TRUNCATED), value);
  model = pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED];
  if (value !== model && value !== model - 1)
    fail($sformatf("port %0d, pulse %0d beats into a frame: TRUNCATED reads %0d, model %0d or one less until the next frame",
                   port, beats, value, model));
  $display("[%0t] %s: port %0d, pulse of 0.6 ns %0d beats into a %0d-byte frame: TRUNCATED %0d, model %0d%s",
           $time, test_name, port, beats, length, value, model,
           value === model - 1 ? ", the count waits for the next frame" : "");
endtask

task automatic test_rx_reset_between_edges();
  int ports[2] = '{3, 0};
  power_learn();
  foreach (ports[i])
    for (int turn = 0; turn < 6; turn++)
      ports_pulse_between_edges(ports[i], 2 + 5 * turn, ports[i] < PGT_XG_PORTS ? 400 : 200, turn);

  // The next frame of both ports is received whole
  foreach (ports[i])
    rx_send(ports[i], power_frame(power_station(ports[i] ^ 1), power_station(ports[i]), 100, 2,
                                  8'h66));
  drain();
endtask

initial begin
  wait (test_started);
  if (test_name == "rx_reset_between_edges") begin
    test_found = 1;
    test_rx_reset_between_edges();
    test_finished = 1;
  end
end

// One receive reset pulse of 0.6 ns a number of beats into a frame, with TRUNCATED polled until
// the next frame. Returns the time from the pulse to the count, or -1 if only the next frame
// brought it.
task automatic ports_pulse_count(int port, int beats, int length, int turn, output longint delay);
  pgt_frame frame;
  real period = rx_period[port];
  real phase;
  realtime next_edge;
  realtime pulse_at;
  logic [31:0] value;
  int count_before = int'(pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED]);
  frame = power_frame(power_station(port ^ 1), power_station(port), length, 5, 8'(turn));
  frame.truncated = 1;
  rx_ignore_reset(port, 1);
  rx_send(port, frame);
  ports_first_beat(port);
  repeat (beats) rx_edge(port);

  // Pulse around a port edge at least 0.4 ns from every core edge
  do begin
    rx_edge(port);
    next_edge = $realtime + period;
    phase = next_edge - ports_core_rise;
    while (phase >= core_period) phase -= core_period;
  end while (phase < 0.4 || phase > core_period - 0.4);
  #(next_edge - 0.3 - $realtime);
  pulse_at = $realtime;
  rx_rst_n[port] = 0;
  rx_edge(port);
  #(0.3);
  rx_rst_n[port] = 1;
  while (rx_pending(port) != 0) rx_edge(port);
  rx_ignore_reset(port, 0);

  // Poll the count for 5 us after the frame's tail
  delay = -1;
  repeat (25) begin
    wait_ns(200);
    reg_read(counter_address(port, PGT_CNT_RX_TRUNCATED), value);
    if (int'(value) != count_before) begin
      delay = longint'($realtime - pulse_at);
      break;
    end
  end
  $display("[%0t] %s: port %0d, pulse %0d beats into a %0d-byte frame: TRUNCATED %0d, %s", $time,
           test_name, port, beats, length, value,
           delay < 0 ? "no count 5 us after the tail" :
           $sformatf("counted %0d ns after the pulse", delay));

  // The next frame is received whole, and the cut frame is counted by then at the latest
  rx_send(port, power_frame(power_station(port ^ 1), power_station(port), 100, 2, 8'(turn + 64)));
  drain(50_000, 1000);
  reg_read(counter_address(port, PGT_CNT_RX_TRUNCATED), value);
  if (delay < 0)
    $display("[%0t] %s: port %0d, TRUNCATED %0d after the next frame", $time, test_name, port,
             value);
  if (int'(value) != count_before + 1)
    fail($sformatf("port %0d, pulse %0d beats in: TRUNCATED %0d after the next frame, expected %0d",
                   port, beats, value, count_before + 1));
  pgt_model_pkg::counters[port][PGT_CNT_RX_TRUNCATED] = value;
endtask

// Each cut frame is counted once, at the latest when the next frame starts
task automatic test_rx_reset_pulse_count();
  int ports[2] = '{3, 0};
  int spans[3] = '{2, 7, 27};
  int waited = 0;
  power_learn();
  foreach (ports[i])
    foreach (spans[k]) begin
      longint delay;
      ports_pulse_count(ports[i], spans[k], ports[i] < PGT_XG_PORTS ? 400 : 200, k, delay);
      if (delay < 0) waited++;
    end
  $display("[%0t] %s: %0d of 6 cut frames counted only when the next frame started", $time,
           test_name, waited);
endtask

initial begin
  wait (test_started);
  if (test_name == "rx_reset_pulse_count") begin
    test_found = 1;
    test_rx_reset_pulse_count();
    test_finished = 1;
  end
end

// Disable a 10G port at random moments under minimum frames at line rate
task automatic test_disable_at_start();
  int port = 1;
  int source = 0;
  pgt_frame list[$];
  int errors_before;

  // Every frame to the port may be flushed, and a cut one ends with the error flag
  power_learn();
  pgt_model_pkg::aborts_allowed[port] = 1;
  pgt_model_pkg::counter_ignore[port][PGT_CNT_TX_EXPRESS] = 1;
  pgt_model_pkg::counter_ignore[source][PGT_CNT_DROP_NO_PORT] = 1;
  pgt_model_pkg::counter_ignore[source][PGT_CNT_DROP_QUEUE] = 1;
  for (int i = 0; i < 4; i++) begin
    pgt_frame frame = power_frame(power_station(port), power_station(source), 64, -1, 8'(i));
    list.push_back(frame);
  end
  rx_stream(source, list, $time + 60_000);

  for (int turn = 0; turn < 20; turn++) begin
    errors_before = pgt_error_count();
    core_cycles(100 + $urandom % 800);
    pgt_model_pkg::calls::mark_all_optional();
    reg_write(PGT_REG_PORT_ENABLE, 32'hFF & ~(32'd1 << port));
    core_cycles(700);
    pgt_model_pkg::calls::mark_all_optional();
    reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
    $display("[%0t] %s: disable %0d of port %0d, %0d assertion failures", $time, test_name,
             turn + 1, port, pgt_error_count() - errors_before);
  end

  // Let the stream end and the buffer empty before the model forgets what was flushed
  while (rx_pending(source) != 0) wait_ns(500);
  pgt_model_pkg::calls::mark_all_optional();
  power_wait_empty(200_000);
  power_model_flush();
  pgt_model_pkg::aborts_allowed[port] = 0;
  rx_send(source, power_frame(power_station(port), power_station(source), 64, 7, 8'h99));
  drain();
endtask

initial begin
  wait (test_started);
  if (test_name == "disable_at_start") begin
    test_found = 1;
    test_disable_at_start();
    test_finished = 1;
  end
end
