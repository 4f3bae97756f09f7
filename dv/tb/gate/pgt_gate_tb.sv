// Gate scheduler testbench

`timescale 1ns / 1fs

module pgt_gate_tb;
  import pgt_gate_model_pkg::*;

  localparam real HALF_PERIOD = 5.0 / 6.0;
  localparam longint START_SECONDS = 1000;
  localparam int SYNC_PORT_CYCLES = 5;

  // Design ports
  logic          clk;
  logic          rst_n;
  logic [  79:0] ptp_time;
  logic          ptp_step;
  logic [   7:0] cfg_gate_enable;
  logic [ 639:0] cfg_gate_base;
  logic [ 255:0] cfg_gate_cycle;
  logic [  55:0] cfg_gate_length;
  logic [ 255:0] cfg_gate_hold_advance;
  logic [ 255:0] cfg_gate_wake_lead;
  logic [  23:0] cfg_min_sleep;
  logic [   7:0] gcl_write;
  logic [  47:0] gcl_index;
  logic [ 335:0] gcl_entry;
  logic [   7:0] gcl_commit;
  logic [   7:0] gsc_commit_pending;
  logic [   7:0] gsc_swap_armed;
  logic [   7:0] gsc_realigning;
  logic [  87:0] gsc_status;
  logic [   7:0] gsc_swap_done;
  logic [   7:0] q_port_busy;
  logic [  63:0] gsc_open;
  logic [  63:0] gsc_open_early;
  logic [ 247:0] gsc_open_time;
  logic [1535:0] gsc_until_close;
  logic [  63:0] gsc_close_lpi;
  logic [ 191:0] gsc_until_hold;
  logic [   7:0] gsc_hold;
  logic [   7:0] gsc_lpi;
  logic          gsc_next_valid;
  logic [  79:0] gsc_next_event;

  pgt_gate_sched u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ptp_time             (ptp_time),
      .ptp_step             (ptp_step),
      .slice_woken          (1'b0),
      .cfg_gate_enable      (cfg_gate_enable),
      .cfg_gate_base        (cfg_gate_base),
      .cfg_gate_cycle       (cfg_gate_cycle),
      .cfg_gate_length      (cfg_gate_length),
      .cfg_gate_hold_advance(cfg_gate_hold_advance),
      .cfg_gate_wake_lead   (cfg_gate_wake_lead),
      .cfg_min_sleep        (cfg_min_sleep),
      .gcl_write            (gcl_write),
      .gcl_index            (gcl_index),
      .gcl_entry            (gcl_entry),
      .gcl_commit           (gcl_commit),
      .gsc_commit_pending   (gsc_commit_pending),
      .gsc_swap_armed       (gsc_swap_armed),
      .gsc_realigning       (gsc_realigning),
      .gsc_fetching         (),
      .gsc_status           (gsc_status),
      .gsc_swap_done        (gsc_swap_done),
      .q_port_busy          (q_port_busy),
      .gsc_open             (gsc_open),
      .gsc_open_early       (gsc_open_early),
      .gsc_open_time        (gsc_open_time),
      .gsc_until_close      (gsc_until_close),
      .gsc_close_lpi        (gsc_close_lpi),
      .gsc_until_hold       (gsc_until_hold),
      .gsc_hold             (gsc_hold),
      .gsc_lpi              (gsc_lpi),
      .gsc_next_valid       (gsc_next_valid),
      .gsc_next_event       (gsc_next_event),
      .gsc_far_toggle       ()
  );

  // Time adder alone, for its own test
  logic          adder_valid = 1'b0;
  logic [  79:0] adder_time = '0;
  logic [  33:0] adder_delta = '0;
  logic [  15:0] adder_tag = '0;
  logic          adder_out_valid;
  logic [  79:0] adder_out_time;
  logic [  15:0] adder_out_tag;

  pgt_gate_time_add #(
      .TAG_WIDTH(16)
  ) u_adder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (adder_valid),
      .in_time  (adder_time),
      .in_delta (adder_delta),
      .in_tag   (adder_tag),
      .out_valid(adder_out_valid),
      .out_time (adder_out_time),
      .out_tag  (adder_out_tag)
  );

  // Run the core clock at 600 MHz
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Time source in femtoseconds, stepped on request
  longint unsigned femto;
  longint unsigned seconds;
  bit step_request = 0;
  longint step_target;
  longint unsigned cycle = 0;

  function automatic longint now_ns();
    return longint'(seconds) * NS_PER_SECOND + longint'(femto / 1_000_000);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      seconds = START_SECONDS;
      femto = 0;
      ptp_step <= 1'b0;
    end else if (step_request) begin
      seconds = step_target / NS_PER_SECOND;
      femto = (step_target % NS_PER_SECOND) * 1_000_000;
      step_request = 0;
      ptp_step <= 1'b1;
    end else begin
      femto += 1_666_667;
      if (femto >= 64'd1_000_000_000_000_000) begin
        femto -= 64'd1_000_000_000_000_000;
        seconds++;
      end
      ptp_step <= 1'b0;
    end
    ptp_time <= {48'(seconds), 32'(femto / 1_000_000)};
  end

  // Test state
  string test_name;
  int seed;
  int error_count = 0;
  string first_error = "";
  int report_limit = 20;
  bit checking = 0;
  longint unsigned realign_deadline[8];
  longint unsigned step_cycle = 0;
  bit step_seen[8];
  int checks[string];
  int mismatches[string];
  int extra_flags = 0;
  longint worst_until_error = 0;
  longint worst_edge_ns = 0;
  int swaps_seen[8];
  longint swap_time[8];
  longint commit_time[8];
  longint expected_base[8];
  int pending_longest = 0;
  longint unsigned disable_cycle[8];

  // A gate shown closed where the model has it open over this many ns either way fails, where
  // a test asks for it. Zero leaves the check to the guard band window of check_bit.
  longint late_open_guard = 0;

  function automatic void fail(string reason);
    if (error_count == 0) first_error = reason;
    if (error_count < report_limit) $display("[%0d] ERROR %s: %s", cycle, test_name, reason);
    error_count++;
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_ns(longint duration);
    longint stop = now_ns() + duration;
    while (now_ns() < stop) @(posedge clk);
  endtask

  // Step the time to an absolute value
  task automatic step_to(longint target);
    longint prior = now_ns();
    step_target = target;
    step_request = 1;
    @(posedge clk);
    step_cycle = cycle;
    for (int p = 0; p < 8; p++) begin
      step_seen[p] = 0;
      realign_deadline[p] = cycle + 100 * (p + 1) + 2;
      ports[p].step(prior, target, target + longint'(100.0 * (p + 1) * CORE_NS));
    end
    foreach (ports[p]) ports[p].window_stop = -1;
    note($sformatf("time stepped by %0d ns", target - prior));
  endtask

  // List programming through the admin write interface
  task automatic write_list(int port, pgt_gate_list list);
    for (int k = 0; k < list.length; k++) begin
      @(negedge clk);
      gcl_write[port] = 1'b1;
      gcl_index[port*6+:6] = 6'(k);
      gcl_entry[port*42+:42] = {32'(list.interval[k]), list.op[k], list.gates[k]};
      @(negedge clk);
      gcl_write[port] = 1'b0;
    end
    cfg_gate_base[port*80+:80] = {48'(list.base / NS_PER_SECOND), 32'(list.base % NS_PER_SECOND)};
    cfg_gate_cycle[port*32+:32] = 32'(list.cycle);
    cfg_gate_length[port*7+:7] = 7'(list.length);
    cfg_gate_hold_advance[port*32+:32] = 32'(list.hold_advance);
    cfg_gate_wake_lead[port*32+:32] = 32'(list.wake_lead);
    ports[port].admin = list.copy();
  endtask

  task automatic enable(int port, bit value);
    @(negedge clk);
    cfg_gate_enable[port] = value;
    ports[port].enable(value, now_ns());
    if (!value) disable_cycle[port] = cycle;
  endtask

  // Enable a port and commit its first list
  task automatic start_list(int port, pgt_gate_list list);
    enable(port, 1);
    write_list(port, list);
    commit(port);
  endtask

  // Swap count and the last swap against the model's base time
  function automatic bit check_swaps(int port, int count);
    if (swaps_seen[port] == count) return 1;
    fail($sformatf("port %0d swapped %0d times", port, swaps_seen[port]));
    return 0;
  endfunction

  task automatic check_swap_time(int port, int count);
    if (!check_swaps(port, count)) return;
    if (swap_time[port] > expected_base[port] + 20 || swap_time[port] < expected_base[port] - 420)
      fail($sformatf("port %0d swap %0d ns from the base time, %0d ns after the write", port,
                     swap_time[port] - expected_base[port], swap_time[port] - commit_time[port]));
  endtask

  // Commit and wait until the annotation pass ends
  task automatic commit(int port, bit wait_armed = 1);
    int waited = 0;
    @(negedge clk);
    gcl_commit[port] = 1'b1;
    cfg_min_sleep = 24'(min_sleep);
    ports[port].admin.min_sleep = min_sleep;
    commit_time[port] = now_ns();
    expected_base[port] = ports[port].commit(now_ns());
    @(negedge clk);
    gcl_commit[port] = 1'b0;
    note($sformatf("port %0d committed, base %0d ns after now", port,
                   expected_base[port] - now_ns()));
    if (!wait_armed) return;
    while (gsc_commit_pending[port] && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (waited > pending_longest) pending_longest = waited;
    if (waited > 2000) fail($sformatf("port %0d annotation took %0d cycles", port, waited));
  endtask

  function automatic pgt_gate_list new_list(longint base, int length, longint hold_advance = 0,
                                            longint wake_lead = 2000);
    pgt_gate_list list = new;
    list.base = base;
    list.length = length;
    list.hold_advance = hold_advance;
    list.wake_lead = wake_lead;
    list.cycle = 0;
    return list;
  endfunction

  function automatic void set_entry(pgt_gate_list list, int k, bit [7:0] gates, int op,
                                    longint interval);
    list.gates[k] = gates;
    list.op[k] = 2'(op);
    list.interval[k] = interval;
  endfunction

  function automatic void close_cycle(pgt_gate_list list);
    list.cycle = 0;
    for (int k = 0; k < list.length; k++) list.cycle += list.interval[k];
  endfunction

  // Compare one design bit with the model over a tolerance window
  function automatic void check_bit(string name, int port, int klass, bit seen, bit early_value,
                                    bit middle, bit late_value);
    if (early_value != middle || late_value != middle) return;
    checks[name]++;
    if (seen !== middle) begin
      mismatches[name]++;
      fail($sformatf("port %0d class %0d %s reads %0b, model %0b at %0d ns", port, klass, name,
                     seen, middle, now_ns() % NS_PER_SECOND));
    end
  endfunction

  function automatic void check_until(string name, int port, int klass, longint seen,
                                      longint model, longint tolerance);
    longint difference = seen - model;
    checks[name]++;
    if (model >= UNTIL_LIMIT - tolerance && seen >= UNTIL_LIMIT - tolerance) return;
    if (difference < 0) difference = -difference;
    if (difference > worst_until_error) worst_until_error = difference;
    if (difference > tolerance) begin
      mismatches[name]++;
      fail($sformatf("port %0d class %0d %s reads %0d ns, model %0d ns", port, klass, name, seen,
                     model));
    end
  endfunction

  // Level of hold or LPI over a window that allows the synchronizer lead
  function automatic int level(pgt_gate_port model, bit which, longint from, longint to);
    int highs = 0;
    int samples = 0;
    for (longint t = from; t <= to; t += 4) begin
      samples++;
      if (which ? model.lpi(t) : model.hold(t)) highs++;
    end
    return highs == 0 ? 0 : highs == samples ? 1 : -1;
  endfunction

  // Model edges, printed with +TRACE
  bit trace = 0;
  string last_state[8];

  function automatic void trace_port(int p, longint now);
    pgt_gate_port model = ports[p];
    string state;
    bit [7:0] gates = 0;
    bit [7:0] starts = 0;
    if (!model.enabled) return;
    for (int c = 0; c < 8; c++) begin
      gates[c] = model.gate(c, now);
      starts[c] = model.may_start(c, now);
    end
    state = $sformatf("gates %02x may start %02x hold %0b lpi %0b entry %0d", gates, starts,
                      model.hold(now), model.lpi(now), model.entry(now));
    if (state != last_state[p])
      $display("[%0d] model port %0d at %0d ns: %s, until close of 0 %0d, until hold %0d", cycle,
               p, now % NS_PER_SECOND, state, model.until_close(0, now), model.until_hold(now));
    last_state[p] = state;
  endfunction

  // Per-cycle comparison of every port with the model
  always @(posedge clk) begin
    if (checking && rst_n) begin
      longint now;
      now = ptp_ns(ptp_time);
      for (int p = 0; p < 8; p++) check_port(p, now);
      if (trace) for (int p = 0; p < 8; p++) trace_port(p, now);
    end
  end

  function automatic void check_port(int p, longint now);
    pgt_gate_port model = ports[p];
    longint guard = longint'(2.0 * model.port_ns + 1);
    longint sync = longint'(SYNC_PORT_CYCLES * model.port_ns);
    int hold_level;
    int lpi_level;

    // Swap pulses and realignment
    if (gsc_swap_done[p]) begin
      swaps_seen[p]++;
      swap_time[p] = now;
    end
    if (step_cycle != 0 && cycle <= realign_deadline[p] + 4) begin
      if (gsc_realigning[p]) step_seen[p] = 1;
      if (gsc_realigning[p] && gsc_open[p*8+:8] != 0)
        fail($sformatf("port %0d has gates open while realigning", p));
      if (cycle > realign_deadline[p] && gsc_realigning[p])
        fail($sformatf("port %0d still realigning %0d cycles after the step", p,
                       cycle - step_cycle));
      return;
    end

    // Gates, early openings and close times
    for (int c = 0; c < 8; c++) begin
      bit open_now = model.may_start(c, now);
      bit stable = model.may_start(c, now - guard) == open_now &&
          model.may_start(c, now + guard) == open_now && model.gate(c, now - guard) ==
          model.gate(c, now + guard);
      check_bit("open", p, c, gsc_open[p*8+c], model.may_start(c, now - guard), open_now,
                model.may_start(c, now + guard));
      if (late_open_guard > 0 && !gsc_commit_pending[p] && open_now &&
          model.may_start(c, now - late_open_guard) &&
          model.may_start(c, now + late_open_guard)) begin
        checks["open_late"]++;
        if (!gsc_open[p*8+c]) begin
          mismatches["open_late"]++;
          fail($sformatf("port %0d class %0d open reads 0, model open over %0d ns at %0d ns", p, c,
                         late_open_guard, now % NS_PER_SECOND));
        end
      end
      // Skip the registered early flags and close times in the cycle a disable lands, because
      // only the gates follow it in that cycle
      if (!stable || !open_now || !gsc_open[p*8+c] || cycle == disable_cycle[p]) continue;
      check_bit("open_early", p, c, gsc_open_early[p*8+c], model.early(c, now),
                model.early(c, now), model.early(c, now));
      if (model.early(c, now) && gsc_open_early[p*8+c]) begin
        longint at = model.opening(c, now);
        longint seen_ns = longint'(gsc_open_time[p*31+:30]);
        longint model_ns = at % NS_PER_SECOND;
        checks["open_time"]++;
        if (gsc_open_time[p*31+30] != 1'((at / NS_PER_SECOND) % 2) ||
            (seen_ns - model_ns > 2 || model_ns - seen_ns > 2)) begin
          mismatches["open_time"]++;
          fail($sformatf("port %0d class %0d opening time %0d ns, model %0d ns", p, c, seen_ns,
                         model_ns));
        end
      end
      if (!model.enabled || model.pending) continue;
      check_until("until_close", p, c,
                  longint'(gsc_until_close[(p*8+c)*PGT_UNTIL_WIDTH+:PGT_UNTIL_WIDTH]),
                  model.until_close(c, now), guard);
    end

    // Hold, LPI and their lead
    hold_level = level(model, 0, now - guard, now + sync + guard);
    lpi_level = level(model, 1, now - guard, now + sync + guard);
    if (hold_level >= 0) check_bit("hold", p, 0, gsc_hold[p], hold_level, hold_level, hold_level);
    if (lpi_level >= 0) check_bit("lpi", p, 0, gsc_lpi[p], lpi_level, lpi_level, lpi_level);
    if (hold_level == 0 && !gsc_hold[p] && model.enabled && !model.pending)
      check_until("until_hold", p, 0, longint'(gsc_until_hold[p*PGT_UNTIL_WIDTH+:PGT_UNTIL_WIDTH]),
                  model.until_hold(now), guard + sync);

    // Whole-frame flags, with spare flags only counted
    if (hold_level == 0 && model.enabled && !model.pending) begin
      for (int c = 0; c < 8; c++) begin
        bit flag;
        if (!gsc_open[p*8+c] || !model.may_start(c, now)) continue;
        flag = model.close_lpi(c, now);
        if (flag != model.close_lpi(c, now + guard) || flag != model.close_lpi(c, now - guard))
          continue;
        checks["close_lpi"]++;
        if (flag && !gsc_close_lpi[p*8+c]) begin
          mismatches["close_lpi"]++;
          fail($sformatf("port %0d class %0d close not flagged for the whole-frame rule", p, c));
        end else if (!flag && gsc_close_lpi[p*8+c]) begin
          if (extra_flags < 3)
            note($sformatf("port %0d class %0d close in %0d ns flagged, the model does not flag it",
                           p, c, model.until_close(c, now)));
          extra_flags++;
        end
      end
    end

    // Armed swap and pending commit
    if (model.enabled) begin
      bit armed = model.armed(now) && !model.pending;
      if (model.armed(now - guard) == model.armed(now + longint'(model.lead_ns) + guard) &&
          !gsc_commit_pending[p])
        check_bit("swap_armed", p, 0, gsc_swap_armed[p], armed, armed, armed);
    end
  endfunction

  // Wake comparator: the next event must not come after the next entry, hold or LPI edge. Edges
  // closer than the hold and LPI lead may already be handled, so they are not judged.
  always @(posedge clk) begin
    if (checking && rst_n && step_cycle == 0) begin
      longint now;
      longint earliest;
      bit any;
      now = ptp_ns(ptp_time);
      earliest = NEVER;
      any = 0;
      for (int p = 0; p < 8; p++) begin
        longint edge_ns;
        if (!ports[p].operating(now) && !ports[p].armed(now)) continue;
        any = 1;
        edge_ns = ports[p].next_edge(now + 64);
        if (edge_ns < earliest) earliest = edge_ns;
      end
      if (any && earliest != NEVER) begin
        checks["next_event"]++;
        if (!gsc_next_valid) begin
          mismatches["next_event"]++;
          fail("no next event while lists operate");
        end else if (ptp_ns(gsc_next_event) > earliest + 16) begin
          mismatches["next_event"]++;
          fail($sformatf("next event %0d ns ahead, model edge %0d ns ahead",
                         ptp_ns(gsc_next_event) - now, earliest - now));
        end
      end
    end
  end

  // Pending flag mirrored from the design's annotation pass
  always @(posedge clk) begin
    for (int p = 0; p < 8; p++) if (ports[p] != null) ports[p].pending = gsc_commit_pending[p];
  end

  // Tests

  // A class open over many short entries, a silent run of short entries, and a long advance
  task automatic test_annotate();
    pgt_gate_list list;
    longint base = now_ns() + 20_000;
    list = new_list(base, 40, 3000, 1500);
    for (int k = 0; k < 20; k++) set_entry(list, k, 8'h81 | 8'(1 << (k % 6 + 1)), 0, 520 + 8 * k);
    for (int k = 20; k < 32; k++) set_entry(list, k, 8'h00, 0, 600);
    set_entry(list, 32, 8'h01, 0, 700);
    set_entry(list, 33, 8'h01, 0, 600);
    set_entry(list, 34, 8'h01, 0, 600);
    set_entry(list, 35, 8'h01, 0, 600);
    set_entry(list, 36, 8'h80, 1, 1500);
    set_entry(list, 37, 8'h01, 2, 900);
    set_entry(list, 38, 8'h00, 0, 512);
    set_entry(list, 39, 8'h7E, 0, 800);
    close_cycle(list);
    min_sleep = 2000;
    for (int p = 0; p < 8; p++) begin
      pgt_gate_list copy = list.copy();
      copy.base = base + p * 333;
      start_list(p, copy);
    end
    run_ns(4 * list.cycle + 25_000);
  endtask

  // Silent hold falls at the end of the run without any release entry
  task automatic test_silent_hold();
    pgt_gate_list list = new_list(now_ns() + 15_000, 2, 0, 1000);
    set_entry(list, 0, 8'h01, 0, 4000);
    set_entry(list, 1, 8'h00, 0, 3000);
    close_cycle(list);
    min_sleep = 10_000;
    enable(2, 1);
    write_list(2, list);
    commit(2);
    run_ns(60_000);
  endtask

  // Silent runs just below and above the LPI threshold, and one wrapping the cycle
  task automatic test_lpi_runs();
    pgt_gate_list list = new_list(now_ns() + 15_000, 7, 0, 1200);
    min_sleep = 2000;
    set_entry(list, 0, 8'h00, 0, 1500);
    set_entry(list, 1, 8'h0F, 0, 1000);
    set_entry(list, 2, 8'h00, 0, 3200);
    set_entry(list, 3, 8'hF1, 0, 1000);
    set_entry(list, 4, 8'h00, 0, 3300);
    set_entry(list, 5, 8'h00, 0, 2000);
    set_entry(list, 6, 8'h00, 0, 800);
    close_cycle(list);
    list.cycle -= 300;
    for (int p = 3; p < 6; p++) begin
      pgt_gate_list copy = list.copy();
      copy.wake_lead = 1200 + 400 * (p - 3);
      start_list(p, copy);
    end
    run_ns(6 * list.cycle + 20_000);
  endtask

  // A swap armed at a future base time while the old list runs
  task automatic test_swap_future();
    pgt_gate_list old_list = new_list(now_ns() + 12_000, 3, 1500, 1000);
    pgt_gate_list new_list_value;
    longint base;
    set_entry(old_list, 0, 8'h80, 1, 3000);
    set_entry(old_list, 1, 8'h7F, 2, 5000);
    set_entry(old_list, 2, 8'h00, 0, 2000);
    close_cycle(old_list);
    min_sleep = 1000;
    for (int p = 0; p < 8; p++) begin
      start_list(p, old_list);
    end
    run_ns(15_000);

    // Every port swaps at one base time, which falls inside an old open entry
    base = old_list.base + 4 * old_list.cycle + 1500;
    new_list_value = new_list(base, 3, 1500, 1000);
    set_entry(new_list_value, 0, 8'h80, 0, 2000);
    set_entry(new_list_value, 1, 8'h00, 0, 4000);
    set_entry(new_list_value, 2, 8'h3F, 2, 3000);
    close_cycle(new_list_value);
    for (int p = 0; p < 8; p++) begin
      write_list(p, new_list_value);
      commit(p);
    end
    while (now_ns() < base + 3 * new_list_value.cycle) @(posedge clk);
    for (int p = 0; p < 8; p++) begin
      if (check_swaps(p, 2) && (swap_time[p] > base + 20 || swap_time[p] < base - 420))
        fail($sformatf("port %0d swap at %0d ns from its base time", p, swap_time[p] - base));
    end
    note($sformatf("swap pulses %0d ns from the base time on port 7", swap_time[7] - base));
  endtask

  // A base time in the past moves to the next cycle start
  task automatic test_swap_past();
    pgt_gate_list list = new_list(now_ns() - 107_000, 2, 0, 1000);
    set_entry(list, 0, 8'h0F, 0, 9000);
    set_entry(list, 1, 8'hF0, 0, 11_000);
    close_cycle(list);
    enable(6, 1);
    write_list(6, list);
    commit(6);
    if (expected_base[6] - commit_time[6] < 6000)
      note("moved base time lies within the free window, result not judged");
    run_ns(60_000);
    if (swaps_seen[6] != 1) fail($sformatf("port 6 swapped %0d times", swaps_seen[6]));
    else if (swap_time[6] > expected_base[6] + 20 || swap_time[6] < expected_base[6] - 420)
      fail($sformatf("port 6 swap %0d ns from the moved base time", swap_time[6] -
                     expected_base[6]));
  endtask

  // Steps forward and backward across a gate edge
  task automatic test_step();
    pgt_gate_list list = new_list(now_ns() + 10_000, 3, 800, 1000);
    set_entry(list, 0, 8'h80, 1, 2000);
    set_entry(list, 1, 8'h7F, 2, 3000);
    set_entry(list, 2, 8'h00, 0, 5000);
    close_cycle(list);
    min_sleep = 1000;
    for (int p = 0; p < 8; p++) begin
      start_list(p, list);
    end
    run_ns(20_000);

    // Forward over the close of entry 0, then back over it
    while ((now_ns() - list.base) % list.cycle < 1900 ||
           (now_ns() - list.base) % list.cycle > 1950) @(posedge clk);
    step_to(now_ns() + 300);
    check_realigned();
    run_ns(15_000);
    while ((now_ns() - list.base) % list.cycle < 2050 ||
           (now_ns() - list.base) % list.cycle > 2100) @(posedge clk);
    step_to(now_ns() - 400);
    check_realigned();
    run_ns(15_000);

    // Forward by several cycles into the silent run
    step_to(now_ns() + 7 * list.cycle + 1234);
    check_realigned();
    run_ns(25_000);
  endtask

  task automatic check_realigned(bit [7:0] listed = 8'hFF);
    repeat (100 * 8 + 8) @(posedge clk);
    for (int p = 0; p < 8; p++)
      if (listed[p] && !step_seen[p]) fail($sformatf("port %0d never showed realignment after the step", p));
    step_cycle = 0;
  endtask

  // Random lists on every port with swaps at random base times
  task automatic test_random();
    for (int round = 0; round < 3; round++) begin
      longint base = now_ns() + 12_000 + $urandom_range(0, 8000);
      longint stop = 0;
      for (int p = 0; p < 8; p++) begin
        pgt_gate_list list;
        int length = $urandom_range(1, 12);
        list = new_list(base + $urandom_range(0, 3000), length, $urandom_range(0, 2500),
                        $urandom_range(600, 2500));
        for (int k = 0; k < length; k++) begin
          int op = $urandom_range(0, 5);
          bit [7:0] gates = $urandom_range(0, 3) == 0 ? 8'h00 : 8'($urandom);
          set_entry(list, k, gates, op < 4 ? 0 : op == 4 ? 1 : 2, $urandom_range(512, 4000));
        end
        list.op[0] = 0;
        close_cycle(list);
        if ($urandom_range(0, 3) == 0) list.cycle -= $urandom_range(0, list.interval[length-1]);
        if ($urandom_range(0, 3) == 0) list.cycle += $urandom_range(0, 2000);
        avoid_release_in_advance(list);
        min_sleep = $urandom_range(500, 3000);
        if (trace) begin
          string text = "";
          for (int k = 0; k < length; k++)
            text = {text, $sformatf(" %02x/%0d/%0d", list.gates[k], list.op[k], list.interval[k])};
          note($sformatf("port %0d list at %0d: cycle %0d, advance %0d, wake %0d, sleep %0d:%s", p,
                         list.base % NS_PER_SECOND, list.cycle, list.hold_advance, list.wake_lead,
                         min_sleep, text));
        end
        if (round == 0) enable(p, 1);
        write_list(p, list);
        commit(p, 0);
        if (list.base + 3 * list.cycle > stop) stop = list.base + 3 * list.cycle;
      end
      cycles(2100);
      while (now_ns() < stop) @(posedge clk);
      if (round == 1) begin
        step_to(now_ns() + $urandom_range(1000, 50_000));
        check_realigned();
        run_ns(20_000);
      end
    end
  endtask

  // A release inside the advance before a hold makes the falling edge a matter of reading
  function automatic void avoid_release_in_advance(pgt_gate_list list);
    for (int k = 0; k < list.length; k++) begin
      longint start = list.offset(k);
      if (list.op[k] != OP_HOLD || start < 0) continue;
      for (int j = 0; j < list.length; j++) begin
        longint other = list.offset(j);
        longint distance = (start - other + list.cycle) % list.cycle;
        if (j != k && list.op[j] == OP_RELEASE && other >= 0 &&
            distance <= list.hold_advance + 64)
          list.op[j] = OP_SET;
      end
    end
  endfunction

  // A swap armed while classes 0 to 3 never close in the old list. The new list keeps
  // them open for 10 ms, longer than a close time can count.
  task automatic test_swap_long();
    pgt_gate_list old_list = new_list(now_ns() + 12_000, 2, 0, 1000);
    pgt_gate_list long_list;
    longint base;
    set_entry(old_list, 0, 8'hFF, 0, 3000);
    set_entry(old_list, 1, 8'h0F, 0, 2000);
    close_cycle(old_list);
    enable(3, 1);
    write_list(3, old_list);
    commit(3);
    run_ns(15_000);

    // Swap inside an old entry that keeps every gate open
    base = old_list.base + 4 * old_list.cycle + 500;
    long_list = new_list(base, 2, 0, 1000);
    set_entry(long_list, 0, 8'hFF, 0, 10_000_000);
    set_entry(long_list, 1, 8'hF0, 0, 600_000);
    close_cycle(long_list);
    write_list(3, long_list);
    commit(3);
    while (now_ns() < base + 20_000) @(posedge clk);
    if (swaps_seen[3] != 2) fail($sformatf("port 3 swapped %0d times", swaps_seen[3]));
    note($sformatf("swap %0d ns from the base time", swap_time[3] - base));
  endtask

  // Clearing the enable cancels an armed swap and opens every gate
  task automatic test_disable();
    pgt_gate_list list = new_list(now_ns() + 10_000, 2, 0, 1000);
    set_entry(list, 0, 8'h01, 0, 3000);
    set_entry(list, 1, 8'h00, 0, 3000);
    close_cycle(list);
    enable(1, 1);
    write_list(1, list);
    commit(1);
    run_ns(25_000);
    list.base = now_ns() + 20_000;
    write_list(1, list);
    commit(1);
    run_ns(3000);
    enable(1, 0);
    run_ns(25_000);
    if (swaps_seen[1] != 1) fail($sformatf("port 1 swapped %0d times", swaps_seen[1]));
  endtask

  // Sum of a PTP time and a signed offset in ns, carried through all 48 bits of the seconds
  function automatic bit [79:0] time_plus(bit [79:0] at, longint delta);
    longint sum = longint'(at[31:0]) + delta;
    longint carry = sum / NS_PER_SECOND;
    if (sum < 0 && carry * NS_PER_SECOND != sum) carry--;
    return {at[79:32] + 48'(carry), 32'(sum - carry * NS_PER_SECOND)};
  endfunction

  bit [79:0] adder_expected[int];

  // Compare every sum with the reference as it leaves the adder
  always @(posedge clk) begin
    if (rst_n && adder_out_valid) begin
      checks["time_add"]++;
      if (!adder_expected.exists(int'(adder_out_tag))) begin
        mismatches["time_add"]++;
        fail($sformatf("adder gave a sum for tag %0d that was never sent", adder_out_tag));
      end else begin
        if (adder_out_time !== adder_expected[int'(adder_out_tag)]) begin
          mismatches["time_add"]++;
          fail($sformatf("adder sum %0d s %0d ns, expected %0d s %0d ns", adder_out_time[79:32],
                         adder_out_time[31:0], adder_expected[int'(adder_out_tag)][79:32],
                         adder_expected[int'(adder_out_tag)][31:0]));
        end
        adder_expected.delete(int'(adder_out_tag));
      end
    end
  end

  task automatic add_once(bit [47:0] sec, longint ns, longint delta, int tag);
    @(negedge clk);
    adder_valid = 1'b1;
    adder_time = {sec, 32'(ns)};
    adder_delta = 34'(delta);
    adder_tag = 16'(tag);
    adder_expected[tag] = time_plus({sec, 32'(ns)}, delta);
    @(negedge clk);
    adder_valid = 1'b0;
  endtask

  // Carries both ways, with and without a carry out of the low 24 bits of the seconds
  task automatic test_time_add();
    bit [47:0] sec;
    longint ns;
    longint delta;
    int tag = 0;
    note("carries out of the nanoseconds");
    add_once(48'h0000_1200_0005, 100, -200, tag++);
    add_once(48'h0000_1200_0005, 999_999_900, 200, tag++);
    add_once(48'h0000_1200_0005, 500, -64'sd3_500_000_000, tag++);
    add_once(48'h0000_1200_0005, 500, 64'sd7_999_999_999, tag++);
    note("borrows and carries across the low seconds");
    add_once(48'h0000_1300_0000, 100, -200, tag++);
    add_once(48'h0000_1300_0002, 0, -64'sd8_589_934_592, tag++);
    add_once(48'h0000_12FF_FFFF, 999_999_900, 200, tag++);
    add_once(48'h0000_12FF_FFFE, 900_000_000, 64'sd8_589_934_591, tag++);
    add_once(48'h0000_0100_0000, 0, -1, tag++);
    add_once(48'h0000_0000_0000, 0, -1, tag++);
    add_once(48'hFFFF_FFFF_FFFF, 999_999_999, 1, tag++);
    note("no carry at all");
    add_once(48'h0000_1300_0000, 0, 0, tag++);
    add_once(48'h0000_1300_0000, 999_999_999, -999_999_999, tag++);

    // Random sums, half of them with low seconds at a borrow or carry edge
    note("random sums");
    for (int i = 0; i < 2000; i++) begin
      sec = 48'({$urandom, $urandom});
      case ($urandom_range(0, 3))
        0: sec[23:0] = 24'h00_0000 + 24'($urandom_range(0, 9));
        1: sec[23:0] = 24'hFF_FFFF - 24'($urandom_range(0, 9));
        default: ;
      endcase
      ns = longint'($urandom_range(0, 999_999_999));
      delta = longint'($urandom) * 4 + longint'($urandom_range(0, 3)) - 64'sd8_589_934_592;
      add_once(sec, ns, delta, tag++);
    end
    cycles(8);
    if (adder_expected.size() != 0)
      fail($sformatf("%0d sums never left the adder", adder_expected.size()));
    note($sformatf("%0d sums checked", checks["time_add"]));
  endtask

  // Base time of a list that reaches a position in its cycle at a given time, the first such
  // base time at or after a floor
  function automatic longint base_for(longint floor_ns, longint at, longint position,
                                      longint cycle);
    longint shift = (at - position - floor_ns) % cycle;
    if (shift < 0) shift += cycle;
    return floor_ns + shift;
  endfunction

  // Steps into a silent run and into an open entry that began in the previous second. Ports
  // 0 and 2 land 70,000 ns into the cycle, ports 1 and 3 15,000 ns into it, and ports 4 and 5
  // take an armed swap at the realignment at those positions.
  task automatic test_step_second();
    longint cycle = 120_000;
    longint target = (now_ns() / NS_PER_SECOND + 1) * NS_PER_SECOND + 5000;
    longint position[6] = '{70_000, 15_000, 70_000, 15_000, 70_000, 15_000};
    pgt_gate_list list;
    min_sleep = 2000;
    for (int p = 0; p < 6; p++) begin
      list = new_list(0, 2, 0, 1000);
      set_entry(list, 0, 8'hFF, 0, 20_000);
      set_entry(list, 1, 8'h00, 0, 100_000);
      close_cycle(list);
      if (p < 4) list.base = base_for(now_ns() + 15_000, target, position[p], cycle);
      else list.base = base_for(target - 400_000_000, target, position[p], cycle);
      start_list(p, list);
    end
    run_ns(cycle + 40_000);

    step_to(target);
    note("stepped to 5,000 ns after a seconds boundary");
    check_realigned(8'h3F);
    for (int p = 4; p < 6; p++)
      if (swaps_seen[p] != 1) fail($sformatf("port %0d swapped %0d times at the step", p,
                                             swaps_seen[p]));
    run_ns(cycle + 20_000);
  endtask

  // Base times from 200 us before the commit write to just inside the commit lead. Each one
  // must move to the first cycle start at or after the write plus 8,000 ns.
  task automatic test_base_lead();
    longint offset[8] = '{-200_000, -37_123, -5000, 0, 2000, 3204, 6000, 7990};
    pgt_gate_list list;
    min_sleep = 2000;
    for (int p = 0; p < 8; p++) begin
      list = new_list(now_ns() + offset[p], 2, 0, 1000);
      set_entry(list, 0, 8'h0F, 0, 3000);
      set_entry(list, 1, 8'hF0, 0, 5000);
      close_cycle(list);
      start_list(p, list);
      if (expected_base[p] < commit_time[p] + 8000)
        fail($sformatf("model base of port %0d lies within the commit lead", p));
    end
    run_ns(30_000);
    for (int p = 0; p < 8; p++) begin
      check_swap_time(p, 1);
    end
    note($sformatf("port 5 swapped %0d ns after its commit write", swap_time[5] - commit_time[5]));
  endtask

  // A commit write while lpi_req is high lengthens the commit lead by the operating wake lead.
  // The base time asked for lies 10,000 ns after the write, inside 8,000 plus 3,000 ns, so it
  // moves a whole cycle on, past the end of the silent run.
  task automatic test_lpi_lead();
    pgt_gate_list old_list = new_list(now_ns() + 15_000, 2, 0, 3000);
    pgt_gate_list list;
    min_sleep = 2000;
    set_entry(old_list, 0, 8'h80, 0, 5000);
    set_entry(old_list, 1, 8'h00, 0, 45_000);
    close_cycle(old_list);
    for (int p = 0; p < 4; p++) begin
      start_list(p, old_list);
    end
    run_ns(60_000);

    // Commit 8 us into a silent run
    while ((now_ns() - old_list.base) % old_list.cycle < 13_000) @(posedge clk);
    list = new_list(now_ns() + 10_000, 2, 0, 2500);
    set_entry(list, 0, 8'h81, 0, 5000);
    set_entry(list, 1, 8'h00, 0, 45_000);
    close_cycle(list);
    for (int p = 0; p < 4; p++) begin
      if (!gsc_lpi[p]) fail($sformatf("port %0d requests no LPI at the commit write", p));
      write_list(p, list);
      commit(p);
      if (expected_base[p] - commit_time[p] < 11_000)
        fail($sformatf("model base of port %0d lies within the lengthened lead", p));
    end
    run_ns(2 * list.cycle);
    for (int p = 0; p < 4; p++) begin
      check_swap_time(p, 2);
    end
    note($sformatf("port 3 swapped %0d ns after its commit write", swap_time[3] - commit_time[3]));
  endtask

  // A CYCLE above 2^31 - 1 ns runs as 2^31 - 1 ns. A step to 5,000 ns into the second cycle
  // lands in the open entry 0.
  task automatic test_long_cycle();
    pgt_gate_list list = new_list(now_ns() + 15_000, 2, 0, 1000);
    longint used = 64'h7FFF_FFFF;
    min_sleep = 2000;
    set_entry(list, 0, 8'h80, 0, 20_000);
    set_entry(list, 1, 8'h00, 0, 64'hFFFF_FFFF);
    list.cycle = 64'd3_000_000_000;
    enable(4, 1);
    write_list(4, list);
    commit(4);
    run_ns(45_000);
    step_to(expected_base[4] + used + 5000);
    note("stepped to 5,000 ns into the second cycle of 2^31 - 1 ns");
    check_realigned(8'h10);
    if (gsc_status[4*11+:6] != 6'd0)
      fail($sformatf("port 4 shows entry %0d after the step", gsc_status[4*11+:6]));
    run_ns(40_000);
  endtask

  // A step a few cycles after a commit write. The new list's base time lies 300 us ahead and
  // the step passes it by 100 us, so the swap comes at the realignment after the commit.
  task automatic test_step_in_commit();
    pgt_gate_list old_list = new_list(now_ns() + 12_000, 2, 0, 1000);
    pgt_gate_list list;
    min_sleep = 2000;
    set_entry(old_list, 0, 8'h0F, 0, 20_000);
    set_entry(old_list, 1, 8'hF0, 0, 20_000);
    close_cycle(old_list);
    for (int p = 5; p < 8; p++) begin
      start_list(p, old_list);
    end
    run_ns(45_000);

    list = new_list(now_ns() + 300_000, 12, 0, 1000);
    for (int k = 0; k < 12; k++) set_entry(list, k, 8'(1 << (k % 8)), 0, 600 + 170 * k);
    close_cycle(list);
    for (int p = 5; p < 8; p++) write_list(p, list);
    for (int p = 5; p < 8; p++) commit(p, 0);
    cycles(5);
    step_to(list.base + 100_000);
    note("stepped 100 us past the new base time during the commit");

    // Allow the commit before the realignment
    for (int p = 5; p < 8; p++) realign_deadline[p] = cycle + 2000;
    repeat (2000) @(posedge clk);
    for (int p = 5; p < 8; p++) begin
      if (gsc_commit_pending[p] || gsc_realigning[p])
        fail($sformatf("port %0d still commits or realigns 2,000 cycles after the step", p));
      if (gsc_swap_armed[p]) fail($sformatf("port %0d still has its swap armed", p));
      void'(check_swaps(p, 2));
    end
    step_cycle = 0;
    run_ns(2 * list.cycle + 10_000);
  endtask

  // Commits placed one core cycle apart across an entry fetch, so that one of them has its
  // pass write the admin entry 0 in the cycle the fetch would read it. The list cycle is a
  // whole number of 5 ns, so every entry start keeps its phase against the core clock.
  task automatic test_commit_fetch();
    pgt_gate_list list = new_list(now_ns() + 12_000, 2, 0, 1000);
    int port = 4;
    longint boundary;
    set_entry(list, 0, 8'h33, 0, 1500);
    set_entry(list, 1, 8'hCC, 0, 2500);
    close_cycle(list);
    enable(port, 1);
    write_list(port, list);
    commit(port);
    run_ns(14_000);

    // Step the commit write back by one cycle in each round
    for (int round = 0; round < 36; round++) begin
      boundary = list.base + 1500 +
          ((now_ns() + 1000 - list.base) / list.cycle + 1) * list.cycle;
      while (now_ns() < boundary - 60) @(posedge clk);
      cycles(round);
      list.base += ((now_ns() + 10_000 - list.base) / list.cycle + 1) * list.cycle;
      write_list(port, list);
      commit(port);
      while (now_ns() < expected_base[port] + 500) @(posedge clk);
      if (round % 12 == 11) note($sformatf("%0d commits placed", round + 1));
    end
    if (swaps_seen[port] != 37)
      fail($sformatf("port %0d swapped %0d times", port, swaps_seen[port]));
  endtask

  // Clearing the enable of a port while it realigns after a step
  task automatic test_disable_realign();
    pgt_gate_list list = new_list(now_ns() + 10_000, 3, 800, 1000);
    int waited = 0;
    set_entry(list, 0, 8'h80, 1, 2000);
    set_entry(list, 1, 8'h7F, 2, 3000);
    set_entry(list, 2, 8'h00, 0, 5000);
    close_cycle(list);
    min_sleep = 1000;
    for (int p = 0; p < 8; p++) begin
      start_list(p, list);
    end
    run_ns(20_000);

    // Disable port 7, the last to realign, as soon as it shows the realignment
    step_to(now_ns() + 2345);
    while (!gsc_realigning[7] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!gsc_realigning[7]) fail("port 7 never showed realignment after the step");
    enable(7, 0);
    note($sformatf("port 7 disabled %0d cycles after the step", cycle - step_cycle));
    check_realigned();
    run_ns(15_000);
    if (gsc_realigning[7] || gsc_open[7*8+:8] != 8'hFF) fail("port 7 not idle after the disable");
  endtask

  // A set-and-hold entry 0 raises hold one hold advance before the base time, at a swap on
  // port 2 and for the first list of port 3
  task automatic test_hold_entry();
    pgt_gate_list old_list = new_list(now_ns() + 10_000, 2, 0, 1000);
    pgt_gate_list list;
    longint base;
    longint expected[2];
    longint rise[2] = '{-1, -1};
    set_entry(old_list, 0, 8'h0F, 0, 3000);
    set_entry(old_list, 1, 8'h01, 0, 2000);
    close_cycle(old_list);
    enable(2, 1);
    write_list(2, old_list);
    commit(2);
    run_ns(12_000);

    // Arm both lists
    base = now_ns() + 30_000;
    list = new_list(base, 2, 2000, 1000);
    set_entry(list, 0, 8'hF0, 1, 4000);
    set_entry(list, 1, 8'hFF, 2, 4000);
    close_cycle(list);
    write_list(2, list);
    commit(2);
    enable(3, 1);
    list.base = base + 5000;
    write_list(3, list);
    commit(3);

    // Take the first rise of each port
    expected[0] = base - list.hold_advance;
    expected[1] = base + 5000 - list.hold_advance;
    while (now_ns() < base + 5000 + 100) begin
      @(posedge clk);
      if (rise[0] < 0 && gsc_hold[2]) rise[0] = now_ns();
      if (rise[1] < 0 && gsc_hold[3]) rise[1] = now_ns();
    end
    for (int i = 0; i < 2; i++) begin
      note($sformatf("port %0d hold rose %0d ns before its base time", i + 2,
                     expected[i] + list.hold_advance - rise[i]));
      if (rise[i] < expected[i] - 60 || rise[i] > expected[i] + 20)
        fail($sformatf("port %0d hold rose %0d ns after the hold advance point", i + 2,
                       rise[i] - expected[i]));
    end
    run_ns(3 * list.cycle);
  endtask

  // A commit far ahead while a silent run of an endless silent list continues into a silent
  // entry 0 after the swap. The third list's minimum sleep is long enough to make the run
  // short by its threshold.
  task automatic test_silent_commit();
    pgt_gate_list silent_list = new_list(now_ns() + 10_000, 1, 0, 1000);
    pgt_gate_list run_list;
    pgt_gate_list far_list;
    int port = 5;
    longint wake;
    longint last_lpi = -1;
    set_entry(silent_list, 0, 8'h00, 0, 6000);
    close_cycle(silent_list);
    min_sleep = 5000;
    enable(port, 1);
    write_list(port, silent_list);
    commit(port);
    run_ns(12_000);

    // Continue the run by 5 us of silence, then open class 0
    run_list = new_list(now_ns() + 15_000, 2, 0, 1200);
    set_entry(run_list, 0, 8'h00, 0, 5000);
    set_entry(run_list, 1, 8'h01, 0, 20_000);
    close_cycle(run_list);
    write_list(port, run_list);
    commit(port);
    while (swaps_seen[port] < 2 && now_ns() < run_list.base + 1000) @(posedge clk);
    if (swaps_seen[port] < 2) fail("the second list never swapped in");

    // Commit a third list 500 ns into the run's tail
    run_ns(500);
    far_list = new_list(now_ns() + 100_000, 1, 0, 1500);
    set_entry(far_list, 0, 8'h01, 0, 4000);
    close_cycle(far_list);
    min_sleep = 200_000;
    write_list(port, far_list);
    commit(port);

    // Low-power idle lasts until the wake lead before the run ends
    wake = run_list.base + 5000 - run_list.wake_lead;
    while (now_ns() < wake + 1000) begin
      @(posedge clk);
      if (gsc_lpi[port]) last_lpi = now_ns();
    end
    note($sformatf("LPI fell %0d ns before the wake point", wake - last_lpi));
    if (last_lpi < wake - 60 || last_lpi > wake + 20)
      fail($sformatf("LPI fell %0d ns from the wake point", last_lpi - wake));
    run_ns(2 * run_list.cycle);
  endtask

  // Every port swaps a few nanoseconds after an old entry starts, all within 60 ns, with hold
  // up from the old list and a waiting opening of the new entry 0
  task automatic test_swap_cut();
    pgt_gate_list old_list = new_list(now_ns() + 10_000, 2, 1000, 1000);
    pgt_gate_list list;
    longint cut[8] = '{30, 2, 1, 16, 30, 45, 60, 3};
    longint bases[8];
    late_open_guard = 4;
    set_entry(old_list, 0, 8'h01, 2, 4000);
    set_entry(old_list, 1, 8'h41, 1, 4000);
    close_cycle(old_list);
    for (int p = 0; p < 8; p++) begin
      start_list(p, old_list);
    end
    run_ns(12_000);

    // Two rounds, the second from the lists swapped in by the first
    for (int p = 0; p < 8; p++) bases[p] = old_list.base;
    for (int round = 0; round < 2; round++) begin
      longint cycle = round == 0 ? old_list.cycle : list.cycle;
      longint entry = bases[0] + ((now_ns() + 40_000 - bases[0]) / cycle + 1) * cycle +
          (round == 0 ? 4000 : 5000);
      longint previous[8] = bases;
      for (int p = 0; p < 8; p++) begin
        bases[p] = entry + previous[p] - previous[0] + cut[p];
        list = new_list(bases[p], 3, 1000, 1000);
        set_entry(list, 0, 8'h80, 2, 2000);
        set_entry(list, 1, 8'h01, 0, 3000);
        set_entry(list, 2, 8'h41, 1, 3000);
        close_cycle(list);
        write_list(p, list);
        commit(p);
      end
      while (now_ns() < entry + 3 * list.cycle) @(posedge clk);
      for (int p = 0; p < 8; p++)
        if (swaps_seen[p] != round + 2)
          fail($sformatf("round %0d port %0d swapped %0d times", round, p, swaps_seen[p]));
    end
  endtask

  // Silent runs across the cycle end whose leading part alone, counted twice, would pass the
  // LPI threshold, and one that passes it once
  task automatic test_wrap_run();
    longint tail[4] = '{1000, 1000, 1000, 1500};
    longint wake[4] = '{500, 400, 600, 400};
    min_sleep = 2000;
    for (int p = 2; p < 6; p++) begin
      pgt_gate_list list = new_list(now_ns() + 15_000, 3, 0, wake[p-2]);
      set_entry(list, 0, 8'h00, 0, 1000);
      set_entry(list, 1, 8'h01, 0, 5000);
      set_entry(list, 2, 8'h00, 0, tail[p-2]);
      close_cycle(list);
      start_list(p, list);
    end
    run_ns(8 * 7500 + 20_000);
  endtask

  // Eight ports of 512 ns entries commit back to back, each with its base time at another
  // point of an entry, and swap while the others run
  task automatic test_swap_minimum();
    longint offset[8] = '{-300, 300, -30, 30, -100, 100, -20, 20};
    longint start = now_ns() + 10_000;
    pgt_gate_list list;
    late_open_guard = 4;
    for (int round = 0; round < 3; round++) begin
      longint written;
      for (int p = 0; p < 8; p++) begin
        list = new_list(round == 0 ? start : now_ns() + 8000 + 200 * p + offset[p] +
                        257 * round, 8, 0, 1000);
        for (int k = 0; k < 8; k++)
          set_entry(list, k, ((k < 4) != (round == 1) ? 8'h80 : 8'h00) | 8'h01 | 8'(2 << (k % 3)),
                    0, 512);
        close_cycle(list);
        if (round == 0) enable(p, 1);
        write_list(p, list);
        if (round == 0) commit(p);
      end
      if (round == 0) begin
        run_ns(15_000);
        continue;
      end

      // Commit writes 16 ns apart, each base time 8,000 ns plus an offset after its write
      written = now_ns();
      for (int p = 0; p < 8; p++) begin
        @(negedge clk);
        ports[p].admin.base = now_ns() + 8000 + offset[p] + 257 * round;
        cfg_gate_base[p*80+:80] = {48'(ports[p].admin.base / NS_PER_SECOND),
                                   32'(ports[p].admin.base % NS_PER_SECOND)};
        gcl_commit[p] = 1'b1;
        cfg_min_sleep = 24'(min_sleep);
        ports[p].admin.min_sleep = min_sleep;
        commit_time[p] = now_ns();
        expected_base[p] = ports[p].commit(now_ns());
        @(negedge clk);
        gcl_commit[p] = 1'b0;
        cycles(8);
      end
      note($sformatf("round %0d: eight commits written in %0d ns", round, now_ns() - written));
      run_ns(20_000);
      for (int p = 0; p < 8; p++)
        if (swaps_seen[p] != round + 1)
          fail($sformatf("round %0d port %0d swapped %0d times", round, p, swaps_seen[p]));
    end
  endtask

  // Swaps at the very start of an old entry. Class 7 is closed before the base time and opens
  // there, and on ports 1 and 3 class 1 stays open across it.
  task automatic test_swap_on_edge();
    pgt_gate_list old_list = new_list(now_ns() + 10_000, 2, 0, 1000);
    pgt_gate_list list;
    longint base;
    late_open_guard = 4;
    set_entry(old_list, 0, 8'h01, 0, 4000);
    set_entry(old_list, 1, 8'h03, 0, 4000);
    close_cycle(old_list);
    for (int p = 0; p < 4; p++) begin
      start_list(p, old_list);
    end
    run_ns(12_000);
    for (int round = 0; round < 2; round++) begin
      base = old_list.base + ((now_ns() + 30_000 - old_list.base) / old_list.cycle + 1) *
          old_list.cycle;
      for (int p = 0; p < 4; p++) begin
        list = new_list(base, 3, 0, 1000);
        if (p % 2 == 0) begin
          set_entry(list, 0, 8'h80, 0, 2000);
          set_entry(list, 1, 8'h01, 0, 3000);
          set_entry(list, 2, 8'h03, 0, 3000);
        end else begin
          set_entry(list, 0, 8'h03, 0, 2000);
          set_entry(list, 1, 8'h01, 0, 3000);
          set_entry(list, 2, 8'h03, 0, 3000);
        end
        close_cycle(list);
        write_list(p, list);
        commit(p);
      end
      run_ns(base + 2 * list.cycle - now_ns());
      old_list = list;
    end
    for (int p = 0; p < 4; p++)
      void'(check_swaps(p, 3));
  endtask

  // A list that opens a gate is armed inside the endless silent run of an all-silent list,
  // on a 10G and a 1G port, with two wake leads of the silent list
  task automatic test_arm_endless();
    pgt_gate_list list;
    min_sleep = 2000;
    for (int round = 0; round < 2; round++) begin
      longint base = now_ns() + 12_000;
      for (int p = 1; p < 6; p += 4) begin
        list = new_list(base, 1, 0, 2000 - 500 * round);
        set_entry(list, 0, 8'h00, 0, 5000);
        close_cycle(list);
        if (round == 0) enable(p, 1);
        write_list(p, list);
        commit(p);
      end
      run_ns(base + 10_000 - now_ns());
      base = now_ns() + 20_000;
      for (int p = 1; p < 6; p += 4) begin
        list = new_list(base, 2, 0, 1000);
        set_entry(list, 0, 8'h81, 0, 4000);
        set_entry(list, 1, 8'h00, 0, 4000);
        close_cycle(list);
        write_list(p, list);
        commit(p);
      end
      run_ns(base + 10_000 - now_ns());
    end
  endtask

  // A swap inside an open entry into a list whose leading silent run spans four entries. In
  // the first cycle that run is below the LPI threshold, and from the next cycle on the silent
  // tail of the cycle lifts it above.
  task automatic test_leading_run();
    pgt_gate_list old_list = new_list(now_ns() + 10_000, 2, 0, 1000);
    pgt_gate_list list;
    longint base;
    longint run_end;
    longint lpi_cycles[8];
    longint model_cycles[8];
    longint difference;
    min_sleep = 3000;
    set_entry(old_list, 0, 8'h01, 0, 3000);
    set_entry(old_list, 1, 8'h03, 0, 2000);
    close_cycle(old_list);
    for (int p = 1; p < 6; p += 4) begin
      start_list(p, old_list);
    end
    run_ns(12_000);

    // Arm the swap 1,000 ns into old entry 0
    base = old_list.base + ((now_ns() + 20_000 - old_list.base) / old_list.cycle + 1) *
        old_list.cycle + 1000;
    list = new_list(base, 6, 0, 500);
    for (int k = 0; k < 3; k++) set_entry(list, k, 8'h00, 0, 512);
    set_entry(list, 3, 8'h00, 0, 1500);
    set_entry(list, 4, 8'h01, 0, 3000);
    set_entry(list, 5, 8'h00, 0, 1000);
    close_cycle(list);
    for (int p = 1; p < 6; p += 4) begin
      write_list(p, list);
      commit(p);
    end

    // Add up LPI over the first leading run, in the design and in the model
    run_end = base + list.offset(4);
    foreach (lpi_cycles[p]) begin
      lpi_cycles[p] = 0;
      model_cycles[p] = 0;
    end
    while (now_ns() < base) @(posedge clk);
    while (now_ns() < run_end) begin
      @(posedge clk);
      for (int p = 1; p < 6; p += 4) begin
        if (gsc_lpi[p]) lpi_cycles[p]++;
        if (ports[p].lpi(now_ns())) model_cycles[p]++;
      end
    end
    for (int p = 1; p < 6; p += 4) begin
      difference = longint'(real'(lpi_cycles[p] - model_cycles[p]) * CORE_NS);
      note($sformatf("port %0d LPI high for %0d cycles of the first leading run, model %0d",
                     p, lpi_cycles[p], model_cycles[p]));
      if (difference > 60 || difference < -60)
        fail($sformatf("port %0d LPI over the first leading run is %0d ns off the model", p,
                       difference));
    end

    // Later cycles, where the run wraps
    run_ns(base + 4 * list.cycle - now_ns());
    for (int p = 1; p < 6; p += 4)
      void'(check_swaps(p, 2));
  endtask

  // A swap under a hold that the old list carries across it, into an entry 0 that closes
  // class 7. In later cycles the hold of entry 2 wraps into entry 0 and lasts into the long
  // silent entry 1, so entry 0 is quiet only with that hold.
  task automatic test_swap_held_quiet();
    pgt_gate_list old_list = new_list(now_ns() + 10_000, 2, 1000, 1000);
    pgt_gate_list list;
    longint base;
    min_sleep = 2000;
    set_entry(old_list, 0, 8'h80, 1, 3000);
    set_entry(old_list, 1, 8'h81, 0, 3000);
    close_cycle(old_list);
    for (int p = 0; p < 4; p += 2) begin
      start_list(p, old_list);
    end
    run_ns(12_000);

    // Arm the swap 1,000 ns into old entry 1
    base = old_list.base + ((now_ns() + 20_000 - old_list.base) / old_list.cycle + 1) *
        old_list.cycle + 4000;
    list = new_list(base, 3, 1000, 1000);
    set_entry(list, 0, 8'h01, 0, 2000);
    set_entry(list, 1, 8'h00, 2, 4000);
    set_entry(list, 2, 8'h80, 1, 2000);
    close_cycle(list);
    for (int p = 0; p < 4; p += 2) begin
      write_list(p, list);
      commit(p);
    end

    // Hold and the class 7 flag just before the base time
    while (now_ns() < base - 100) @(posedge clk);
    for (int p = 0; p < 4; p += 2) begin
      note($sformatf("port %0d before the swap: hold %0b, class 7 whole-frame flag %0b, model %0b",
                     p, gsc_hold[p], gsc_close_lpi[p*8+7], ports[p].close_lpi(7, now_ns())));
      if (!ports[p].hold(base)) fail($sformatf("model of port %0d carries no hold across the swap",
                                               p));
    end
    run_ns(base + 4 * list.cycle - now_ns());
    for (int p = 0; p < 4; p += 2)
      void'(check_swaps(p, 2));
  endtask

  // A step after a swap that carried a programmed hold into a list with no release and no
  // silent run. The hold never falls in the schedule, so it must stay high after realignment.
  task automatic test_step_held_swap();
    pgt_gate_list old_list = new_list(now_ns() + 10_000, 2, 1000, 1000);
    pgt_gate_list list;
    longint base;
    min_sleep = 2000;
    set_entry(old_list, 0, 8'h80, 1, 3000);
    set_entry(old_list, 1, 8'h7F, 0, 3000);
    close_cycle(old_list);
    start_list(0, old_list);
    run_ns(12_000);

    // Swap into one entry that keeps six classes open
    base = old_list.base + ((now_ns() + 12_000 - old_list.base) / old_list.cycle + 1) *
        old_list.cycle + 4000;
    list = new_list(base, 1, 1000, 1000);
    set_entry(list, 0, 8'h6C, 0, 2960);
    close_cycle(list);
    write_list(0, list);
    commit(0);
    run_ns(base + 10_000 - now_ns());
    note($sformatf("after the swap: hold %0b, model %0b", gsc_hold[0], ports[0].hold(now_ns())));
    if (!ports[0].hold(now_ns())) fail("model of port 0 carries no hold across the swap");

    // Step forward inside the new list
    step_to(now_ns() + 5000);
    check_realigned(8'h01);
    run_ns(200);
    note($sformatf("after the step: hold %0b, model %0b", gsc_hold[0], ports[0].hold(now_ns())));
    run_ns(10_000);
    void'(check_swaps(0, 2));
  endtask

  // Clearing the enable of port 7 before its turn to realign, and setting it again before that
  // turn. The disable cancels the realignment, so the port, which has no list left, must keep
  // every gate open and never show a realignment.
  task automatic test_enable_before_realign();
    pgt_gate_list list = new_list(now_ns() + 10_000, 3, 800, 1000);
    int shown = 0;
    int closed = 0;
    set_entry(list, 0, 8'h80, 1, 2000);
    set_entry(list, 1, 8'h7F, 2, 3000);
    set_entry(list, 2, 8'h00, 0, 5000);
    close_cycle(list);
    min_sleep = 1000;
    for (int p = 0; p < 8; p++) begin
      start_list(p, list);
    end
    run_ns(20_000);

    // Toggle the enable while ports 0 to 6 realign
    step_to(now_ns() + 2345);
    cycles(4);
    enable(7, 0);
    cycles(4);
    enable(7, 1);
    note($sformatf("port 7 enabled again %0d cycles after the step", cycle - step_cycle));

    // Watch port 7 up to the deadline of the last realignment
    repeat (100 * 8 + 8) begin
      @(posedge clk);
      if (gsc_realigning[7]) shown++;
      if (gsc_open[7*8+:8] != 8'hFF) closed++;
    end
    for (int p = 0; p < 7; p++)
      if (!step_seen[p]) fail($sformatf("port %0d never showed realignment after the step", p));
    step_cycle = 0;
    if (shown != 0) fail($sformatf("port 7 showed a cancelled realignment for %0d cycles", shown));
    if (closed != 0) fail($sformatf("port 7 had gates closed for %0d cycles without a list", closed));
    run_ns(15_000);
  endtask

  // Drop the enable of a port at a negedge, for one cycle or until it is set again, and tell
  // whether the reader grants a fetch of the port in the cycle that sees the disable
  task automatic disable_on_negedge(int port, bit pulse, output bit granted);
    granted = u_dut.engine_request[port] && u_dut.reader_grant[port];
    cfg_gate_enable[port] = 1'b0;
    ports[port].enable(0, now_ns());
    disable_cycle[port] = cycle;
    if (pulse) begin
      @(negedge clk);
      cfg_gate_enable[port] = 1'b1;
      ports[port].enable(1, now_ns());
    end
  endtask

  // Wait at negedges for a number of granted fetches of a port
  task automatic wait_grants(int port, int count);
    int grants = 0;
    int waited = 0;
    while (grants < count && waited < 20_000) begin
      @(negedge clk);
      waited++;
      if (u_dut.engine_request[port] && u_dut.reader_grant[port]) grants++;
    end
    if (grants < count) fail($sformatf("port %0d made only %0d fetches", port, grants));
  endtask

  // Enable a port again, commit a list 10 us ahead and check that it swaps at its base time.
  // Swaps are counted from 30 cycles after the disable, since one may show in its cycle.
  task automatic recommit_after_disable(int port, pgt_gate_list list, string round);
    int swaps_before;
    cycles(30);
    swaps_before = swaps_seen[port];
    enable(port, 1);
    list.base = now_ns() + 10_000;
    write_list(port, list);
    commit(port);
    while (now_ns() < expected_base[port] + 2 * list.cycle) @(posedge clk);
    if (swaps_seen[port] != swaps_before + 1)
      fail($sformatf("port %0d swapped %0d times after the disable of %s", port,
                     swaps_seen[port] - swaps_before, round));
    else if (swap_time[port] > expected_base[port] + 20 ||
             swap_time[port] < expected_base[port] - 420)
      fail($sformatf("port %0d swapped %0d ns from the base time after the disable of %s", port,
                     swap_time[port] - expected_base[port], round));
  endtask

  // Clearing the enable of port 6 in each cycle of a window around its fetches, first from
  // the first request of a list being armed and then at each grant after a commit over a
  // running list, and last for one cycle only at those grants. The disable drops the list and
  // any fetch in flight, so a later commit must swap at its base time.
  task automatic test_disable_in_fetch();
    int port = 6;
    int granted_disables = 0;
    int rounds = 0;
    string round;
    bit granted;
    int waited;
    pgt_gate_list list = new_list(0, 2, 0, 1000);
    set_entry(list, 0, 8'h0F, 0, 1000);
    set_entry(list, 1, 8'hF0, 0, 1500);
    close_cycle(list);
    min_sleep = 2000;

    // Disable from 0 to 11 cycles after the first request of a list being armed
    for (int offset = 0; offset < 12; offset++) begin
      enable(port, 0);
      cycles(20);
      enable(port, 1);
      list.base = now_ns() + 10_000;
      write_list(port, list);
      commit(port, 0);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!u_dut.engine_request[port] && waited < 4000);
      if (!u_dut.engine_request[port]) fail($sformatf("port %0d never fetched its list", port));
      repeat (offset) @(negedge clk);
      disable_on_negedge(port, 0, granted);
      granted_disables += granted;
      rounds++;
      note($sformatf("first list disabled %0d cycles after its first request, fetch granted %0b",
                     offset, granted));
      recommit_after_disable(port, list, $sformatf("first list offset %0d", offset));
    end

    // Disable at the grant of each of the first 12 fetches after a commit over a running list,
    // until the next commit and then for one cycle
    for (int pulse = 0; pulse < 2; pulse++) begin
      for (int target = 1; target <= 12; target++) begin
        list.base = now_ns() + 10_000;
        write_list(port, list);
        commit(port, 0);
        wait_grants(port, target);
        disable_on_negedge(port, pulse[0], granted);
        granted_disables += granted;
        rounds++;
        round = pulse ? $sformatf("one cycle at fetch %0d", target) :
            $sformatf("fetch %0d", target);
        note($sformatf("swap disabled at %s after the commit, fetch granted %0b", round, granted));
        recommit_after_disable(port, list, round);
      end
    end

    // Disable for one cycle at the first fetch of a list being armed
    enable(port, 0);
    cycles(20);
    enable(port, 1);
    list.base = now_ns() + 10_000;
    write_list(port, list);
    commit(port, 0);
    wait_grants(port, 1);
    disable_on_negedge(port, 1, granted);
    granted_disables += granted;
    rounds++;
    note($sformatf("first list disabled for one cycle at its first fetch, fetch granted %0b",
                   granted));
    recommit_after_disable(port, list, "one cycle at the first list");

    note($sformatf("%0d of %0d disables landed on a granted fetch", granted_disables, rounds));
    if (granted_disables == 0) fail("no disable landed on a granted fetch");
  endtask

  // A step while port 7 runs an all-silent list in low-power idle with a wake lead of
  // 2^32 - 1 ns, so that its realignment would take an armed swap whose base time lies up to
  // that much further ahead. Port 7 is disabled, enabled and committed again before its turn,
  // with a base time about 2^32 ns ahead. The disable cancels the realignment, so the swap
  // must stay armed. Port 7 is printed as it changes. The base time is moved by SHIFT ns
  // (+SHIFT=<ns>), whose default puts the end of a new entry a few cycles after a realignment
  // of port 7 would load it.
  task automatic test_rearm_before_realign();
    pgt_gate_list list = new_list(now_ns() + 10_000, 3, 800, 1000);
    pgt_gate_list silent_list = new_list(now_ns() + 10_000, 1, 0, 64'hFFFF_FFFF);
    pgt_gate_list new_list_value;
    longint target;
    longint shift = -2425;
    int shown = 0;
    bit [21:0] view;
    void'($value$plusargs("SHIFT=%d", shift));
    set_entry(list, 0, 8'h80, 1, 2000);
    set_entry(list, 1, 8'h7F, 2, 3000);
    set_entry(list, 2, 8'h00, 0, 5000);
    close_cycle(list);
    set_entry(silent_list, 0, 8'h00, 0, 8000);
    close_cycle(silent_list);
    min_sleep = 1000;
    for (int p = 0; p < 7; p++) begin
      start_list(p, list);
    end
    start_list(7, silent_list);
    run_ns(20_000);
    if (!gsc_lpi[7]) fail("port 7 requests no LPI before the step");

    // New list of port 7, written ahead of the step
    target = now_ns() + 2345;
    new_list_value = new_list(target + 64'hFFFF_FFFF + 6000 + shift, 3, 1000, 1000);
    set_entry(new_list_value, 0, 8'h01, 0, 2000);
    set_entry(new_list_value, 1, 8'h00, 2, 4000);
    set_entry(new_list_value, 2, 8'h80, 1, 2000);
    close_cycle(new_list_value);
    write_list(7, new_list_value);

    // Disable, enable and commit again while ports 0 to 6 realign
    step_to(target);
    cycles(4);
    enable(7, 0);
    cycles(4);
    enable(7, 1);
    commit(7);
    note($sformatf("port 7 armed again %0d cycles after the step", cycle - step_cycle));

    // Trace port 7 up to well past the deadline of the last realignment
    view = {gsc_close_lpi[7*8+:8], gsc_open[7*8+:8], gsc_status[7*11+:6]};
    repeat (2000) begin
      @(posedge clk);
      if (gsc_realigning[7]) shown++;
      if (gsc_swap_done[7]) note("port 7 swapped");
      if ({gsc_close_lpi[7*8+:8], gsc_open[7*8+:8], gsc_status[7*11+:6]} != view)
        note($sformatf("port 7 whole-frame flags %02x, gates %02x, armed %0b, entry %0d",
                       gsc_close_lpi[7*8+:8], gsc_open[7*8+:8], gsc_swap_armed[7],
                       gsc_status[7*11+:6]));
      view = {gsc_close_lpi[7*8+:8], gsc_open[7*8+:8], gsc_status[7*11+:6]};
    end
    for (int p = 0; p < 7; p++)
      if (!step_seen[p]) fail($sformatf("port %0d never showed realignment after the step", p));
    step_cycle = 0;
    note($sformatf("port 7 at the end: whole-frame flags %02x, gates %02x, armed %0b, entry %0d",
                   gsc_close_lpi[7*8+:8], gsc_open[7*8+:8], gsc_swap_armed[7],
                   gsc_status[7*11+:6]));
    if (shown != 0) fail($sformatf("port 7 showed a cancelled realignment for %0d cycles", shown));
    if (!gsc_swap_armed[7]) fail("port 7 has no swap armed for its base time");
    run_ns(10_000);
  endtask

  // Verdict
  task automatic finish_test();
    string line = "";
    foreach (checks[name]) begin
      line = {line, $sformatf(" %s %0d/%0d", name, checks[name] - mismatches[name], checks[name])};
    end
    note($sformatf("checks passed:%s", line));
    note($sformatf("worst close or hold time error %0d ns, longest annotation %0d cycles, %0d spare whole-frame flags",
                   worst_until_error, pending_longest, extra_flags));
    if (test_name == "time_add") begin
      if (checks["time_add"] == 0) fail("no sum was checked");
    end else if (checks.size() == 0 || checks["open"] == 0) begin
      fail("no gate was checked");
    end
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, first_error);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "annotate";
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    reset();
    trace = $test$plusargs("TRACE");
    void'($value$plusargs("REPORT_LIMIT=%d", report_limit));
    foreach (checks[name]) checks[name] = 0;
    checks["open"] = 0;
    mismatches["open"] = 0;
    $display("[0] %s: seed %0d", test_name, seed);

    // Quiet inputs and reset
    rst_n = 1'b0;
    cfg_gate_enable = '0;
    cfg_gate_base = '0;
    cfg_gate_cycle = '0;
    cfg_gate_length = '0;
    cfg_gate_hold_advance = '0;
    cfg_gate_wake_lead = '0;
    cfg_min_sleep = 24'd10000;
    gcl_write = '0;
    gcl_index = '0;
    gcl_entry = '0;
    gcl_commit = '0;
    q_port_busy = '1;
    foreach (swaps_seen[p]) swaps_seen[p] = 0;
    cycles(8);
    rst_n <= 1'b1;
    cycles(4);
    note("reset released");
    checking = 1;

    case (test_name)
      "annotate": test_annotate();
      "silent_hold": test_silent_hold();
      "lpi_runs": test_lpi_runs();
      "swap_future": test_swap_future();
      "swap_past": test_swap_past();
      "step": test_step();
      "random": test_random();
      "disable": test_disable();
      "swap_long": test_swap_long();
      "time_add": test_time_add();
      "step_second": test_step_second();
      "base_lead": test_base_lead();
      "lpi_lead": test_lpi_lead();
      "long_cycle": test_long_cycle();
      "step_in_commit": test_step_in_commit();
      "commit_fetch": test_commit_fetch();
      "disable_realign": test_disable_realign();
      "hold_entry": test_hold_entry();
      "silent_commit": test_silent_commit();
      "swap_cut": test_swap_cut();
      "wrap_run": test_wrap_run();
      "swap_minimum": test_swap_minimum();
      "swap_on_edge": test_swap_on_edge();
      "arm_endless": test_arm_endless();
      "leading_run": test_leading_run();
      "swap_held_quiet": test_swap_held_quiet();
      "step_held_swap": test_step_held_swap();
      "enable_before_realign": test_enable_before_realign();
      "disable_in_fetch": test_disable_in_fetch();
      "rearm_before_realign": test_rearm_before_realign();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  // Watchdog
  initial begin
    #(50_000_000);
    fail("watchdog expired");
    finish_test();
  end

endmodule
