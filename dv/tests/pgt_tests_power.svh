// Power, receive overflow and quick unit tests

// Slice enable duty
longint power_slice_high[PGT_SLICES];
int power_slice_falls[PGT_SLICES];
longint power_slice_cycles = 0;
bit power_slice_count = 0;
logic [PGT_SLICES-1:0] power_slice_last = '0;

// Entry edges of the running lists, seen as changes of the status index
int power_gate_edges = 0;
logic [5:0] power_gate_index[8];

always @(posedge clk) begin
  if (power_slice_count) begin
    power_slice_cycles++;
    for (int i = 0; i < PGT_SLICES; i++) if (slice_clk_en[i] !== 1'b0) power_slice_high[i]++;
    for (int p = 0; p < 8; p++)
      if (u_dut.gsc_status[p*11+:6] !== power_gate_index[p]) power_gate_edges++;
  end
  for (int p = 0; p < 8; p++) power_gate_index[p] = u_dut.gsc_status[p*11+:6];
  for (int i = 0; i < PGT_SLICES; i++)
    if (core_rst_n && power_slice_last[i] === 1'b1 && slice_clk_en[i] === 1'b0)
      power_slice_falls[i]++;
  power_slice_last = slice_clk_en;
end

// Bank sleep edges in core cycles
longint power_bank_woke[8];
longint power_bank_slept[8];
int power_bank_wakes[8];
int power_bank_sleeps[8];
int power_bank_unknown = 0;
logic [7:0] power_bank_last = '0;

always @(posedge clk) begin
  if (core_rst_n) begin
    if ($isunknown(bank_sleep)) power_bank_unknown++;
    for (int b = 0; b < 8; b++) begin
      if (power_bank_last[b] === 1'b1 && bank_sleep[b] === 1'b0) begin
        power_bank_wakes[b]++;
        power_bank_woke[b] = cycles;
      end
      if (power_bank_last[b] === 1'b0 && bank_sleep[b] === 1'b1) begin
        power_bank_sleeps[b]++;
        power_bank_slept[b] = cycles;
      end
    end
  end
  power_bank_last = bank_sleep;
end

// First beats at the clients with the time seen then
longint power_rx_first[8][$];
longint power_tx_first[8][2][$];
bit power_tx_open[8][2];
bit power_rx_open[8];

function automatic longint power_ptp_ns();
  return longint'(ptp_time[79:32]) * 64'd1_000_000_000 + longint'(ptp_time[31:0]);
endfunction

for (genvar port = 0; port < 8; port++) begin : g_power_mon
  wire receive_valid;
  wire receive_last;
  wire [1:0] transmit_valid;
  wire [1:0] transmit_ready;
  wire [1:0] transmit_last;

  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign receive_valid = xg_rx_valid[port];
    assign receive_last = xg_rx_last[port];
    assign transmit_valid = {xg_tx_p_valid[port], xg_tx_e_valid[port]};
    assign transmit_ready = {xg_tx_p_ready[port], xg_tx_e_ready[port]};
    assign transmit_last = {xg_tx_p_last[port], xg_tx_e_last[port]};
  end else begin : g_ge_port
    assign receive_valid = ge_rx_valid[port-PGT_XG_PORTS];
    assign receive_last = ge_rx_last[port-PGT_XG_PORTS];
    assign transmit_valid = {ge_tx_p_valid[port-PGT_XG_PORTS], ge_tx_e_valid[port-PGT_XG_PORTS]};
    assign transmit_ready = {ge_tx_p_ready[port-PGT_XG_PORTS], ge_tx_e_ready[port-PGT_XG_PORTS]};
    assign transmit_last = {ge_tx_p_last[port-PGT_XG_PORTS], ge_tx_e_last[port-PGT_XG_PORTS]};
  end

  always @(posedge rx_clk[port]) begin
    if (!rx_rst_n[port]) power_rx_open[port] = 0;
    else if (receive_valid === 1'b1) begin
      if (!power_rx_open[port]) power_rx_first[port].push_back(power_ptp_ns());
      power_rx_open[port] = !receive_last;
    end
  end

  always @(posedge tx_clk[port]) begin
    for (int path = 0; path < 2; path++) begin
      if (!tx_rst_n[port]) power_tx_open[port][path] = 0;
      else if (transmit_valid[path] === 1'b1 && transmit_ready[path] === 1'b1) begin
        if (!power_tx_open[port][path]) power_tx_first[port][path].push_back(power_ptp_ns());
        power_tx_open[port][path] = !transmit_last[path];
      end
    end
  end
end

// Port clock enable falls with a transmit frame open at the clients
int power_falls_open[8];
logic [7:0] power_port_clk_last = '0;

always @(posedge clk) begin
  for (int p = 0; p < 8; p++)
    if (core_rst_n && power_port_clk_last[p] === 1'b1 && port_clk_en[p] === 1'b0 &&
        (power_tx_open[p][0] || power_tx_open[p][1]))
      power_falls_open[p]++;
  power_port_clk_last = port_clk_en;
end

// Frame building
function automatic bit [47:0] power_station(int port, int host = 1);
  return {8'h02, 8'h00, 8'h00, 8'h50, 8'(port), 8'(host)};
endfunction

function automatic pgt_frame power_frame(bit [47:0] destination, bit [47:0] source, int length,
                                         int pcp = -1, int fill = 0);
  pgt_frame frame = new;
  for (int i = 0; i < 6; i++) frame.data.push_back(destination[47-8*i-:8]);
  for (int i = 0; i < 6; i++) frame.data.push_back(source[47-8*i-:8]);
  if (pcp >= 0) begin
    frame.data.push_back(8'h81);
    frame.data.push_back(8'h00);
    frame.data.push_back({3'(pcp), 5'd0});
    frame.data.push_back(8'h01);
  end
  frame.data.push_back(8'h88);
  frame.data.push_back(8'hB5);
  while (frame.data.size() < length) frame.data.push_back(8'(fill + frame.data.size()));
  return frame;
endfunction

// Teach the table one station per port
task automatic power_learn(logic [7:0] ports = 8'hFF);
  for (int port = 0; port < 8; port++)
    if (ports[port]) rx_send(port, power_frame(48'hFFFF_FFFF_FFFF, power_station(port), 64, -1, port));
  drain();
endtask

// Wait until every sender is idle, then a little longer
task automatic power_quiet(longint settle_ns = 3000);
  while (rx_busy() != 0) wait_ns(200);
  wait_ns(settle_ns);
endtask

// Gate list programming
function automatic logic [15:0] gate_address(int port, logic [15:0] offset);
  return PGT_REG_GATE + 16'(port) * PGT_REG_GATE_STRIDE + offset;
endfunction

task automatic power_gate_list(int port, logic [7:0] gates[$], int operations[$],
                               int intervals[$], longint start_ns, int hold_advance = 0,
                               int wake_lead = 0);
  longint cycle = 0;
  logic [31:0] value;
  reg_write(gate_address(port, PGT_REG_GATE_INDEX), 0);
  foreach (gates[i]) begin
    reg_write(gate_address(port, PGT_REG_GATE_ENTRY), {22'd0, 2'(operations[i]), gates[i]});
    reg_write(gate_address(port, PGT_REG_GATE_INTERVAL), 32'(intervals[i]));
    cycle += intervals[i];
  end
  reg_read(gate_address(port, PGT_REG_GATE_INDEX), value);
  if (value[5:0] !== 6'(gates.size()))
    fail($sformatf("gate INDEX of port %0d reads %0d after %0d entries", port, value[5:0],
                   gates.size()));
  reg_write(gate_address(port, PGT_REG_GATE_LENGTH), 32'(gates.size()));
  reg_write(gate_address(port, PGT_REG_GATE_CYCLE), 32'(cycle));
  reg_write(gate_address(port, PGT_REG_GATE_HOLD_ADVANCE), 32'(hold_advance));
  reg_write(gate_address(port, PGT_REG_GATE_WAKE_LEAD), 32'(wake_lead));
  reg_write(gate_address(port, PGT_REG_GATE_BASE_NS), 32'(start_ns % 1_000_000_000));
  reg_write(gate_address(port, PGT_REG_GATE_BASE_SEC_LO), 32'(start_ns / 1_000_000_000));
  reg_write(gate_address(port, PGT_REG_GATE_BASE_SEC_HI), 0);
  reg_write(gate_address(port, PGT_REG_GATE_CTRL), 32'h1);
  reg_write(gate_address(port, PGT_REG_GATE_CTRL), 32'h3);
endtask

// Wait past the base time for the swap of every listed port
task automatic power_gate_swapped(logic [7:0] ports, longint start_ns, longint limit_ns = 20_000);
  longint deadline;
  while (u_tsu.now_ns() < start_ns + 100) wait_ns(100);
  deadline = $time + limit_ns;
  for (int port = 0; port < 8; port++) begin
    logic [31:0] value;
    if (!ports[port]) continue;
    do begin
      reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
      if (value[2:1] != 0) wait_ns(500);
    end while (value[2:1] != 0 && $time < deadline);
    if (value[2:1] != 0) fail($sformatf("gate list of port %0d not swapped in (CTRL 0x%0x)", port, value));
  end
endtask

// Bank status against the expected awake set
task automatic power_bank_check(logic [7:0] awake, string what);
  logic [31:0] value;
  reg_read(PGT_REG_BANK_STATUS, value);
  $display("[%0t] %s: %s, BANK_STATUS 0x%08x, bank_sleep %08b, expected awake %08b", $time,
           test_name, what, value, bank_sleep, awake);
  if (value !== {16'd0, awake, ~awake})
    fail($sformatf("%s: BANK_STATUS 0x%08x, expected 0x%08x", what, value, {16'd0, awake, ~awake}));
  if (bank_sleep !== ~awake)
    fail($sformatf("%s: bank_sleep %08b, expected %08b", what, bank_sleep, ~awake));
endtask

// Awake banks while the buffer only fills, from the specified marks
function automatic logic [7:0] power_fill_awake(int used, int low, int minimum);
  int banks = minimum;
  while (banks < 8 && 128 * banks - used < low) banks++;
  return 8'((1 << banks) - 1);
endfunction

function automatic int power_used_cells();
  return PGT_CELLS - pgt_model_pkg::free_cells;
endfunction

task automatic power_free_check(string what);
  logic [31:0] value;
  reg_read(PGT_REG_FREE_CELLS, value);
  if (value[10:0] !== 11'(pgt_model_pkg::free_cells))
    fail($sformatf("%s: FREE_CELLS %0d, model %0d", what, value[10:0], pgt_model_pkg::free_cells));
endtask

// Put every reserve cell back into bank 0 with one short frame per port
task automatic power_settle_reserve();
  for (int port = 0; port < 8; port++)
    rx_send(port, power_frame(power_station((port + 1) % 8), power_station(port), 64, -1, 8'h70));
  drain();
endtask

// Forget the model's buffer state once every frame left is optional
function automatic void power_model_flush();
  for (int q = 0; q < 64; q++) begin
    pgt_model_pkg::queued[q].delete();
    pgt_model_pkg::queue_cells[q] = 0;
  end
  for (int port = 0; port < 8; port++) begin
    pgt_model_pkg::in_progress[port][0] = null;
    pgt_model_pkg::in_progress[port][1] = null;
    for (int c = 0; c < 8; c++) pgt_model_pkg::expected[port][c].delete();
  end
  pgt_model_pkg::free_cells = pgt_model_pkg::calls::idle_free_cells();
  pgt_model_pkg::free_desc = PGT_DESCRIPTORS;
endfunction

// Wait until the buffer has sent everything, for phases whose frames are all optional
task automatic power_wait_empty(longint limit_ns = 400_000);
  logic [31:0] cells;
  logic [31:0] descriptors;
  longint deadline = $time + limit_ns;
  do begin
    wait_ns(1000);
    reg_read(PGT_REG_FREE_CELLS, cells);
    reg_read(PGT_REG_FREE_DESC, descriptors);
  end while ((cells[10:0] != 11'(pgt_model_pkg::calls::idle_free_cells()) ||
             descriptors[11:0] != 12'd2048) && $time < deadline);
  wait_ns(5000);
endtask

// Wake every bank, move the reserve cells to bank 0 and let the marks act again
task automatic power_rebalance(logic [31:0] marks = 32'h00C0_0040);
  reg_write(PGT_REG_BANK_MARKS, {5'd0, 11'd1100, 5'd0, 11'd1100});
  wait_ns(2000);
  power_settle_reserve();
  reg_write(PGT_REG_BANK_MARKS, marks);
  wait_ns(2000);
endtask

// Status bits agree with the pin once every wake lead has passed
task automatic power_bank_consistent(string what);
  logic [31:0] value;
  reg_read(PGT_REG_BANK_STATUS, value);
  $display("[%0t] %s: %s, BANK_STATUS 0x%08x, bank_sleep %08b", $time, test_name, what, value,
           bank_sleep);
  if (value[7:0] !== bank_sleep || value[15:8] !== ~bank_sleep || value[31:16] !== 0)
    fail($sformatf("%s: BANK_STATUS 0x%08x with bank_sleep %08b", what, value, bank_sleep));
endtask

// Read out every waiting timestamp record. A record still in the crossing reaches the
// register file a few cycles after the one before it is read, so poll STATUS after a pause.
task automatic power_ets_clear();
  for (int port = 0; port < 8; port++) begin
    logic [31:0] value;
    int reads = 0;
    do begin
      wait_ns(200);
      reg_read(PGT_REG_ETS + 16'(port) * PGT_REG_ETS_STRIDE + PGT_REG_ETS_STATUS, value);
      if (value[0]) begin
        reg_read(PGT_REG_ETS + 16'(port) * PGT_REG_ETS_STRIDE + PGT_REG_ETS_DATA3, value);
        value = 1;
        reads++;
      end
    end while (value[0] && reads < 16);
    if (reads > 7) fail($sformatf("port %0d held %0d timestamp records, at most 7", port, reads));
  end
endtask

// Report the gate scheduler's wakes and entry edges in a measurement window
task automatic power_gate_wakes(int wakes, int edges);
  if (wakes == 0 || edges == 0) return;
  $display("[%0t] %s: gate scheduler slice woke %0d times for %0d entry edges, %.1f cycles a wake, %.1f cycles an edge",
           $time, test_name, wakes, edges, real'(power_slice_high[PGT_SLICE_GATE]) / wakes,
           real'(power_slice_high[PGT_SLICE_GATE]) / edges);
endtask

// Idle enable duty with lists, learning, aging and the recovery scan running
task automatic test_idle();
  logic [31:0] value;
  int gate_falls;
  longint window_ns = 1_200_000;
  longint start_ns;
  void'($value$plusargs("WINDOW_NS=%d", window_ns));

  // Learn a station on every port so that the ports have carried traffic before they idle
  power_learn();
  power_ets_clear();

  // Run a two-entry list of 10 us intervals on every port, each on its own base. The bases
  // are 1,253 ns apart so that no two ports share an entry edge or a core cycle phase.
  start_ns = u_tsu.now_ns() + 20_000;
  for (int port = 0; port < 8; port++)
    power_gate_list(port, '{8'hFF, 8'h0F}, '{0, 0}, '{10_000, 10_000}, start_ns + port * 1_253);

  // Arm recovery with a timeout on one handle
  reg_write(PGT_REG_FRER_CFG, {16'd2, 3'd0, 5'd3, 6'd0, 2'b10});
  frer_command(5, 2, 0, value);
  power_gate_swapped(8'hFF, start_ns + 7 * 1_253);
  wait_ns(2000);

  // Count enables with no APB traffic
  $display("[%0t] %s: measuring the slice enables over %0d ns", $time, test_name, window_ns);
  gate_falls = power_slice_falls[PGT_SLICE_GATE];
  power_gate_edges = 0;
  power_slice_count = 1;
  wait_ns(window_ns);
  power_slice_count = 0;
  power_gate_wakes(power_slice_falls[PGT_SLICE_GATE] - gate_falls, power_gate_edges);
  for (int i = 0; i < PGT_SLICES; i++) begin
    real percent;
    string name;
    percent = 100.0 * power_slice_high[i] / power_slice_cycles;
    if (i < 8) name = $sformatf("ingress %0d", i);
    else if (i < 16) name = $sformatf("egress %0d", i - 8);
    else if (i == PGT_SLICE_LOOKUP) name = "lookup";
    else if (i == PGT_SLICE_FRER) name = "FRER";
    else if (i == PGT_SLICE_BUFFER) name = "buffer";
    else if (i == PGT_SLICE_GATE) name = "gate scheduler";
    else name = "register file";
    $display("[%0t] %s: slice %0d (%s) enabled in %0d of %0d cycles, %.3f%%", $time, test_name, i,
             name, power_slice_high[i], power_slice_cycles, percent);
    if (power_slice_high[i] * 100 >= power_slice_cycles * 5) begin
      fail($sformatf("slice %0d (%s) enabled in %.3f%% of cycles, limit below 5%%", i, name,
                     percent));
    end
  end
  if (power_slice_cycles < window_ns * 3 / 5 - 2) fail("measurement window shorter than asked");
endtask

// Idle enable duty with out-of-phase lists and every other register at its reset value
task automatic test_idle_phases();
  longint window_ns = 150_000;
  int gate_falls;
  longint last_base_ns = 0;
  int order[8];
  bit fixed[8];

  // Half the ports run two 10 us entries, the others two entries of 10 to 30 us
  foreach (order[i]) order[i] = i;
  order.shuffle();
  foreach (order[i]) fixed[order[i]] = i < 4;

  // Commit one port after another, each with its base 12 us after its own commit
  for (int port = 0; port < 8; port++) begin
    logic [7:0] gates[2];
    int intervals[2];
    longint write_ns;
    longint base_ns;
    longint commit_ns;
    logic [31:0] value;
    foreach (gates[i]) begin
      gates[i] = 8'($urandom);
      intervals[i] = fixed[port] ? 10_000 : 10_000 + $urandom_range(20_000);
    end

    reg_write(gate_address(port, PGT_REG_GATE_INDEX), 0);
    foreach (gates[i]) begin
      reg_write(gate_address(port, PGT_REG_GATE_ENTRY), {24'd0, gates[i]});
      reg_write(gate_address(port, PGT_REG_GATE_INTERVAL), 32'(intervals[i]));
    end
    reg_read(gate_address(port, PGT_REG_GATE_INDEX), value);
    if (value[5:0] !== 6'd2) fail($sformatf("gate INDEX of port %0d reads %0d after 2 entries",
                                            port, value[5:0]));
    reg_write(gate_address(port, PGT_REG_GATE_LENGTH), 2);
    reg_write(gate_address(port, PGT_REG_GATE_CYCLE), 32'(intervals[0] + intervals[1]));

    // Time one write so that the base lands 12 us after the commit write
    write_ns = u_tsu.now_ns();
    reg_write(gate_address(port, PGT_REG_GATE_CTRL), 32'h1);
    write_ns = u_tsu.now_ns() - write_ns;
    base_ns = u_tsu.now_ns() + 3 * write_ns + 12_000;
    reg_write(gate_address(port, PGT_REG_GATE_BASE_NS), 32'(base_ns % 1_000_000_000));
    reg_write(gate_address(port, PGT_REG_GATE_BASE_SEC_LO), 32'(base_ns / 1_000_000_000));
    reg_write(gate_address(port, PGT_REG_GATE_BASE_SEC_HI), 0);
    commit_ns = u_tsu.now_ns();
    reg_write(gate_address(port, PGT_REG_GATE_CTRL), 32'h3);
    $display("[%0t] %s: port %0d list %02x for %0d ns, %02x for %0d ns, base %0d ns after its commit",
             $time, test_name, port, gates[0], intervals[0], gates[1], intervals[1],
             base_ns - commit_ns);
    last_base_ns = base_ns;
  end
  power_gate_swapped(8'hFF, last_base_ns);
  wait_ns(2000);

  // Count enables with no APB traffic
  $display("[%0t] %s: measuring the slice enables over %0d ns", $time, test_name, window_ns);
  gate_falls = power_slice_falls[PGT_SLICE_GATE];
  power_gate_edges = 0;
  power_slice_count = 1;
  wait_ns(window_ns);
  power_slice_count = 0;
  power_gate_wakes(power_slice_falls[PGT_SLICE_GATE] - gate_falls, power_gate_edges);
  for (int i = 0; i < PGT_SLICES; i++) begin
    real percent;
    string name;
    percent = 100.0 * power_slice_high[i] / power_slice_cycles;
    if (i < 8) name = $sformatf("ingress %0d", i);
    else if (i < 16) name = $sformatf("egress %0d", i - 8);
    else if (i == PGT_SLICE_LOOKUP) name = "lookup";
    else if (i == PGT_SLICE_FRER) name = "FRER";
    else if (i == PGT_SLICE_BUFFER) name = "buffer";
    else if (i == PGT_SLICE_GATE) name = "gate scheduler";
    else name = "register file";
    $display("[%0t] %s: slice %0d (%s) enabled in %0d of %0d cycles, %.3f%%", $time, test_name, i,
             name, power_slice_high[i], power_slice_cycles, percent);
    if (power_slice_high[i] * 100 >= power_slice_cycles * 5)
      fail($sformatf("slice %0d (%s) enabled in %.3f%% of cycles, limit below 5%%", i, name,
                     percent));
  end
  if (power_slice_cycles < window_ns * 3 / 5 - 2) fail("measurement window shorter than asked");
endtask

// Name of a slice enable bit
function automatic string power_slice_name(int slice);
  if (slice < 8) return $sformatf("ingress %0d", slice);
  if (slice < 16) return $sformatf("egress %0d", slice - 8);
  if (slice == PGT_SLICE_LOOKUP) return "lookup";
  if (slice == PGT_SLICE_FRER) return "FRER";
  if (slice == PGT_SLICE_BUFFER) return "buffer";
  if (slice == PGT_SLICE_GATE) return "gate scheduler";
  return "register file";
endfunction

// Idle enable duty with the ports' list edges swept against each other. Every port runs two
// 10 us entries, so its edges repeat every 10 us and a phase is set by the bases modulo 10 us.
// In each phase the ports' edges lie a fixed spacing apart in a shuffled port order.
task automatic test_idle_sweep();
  longint window_ns = 100_000;
  int spacings[$] = '{1253, 40};
  real worst_percent = -1.0;
  int worst_slice = 0;
  string worst_phase = "";

  // Sweep more spacings on request
  if ($test$plusargs("SWEEP_LONG"))
    spacings = '{1250, 1253, 1111, 1000, 833, 625, 500, 400, 300, 200, 120, 90, 65, 40, 20, 7, 0};
  void'($value$plusargs("WINDOW_NS=%d", window_ns));

  foreach (spacings[phase]) begin
    int order[8];
    longint offsets[8];
    longint base_ns;
    longint last_base_ns = 0;
    real phase_worst = -1.0;
    int phase_slice = 0;
    int gate_falls;
    string placement = "";

    // Place the ports' edges one spacing apart in a shuffled order
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) offsets[order[i]] = i * spacings[phase];
    for (int port = 0; port < 8; port++)
      placement = port == 0 ? $sformatf("%0d", offsets[port]) :
          {placement, $sformatf(" %0d", offsets[port])};

    // Commit the lists of every port for one base time
    base_ns = u_tsu.now_ns() + 12_000;
    for (int port = 0; port < 8; port++) begin
      logic [7:0] gates[$];
      gates.push_back(8'($urandom_range(1, 255)));
      gates.push_back(8'($urandom));
      power_gate_list(port, gates, '{0, 0}, '{10_000, 10_000}, base_ns + offsets[port]);
      if (base_ns + offsets[port] > last_base_ns) last_base_ns = base_ns + offsets[port];
    end
    $display("[%0t] %s: phase %0d, spacing %0d ns, port offsets %s ns", $time, test_name, phase,
             spacings[phase], placement);
    power_gate_swapped(8'hFF, last_base_ns);
    wait_ns(2000);

    // Count enables with no APB traffic
    foreach (power_slice_high[i]) power_slice_high[i] = 0;
    power_slice_cycles = 0;
    gate_falls = power_slice_falls[PGT_SLICE_GATE];
    power_gate_edges = 0;
    power_slice_count = 1;
    wait_ns(window_ns);
    power_slice_count = 0;
    power_gate_wakes(power_slice_falls[PGT_SLICE_GATE] - gate_falls, power_gate_edges);
    if (power_slice_cycles < window_ns * 3 / 5 - 2) fail("measurement window shorter than asked");

    // Report the phase and keep the worst figure
    for (int i = 0; i < PGT_SLICES; i++) begin
      real percent = 100.0 * power_slice_high[i] / power_slice_cycles;
      if (percent > phase_worst) begin
        phase_worst = percent;
        phase_slice = i;
      end
      if (power_slice_high[i] * 100 >= power_slice_cycles * 5)
        fail($sformatf("phase %0d (spacing %0d ns): slice %0d (%s) enabled in %.3f%% of cycles, limit below 5%%",
                       phase, spacings[phase], i, power_slice_name(i), percent));
    end
    $display("[%0t] %s: phase %0d, spacing %0d ns: gate scheduler %.3f%%, highest slice %0d (%s) %.3f%% of %0d cycles",
             $time, test_name, phase, spacings[phase],
             100.0 * power_slice_high[PGT_SLICE_GATE] / power_slice_cycles, phase_slice,
             power_slice_name(phase_slice), phase_worst, power_slice_cycles);
    if (phase_worst > worst_percent) begin
      worst_percent = phase_worst;
      worst_slice = phase_slice;
      worst_phase = $sformatf("phase %0d, spacing %0d ns, port offsets %s ns", phase,
                              spacings[phase], placement);
    end
  end
  $display("[%0t] %s: worst figure slice %0d (%s) %.3f%% at %s", $time, test_name, worst_slice,
           power_slice_name(worst_slice), worst_percent, worst_phase);
endtask

// Fill and drain the buffer in bursts against the bank rules
task automatic test_bank_sleep();
  longint marks_cycle;
  int sleeps_before;
  int sent = 0;
  power_learn();
  power_settle_reserve();
  wait_ns(2000);

  // Idle buffer at the reset marks
  if (power_bank_unknown != 0) fail("bank_sleep unknown after reset");
  power_bank_check(8'h03, "idle at the reset marks");

  // Wake every bank, then time the first sleep from the marks write
  reg_write(PGT_REG_BANK_TIMING, {8'd0, 8'd200, 8'd0, 8'd16});
  reg_write(PGT_REG_BANK_MARKS, {5'd0, 11'd1100, 5'd0, 11'd1100});
  wait_ns(2000);
  power_bank_check(8'hFF, "every bank woken by a low mark above the buffer");
  sleeps_before = power_bank_sleeps[7];
  reg_write(PGT_REG_BANK_MARKS, 32'h00C0_0040);
  marks_cycle = cycles;
  wait_ns(1500);
  if (power_bank_sleeps[7] == sleeps_before) fail("bank 7 did not sleep after the marks were restored");
  else begin
    $display("[%0t] %s: bank 7 slept %0d cycles after the marks write, hold-off 200", $time,
             test_name, power_bank_slept[7] - marks_cycle);
    if (power_bank_slept[7] - marks_cycle < 200)
      fail($sformatf("bank 7 slept %0d cycles after the marks write, before its hold-off of 200",
                     power_bank_slept[7] - marks_cycle));
    if (power_bank_slept[7] - marks_cycle > 200 + 16)
      fail($sformatf("bank 7 slept %0d cycles after the marks write, hold-off 200",
                     power_bank_slept[7] - marks_cycle));
  end
  for (int b = 3; b < 8; b++)
    if (power_bank_slept[b-1] < power_bank_slept[b])
      fail($sformatf("bank %0d slept before bank %0d", b, b - 1));
  power_bank_check(8'h03, "marks restored");

  // Fill through a stalled port 1 in bursts of ten full frames
  reg_write(PGT_REG_BANK_TIMING, {8'd0, 8'd64, 8'd0, 8'd48});
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (1 * 8 + 0)), 32'd2047);
  tx_stall(1, 1);
  for (int burst = 0; burst < 9; burst++) begin
    for (int i = 0; i < 10; i++) begin
      rx_send(0, power_frame(power_station(1), power_station(0), 1518, -1, sent));
      sent++;
    end
    power_quiet();
    $display("[%0t] %s: burst %0d, %0d frames sent, %0d cells in use", $time, test_name, burst,
             sent, power_used_cells());
    power_free_check($sformatf("burst %0d", burst));
    power_bank_check(power_fill_awake(power_used_cells(), 64, 2), $sformatf("burst %0d", burst));
  end

  // Drain, then gather the reserve cells in bank 0 and check the idle state again
  tx_stall(1, 0);
  drain();
  wait_ns(2000);
  power_free_check("after the drain");
  power_bank_consistent("after the drain");
  power_rebalance();
  power_bank_check(8'h03, "after the drain and a rebalance");

  // Every wake must have waited for its lead before an access
  for (int b = 0; b < 8; b++)
    $display("[%0t] %s: bank %0d woke %0d times, slept %0d times", $time, test_name, b,
             power_bank_wakes[b], power_bank_sleeps[b]);
  if (power_bank_wakes[7] == 0) fail("bank 7 never woke during the fill");
endtask

// A burst on every port while the highest awake bank fills
task automatic test_bank_wake_burst();
  int low = 16;
  int targets[2] = '{3, 6};
  int sent = 0;
  power_learn();
  power_settle_reserve();
  reg_write(PGT_REG_BANK_MARKS, {5'd0, 11'd192, 5'd0, 11'(low)});
  reg_write(PGT_REG_BANK_TIMING, {8'd0, 8'd64, 8'd0, 8'd32});
  for (int q = 0; q < 8; q++) reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (1 * 8 + q)), 32'd2047);
  tx_stall(1, 1);
  wait_ns(2000);
  power_bank_check(8'h03, "idle");

  foreach (targets[t]) begin
    int goal;
    goal = 128 * targets[t] - (low + 2);

    // Fill to two cells above the low mark
    while (power_used_cells() + 13 <= goal) begin
      rx_send(0, power_frame(power_station(1), power_station(0), 1518, -1, sent++));
      power_quiet(500);
    end
    while (power_used_cells() + 1 <= goal) begin
      rx_send(0, power_frame(power_station(1), power_station(0), 100, -1, sent++));
      power_quiet(500);
    end
    wait_ns(2000);
    power_free_check($sformatf("before burst %0d", t));
    power_bank_check(8'((1 << targets[t]) - 1), $sformatf("before burst %0d", t));

    // Start a four-cell frame on every other port in one cycle
    for (int port = 0; port < 8; port++)
      if (port != 1)
        rx_send(port, power_frame(power_station(1), power_station(port), 500, -1, 8'h40 + port));
    power_quiet();
    power_free_check($sformatf("after burst %0d", t));
    power_bank_check(power_fill_awake(power_used_cells(), low, targets[t]),
                     $sformatf("after burst %0d", t));
  end

  // Deliver everything
  tx_stall(1, 0);
  drain();
  wait_ns(2000);
  power_bank_consistent("after the drain");
  power_rebalance();
  power_bank_check(8'h03, "after the drain and a rebalance");
endtask

// Full and short frames back to back on both 10G ports with the core clock at 100 MHz. A full
// frame outruns the core side and is cut, and the short frame behind it finds the FIFO drained.
task automatic rx_overflow_slow_core();
  logic [31:0] start_counts[2][PGT_CNT_PER_PORT];
  logic [31:0] end_counts[2][PGT_CNT_PER_PORT];
  logic [31:0] value;
  int sent[2] = '{0, 0};
  int lengths[2] = '{1518, 300};
  int frames = 24;
  int port_cut[2];

  // Count from here, with every queue able to hold the whole burst
  for (int port = 0; port < 2; port++)
    for (int k = 0; k < PGT_CNT_PER_PORT; k++) reg_read(counter_address(port, k), start_counts[port][k]);
  power_model_flush();
  reg_write(PGT_REG_IRQ_STATUS, 32'h1000);
  reg_check(PGT_REG_IRQ_STATUS, 32'h0000, 32'h1000, "receive frame error bit cleared");

  $display("[%0t] %s: core clock at 100 MHz, %0d full and short frames on each 10G port",
           $time, test_name, frames);
  // Every frame of the burst is optional from its arrival, because the short frames overtake
  // the full ones that are cut
  pgt_model_pkg::audit_mode = 1;
  set_core_clock(100.0);
  for (int port = 0; port < 2; port++) rx_line_rate(port, 0);
  for (int i = 0; i < frames; i++) begin
    for (int port = 0; port < 2; port++) begin
      pgt_frame frame;
      int target = 2 + (3 * port + i % 3);
      frame = power_frame(power_station(target), power_station(port), lengths[i%2], -1, i);
      frame.gap = 1;
      frame.data[14] = 8'(i >> 8);
      frame.data[15] = 8'(i);
      rx_send(port, frame);
      sent[port]++;
    end
  end
  while (rx_busy() != 0) wait_ns(200);
  for (int port = 0; port < 2; port++) rx_line_rate(port, 1);

  // Cut frames never reach a client, and the cells of every frame come back
  power_wait_empty();
  pgt_model_pkg::audit_mode = 0;
  check_audit();

  // The next frame of each port arrives after the FIFO has emptied and is received whole
  $display("[%0t] %s: one 400-byte frame per 10G port at 100 MHz", $time, test_name);
  power_model_flush();
  for (int port = 0; port < 2; port++) begin
    pgt_frame frame = power_frame(power_station(4 + port), power_station(port), 400, 3, 8'hA0);
    rx_send(port, frame);
  end
  drain(200_000);
  set_core_clock(600.0);
  if (pgt_model_pkg::calls::pending() != 0)
    fail("a frame after the overflow was not received whole");

  // Each frame is received or counted once in TRUNCATED, and nothing else is counted
  for (int port = 0; port < 2; port++) begin
    int received;
    for (int k = 0; k < PGT_CNT_PER_PORT; k++) begin
      reg_read(counter_address(port, k), end_counts[port][k]);
      end_counts[port][k] -= start_counts[port][k];
    end
    received = int'(end_counts[port][PGT_CNT_RX_FRAMES]) - 1;
    port_cut[port] = int'(end_counts[port][PGT_CNT_RX_TRUNCATED]);
    $display("[%0t] %s: port %0d sent %0d, received %0d, truncated %0d, octets %0d", $time,
             test_name, port, sent[port], received, port_cut[port], end_counts[port][PGT_CNT_RX_OCTETS]);
    if (received + port_cut[port] != sent[port])
      fail($sformatf("port %0d: %0d received and %0d truncated of %0d sent", port, received,
                     port_cut[port], sent[port]));
    if (port_cut[port] == 0) fail($sformatf("port %0d: no frame truncated at 100 MHz", port));
    if (end_counts[port][PGT_CNT_RX_ERROR] != 0 || end_counts[port][PGT_CNT_RX_RUNT] != 0 ||
        end_counts[port][PGT_CNT_RX_OVERSIZE] != 0 || end_counts[port][PGT_CNT_RX_NO_CELL] != 0)
      fail($sformatf("port %0d: a cut frame was counted as an error, runt, oversize or no cell",
                     port));
  end

  // Octets of the received frames only, for some split of them into full and short frames
  for (int port = 0; port < 2; port++) begin
    int received = int'(end_counts[port][PGT_CNT_RX_FRAMES]) - 1;
    longint rest = longint'(end_counts[port][PGT_CNT_RX_OCTETS]) - 400 - 300 * longint'(received);
    longint full = rest / 1218;
    if (rest < 0 || rest % 1218 != 0 || full > frames / 2 || received - full > frames / 2)
      fail($sformatf("port %0d: RX_OCTETS grew by %0d, which no split of %0d received frames gives",
                     port, end_counts[port][PGT_CNT_RX_OCTETS], received));
    else
      $display("[%0t] %s: port %0d received %0d full and %0d short frames", $time, test_name, port,
               full, received - full);
  end
  reg_read(PGT_REG_IRQ_STATUS, value);
  if (!value[12]) fail("IRQ_STATUS[12] not set by the truncations at 100 MHz");
endtask

// Frames faster than the core takes them, and frames across a bank wake
task automatic test_rx_overflow();
  logic [31:0] value;
  logic [31:0] cut;
  logic [31:0] cut_before;
  logic [31:0] baseline[8][PGT_CNT_PER_PORT];
  int wakes_before;
  int wakes;
  int sent[8];
  int delivered_before;
  int truncated = 0;
  int pairs[8] = '{1, 0, 3, 2, 5, 4, 7, 6};
  longint until_ns;
  power_learn();
  for (int q = 0; q < 64; q++) reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * q), 32'd2047);

  // Take the counters as the base of this phase
  for (int port = 0; port < 8; port++)
    for (int k = 0; k < PGT_CNT_PER_PORT; k++) reg_read(counter_address(port, k), baseline[port][k]);
  delivered_before = pgt_model_pkg::matched;

  // Minimum frames with one idle cycle between them on every port
  $display("[%0t] %s: minimum frames with one idle cycle on every port", $time, test_name);
  until_ns = $time + 20_000;
  for (int port = 0; port < 8; port++) begin
    rx_line_rate(port, 0);
    sent[port] = 0;
  end
  while ($time < until_ns) begin
    for (int port = 0; port < 8; port++) begin
      if (rx_pending(port) < 2) begin
        pgt_frame frame;
        frame = power_frame(power_station(pairs[port]), power_station(port), 60, -1, sent[port]);
        frame.gap = 1;
        frame.data[14] = 8'(sent[port] >> 8);
        frame.data[15] = 8'(sent[port]);
        rx_send(port, frame);
        sent[port]++;
      end
    end
    @(posedge clk);
  end
  while (rx_busy() != 0) @(posedge clk);
  for (int port = 0; port < 8; port++) rx_line_rate(port, 1);

  // Every frame is delivered whole or counted once as truncated
  pgt_model_pkg::calls::mark_all_optional();
  power_wait_empty();
  power_model_flush();
  for (int port = 0; port < 8; port++) begin
    logic [31:0] frames;
    logic [31:0] cut;
    reg_read(counter_address(port, PGT_CNT_RX_FRAMES), frames);
    reg_read(counter_address(port, PGT_CNT_RX_TRUNCATED), cut);
    frames -= baseline[port][PGT_CNT_RX_FRAMES];
    cut -= baseline[port][PGT_CNT_RX_TRUNCATED];
    truncated += cut;
    $display("[%0t] %s: port %0d sent %0d, received %0d, truncated %0d", $time, test_name, port,
             sent[port], frames, cut);
    if (frames + cut != sent[port])
      fail($sformatf("port %0d: %0d received and %0d truncated of %0d sent", port, frames, cut,
                     sent[port]));
  end
  $display("[%0t] %s: %0d frames delivered of the burst", $time, test_name,
           pgt_model_pkg::matched - delivered_before);

  // Hold allocation on a slow bank wake under traffic on both 10G ports
  $display("[%0t] %s: frames across bank wakes with a lead of 255 cycles", $time, test_name);
  power_model_flush();
  reg_read(counter_address(0, PGT_CNT_RX_TRUNCATED), cut_before);
  reg_read(counter_address(1, PGT_CNT_RX_TRUNCATED), value);
  cut_before += value;
  reg_write(PGT_REG_BANK_MARKS, {5'd0, 11'd1, 5'd0, 11'd1});
  reg_write(PGT_REG_BANK_TIMING, {8'd0, 8'd16, 8'd0, 8'd255});
  tx_stall(0, 1);
  tx_stall(1, 1);
  wait_ns(2000);
  power_bank_consistent("before the full frames");
  wakes_before = 0;
  for (int b = 0; b < 8; b++) wakes_before += power_bank_wakes[b];
  for (int i = 0; i < 40; i++) begin
    for (int port = 0; port < 2; port++) begin
      pgt_frame frame;
      frame = power_frame(power_station(1 - port), power_station(port), 1518, -1, i);
      frame.gap = 1;
      rx_send(port, frame);
    end
  end
  power_quiet();
  wakes = -wakes_before;
  for (int b = 0; b < 8; b++) wakes += power_bank_wakes[b];
  power_bank_consistent("after the full frames");
  tx_stall(0, 0);
  tx_stall(1, 0);
  pgt_model_pkg::calls::mark_all_optional();
  power_wait_empty();
  reg_read(counter_address(0, PGT_CNT_RX_TRUNCATED), value);
  reg_read(counter_address(1, PGT_CNT_RX_TRUNCATED), cut);
  value += cut;
  $display("[%0t] %s: %0d bank wakes, %0d of 80 frames truncated", $time, test_name, wakes,
           value - cut_before);
  truncated += value - cut_before;
  reg_write(PGT_REG_BANK_MARKS, 32'h00C0_0040);
  reg_write(PGT_REG_BANK_TIMING, 32'h0040_0010);
  $display("[%0t] %s: %0d frames truncated at 600 MHz", $time, test_name, truncated);

  // Overflow both 10G FIFOs with the core clock at 100 MHz
  rx_overflow_slow_core();
  reg_check(PGT_REG_IRQ_STATUS, 32'h1000, 32'h1000, "receive frame error interrupt");

  // Take the hardware counts as the model's from here
  power_model_flush();
  for (int port = 0; port < 8; port++)
    for (int k = 0; k < PGT_CNT_PER_PORT; k++)
      reg_read(counter_address(port, k), pgt_model_pkg::counters[port][k]);

  // The next frame on every port is received whole
  $display("[%0t] %s: one frame per port after the overflow", $time, test_name);
  for (int port = 0; port < 8; port++)
    rx_send(port, power_frame(power_station(pairs[port]), power_station(port), 300, 5, 8'h90));
  drain();
endtask

// Frame pairs whose second frame sweeps across the fall of the ingress enable
task automatic test_edge_traffic();
  int ports[2] = '{0, 2};
  int falls_before[PGT_SLICES];
  power_learn();
  falls_before = power_slice_falls;
  foreach (ports[i]) begin
    int port;
    port = ports[i];
    rx_line_rate(port, 0);
    for (int gap = 1; gap <= 48; gap++) begin
      pgt_frame first;
      pgt_frame second;
      first = power_frame(power_station(port ^ 1), power_station(port), 64, 3, gap);
      second = power_frame(power_station(port ^ 1), power_station(port), 64 + gap, 6, gap);
      first.gap = 40;
      second.gap = gap;
      rx_send(port, first);
      rx_send(port, second);
      while (rx_pending(port) != 0) @(posedge clk);
    end
    rx_line_rate(port, 1);
  end
  drain();
  foreach (ports[i]) begin
    int falls;
    falls = power_slice_falls[ports[i]] - falls_before[ports[i]];
    $display("[%0t] %s: ingress enable of port %0d fell %0d times", $time, test_name, ports[i],
             falls);
    if (falls == 0) fail($sformatf("ingress enable of port %0d never fell", ports[i]));
  end
endtask

// Table commands at every distance from the previous access
task automatic test_edge_table();
  logic [31:0] value;
  int falls_before = power_slice_falls[PGT_SLICE_LOOKUP];
  int regfile_before = power_slice_falls[PGT_SLICE_REGFILE];
  for (int distance = 0; distance < 24; distance++) begin
    bit [47:0] mac;
    int set;
    int way;
    mac = {8'h02, 8'h00, 8'h00, 8'h77, 8'h00, 8'(distance)};
    set = pgt_model_pkg::calls::set_index(12'd1, mac);
    way = distance % 4;

    // Write then find the entry with a growing pause before each command
    reg_write(PGT_REG_ATBL_DATA0, mac[31:0]);
    reg_write(PGT_REG_ATBL_DATA1, {4'd0, 12'd1, mac[47:32]});
    reg_write(PGT_REG_ATBL_DATA2, {21'd0, 1'b0, 1'b1, 1'b1, 8'h10});
    core_cycles(distance);
    reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_WRITE, 6'd0, 2'(way), 7'd0, 9'(set)});
    do reg_read(PGT_REG_ATBL_CMD, value); while (value[31]);
    reg_write(PGT_REG_ATBL_DATA2, 0);
    core_cycles(distance);
    reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_FIND, 24'd0});
    core_cycles(distance);
    do reg_read(PGT_REG_ATBL_CMD, value); while (value[31]);
    if (!value[30] || value[8:0] !== 9'(set) || value[17:16] !== 2'(way))
      fail($sformatf("find after %0d idle cycles returned 0x%08x, expected set %0d way %0d",
                     distance, value, set, way));
    core_cycles(distance);
    reg_check(PGT_REG_ATBL_DATA2, 32'h310, 32'h7FF, "entry found");
  end
  $display("[%0t] %s: lookup enable fell %0d times, register file enable %0d times", $time,
           test_name, power_slice_falls[PGT_SLICE_LOOKUP] - falls_before,
           power_slice_falls[PGT_SLICE_REGFILE] - regfile_before);
  if (power_slice_falls[PGT_SLICE_LOOKUP] == falls_before) fail("lookup enable never fell");
  if (power_slice_falls[PGT_SLICE_REGFILE] == regfile_before)
    fail("register file enable never fell");
endtask

// Counter reads at every distance from the increment
task automatic test_edge_counters();
  logic [31:0] value;
  int falls_before = power_slice_falls[PGT_SLICE_REGFILE];
  power_learn();
  for (int distance = 0; distance < 32; distance++) begin
    logic [31:0] previous;
    rx_send(2, power_frame(power_station(3), power_station(2), 60 + distance, -1, distance));
    while (rx_pending(2) != 0) @(posedge clk);
    reg_read(counter_address(2, PGT_CNT_RX_FRAMES), previous);

    // Read the counter from just before the commit to after it
    core_cycles(distance);
    reg_read(counter_address(2, PGT_CNT_RX_FRAMES), value);
    if (value < previous || value > pgt_model_pkg::counters[2][PGT_CNT_RX_FRAMES])
      fail($sformatf("RX_FRAMES of port 2 reads %0d after %0d, model %0d", value, previous,
                     pgt_model_pkg::counters[2][PGT_CNT_RX_FRAMES]));
  end
  drain();
  $display("[%0t] %s: register file enable fell %0d times", $time, test_name,
           power_slice_falls[PGT_SLICE_REGFILE] - falls_before);
  if (power_slice_falls[PGT_SLICE_REGFILE] == falls_before) fail("register file enable never fell");
endtask

// Hold edges of a list whose events fall at every phase of the core clock
task automatic test_edge_gate();
  int port = 2;
  longint start_ns;
  longint cycle_ns = 1003 + 1511 + 877;
  longint edges[$];
  longint stop_ns;
  int falls_before = power_slice_falls[PGT_SLICE_GATE];
  int missed = 0;
  logic hold_last;
  start_ns = u_tsu.now_ns() + 20_000;
  power_gate_list(port, '{8'hFF, 8'h7F, 8'hFF}, '{2, 1, 0}, '{1003, 1511, 877}, start_ns);
  power_gate_swapped(8'h1 << port, start_ns);

  // Watch hold at the client against the schedule
  stop_ns = u_tsu.now_ns() + 30_000;
  hold_last = ge_tx_hold[port-2];
  while (u_tsu.now_ns() < stop_ns) begin
    tx_edge(port);
    if (ge_tx_hold[port-2] !== hold_last) begin
      edges.push_back(power_ptp_ns());
      hold_last = ge_tx_hold[port-2];
    end
  end

  // Match every scheduled edge within two port cycles
  for (longint base = start_ns; base < stop_ns; base += cycle_ns) begin
    longint expected[2];
    expected[0] = base + 1003;
    expected[1] = base + cycle_ns;
    foreach (expected[e]) begin
      bit found;
      found = 0;
      if (expected[e] < stop_ns - 30_000 + 100 || expected[e] > stop_ns - 100) continue;
      foreach (edges[i]) if (edges[i] >= expected[e] - 16 && edges[i] <= expected[e] + 16) found = 1;
      if (!found) missed++;
      if (!found && missed <= 5)
        fail($sformatf("no hold edge within 16 ns of %0d", expected[e]));
    end
  end
  $display("[%0t] %s: %0d hold edges seen, %0d missed, gate enable fell %0d times", $time,
           test_name, edges.size(), missed, power_slice_falls[PGT_SLICE_GATE] - falls_before);
  if (power_slice_falls[PGT_SLICE_GATE] == falls_before) fail("gate scheduler enable never fell");
  reg_write(gate_address(port, PGT_REG_GATE_CTRL), 0);
endtask

// Short mixed traffic over both paths of every port
task automatic test_mixed();
  int pairs[8] = '{1, 0, 3, 2, 5, 4, 7, 6};
  power_learn();
  reg_write(PGT_REG_PORT_CFG + 4 * 0, 32'h0100_0001 | (32'hF3 << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 1, 32'h0100_0001 | (32'h0C << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 6, 32'h0100_0001 | (32'hF0 << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 7, 32'h0100_0001 | (32'h0F << 16));
  for (int port = 0; port < 8; port++) tx_preempt(port, port == 0 || port == 6);
  all_backpressure(30);
  for (int i = 0; i < 8; i++) begin
    for (int port = 0; port < 8; port++) begin
      int length;
      int pcp;
      length = port < PGT_XG_PORTS ? 60 + ((i * 181 + port * 37) % 1459) :
          60 + ((i * 47 + port * 13) % 140);
      pcp = (i + port) % 8;
      rx_send(port, power_frame(power_station(pairs[port]), power_station(port), length,
                                i % 3 == 2 ? -1 : pcp, i * 8 + port));
    end
  end
  drain();
  all_backpressure(0);
endtask

// Egress timestamp records against the time at both clients
task automatic power_ets_round(int port, int destination, int pcp, int length);
  logic [31:0] data[4];
  longint egress;
  longint ingress;
  int path;
  longint stamp;
  power_rx_first[port].delete();
  for (int p = 0; p < 2; p++) power_tx_first[destination][p].delete();
  rx_send(port, power_frame(power_station(destination), power_station(port), length, pcp, pcp));
  drain(200_000, 500);
  path = pgt_model_pkg::calls::path_of(destination, pcp);
  if (power_rx_first[port].size() != 1 || power_tx_first[destination][path].size() != 1) begin
    fail($sformatf("port %0d to %0d: first beats seen %0d at receive, %0d at transmit", port,
                   destination, power_rx_first[port].size(),
                   power_tx_first[destination][path].size()));
    return;
  end
  ingress = power_rx_first[port][0];
  egress = power_tx_first[destination][path][0];

  // Read the record and compare each field
  reg_check(PGT_REG_ETS + 16'(destination) * PGT_REG_ETS_STRIDE + PGT_REG_ETS_STATUS, 1, 1,
            "record waiting");
  for (int i = 0; i < 4; i++)
    reg_read(PGT_REG_ETS + 16'(destination) * PGT_REG_ETS_STRIDE + PGT_REG_ETS_DATA0 + 16'(4 * i),
             data[i]);
  stamp = longint'({data[2][15:0], data[1]}) * 64'd1_000_000_000 + longint'(data[0]);
  $display("[%0t] %s: port %0d to %0d class %0d: egress %0d ns from the time, ingress %0d ns",
           $time, test_name, port, destination, pcp, stamp - egress,
           longint'(data[3]) - ingress % 1_000_000_000);
  if (stamp - egress > 7 || egress - stamp > 7)
    fail($sformatf("port %0d egress stamp %0d, time at the first beat %0d", destination, stamp,
                   egress));
  if (longint'(data[3]) - ingress % 1_000_000_000 > 7 ||
      ingress % 1_000_000_000 - longint'(data[3]) > 7)
    fail($sformatf("port %0d ingress stamp %0d ns, time at the first beat %0d", port, data[3],
                   ingress % 1_000_000_000));
  if (data[2][18:16] !== 3'(pcp) || data[2][19] !== 1'(path))
    fail($sformatf("port %0d record class %0d path %0d, expected %0d and %0d", destination,
                   data[2][18:16], data[2][19], pcp, path));
  reg_check(PGT_REG_ETS + 16'(destination) * PGT_REG_ETS_STRIDE + PGT_REG_ETS_STATUS, 0, 1,
            "no record left");
endtask

task automatic test_ets();
  power_learn();
  power_ets_clear();
  reg_write(PGT_REG_PORT_CFG + 4 * 1, 32'h0100_0001 | (32'hF0 << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 3, 32'h0100_0001 | (32'hF0 << 16));
  for (int step = 0; step < 2; step++) begin
    for (int pcp = 1; pcp < 8; pcp += 2) begin
      power_ets_round(0, 1, pcp, 200 + 8 * pcp);
      power_ets_round(2, 3, pcp, 64 + pcp);
      power_ets_round(1, 0, pcp, 1000);
    end

    // Step the time forward by a second and a little
    if (step == 0) begin
      $display("[%0t] %s: time step", $time, test_name);
      u_tsu.step_by(64'd1_000_123_457);
      wait_ns(1000);
    end
  end
endtask

// Ingress stamps of frames that start just after the follower bound of a time step
task automatic test_ets_step();
  int ports[2] = '{0, 2};
  power_learn();
  power_ets_clear();
  for (int round = 0; round < 8; round++) begin
    foreach (ports[i]) begin
      int port;
      int destination;
      real period;
      logic [31:0] value;
      longint expected;
      port = ports[i];
      destination = port + 1;
      period = port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD;
      power_rx_first[port].delete();

      // Step, then put the first beat 6 to 7 port cycles and 4 core cycles after the strobe
      wait_ns(200 + 61 * round);
      u_tsu.step_by(64'd1_000_000_000 + 64'(round * 37 + i * 11));
      #(5 * period + 4 * CORE_PERIOD);
      rx_send(port, power_frame(power_station(destination), power_station(port), 64, -1, round));
      drain(100_000, 500);
      if (power_rx_first[port].size() != 1) begin
        fail($sformatf("port %0d: %0d first beats seen after step %0d", port,
                       power_rx_first[port].size(), round));
        continue;
      end
      expected = power_rx_first[port][0] % 1_000_000_000;

      // Read the record and drop it
      reg_read(PGT_REG_ETS + 16'(destination) * PGT_REG_ETS_STRIDE + PGT_REG_ETS_DATA3, value);
      $display("[%0t] %s: step %0d, port %0d ingress stamp %0d ns from the time", $time, test_name,
               round, port, longint'(value) - expected);
      if (longint'(value) - expected > 7 || expected - longint'(value) > 7)
        fail($sformatf("port %0d ingress stamp %0d ns after step %0d, time at the first beat %0d",
                       port, value, round, expected));
    end
  end
endtask

// Timestamp records with the nanoseconds above 2^29 and across a second boundary
task automatic test_ets_wrap();
  power_learn();
  power_ets_clear();
  reg_write(PGT_REG_PORT_CFG + 4 * 1, 32'h0100_0001 | (32'hF0 << 16));
  reg_write(PGT_REG_PORT_CFG + 4 * 3, 32'h0100_0001 | (32'hF0 << 16));

  // Step to just above 2^29 ns
  $display("[%0t] %s: time step to 2.536900000 s", $time, test_name);
  u_tsu.step_to(2, 536_900_000);
  wait_ns(1000);
  power_ets_round(0, 1, 3, 200);
  power_ets_round(2, 3, 5, 64);
  power_ets_round(1, 0, 7, 1000);

  // Step to 10 us before the boundary, so that the long 1G frame crosses it
  $display("[%0t] %s: time step to 2.999990000 s", $time, test_name);
  u_tsu.step_to(2, 999_990_000);
  wait_ns(1000);
  for (int round = 0; round < 3; round++) begin
    power_ets_round(0, 1, 1 + 2 * round, 200 + 8 * round);
    power_ets_round(2, 3, 1 + 2 * round, 1000);
    power_ets_round(1, 0, 7 - 2 * round, 64 + round);
    $display("[%0t] %s: round %0d done at %0d ns", $time, test_name, round, power_ptp_ns());
  end
endtask

// Poll a command register until its busy bit falls
task automatic power_command_wait(logic [15:0] address, string what);
  logic [31:0] value;
  for (int i = 0; i < 1000; i++) begin
    reg_read(address, value);
    if (!value[31]) return;
  end
  fail($sformatf("%s stays busy", what));
endtask

// Reset the core alone and return just after the release
task automatic power_core_reset();
  #(0.3);
  core_rst_n = 0;
  pgt_model_pkg::calls::core_reset(strap);
  core_cycles(10);
  @(posedge clk);
  core_rst_n <= 1;
  @(posedge clk);
endtask

task automatic test_cmd_reset();
  logic [31:0] value;

  // Start a FRER read as the first access
  $display("[%0t] %s: FRER read right after a core reset", $time, test_name);
  power_core_reset();
  u_apb.write(PGT_REG_FRER_CMD, {6'd0, 2'd1, 4'd0, 4'd2, 8'd0, 8'd9});
  power_command_wait(PGT_REG_FRER_CMD, "FRER read after reset");
  reg_check(PGT_REG_FRER_STATE, {16'hFFFF, pgt_model_pkg::frer[9].generated}, 32'hFFFF_FFFF,
            "FRER_STATE of handle 9 after reset");
  reg_check(PGT_REG_FRER_COUNT, 0, 32'hFFFF_FFFF, "FRER counter 2 of handle 9 after reset");
  check_frer(9);

  // Read every command register first, then start a FRER write
  $display("[%0t] %s: command registers right after a core reset", $time, test_name);
  power_core_reset();
  reg_check(PGT_REG_FRER_CMD, 0, 32'hFFFF_FFFF, "FRER_CMD after reset");
  reg_check(PGT_REG_STBL_CMD, 0, 32'hFFFF_FFFF, "STBL_CMD after reset");
  reg_check(PGT_REG_ATBL_CMD, 0, 32'hFFFF_FFFF, "ATBL_CMD after reset");
  reg_write(PGT_REG_FRER_CFG, 32'h0005_0302);
  u_apb.write(PGT_REG_FRER_CMD, {6'd0, 2'd2, 16'd0, 8'd33});

  // A second write while the first command is busy must fail
  reg_read(PGT_REG_FRER_CMD, value);
  if (value[31]) u_apb.write(PGT_REG_FRER_CMD, {6'd0, 2'd1, 16'd0, 8'd33}, 1);
  power_command_wait(PGT_REG_FRER_CMD, "FRER write after reset");
  reg_write(PGT_REG_FRER_CFG, 0);
  u_apb.write(PGT_REG_FRER_CMD, {6'd0, 2'd1, 16'd0, 8'd33});
  power_command_wait(PGT_REG_FRER_CMD, "FRER read back");
  reg_check(PGT_REG_FRER_CFG, 32'h0005_0302, 32'hFFFF_FFFF, "FRER_CFG of handle 33 read back");

  // Start a stream table read, then an address table read, as the first accesses
  $display("[%0t] %s: table reads right after a core reset", $time, test_name);
  power_core_reset();
  u_apb.write(PGT_REG_STBL_CMD, {6'd0, PGT_TBL_OP_READ, 16'd0, 8'd5});
  power_command_wait(PGT_REG_STBL_CMD, "stream table read after reset");
  for (int i = 0; i < 3; i++)
    reg_check(PGT_REG_STBL_DATA0 + 16'(4 * i), 0, 32'hFFFF_FFFF, "stream entry 5 after reset");
  power_core_reset();
  u_apb.write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_READ, 6'd0, 2'd1, 7'd0, 9'd17});
  power_command_wait(PGT_REG_ATBL_CMD, "address table read after reset");
  reg_check(PGT_REG_ATBL_DATA2, 0, 32'h0000_0100, "address entry valid bit after reset");
  reg_check(PGT_REG_FRER_CMD, 0, 32'h8000_0000, "FRER_CMD idle after reset");
endtask

// Gate register index and read-back
task automatic test_gate_regs();
  for (int port = 0; port < 8; port += 3) begin
    reg_write(gate_address(port, PGT_REG_GATE_INDEX), 61);
    for (int i = 0; i < 4; i++) begin
      reg_write(gate_address(port, PGT_REG_GATE_ENTRY), {22'd0, 2'(i % 3), 8'(8'hA5 + i)});
      reg_write(gate_address(port, PGT_REG_GATE_INTERVAL), 32'(1000 + 17 * i));
      reg_check(gate_address(port, PGT_REG_GATE_INDEX), (62 + i) % 64, 32'h3F,
                "INDEX after an INTERVAL write");
      reg_check(gate_address(port, PGT_REG_GATE_ENTRY), {22'd0, 2'(i % 3), 8'(8'hA5 + i)},
                32'h3FF, "ENTRY read-back");
      reg_check(gate_address(port, PGT_REG_GATE_INTERVAL), 32'(1000 + 17 * i), 32'hFFFF_FFFF,
                "INTERVAL read-back");
    end
  end
endtask

// A list swap and express frames against a close
task automatic test_gate_quick();
  int port = 3;
  longint start_ns;
  longint close_ns;
  power_learn(8'h0C);

  // Class 7 open for 20 us, then closed for 4 us. The base time leaves the commit lead of
  // 8 us after the commit write, which follows the list writes.
  start_ns = u_tsu.now_ns() + 12_000;
  power_gate_list(port, '{8'hFF, 8'h7F}, '{0, 0}, '{20_000, 4_000}, start_ns);
  power_gate_swapped(8'h1 << port, start_ns);
  reg_check(gate_address(port, PGT_REG_GATE_STATUS), 0, 32'h3F, "entry after the swap");

  // An express frame in the open window goes out at once
  power_tx_first[port][0].delete();
  rx_send(2, power_frame(power_station(port), power_station(2), 200, 7, 1));
  drain(50_000, 500);
  close_ns = start_ns + 20_000;
  while (close_ns < u_tsu.now_ns()) close_ns += 24_000;
  if (power_tx_first[port][0].size() != 1) fail("class 7 frame not sent in its open window");

  // A frame queued while class 7 is closed waits for the next cycle
  while (u_tsu.now_ns() < close_ns + 500) wait_ns(100);
  reg_check(gate_address(port, PGT_REG_GATE_STATUS), 1, 32'h3F, "entry in the closed window");
  power_tx_first[port][0].delete();
  rx_send(2, power_frame(power_station(port), power_station(2), 200, 7, 2));
  drain(50_000, 500);
  if (power_tx_first[port][0].size() != 1) fail("class 7 frame not sent after its close");
  else if (power_tx_first[port][0][0] < close_ns + 4_000 - 16)
    fail($sformatf("class 7 frame started %0d ns before its gate opened",
                   close_ns + 4_000 - power_tx_first[port][0][0]));
  reg_write(gate_address(port, PGT_REG_GATE_CTRL), 0);
endtask

initial begin
  wait (test_started);
  if (test_name == "idle") begin
    test_found = 1;
    test_idle();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "idle_phases") begin
    test_found = 1;
    test_idle_phases();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "idle_sweep") begin
    test_found = 1;
    test_idle_sweep();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "bank_sleep") begin
    test_found = 1;
    test_bank_sleep();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "bank_wake_burst") begin
    test_found = 1;
    test_bank_wake_burst();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rx_overflow") begin
    test_found = 1;
    test_rx_overflow();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "edge_traffic") begin
    test_found = 1;
    test_edge_traffic();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "edge_table") begin
    test_found = 1;
    test_edge_table();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "edge_counters") begin
    test_found = 1;
    test_edge_counters();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "edge_gate") begin
    test_found = 1;
    test_edge_gate();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "mixed") begin
    test_found = 1;
    test_mixed();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "ets") begin
    test_found = 1;
    test_ets();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "ets_step") begin
    test_found = 1;
    test_ets_step();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "ets_wrap") begin
    test_found = 1;
    test_ets_wrap();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "cmd_reset") begin
    test_found = 1;
    test_cmd_reset();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "gate_regs") begin
    test_found = 1;
    test_gate_regs();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "gate_quick") begin
    test_found = 1;
    test_gate_quick();
    test_finished = 1;
  end
end

// Register accesses that find the register file asleep
int power_apb_asleep = 0;
bit power_apb_watch = 0;

always @(posedge clk) begin
  if (power_apb_watch && core_rst_n && psel && penable && slice_clk_en[PGT_SLICE_REGFILE] !== 1'b1)
    power_apb_asleep++;
end

task automatic test_apb_wake();
  int gaps[4] = '{40, 200, 1000, 3000};
  int found_asleep = 0;
  logic [31:0] value;
  power_apb_watch = 1;
  for (int round = 0; round < 8; round++) begin
    logic [31:0] period = 32'h0000_0100 + 32'(round);

    // Let the enable fall, then write
    core_cycles(gaps[round % 4]);
    if (slice_clk_en[PGT_SLICE_REGFILE] === 1'b0) found_asleep++;
    reg_write(PGT_REG_AGE_PERIOD, period);

    // Let it fall again, then read back
    core_cycles(gaps[(round + 1) % 4]);
    if (slice_clk_en[PGT_SLICE_REGFILE] === 1'b0) found_asleep++;
    reg_read(PGT_REG_AGE_PERIOD, value);
    if (value !== period) fail($sformatf("AGE_PERIOD reads 0x%08x after writing 0x%08x", value, period));
    $display("[%0t] %s: round %0d, register file asleep before %0d of %0d accesses", $time, test_name,
             round, found_asleep, 2 * (round + 1));
  end
  power_apb_watch = 0;
  if (found_asleep == 0) fail("the register file enable never fell between accesses");
  if (power_apb_asleep != 0)
    fail($sformatf("register file enable low in %0d APB access cycles", power_apb_asleep));
endtask

initial begin
  wait (test_started);
  if (test_name == "apb_wake") begin
    test_found = 1;
    test_apb_wake();
    test_finished = 1;
  end
end

// Setup phases that find the register file asleep
int power_apb_setup_asleep = 0;

always @(posedge clk) begin
  if (power_apb_watch && core_rst_n && psel && !penable &&
      slice_clk_en[PGT_SLICE_REGFILE] !== 1'b1)
    power_apb_setup_asleep++;
end

// Let the register file enable fall with nothing pending, then check that it did
task automatic power_regfile_idle(int cycles, string what);
  core_cycles(cycles);
  if (slice_clk_en[PGT_SLICE_REGFILE] !== 1'b0)
    fail($sformatf("register file enable still high %0d cycles after %s", cycles, what));
endtask

// Register file work that outlasts the access, and the enable ahead of every access
task automatic test_apb_work_after_access();
  int gaps[5] = '{2, 7, 30, 200, 1000};
  logic [31:0] value;
  int set = pgt_model_pkg::calls::set_index(12'd9, 48'h0200_0000_5A5A);
  logic [31:0] stream_write_command = stream_command_word(
      PGT_TBL_OP_WRITE, pgt_model_pkg::calls::stream_set_a(12'd40, 48'h0180_C200_4000), 3);

  // Nothing pending: no traffic has run, so no timestamp record waits
  reg_check(PGT_REG_IRQ_STATUS, 32'h0, 32'hFF, "no timestamp record waiting");
  power_regfile_idle(300, "the last access");
  power_apb_watch = 1;

  // Writes and reads of a plain register after idle gaps of every length
  foreach (gaps[i]) begin
    logic [31:0] threshold = 32'(100 + 7 * i);
    core_cycles(gaps[i]);
    reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (8 * i + 3)), threshold);
    core_cycles(gaps[(i + 2) % 5]);
    reg_check(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (8 * i + 3)), threshold, 32'hFFFF_FFFF,
              "threshold after an idle gap");
  end
  $display("[%0t] %s: plain accesses done, %0d setup and %0d access cycles found the enable low",
           $time, test_name, power_apb_setup_asleep, power_apb_asleep);

  // FRER commands whose results arrive after the access, read only after the enable has fallen
  $display("[%0t] %s: FRER commands left to finish without accesses", $time, test_name);
  reg_write(PGT_REG_FRER_CFG, 32'h0007_0A02);
  reg_write(PGT_REG_FRER_CMD, {6'd0, 2'd2, 16'd0, 8'd40});
  power_regfile_idle(1000, "a FRER configuration write");
  reg_write(PGT_REG_FRER_CMD, {6'd0, 2'd3, 16'd0, 8'd40});
  power_regfile_idle(1000, "a FRER reset command");
  reg_write(PGT_REG_FRER_CFG, 32'h0);
  reg_write(PGT_REG_FRER_CMD, {6'd0, 2'd1, 4'd0, 4'd7, 8'd0, 8'd40});
  power_regfile_idle(1000, "a FRER read command");
  reg_check(PGT_REG_FRER_CMD, {6'd0, 2'd1, 4'd0, 4'd7, 8'd0, 8'd40}, 32'h830F_00FF,
            "FRER_CMD after its read completed alone");
  reg_check(PGT_REG_FRER_CFG, 32'h0007_0A02, 32'hFFFF_FFFF, "FRER_CFG loaded by the read");
  reg_check(PGT_REG_FRER_STATE, 32'hFFFF_0000, 32'hFFFF_FFFF, "FRER_STATE loaded by the read");
  reg_check(PGT_REG_FRER_COUNT, 32'd1, 32'hFFFF_FFFF, "RESETS loaded by the read");

  // Address table write and find, each left to finish alone
  $display("[%0t] %s: table commands left to finish without accesses", $time, test_name);
  reg_write(PGT_REG_ATBL_DATA0, 32'h0000_5A5A);
  reg_write(PGT_REG_ATBL_DATA1, {4'd0, 12'd9, 16'h0200});
  reg_write(PGT_REG_ATBL_DATA2, 32'h0000_0340);
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_WRITE, 6'd0, 2'd3, 7'd0, 9'(set)});
  power_regfile_idle(1000, "an address table write");
  reg_write(PGT_REG_ATBL_DATA2, 32'h0);
  reg_write(PGT_REG_ATBL_CMD, {6'd0, PGT_TBL_OP_FIND, 24'd0});
  power_regfile_idle(1000, "an address table find");
  reg_check(PGT_REG_ATBL_CMD, {2'b01, 4'd0, PGT_TBL_OP_FIND, 6'd0, 2'd3, 7'd0, 9'(set)},
            32'hC303_01FF, "ATBL_CMD after a find completed alone");
  reg_check(PGT_REG_ATBL_DATA2, 32'h0000_0340, 32'hFFFF_FFFF, "ATBL_DATA2 loaded by the find");

  // Stream table write and read, each left to finish alone
  reg_write(PGT_REG_STBL_DATA0, 32'hC200_4000);
  reg_write(PGT_REG_STBL_DATA1, {1'b1, 3'd0, 12'd40, 16'h0180});
  reg_write(PGT_REG_STBL_DATA2, {16'd0, 8'd12, 8'h30});
  reg_write(PGT_REG_STBL_CMD, stream_write_command);
  power_regfile_idle(1000, "a stream table write");
  for (int i = 0; i < 3; i++) reg_write(PGT_REG_STBL_DATA0 + 16'(4 * i), 32'h0);
  reg_write(PGT_REG_STBL_CMD, {stream_write_command[31:26], PGT_TBL_OP_READ,
                               stream_write_command[23:0]});
  power_regfile_idle(1000, "a stream table read");
  reg_check(PGT_REG_STBL_DATA1, {1'b1, 3'd0, 12'd40, 16'h0180}, 32'hFFFF_FFFF,
            "STBL_DATA1 loaded by the read");
  reg_check(PGT_REG_STBL_DATA2, {16'd0, 8'd12, 8'h30}, 32'hFFFF_FFFF,
            "STBL_DATA2 loaded by the read");

  // Remove the stream entry again
  for (int i = 0; i < 3; i++) reg_write(PGT_REG_STBL_DATA0 + 16'(4 * i), 32'h0);
  reg_write(PGT_REG_STBL_CMD, stream_write_command);
  power_command_wait(PGT_REG_STBL_CMD, "stream table clear");
  power_apb_watch = 0;
  $display("[%0t] %s: %0d setup and %0d access cycles found the register file enable low", $time,
           test_name, power_apb_setup_asleep, power_apb_asleep);
  if (power_apb_setup_asleep != 0)
    fail($sformatf("register file enable low in %0d APB setup cycles, one cycle before the access",
                   power_apb_setup_asleep));
  if (power_apb_asleep != 0)
    fail($sformatf("register file enable low in %0d APB access cycles", power_apb_asleep));
endtask

// Hold and LPI edges at one client, in PTP time at the port clock edge
longint power_hold_edges[8][$];
longint power_lpi_edges[8][$];
longint power_gate_enable_high[$];
bit power_gate_watch = 0;

for (genvar port = 0; port < 8; port++) begin : g_power_edges
  wire hold_now;
  wire lpi_now;
  logic hold_last = 0;
  logic lpi_last = 0;
  if (port < PGT_XG_PORTS) begin : g_xg_port
    assign hold_now = xg_tx_hold[port];
    assign lpi_now = xg_tx_lpi_req[port];
  end else begin : g_ge_port
    assign hold_now = ge_tx_hold[port-PGT_XG_PORTS];
    assign lpi_now = ge_tx_lpi_req[port-PGT_XG_PORTS];
  end
  always @(posedge tx_clk[port]) begin
    if (power_gate_watch && hold_now !== hold_last) power_hold_edges[port].push_back(power_ptp_ns());
    if (power_gate_watch && lpi_now !== lpi_last) power_lpi_edges[port].push_back(power_ptp_ns());
    hold_last <= hold_now;
    lpi_last <= lpi_now;
  end
end

always @(posedge clk)
  if (power_gate_watch && slice_clk_en[PGT_SLICE_GATE] === 1'b1)
    power_gate_enable_high.push_back(power_ptp_ns());

// Edges seen against the schedule, each within the edge tolerance and a reference cycle
task automatic power_edges_check(string what, longint seen[$], longint due[$], real period);
  real tolerance = 2 * period + CORE_PERIOD;
  if (seen.size() != due.size()) begin
    fail($sformatf("%s: %0d edges at the client, %0d in the schedule", what, seen.size(),
                   due.size()));
    foreach (seen[i]) $display("[%0t] %s: %s edge %0d at %0d", $time, test_name, what, i, seen[i]);
    return;
  end
  foreach (due[i]) begin
    longint error = seen[i] - due[i];
    $display("[%0t] %s: %s edge %0d at %0d ns from the schedule", $time, test_name, what, i, error);
    if (real'(error) > tolerance || real'(-error) > tolerance)
      fail($sformatf("%s edge %0d is %0d ns from the schedule, tolerance %0.1f ns", what, i, error,
                     tolerance));
  end
endtask

// Gate events of a list committed in the first accesses after a core reset
task automatic test_first_event_after_reset();
  int port = 5;
  longint base;
  longint cycle = 26_000;
  longint due_hold[$];
  longint due_lpi[$];
  longint events[$];
  logic [31:0] value;
  logic [31:0] bank_before;

  // Reset the core alone, then enable two ports and commit the list at once
  $display("[%0t] %s: core reset, then a list committed in the first accesses", $time, test_name);
  power_core_reset();
  reg_write(PGT_REG_PORT_ENABLE, 32'h30);
  base = u_tsu.now_ns() + 12_000;
  power_gate_watch = 1;
  power_gate_list(port, '{8'h00, 8'hFF, 8'h80, 8'hFF}, '{0, 0, 1, 2},
                  '{13_000, 5_000, 4_000, 4_000}, base, 1000, 2000);
  reg_read(gate_address(port, PGT_REG_GATE_STATUS), bank_before);

  // A class 7 frame waits through the silent entry, a class 0 frame through the held one
  while (u_tsu.now_ns() < base + 2000) @(posedge clk);
  offer_times[port].delete();
  rx_send(4, power_frame(power_station(port), power_station(4), 64, 7, 8'h51));
  while (u_tsu.now_ns() < base + 19_000) @(posedge clk);
  rx_send(4, power_frame(power_station(port), power_station(4), 64, 0, 8'h52));
  while (u_tsu.now_ns() < base + cycle + 3000) @(posedge clk);
  power_gate_watch = 0;

  // Silent hold and LPI from the swap, programmed hold around the held entry
  due_hold = '{base, base + 13_000, base + 17_000, base + 22_000, base + cycle};
  due_lpi = '{base, base + 11_000, base + cycle};
  power_edges_check("hold", power_hold_edges[port], due_hold, GE_PERIOD);
  power_edges_check("lpi_req", power_lpi_edges[port], due_lpi, GE_PERIOD);

  // The scheduler slice runs ahead of every event
  events = '{base, base + 11_000, base + 13_000, base + 17_000, base + 22_000};
  foreach (events[i]) begin
    bit seen = 0;
    foreach (power_gate_enable_high[k])
      if (power_gate_enable_high[k] >= events[i] - 1000 && power_gate_enable_high[k] <= events[i])
        seen = 1;
    if (!seen)
      fail($sformatf("gate scheduler enable low through the microsecond before event %0d", i));
  end

  // Frames at their openings
  if (offer_times[port].size() != 2)
    fail($sformatf("port %0d offered %0d express frames, 2 expected", port,
                   offer_times[port].size()));
  else begin
    longint opened[2] = '{base + 13_000, base + 22_000};
    for (int i = 0; i < 2; i++) begin
      real at = offer_times[port][i] + real'(u_tsu.now_ns()) - $realtime;
      $display("[%0t] %s: frame %0d offered %0.1f ns from its opening", $time, test_name, i,
               at - real'(opened[i]));
      if (at - real'(opened[i]) > 2 * GE_PERIOD + CORE_PERIOD ||
          real'(opened[i]) - at > 2 * GE_PERIOD + CORE_PERIOD)
        fail($sformatf("frame %0d offered %0.1f ns from its opening", i, at - real'(opened[i])));
    end
  end

  // Swap status
  reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
  if (value[8] === bank_before[8]) fail("operating bank did not flip at the swap");
  reg_check(gate_address(port, PGT_REG_GATE_CTRL), 32'h1, 32'hF, "gate CTRL after the swap");
  reg_check(PGT_REG_IRQ_STATUS, 32'h400, 32'h400, "list swapped interrupt");
  reg_write(gate_address(port, PGT_REG_GATE_CTRL), 0);
  drain(50_000, 500);
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(1000);
endtask

initial begin
  wait (test_started);
  if (test_name == "apb_work_after_access") begin
    test_found = 1;
    test_apb_work_after_access();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "first_event_after_reset") begin
    test_found = 1;
    test_first_event_after_reset();
    test_finished = 1;
  end
end

// Duty of every slice enable over a window with no APB traffic
task automatic power_duty_check(longint window_ns, string what);
  longint high_before[PGT_SLICES];
  longint cycles_before;
  high_before = power_slice_high;
  cycles_before = power_slice_cycles;
  $display("[%0t] %s: measuring the slice enables over %0d ns, %s", $time, test_name, window_ns,
           what);
  power_slice_count = 1;
  wait_ns(window_ns);
  power_slice_count = 0;
  for (int i = 0; i < PGT_SLICES; i++) begin
    longint high = power_slice_high[i] - high_before[i];
    longint total = power_slice_cycles - cycles_before;
    if (high * 100 >= total * 5 || i == PGT_SLICE_REGFILE || i == PGT_SLICE_BUFFER)
      $display("[%0t] %s: slice %0d enabled in %0d of %0d cycles, %s", $time, test_name, i, high,
               total, what);
    if (high * 100 >= total * 5)
      fail($sformatf("slice %0d enabled in %0d of %0d cycles %s, limit below 5%%", i, high, total,
                     what));
  end
endtask

// Number of banks awake, all from an earlier awake set, with the status bits against the pin
task automatic power_bank_count(int expected, logic [7:0] allowed, string what);
  logic [31:0] value;
  logic [7:0] awake;
  reg_read(PGT_REG_BANK_STATUS, value);
  awake = ~value[7:0];
  $display("[%0t] %s: %s, BANK_STATUS 0x%08x, bank_sleep %08b, %0d banks awake, expected %0d of %08b",
           $time, test_name, what, value, bank_sleep, $countones(awake), expected, allowed);
  if (value[7:0] !== bank_sleep || value[15:8] !== ~bank_sleep || value[31:16] !== 0)
    fail($sformatf("%s: BANK_STATUS 0x%08x with bank_sleep %08b", what, value, bank_sleep));
  if ($countones(awake) != expected)
    fail($sformatf("%s: %0d banks awake, expected %0d", what, $countones(awake), expected));
  if ((awake & ~allowed) != 8'h00)
    fail($sformatf("%s: banks %08b awake, not all among %08b", what, awake, allowed));
endtask

// Spread the reserve cells over the banks, drain, then disable every port
task automatic test_disabled_ports_sleep();
  logic [31:0] value;
  logic [7:0] awake;
  int sent = 0;
  power_learn();
  power_settle_reserve();
  wait_ns(2000);
  power_bank_check(8'h03, "idle at the reset marks");

  // Move the allocation on by about a bank before each port takes its next reserve cell
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (1 * 8 + 0)), 32'd2047);
  reg_write(PGT_REG_QUEUE_THRESHOLD + 16'(4 * (1 * 8 + 5)), 32'd2047);
  tx_stall(1, 1);
  for (int port = 2; port < 8; port++) begin
    for (int i = 0; i < 10; i++)
      rx_send(0, power_frame(power_station(1), power_station(0), 1518, -1, sent++));
    power_quiet(500);
    rx_send(port, power_frame(power_station(1), power_station(port), 64, 5, sent++));
    power_quiet(500);
  end
  $display("[%0t] %s: %0d cells in use with port 1 stalled", $time, test_name, power_used_cells());
  power_free_check("port 1 stalled");
  tx_stall(1, 0);
  drain();
  wait_ns(3000);
  power_free_check("after the drain");
  power_bank_consistent("after the drain, every port enabled");
  reg_read(PGT_REG_BANK_STATUS, value);
  awake = ~value[7:0];

  // Disable every port. The ports give their reserve cells back in an order the model does not
  // follow, and a bank that empties early can sleep while a later one still holds a cell, so
  // only the number of banks left awake is fixed, two at the reset marks or all that were awake
  // if fewer, from those awake before.
  $display("[%0t] %s: every port disabled with banks %08b awake", $time, test_name, awake);
  reg_write(PGT_REG_PORT_ENABLE, 32'h00);
  wait_ns(3000);
  power_free_check("every port disabled");
  power_bank_count($countones(awake) < 2 ? $countones(awake) : 2, awake,
                   "every port disabled, reset marks");

  // Drop both marks, so that no bank stays awake for free cells and every empty bank sleeps
  reg_write(PGT_REG_BANK_MARKS, 32'h0000_0000);
  wait_ns(3000);
  power_bank_check(8'h00, "every port disabled, both marks zero");
  power_ets_clear();
  power_duty_check(300_000, "every port disabled");

  // Restore the marks, which wakes bank 0 for the reserve cells
  reg_write(PGT_REG_BANK_MARKS, 32'h00C0_0040);
  wait_ns(2000);
  power_bank_check(8'h01, "every port disabled, reset marks restored");

  // Enabled again and idle, the ports take their reserve cells back
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  wait_ns(3000);
  power_free_check("every port enabled again");
  power_bank_consistent("every port enabled again");
  power_duty_check(300_000, "every port enabled and idle");

  // Traffic runs as before
  power_learn();
endtask

initial begin
  wait (test_started);
  if (test_name == "disabled_ports_sleep") begin
    test_found = 1;
    test_disabled_ports_sleep();
    test_finished = 1;
  end
end

// Pause a preemptable frame at the MAC across a disable of its 1G port
task automatic test_paused_frame_resume();
  int port = 4;
  int client = port - PGT_XG_PORTS;
  int aborted_before;
  int edges = 0;
  int falls_before;
  bit error_taken = 0;

  // Put every class of the port on the preemptable path
  power_learn();
  reg_write(PGT_REG_PORT_CFG + 16'(4 * port), 32'h0100_0001 | (32'hFF << 16));
  pgt_model_pkg::aborts_allowed[port] = 1;
  aborted_before = pgt_model_pkg::aborted_seen;
  falls_before = power_falls_open[port];

  // Start a long frame, then pause it at the MAC. The frame is cut, so it is optional in the model.
  rx_send(2, power_frame(power_station(port), power_station(2), 1500, 3, 8'h5A));
  while (rx_pending(2) != 0) @(posedge clk);
  for (int c = 0; c < 8; c++)
    foreach (pgt_model_pkg::expected[port][c][i]) pgt_model_pkg::expected[port][c][i].optional = 1;
  do tx_edge(port); while (!(ge_tx_p_valid[client] && ge_tx_p_ready[client]));
  repeat (200) tx_edge(port);
  tx_stall(port, 1);
  repeat (3) tx_edge(port);
  $display("[%0t] %s: port %0d disabled with its preemptable frame paused", $time, test_name,
           port);
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF & ~(32'd1 << port));
  pgt_model_pkg::calls::abort_port(port);

  // The port clocks keep running while the MAC holds the client
  wait_ns(2000);
  if (port_clk_en[port] !== 1'b1)
    fail($sformatf("port_clk_en[%0d] low while the preemptable frame is paused", port));
  if (ge_tx_p_valid[client] !== 1'b1)
    fail($sformatf("port %0d: preemptable valid low while its frame is paused", port));

  // Resume the client and wait for the error beat
  tx_stall(port, 0);
  while (!error_taken && edges < 100) begin
    tx_edge(port);
    edges++;
    error_taken = ge_tx_p_valid[client] && ge_tx_p_ready[client] && ge_tx_p_last[client] &&
        ge_tx_p_error[client];
  end
  if (!error_taken) fail($sformatf("port %0d: no error beat within 100 cycles of the resume", port));
  wait_ns(2000);
  $display("[%0t] %s: error beat %0d port cycles after the resume, port_clk_en[%0d] = %b",
           $time, test_name, edges, port, port_clk_en[port]);
  if (port_clk_en[port] !== 1'b0)
    fail($sformatf("port_clk_en[%0d] still high 2 us after the frame ended", port));
  if (power_falls_open[port] != falls_before)
    fail($sformatf("port_clk_en[%0d] fell with a transmit frame open", port));
  if (pgt_model_pkg::aborted_seen - aborted_before != 1)
    fail($sformatf("port %0d: %0d frames ended with the error flag, 1 expected", port,
                   pgt_model_pkg::aborted_seen - aborted_before));

  // Enable the port again and check that traffic runs
  reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
  reg_write(PGT_REG_PORT_CFG + 16'(4 * port), 32'h0100_0001);
  pgt_model_pkg::aborts_allowed[port] = 0;
  wait_ns(2000);
  rx_send(2, power_frame(power_station(port), power_station(2), 300, 3, 8'h5B));
  drain();
endtask

initial begin
  wait (test_started);
  if (test_name == "paused_frame_resume") begin
    test_found = 1;
    test_paused_frame_resume();
    test_finished = 1;
  end
end

// Timestamp register address of a port
function automatic logic [15:0] ets_address(int port, logic [15:0] offset);
  return PGT_REG_ETS + 16'(port) * PGT_REG_ETS_STRIDE + offset;
endfunction

// Read the oldest record of a port and compare it with the first beats seen at the clients
task automatic power_ets_expect(int port, int source, int klass, int index, string what);
  logic [31:0] data[4];
  longint stamp;
  longint egress;
  longint ingress;
  int path = pgt_model_pkg::calls::path_of(port, klass);
  if (power_tx_first[port][path].size() <= index || power_rx_first[source].size() <= index) begin
    fail($sformatf("%s: port %0d record %0d has no first beat at the clients", what, port, index));
    return;
  end
  egress = power_tx_first[port][path][index];
  ingress = power_rx_first[source][index] % 1_000_000_000;
  reg_check(ets_address(port, PGT_REG_ETS_STATUS), 1, 1, $sformatf("%s: record waiting", what));
  for (int i = 0; i < 4; i++)
    reg_read(ets_address(port, PGT_REG_ETS_DATA0 + 16'(4 * i)), data[i]);
  stamp = longint'({data[2][15:0], data[1]}) * 64'd1_000_000_000 + longint'(data[0]);
  $display("[%0t] %s: %s, port %0d record %0d: egress %0d ns from the time, ingress %0d ns",
           $time, test_name, what, port, index, stamp - egress, longint'(data[3]) - ingress);
  if (stamp - egress > 7 || egress - stamp > 7)
    fail($sformatf("%s: port %0d egress stamp %0d, time at the first beat %0d", what, port,
                   stamp, egress));
  if (longint'(data[3]) - ingress > 7 || ingress - longint'(data[3]) > 7)
    fail($sformatf("%s: port %0d ingress stamp %0d ns, time at the first beat %0d", what, port,
                   data[3], ingress));
  if (data[2][18:16] !== 3'(klass) || data[2][19] !== 1'(path))
    fail($sformatf("%s: port %0d record class %0d path %0d, expected %0d and %0d", what, port,
                   data[2][18:16], data[2][19], klass, path));
endtask

// Record state after reset, then the first record of each port
task automatic test_ets_after_reset();
  int klass = 3;

  // Check that no record waits after the reset
  $display("[%0t] %s: record state after the reset", $time, test_name);
  for (int port = 0; port < 8; port++) begin
    reg_check(ets_address(port, PGT_REG_ETS_STATUS), 0, 1, "no record after reset");
    reg_check(ets_address(port, PGT_REG_ETS_DATA3), 0, 32'hFFFF_FFFF, "DATA3 with no record");
  end
  reg_check(PGT_REG_IRQ_STATUS, 0, 32'hFF, "no record waiting after reset");
  reg_write(PGT_REG_IRQ_ENABLE, 32'hFF);
  core_cycles(4);
  if (irq !== 1'b0) fail("irq high after reset with every record interrupt enabled");

  // Flood one frame from port 0, which leaves one record at every other port
  power_rx_first[0].delete();
  for (int port = 0; port < 8; port++) for (int p = 0; p < 2; p++) power_tx_first[port][p].delete();
  rx_send(0, power_frame(48'hFFFF_FFFF_FFFF, power_station(0), 100, klass, 1));
  drain(200_000, 3000);
  if (irq !== 1'b1) fail("irq low with a record waiting at seven ports");

  // Read each record, then find the port empty
  for (int port = 1; port < 8; port++) begin
    power_ets_expect(port, 0, klass, 0, "first record after reset");
    reg_check(ets_address(port, PGT_REG_ETS_STATUS), 0, 1, "no record left");
    reg_check(ets_address(port, PGT_REG_ETS_DATA3), 0, 32'hFFFF_FFFF, "DATA3 with no record left");
  end
  reg_check(PGT_REG_IRQ_STATUS, 0, 32'hFF, "every record read");
  core_cycles(4);
  if (irq !== 1'b0) fail("irq high with every record read");
endtask

initial begin
  wait (test_started);
  if (test_name == "ets_after_reset") begin
    test_found = 1;
    test_ets_after_reset();
    test_finished = 1;
  end
end

// Records that must reach the register file between accesses
task automatic test_ets_without_access();
  int source = 4;
  int port = 5;
  int klass = 5;
  int frames = 3;
  power_learn();
  power_ets_clear();

  // Stop the aging scan and the FRER tick, whose slices would also clock the register file
  reg_write(PGT_REG_AGE_PERIOD, 32'd0);
  reg_write(PGT_REG_FRER_TICK, 32'd0);
  reg_write(PGT_REG_IRQ_ENABLE, 32'h1 << port);

  // Queue three records at one port with the bus idle
  power_rx_first[source].delete();
  for (int p = 0; p < 2; p++) power_tx_first[port][p].delete();
  for (int i = 0; i < frames; i++)
    rx_send(source, power_frame(power_station(port), power_station(source), 64 + 100 * i, klass, i));
  drain(200_000, 3000);

  // Leave the bus idle after each read and expect the next record in the register file
  for (int i = 0; i < frames; i++) begin
    wait_ns(1000);
    $display("[%0t] %s: %0d records left, irq %b, register file enable %b after 1 us idle",
             $time, test_name, frames - i, irq, slice_clk_en[PGT_SLICE_REGFILE]);
    if (irq !== 1'b1)
      fail($sformatf("irq low after 1 us without an access, %0d records left", frames - i));
    power_ets_expect(port, source, klass, i, "record reached without an access");
  end
  wait_ns(1000);
  if (irq !== 1'b0) fail("irq high with every record read");
  reg_check(ets_address(port, PGT_REG_ETS_STATUS), 0, 1, "no record left");
endtask

initial begin
  wait (test_started);
  if (test_name == "ets_without_access") begin
    test_found = 1;
    test_ets_without_access();
    test_finished = 1;
  end
end

// A record that enters the crossing long after the reads that made room for it
task automatic test_ets_late_record();
  int source = 4;
  int port = 5;
  int klass = 5;
  int frames = 6;
  int path = pgt_model_pkg::calls::path_of(port, klass);
  logic [31:0] data[4];
  power_learn();
  power_ets_clear();

  // Stop the aging scan and the FRER tick, whose slices would also clock the register file
  reg_write(PGT_REG_AGE_PERIOD, 32'd0);
  reg_write(PGT_REG_FRER_TICK, 32'd0);
  reg_write(PGT_REG_IRQ_ENABLE, 32'h1 << port);

  // Run the transmit clock of the port at 10 MHz, where the time-accuracy figures do not hold,
  // so the egress stamps are not compared. The port side of the crossing then sees room for the
  // waiting record three port cycles after the read that made it, well after the reads of the
  // four records ahead of it have ended.
  tx_period[port] = 100.0;
  wait_ns(2000);

  // Fill the register file, the crossing and the waiting record of one path
  $display("[%0t] %s: %0d class %0d frames to port %0d, path %0d, with a 100 ns transmit clock",
           $time, test_name, frames, klass, port, path);
  power_rx_first[source].delete();
  for (int p = 0; p < 2; p++) power_tx_first[port][p].delete();
  for (int i = 0; i < frames; i++)
    rx_send(source, power_frame(power_station(port), power_station(source), 64, klass, i));
  drain(200_000, 3000);
  if (power_tx_first[port][path].size() != frames)
    fail($sformatf("%0d first beats at port %0d, %0d expected", power_tx_first[port][path].size(),
                   port, frames));
  if (irq !== 1'b1) fail("irq low with six records held");

  // Read the records in order, the last one only after an idle gap
  for (int i = 0; i < frames; i++) begin
    longint ingress = -1;
    if (power_rx_first[source].size() > i) ingress = power_rx_first[source][i] % 1_000_000_000;
    if (i == frames - 1) begin
      wait_ns(2000);
      $display("[%0t] %s: last record, irq %b, register file enable %b after 2 us idle", $time,
               test_name, irq, slice_clk_en[PGT_SLICE_REGFILE]);
      if (irq !== 1'b1) fail("irq low 2 us after the reads, with the last record in the crossing");
    end
    reg_check(ets_address(port, PGT_REG_ETS_STATUS), 1, 1, $sformatf("record %0d waiting", i));
    for (int k = 0; k < 4; k++)
      reg_read(ets_address(port, PGT_REG_ETS_DATA0 + 16'(4 * k)), data[k]);
    $display("[%0t] %s: record %0d, class %0d path %0d, ingress %0d ns from the first beat",
             $time, test_name, i, data[2][18:16], data[2][19], longint'(data[3]) - ingress);
    if (longint'(data[3]) - ingress > 7 || ingress - longint'(data[3]) > 7)
      fail($sformatf("record %0d ingress stamp %0d, time at the first beat %0d", i, data[3],
                     ingress));
    if (data[2][18:16] !== 3'(klass) || data[2][19] !== 1'(path))
      fail($sformatf("record %0d class %0d path %0d, expected %0d and %0d", i, data[2][18:16],
                     data[2][19], klass, path));
  end

  // Nothing is left
  wait_ns(1000);
  if (irq !== 1'b0) fail("irq high with every record read");
  reg_check(ets_address(port, PGT_REG_ETS_STATUS), 0, 1, "no record left");
  tx_period[port] = GE_PERIOD;
  wait_ns(2000);
endtask

initial begin
  wait (test_started);
  if (test_name == "ets_late_record") begin
    test_found = 1;
    test_ets_late_record();
    test_finished = 1;
  end
end
