// Top-level tests: gate lists stopped and started again during a realignment

localparam longint REALIGN_QUEUE_AT = 62 * 512;
localparam longint REALIGN_SILENT_AT = REALIGN_QUEUE_AT + 10_000;
localparam longint REALIGN_CYCLE = REALIGN_SILENT_AT + 24_000;
localparam longint REALIGN_BASE_MARGIN = 130;

bit [7:0] realign_gates[$];
int realign_ops[$];
longint realign_intervals[$];
int realign_pending_stops = 0;

// Core cycles with hold or lpi_req high at a watched port, and the PTP time of the first
bit [7:0] realign_watch = '0;
longint realign_watch_from[8];
int realign_hold_cycles[8];
int realign_lpi_cycles[8];
longint realign_first_high[8];

always @(posedge clk) begin
  logic [7:0] hold_level;
  logic [7:0] lpi_level;
  hold_level = {ge_tx_hold, xg_tx_hold};
  lpi_level = {ge_tx_lpi_req, xg_tx_lpi_req};
  for (int port = 0; port < 8; port++) begin
    if (!realign_watch[port] || ptp_now() < realign_watch_from[port]) continue;
    if (hold_level[port] !== 1'b0) realign_hold_cycles[port]++;
    if (lpi_level[port] !== 1'b0) realign_lpi_cycles[port]++;
    if ((hold_level[port] !== 1'b0 || lpi_level[port] !== 1'b0) && realign_first_high[port] < 0)
      realign_first_high[port] = ptp_now();
  end
end

function automatic void realign_watch_start(int port, longint from);
  realign_watch_from[port] = from;
  realign_hold_cycles[port] = 0;
  realign_lpi_cycles[port] = 0;
  realign_first_high[port] = -1;
  realign_watch[port] = 1;
endfunction

function automatic void realign_watch_stop(int port, string where);
  realign_watch[port] = 0;
  $display("[%0t] %s: port %0d, hold high %0d and lpi_req high %0d core cycles %s", $time,
           test_name, port, realign_hold_cycles[port], realign_lpi_cycles[port], where);
  if (realign_hold_cycles[port] != 0 || realign_lpi_cycles[port] != 0)
    fail($sformatf("port %0d: hold or lpi_req high %s, first %0d ns after the stop", port,
                   where, realign_first_high[port] - realign_watch_from[port] + 100));
endfunction

// Build the list of every port: class 7 opens in entry 0 only, class 0 stays open to the end of
// entry 62, and entry 63 is silent
function automatic void realign_old_list();
  realign_gates.delete();
  realign_ops.delete();
  realign_intervals.delete();
  for (int k = 0; k < 64; k++) begin
    realign_gates.push_back(k == 0 ? 8'h81 : k < 63 ? 8'h01 : 8'h00);
    realign_ops.push_back(0);
    realign_intervals.push_back(k < 62 ? 512 : k == 62 ? REALIGN_SILENT_AT - REALIGN_QUEUE_AT :
                                REALIGN_CYCLE - REALIGN_SILENT_AT);
  end
endfunction

// Write CTRL and read it back in the next transfer, whose setup phase is the first cycle after
// the write
task automatic realign_ctrl(int port, logic [31:0] value, output logic [31:0] readback);
  logic [15:0] address = gate_address(port, PGT_REG_GATE_CTRL);
  u_apb.write_then_read(address, value, address, readback);
  pgt_model_pkg::calls::reg_write(address, value);
  pgt_gate_model_pkg::reg_write(address, value, ptp_now());
endtask

// Step the time with the strobe in a known core cycle, and tell the model and the monitors
task automatic realign_step(longint target, output longint strobe);
  longint prior = ptp_now();
  gate_stepped(100 * 8 * 5.0 / 3.0 + 500.0);
  strobe = u_tsu.cycle + 2;
  u_tsu.step_on_cycle(strobe, target - ptp_now() - 2);
  pgt_gate_model_pkg::step_all(prior, ptp_now());
  rules_offset_mark();
  $display("[%0t] %s: time stepped by %0d ns into the silent entry 63", $time, test_name,
           ptp_now() - prior);
endtask

// Stop a port's list some core cycles after the strobe and start it again later, before its
// realignment bound. With commit set, the admin list is committed at the start with its base
// time 130 ns past the commit lead. CTRL is polled from the stop until 100 cycles after the
// bound of port 7.
task automatic realign_toggle(int port, longint strobe, int stop_after, int start_after,
                              bit commit, output longint stopped, output longint base,
                              output logic [31:0] status);
  pgt_gate_model_pkg::pgt_gate_port model = pgt_gate_model_pkg::port_model(port);
  longint last_cycle = strobe + 100 * 8 + 100;
  string how = commit ? "start with a commit" : "start";
  logic [31:0] previous;
  logic [31:0] value;
  bit wrong = 0;
  int reads = 0;
  base = 0;

  // Stop, with CTRL read before and in the first cycle after the write
  while (u_tsu.cycle + 1 < strobe + stop_after) @(posedge clk);
  reg_read(gate_address(port, PGT_REG_GATE_CTRL), previous);
  realign_ctrl(port, 32'h0, value);
  stopped = ptp_now();
  if (previous[3]) realign_pending_stops++;

  // Allow 100 ns for hold and lpi_req to cross to the clients
  realign_watch_start(port, stopped + 100);
  $display("[%0t] %s: port %0d stopped %0d core cycles after the strobe, CTRL %h before and %h after",
           $time, test_name, port, u_tsu.cycle - strobe, previous, value);
  if (!previous[3])
    $display("[%0t] %s: port %0d had ended its realignment before the stop", $time, test_name,
             port);
  if (value[3:0] != 4'h0)
    fail($sformatf("port %0d: CTRL reads %h in the first cycle after the stop", port, value));

  // Poll while stopped
  while (u_tsu.cycle + 10 < strobe + start_after) begin
    reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
    if (value[3:0] != 4'h0 && !wrong) begin
      fail($sformatf("port %0d: CTRL reads %h %0d core cycles after the strobe, while stopped",
                     port, value, u_tsu.cycle - strobe));
      wrong = 1;
    end
  end

  // Start again. A committed list has its base time within the commit lead of a realignment at
  // the bound, so that such a realignment would take the swap.
  if (commit) begin
    base = ptp_now() + pgt_gate_model_pkg::COMMIT_LEAD + REALIGN_BASE_MARGIN;
    gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base % SCHEDULE_SECOND));
    gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base / SCHEDULE_SECOND));
  end
  realign_ctrl(port, commit ? 32'h3 : 32'h1, value);
  $display("[%0t] %s: port %0d, %s %0d core cycles after the strobe, CTRL %h after", $time,
           test_name, port, how, u_tsu.cycle - strobe, value);
  if (!value[0] || value[3] || (commit ? value[2:1] == 2'b00 : value[2:1] != 2'b00))
    fail($sformatf("port %0d: CTRL reads %h in the first cycle after the %s", port, value, how));
  if (commit && model.armed_base() != base)
    fail($sformatf("port %0d: the model swaps at %0d ns, not at the base time %0d ns", port,
                   model.armed_base(), base));
  reg_read(gate_address(port, PGT_REG_GATE_STATUS), status);

  // Poll until every realignment bound has passed
  wrong = 0;
  while (u_tsu.cycle < last_cycle) begin
    bit bad;
    reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
    reads++;
    bad = !value[0] || value[3] || (commit ? !value[1] && !value[2] : value[2:1] != 2'b00);
    if (bad && !wrong) begin
      fail($sformatf("port %0d: CTRL reads %h %0d core cycles after the strobe, after the %s",
                     port, value, u_tsu.cycle - strobe, how));
      wrong = 1;
    end
  end
  $display("[%0t] %s: port %0d, %0d reads of CTRL after the start up to %0d core cycles after the strobe, last %h",
           $time, test_name, port, reads, last_cycle - strobe, value);
endtask

// Every other port ended its realignment within its bound
task automatic realign_others(int ports[2]);
  for (int port = 0; port < 8; port++) begin
    logic [31:0] value;
    if (port == ports[0] || port == ports[1]) continue;
    reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
    if (value[3:0] != 4'h1)
      fail($sformatf("port %0d: CTRL reads %h after every realignment bound", port, value));
  end
endtask

// Queue class 7 frames in entry 62 and check that none leaves before the step
task automatic realign_queue(int ports[2], int counts[2], int lengths[2], longint cycle_start);
  wait_until(cycle_start + REALIGN_QUEUE_AT + 300);
  foreach (ports[i])
    for (int k = 0; k < counts[i]; k++) rx_send(0, gate_frame(ports[i], 0, lengths[i], 7));
  wait_until(cycle_start + REALIGN_QUEUE_AT + 8000);
  foreach (ports[i])
    if (far_count(ports[i], 0, real'(cycle_start + REALIGN_QUEUE_AT), real'(ptp_now())) != 0)
      fail($sformatf("port %0d: class 7 frame presented in entry 62", ports[i]));
endtask

// A swap seen by the bank flip within 16 ns of the base time, and CTRL bit 2 clear after it
task automatic realign_swap_check(int round, int port, longint base, longint low, longint high);
  logic [31:0] value;
  if (low < 0) fail($sformatf("round %0d port %0d: no bank flip by 3 us after the base time", round,
                              port));
  else begin
    $display("[%0t] %s: round %0d port %0d, bank flip %0d to %0d ns from its base time", $time,
             test_name, round, port, low - base, high - base);
    if (high < base - 16 || low > base + 16)
      fail($sformatf("round %0d port %0d: bank flip %0d to %0d ns from the base time", round,
                     port, low - base, high - base));
  end
  reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
  if (value[3:0] != 4'h1)
    fail($sformatf("round %0d port %0d: CTRL reads %h after the base time", round, port, value));
endtask

// Commit a list of about 20 entries on a port running two entries of 20 us, step past its base
// time a few core cycles after the commit write, and poll CTRL until the realignment bound
// after the end of the commit has passed
task automatic realign_after_commit(int port);
  int delays[2] = '{2, 5};
  int counts[2] = '{20, 23};
  int source = port + 1;
  int bound = 100 * (port + 1);
  longint list_base;
  longint last_target = 0;
  real realign_ns = (bound + pgt_gate_model_pkg::COMMIT_CYCLES) * 5.0 / 3.0 + 500.0;
  learn_gate_stations();
  port_paths(port, 8'h01, 1);
  list_base = ptp_now() + 20_000;
  gate_list(port, list_base, 40_000, '{8'hFF, 8'h0F}, '{0, 0}, '{20_000, 20_000});
  foreach (delays[round]) begin
    bit [7:0] gates[$];
    int ops[$];
    longint intervals[$];
    longint cycle = 0;
    longint base;
    longint target;
    longint prior;
    longint write_cycle;
    longint strobe;
    longint ended = -1;
    longint last_high = -1;
    longint deadline = 0;
    int reads = 0;
    bit late = 0;
    logic [31:0] value;
    logic bank;
    if (round > 0) begin
      list_base = ptp_now() + 12_000;
      gate_list(port, list_base, 40_000, '{8'hFF, 8'h0F}, '{0, 0}, '{20_000, 20_000});
    end
    wait_until(list_base + 1000);

    // Write the new list with random gates
    for (int k = 0; k < counts[round]; k++) begin
      gates.push_back(8'($urandom));
      ops.push_back(0);
      intervals.push_back(600 + $urandom_range(0, 2000));
      cycle += intervals[k];
    end
    gate_entries(port, cycle, gates, ops, intervals, 0, 2000);
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    bank = value[8];

    // Commit 2 to 4 us into an entry, then step past the new base time
    wait_until(next_start(list_base, 20_000, 1000) + 2000 + $urandom_range(0, 2000));
    base = ptp_now() + 300_000;
    gate_write(port, PGT_REG_GATE_BASE_NS, 32'(base % SCHEDULE_SECOND));
    gate_write(port, PGT_REG_GATE_BASE_SEC_LO, 32'(base / SCHEDULE_SECOND));
    gate_write(port, PGT_REG_GATE_CTRL, 32'h3);
    write_cycle = u_tsu.cycle;
    strobe = write_cycle + delays[round];
    target = base + 50_000 + 30_000 * round;
    prior = ptp_now();
    gate_stepped(realign_ns);
    u_tsu.step_on_cycle(strobe, target - prior - longint'(delays[round] * 5.0 / 3.0));
    pgt_gate_model_pkg::step_all(prior, ptp_now());
    rules_offset_mark();
    last_target = ptp_now();
    $display("[%0t] %s: round %0d, %0d-entry commit on port %0d, time stepped %0d ns past its base time %0d core cycles after the write",
             $time, test_name, round, counts[round], port, ptp_now() - base, delays[round]);

    // Poll CTRL until 20 cycles past the bound after the first read that shows the commit ended
    while (ended < 0 || u_tsu.cycle < deadline + 20) begin
      longint started = u_tsu.cycle;
      reg_read(gate_address(port, PGT_REG_GATE_CTRL), value);
      reads++;
      if (reads == 1 && !value[1]) begin
        fail($sformatf("round %0d: the commit had ended by the first read after the strobe",
                       round));
        break;
      end
      if (ended < 0 && !value[1]) begin
        ended = u_tsu.cycle;
        deadline = ended + bound;
      end
      if (value[3]) last_high = u_tsu.cycle;
      if (ended >= 0 && started > deadline && value[3] && !late) begin
        fail($sformatf("round %0d: CTRL reads %h %0d core cycles after the commit ended", round,
                       value, started - ended));
        late = 1;
      end
      if (ended < 0 && u_tsu.cycle > strobe + pgt_gate_model_pkg::COMMIT_CYCLES) begin
        fail($sformatf("round %0d: commit still pending %0d core cycles after the strobe",
                       round, pgt_gate_model_pkg::COMMIT_CYCLES));
        break;
      end
    end
    $display("[%0t] %s: round %0d, %0d reads of CTRL, commit ended by %0d and realignment seen last %0d core cycles after the strobe, last %h",
             $time, test_name, round, reads, ended - strobe, last_high - strobe, value);
    if (ended >= 0 && last_high >= 0 && last_high > ended)
      $display("[%0t] %s: round %0d, realignment seen %0d core cycles after the commit ended, bound %0d",
               $time, test_name, round, last_high - ended, bound);

    // Check the swap at the realignment
    schedule_exempt(port, prior, $realtime);
    if (value[3:0] != 4'h1) begin
      fail($sformatf("round %0d: CTRL reads %h after the bound", round, value));
      gate_write(port, PGT_REG_GATE_CTRL, 32'h0);
      continue;
    end
    reg_read(gate_address(port, PGT_REG_GATE_STATUS), value);
    if (value[8] == bank) fail($sformatf("round %0d: operating bank not flipped", round));
    entry_check(port, 0, $sformatf("round %0d after the realignment", round));
    rx_send(source, gate_frame(port, source, 64, 7));
    wait_until(ptp_now() + 10_000);
  end
  wait_until(ptp_now() + 20_000);
  drain(100_000);
  check_gate_edges(8'(1 << port), last_target + 6000);
endtask

// Tests

// Lists of 64 entries on every port, and a step into the silent entry 63 with class 7 frames
// waiting on 1G port 7 and 10G port 1. Both lists are stopped and started again without a list
// before their realignment bound, 4 cycles after the strobe and then later in the bound.
task automatic test_realign_stop_start();
  int ports[2] = '{7, 1};
  int counts[2] = '{8, 10};
  int lengths[2] = '{64, 400};
  int stop_after[2][2] = '{'{4, 4}, '{450, 110}};
  int start_after[2][2] = '{'{30, 30}, '{700, 170}};
  longint first_base;
  longint cycle_start;
  longint landing = 0;
  learn_gate_stations();
  min_sleep_write(2000);
  realign_old_list();
  first_base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, first_base, REALIGN_CYCLE, realign_gates, realign_ops, realign_intervals, 0,
              2000);
  cycle_start = first_base;
  for (int round = 0; round < 2; round++) begin
    longint strobe;
    longint stopped[2];
    longint unused[2];
    logic [31:0] status[2];
    realign_queue(ports, counts, lengths, cycle_start);
    realign_step(cycle_start + REALIGN_SILENT_AT + 1000, strobe);
    landing = ptp_now();
    fork
      realign_toggle(ports[0], strobe, stop_after[round][0], start_after[round][0], 0,
                     stopped[0], unused[0], status[0]);
      realign_toggle(ports[1], strobe, stop_after[round][1], start_after[round][1], 0,
                     stopped[1], unused[1], status[1]);
    join
    realign_others(ports);
    foreach (ports[i])
      if (status[i][10:9] != 2'b00)
        fail($sformatf("round %0d port %0d: STATUS reads %h after the start", round, ports[i],
                       status[i]));

    // Check that the class 7 frames wait up to the stop and then leave with every gate open
    wait_until(landing + 8000);
    foreach (ports[i]) begin
      real frame_ns = pgt_gate_model_pkg::wire_ns(lengths[i], ports[i] < 2 ? 0.8 : 8.0);
      longint due = stopped[i] + longint'(counts[i] * frame_ns) + 2000;
      int early = far_count(ports[i], 0, real'(cycle_start + REALIGN_QUEUE_AT),
                            real'(stopped[i]));
      int sent = far_count(ports[i], 0, real'(stopped[i]), real'(due));
      $display("[%0t] %s: round %0d port %0d, %0d class 7 frames before the stop and %0d of %0d in the %0d ns after it",
               $time, test_name, round, ports[i], early, sent, counts[i], due - stopped[i]);
      if (early != 0)
        fail($sformatf("round %0d port %0d: %0d class 7 frames presented before the stop", round,
                       ports[i], early));
      if (sent != counts[i])
        fail($sformatf("round %0d port %0d: %0d of %0d class 7 frames presented within %0d ns of the stop",
                       round, ports[i], sent, counts[i], due - stopped[i]));
    end

    // Commit the list again on both ports for the next round, aligned with the others
    if (round + 1 < 2) begin
      foreach (ports[i])
        gate_list(ports[i], first_base, REALIGN_CYCLE, realign_gates, realign_ops,
                  realign_intervals, 0, 2000);
      cycle_start = pgt_gate_model_pkg::port_model(ports[0]).armed_base();
      if (pgt_gate_model_pkg::port_model(ports[1]).armed_base() != cycle_start ||
          (cycle_start - first_base) % REALIGN_CYCLE != 0)
        fail("the lists committed again do not start at a cycle start of the other ports");
    end
    wait_until(landing + 16_000);
    foreach (ports[i])
      realign_watch_stop(ports[i], $sformatf("in round %0d from 100 ns after the stop", round));
  end
  if (realign_pending_stops == 0) fail("no stop fell within a pending realignment");
  drain(100_000);
  check_gate_edges(8'hFF, landing + 3000);
endtask

// As realign_stop_start, but each start commits a list that keeps class 7 closed up to 12 us
// after its base time, which lies 8,130 ns after the commit write. Before the base time every
// gate is open, so the waiting class 7 frames leave, and the swap comes at the base time.
task automatic test_realign_stop_commit();
  int ports[2] = '{7, 1};
  int counts[2] = '{8, 10};
  int lengths[2] = '{64, 400};
  int stop_after[2][2] = '{'{4, 4}, '{450, 110}};
  int start_after[2][2] = '{'{30, 30}, '{700, 170}};
  longint first_base;
  longint cycle_start;
  longint landing = 0;
  learn_gate_stations();
  min_sleep_write(2000);
  realign_old_list();
  first_base = ptp_now() + 20_000;
  for (int port = 0; port < 8; port++)
    gate_list(port, first_base, REALIGN_CYCLE, realign_gates, realign_ops, realign_intervals, 0,
              2000);
  cycle_start = first_base;
  for (int round = 0; round < 2; round++) begin
    longint strobe;
    longint stopped[2];
    longint base[2];
    logic [31:0] status[2];
    longint latest = 0;
    realign_queue(ports, counts, lengths, cycle_start);
    foreach (ports[i])
      gate_entries(ports[i], 30_000, '{8'h01, 8'h81, 8'h01}, '{0, 0, 0},
                   '{12_000, 8000, 10_000}, 0, 2000);
    realign_step(cycle_start + REALIGN_SILENT_AT + 1000, strobe);
    landing = ptp_now();
    fork
      realign_toggle(ports[0], strobe, stop_after[round][0], start_after[round][0], 1,
                     stopped[0], base[0], status[0]);
      realign_toggle(ports[1], strobe, stop_after[round][1], start_after[round][1], 1,
                     stopped[1], base[1], status[1]);
    join
    realign_others(ports);

    // Check that the swap is still pending or armed, with the bank unchanged, after every bound
    foreach (ports[i]) begin
      logic [31:0] value;
      if (status[i][10:9] != 2'b00)
        fail($sformatf("round %0d port %0d: STATUS reads %h after the start", round, ports[i],
                       status[i]));
      reg_read(gate_address(ports[i], PGT_REG_GATE_CTRL), value);
      if (!value[0] || value[3] || value[2:1] == 2'b00)
        fail($sformatf("round %0d port %0d: CTRL reads %h after the realignment bound", round,
                       ports[i], value));
      reg_read(gate_address(ports[i], PGT_REG_GATE_STATUS), value);
      if (value[8] != status[i][8])
        fail($sformatf("round %0d port %0d: operating bank flipped %0d ns before the base time",
                       round, ports[i], base[i] - ptp_now()));
      if (base[i] > latest) latest = base[i];
    end

    // Time the swap at each base time
    fork
      begin
        longint low;
        longint high;
        bank_flip(ports[0], base[0] + 3000, low, high);
        realign_swap_check(round, ports[0], base[0], low, high);
      end
      begin
        longint low;
        longint high;
        bank_flip(ports[1], base[1] + 3000, low, high);
        realign_swap_check(round, ports[1], base[1], low, high);
      end
    join

    // Count the waiting frames sent in the open state before the base time and after it
    wait_until(latest + 1000);
    foreach (ports[i]) begin
      int early = far_count(ports[i], 0, real'(cycle_start + REALIGN_QUEUE_AT),
                            real'(stopped[i]));
      int sent = far_count(ports[i], 0, real'(stopped[i]), real'(base[i]));
      int late = far_count(ports[i], 0, real'(base[i]), real'(ptp_now()));
      $display("[%0t] %s: round %0d port %0d, class 7 frames: %0d before the stop, %0d of %0d from the stop to the base time %0d ns later, %0d after it",
               $time, test_name, round, ports[i], early, sent, counts[i], base[i] - stopped[i],
               late);
      if (early != 0 || sent != counts[i] || late != 0)
        fail($sformatf("round %0d port %0d: class 7 frames %0d before the stop, %0d of %0d before the base time, %0d after it",
                       round, ports[i], early, sent, counts[i], late));
    end

    // Stop both ports and commit the first list again for the next round
    if (round + 1 < 2) begin
      foreach (ports[i]) begin
        gate_write(ports[i], PGT_REG_GATE_CTRL, 32'h0);
        gate_list(ports[i], first_base, REALIGN_CYCLE, realign_gates, realign_ops,
                  realign_intervals, 0, 2000);
      end
      cycle_start = pgt_gate_model_pkg::port_model(ports[0]).armed_base();
      if (pgt_gate_model_pkg::port_model(ports[1]).armed_base() != cycle_start ||
          (cycle_start - first_base) % REALIGN_CYCLE != 0)
        fail("the lists committed again do not start at a cycle start of the other ports");
    end
    wait_until(landing + 16_000);
    foreach (ports[i])
      realign_watch_stop(ports[i], $sformatf("in round %0d from 100 ns after the stop", round));
  end
  if (realign_pending_stops == 0) fail("no stop fell within a pending realignment");
  drain(100_000);
  check_gate_edges(8'hFF, landing + 3000);
endtask

// A step 2 and 5 core cycles into a commit of 20 and 23 entries on 10G ports 0 and 1
task automatic test_realign_after_commit_0();
  realign_after_commit(0);
endtask

task automatic test_realign_after_commit_1();
  realign_after_commit(1);
endtask

// One process per test

initial begin
  wait (test_started);
  if (test_name == "realign_stop_start") begin
    test_found = 1;
    test_realign_stop_start();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "realign_stop_commit") begin
    test_found = 1;
    test_realign_stop_commit();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "realign_after_commit_0") begin
    test_found = 1;
    test_realign_after_commit_0();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "realign_after_commit_1") begin
    test_found = 1;
    test_realign_after_commit_1();
    test_finished = 1;
  end
end
