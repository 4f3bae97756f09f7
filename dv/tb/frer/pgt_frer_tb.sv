// FRER unit testbench

`timescale 1ns / 1fs

module pgt_frer_tb;
  import pgt_model_pkg::*;

  `include "pgt_defs.vh"

  localparam real HALF_PERIOD = 0.8333;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int REPORT_LIMIT = 20;
  localparam int CANDIDATE_LIMIT = 512;
  localparam int COMMAND_TIMEOUT = 2000;

  localparam int EVENT_VISIT = 0;
  localparam int EVENT_COMMAND = 1;

  localparam [1:0] OP_READ = 2'd1;
  localparam [1:0] OP_WRITE = 2'd2;
  localparam [1:0] OP_RESET = 2'd3;

  // Work that may fall before or after a commit of the same handle
  typedef struct {
    int        kind;
    int        id;
    longint    start;
    longint    deadline;
    bit        latent_test;
    bit [15:0] threshold;
    int        op;
    int        counter;
    bit [31:0] cfg;
  } event_t;

  typedef struct packed {
    int        id;
    bit [31:0] cfg;
    bit [31:0] state;
    bit [31:0] count;
  } response_t;

  typedef struct {
    bit [PGT_CMT_WIDTH-1:0] data;
    longint                 in_cycle;
  } commit_t;

  typedef struct {
    bit [PGT_CMT_WIDTH-1:0] data;
    int                     gap;
  } stimulus_t;

  // One possible state of a handle, with the work it has not applied yet
  class pgt_candidate;
    frer_state_t state;
    event_t events[$];
    response_t responses[$];

    function pgt_candidate clone();
      pgt_candidate other = new;
      other.state = state;
      other.events = events;
      other.responses = responses;
      return other;
    endfunction

    function string key();
      string text;
      text = $sformatf("%h %0d %h %h %0d %h %0d %h", state.generated, state.take_any,
                       state.recov_seq, state.history, state.remaining, state.base, state.epoch,
                       frer_cfg_word(state));
      foreach (state.counts[i]) text = {text, $sformatf(" %0d", state.counts[i])};
      foreach (events[i]) text = {text, $sformatf(" e%0d.%0d", events[i].kind, events[i].id)};
      foreach (responses[i])
        text = {text, $sformatf(" r%0d %h %h %h", responses[i].id, responses[i].cfg,
                                responses[i].state, responses[i].count)};
      return text;
    endfunction
  endclass

  typedef pgt_candidate candidate_list_t[$];

  // Design ports
  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  logic                     in_ready;
  logic [PGT_CMT_WIDTH-1:0] in_data;
  logic                     out_valid;
  logic                     out_ready;
  logic [PGT_CMT_WIDTH-1:0] out_data;
  logic [             31:0] cfg_frer_latent;
  logic                     scan_tick;
  logic                     frer_cmd_valid;
  logic [              1:0] frer_cmd_op;
  logic [              7:0] frer_cmd_handle;
  logic [              3:0] frer_cmd_counter;
  logic [             31:0] frer_cmd_cfg;
  logic                     frer_cmd_done;
  logic [             31:0] frer_rsp_cfg;
  logic [             31:0] frer_rsp_state;
  logic [             31:0] frer_rsp_count;
  logic                     evt_frer_latent;
  logic                     frer_busy;

  // Stimulus and scoreboard
  stimulus_t                to_send              [$];
  commit_t                  in_flight            [$];
  pgt_candidate             candidates           [256][$];
  response_t                observed             [int];
  longint                   open_ticks           [$];
  int                       passed_epoch         [256][int];
  int                       pass_log             [256][$];
  int                       gap_left;
  int                       out_ready_percent;
  int                       tick_count;
  int                       command_id;
  bit                       command_open;
  longint                   command_start;
  int                       command_handle;
  bit                       command_done_seen;
  response_t                command_response;
  int                       latent_pulses;
  int                       commits_checked;
  int                       passes_seen;
  int                       discards_seen;
  int                       ambiguous_commits;
  bit                       check_reset_ports;
  bit                       settle_due;
  bit                       settle_handle        [256];

  // Run state
  string                    test_name;
  longint                   cycle;
  int                       error_count;
  string                    first_error;

  pgt_frer u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_data         (in_data),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_data        (out_data),
      .cfg_frer_latent (cfg_frer_latent),
      .scan_tick       (scan_tick),
      .frer_cmd_valid  (frer_cmd_valid),
      .frer_cmd_op     (frer_cmd_op),
      .frer_cmd_handle (frer_cmd_handle),
      .frer_cmd_counter(frer_cmd_counter),
      .frer_cmd_cfg    (frer_cmd_cfg),
      .frer_cmd_done   (frer_cmd_done),
      .frer_rsp_cfg    (frer_rsp_cfg),
      .frer_rsp_state  (frer_rsp_state),
      .frer_rsp_count  (frer_rsp_count),
      .evt_frer_latent (evt_frer_latent),
      .frer_busy       (frer_busy)
  );

  // Run the core clock at 600 MHz
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Record a failure and keep going
  function automatic void fail(string reason);
    if (error_count == 0) first_error = reason;
    if (error_count < REPORT_LIMIT) $display("[%0d] ERROR %s: %s", cycle, test_name, reason);
    error_count++;
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  // Commit record fields
  function automatic bit [PGT_CMT_WIDTH-1:0] make_commit(bit [2:0] status, bit hit,
                                                         bit [7:0] handle, bit rtag,
                                                         bit [15:0] seq);
    bit [PGT_CMT_WIDTH-1:0] data;
    for (int i = 0; i < PGT_CMT_WIDTH; i += 32) data[i+:32] = $urandom;
    data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH] = status;
    data[PGT_CMT_STREAM_HIT] = hit;
    data[PGT_CMT_HANDLE_LSB+:8] = handle;
    data[PGT_CMT_RTAG] = rtag;
    data[PGT_CMT_SEQ_LSB+:16] = seq;
    data[PGT_CMT_SEQ_VALID] = 1'b0;
    return data;
  endfunction

  function automatic bit [2:0] status_of(bit [PGT_CMT_WIDTH-1:0] data);
    return data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH];
  endfunction

  function automatic int handle_of(bit [PGT_CMT_WIDTH-1:0] data);
    return int'(data[PGT_CMT_HANDLE_LSB+:8]);
  endfunction

  function automatic string describe(bit [PGT_CMT_WIDTH-1:0] data);
    return $sformatf("status %0d hit %0d handle %0d rtag %0d seq %0d seq_valid %0d",
                     status_of(data), data[PGT_CMT_STREAM_HIT], handle_of(data),
                     data[PGT_CMT_RTAG], data[PGT_CMT_SEQ_LSB+:16], data[PGT_CMT_SEQ_VALID]);
  endfunction

  // Model state of every handle after reset
  function automatic void model_reset();
    for (int h = 0; h < 256; h++) begin
      pgt_candidate first = new;
      first.state = frer_reset_state();
      candidates[h].delete();
      candidates[h].push_back(first);
      passed_epoch[h].delete();
      pass_log[h].delete();
    end
    observed.delete();
    open_ticks.delete();
    tick_count = 0;
  endfunction

  function automatic candidate_list_t dedup(candidate_list_t list);
    bit seen[string];
    pgt_candidate kept[$];
    foreach (list[i]) begin
      string key = list[i].key();
      if (seen.exists(key)) continue;
      seen[key] = 1;
      kept.push_back(list[i]);
    end
    if (kept.size() > CANDIDATE_LIMIT) begin
      fail($sformatf("%0d model candidates for one handle, limit %0d", kept.size(),
                     CANDIDATE_LIMIT));
      kept = kept[0:CANDIDATE_LIMIT-1];
    end
    return kept;
  endfunction

  // Apply one pending event, returns 0 when a known response disagrees
  bit lenient = 0;

  function automatic bit apply_event(pgt_candidate c, int index);
    event_t work = c.events[index];
    c.events.delete(index);
    if (work.kind == EVENT_VISIT) begin
      void'(frer_visit(c.state, work.latent_test, work.threshold));
      return 1;
    end
    case (work.op)
      OP_READ: begin
        response_t response;
        response.id = work.id;
        response.cfg = frer_cfg_word(c.state);
        response.state = {c.state.recov_seq, c.state.generated};
        response.count = work.counter < 9 ? c.state.counts[work.counter] : 32'd0;
        if (observed.exists(work.id)) return lenient || response == observed[work.id];
        c.responses.push_back(response);
      end
      OP_WRITE: frer_configure(c.state, work.cfg);
      OP_RESET: frer_reset(c.state);
      default: ;
    endcase
    return 1;
  endfunction

  function automatic int first_event(pgt_candidate c, int kind);
    foreach (c.events[i]) if (c.events[i].kind == kind) return i;
    return -1;
  endfunction

  // Every order of pending events in front of a commit accepted in cycle accept_cycle
  function automatic candidate_list_t expand(int handle, longint accept_cycle,
                                             longint out_cycle);
    pgt_candidate work[$];
    pgt_candidate result[$];
    foreach (candidates[handle][i]) work.push_back(candidates[handle][i].clone());
    while (work.size() != 0) begin
      pgt_candidate c = work.pop_front();
      bit forced = 0;
      int visit;
      int command;
      foreach (c.events[i])
        if (c.events[i].deadline >= 0 && c.events[i].deadline < accept_cycle) forced = 1;
      if (!forced) result.push_back(c);
      visit = first_event(c, EVENT_VISIT);
      command = first_event(c, EVENT_COMMAND);
      if (visit >= 0 && c.events[visit].start < accept_cycle) begin
        pgt_candidate next = c.clone();
        if (apply_event(next, visit)) work.push_back(next);
      end
      if (command >= 0 && c.events[command].start <= out_cycle) begin
        pgt_candidate next = c.clone();
        if (apply_event(next, command)) work.push_back(next);
      end
      if (work.size() > 4 * CANDIDATE_LIMIT) work = dedup(work);
    end
    return dedup(result);
  endfunction

  // Expected output of one commit in one candidate
  function automatic bit [PGT_CMT_WIDTH-1:0] predict(pgt_candidate c,
                                                     bit [PGT_CMT_WIDTH-1:0] data,
                                                     output frer_verdict_t verdict);
    bit [PGT_CMT_WIDTH-1:0] expected = data;
    bit [15:0] seq = data[PGT_CMT_SEQ_LSB+:16];
    verdict = frer_commit(c.state, data[PGT_CMT_RTAG], seq);
    if (verdict == FRER_DISCARD)
      expected[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH] = PGT_STATUS_FRER_DISCARD;
    if (verdict == FRER_GENERATE) begin
      expected[PGT_CMT_SEQ_LSB+:16] = seq;
      expected[PGT_CMT_SEQ_VALID] = 1'b1;
    end
    return expected;
  endfunction

  // Check one commit leaving the unit
  function automatic void check_output(commit_t sent, bit [PGT_CMT_WIDTH-1:0] seen);
    pgt_candidate expanded[$];
    pgt_candidate after[$];
    pgt_candidate kept[$];
    frer_verdict_t verdicts[$];
    bit [PGT_CMT_WIDTH-1:0] first_expected;
    int handle = handle_of(sent.data);
    commits_checked++;

    // Pass bad status and non-stream commits untouched
    if (status_of(sent.data) != PGT_STATUS_OK || !sent.data[PGT_CMT_STREAM_HIT]) begin
      if (seen !== sent.data)
        fail($sformatf("commit changed: sent %s, seen %s", describe(sent.data), describe(seen)));
      return;
    end

    // Judge the commit in every candidate order
    expanded = expand(handle, sent.in_cycle, cycle);
    foreach (expanded[i]) begin
      frer_verdict_t verdict;
      bit [PGT_CMT_WIDTH-1:0] expected = predict(expanded[i], sent.data, verdict);
      if (i == 0) first_expected = expected;
      after.push_back(expanded[i]);
      if (expected === seen) begin
        kept.push_back(expanded[i]);
        verdicts.push_back(verdict);
      end
    end
    if (expanded.size() > 1) ambiguous_commits++;
    if (kept.size() == 0) begin
      fail($sformatf("handle %0d: sent %s, expected %s, seen %s", handle, describe(sent.data),
                     describe(first_expected), describe(seen)));
      candidates[handle] = dedup(after);
      return;
    end
    candidates[handle] = dedup(kept);
    if (status_of(seen) == PGT_STATUS_FRER_DISCARD) discards_seen++;
    else if (verdicts[0] == FRER_PASS) begin
      passes_seen++;
      pass_log[handle].push_back(int'(sent.data[PGT_CMT_SEQ_LSB+:16]));
      check_window(handle, sent.data[PGT_CMT_SEQ_LSB+:16]);
    end
  endfunction

  // No number passes twice between two resets of its stream
  function automatic void check_window(int handle, bit [15:0] seq);
    int epoch = candidates[handle][0].state.epoch;
    foreach (candidates[handle][i]) if (candidates[handle][i].state.epoch != epoch) epoch = -1;
    if (epoch >= 0 && passed_epoch[handle].exists(int'(seq)) &&
        passed_epoch[handle][int'(seq)] == epoch)
      fail($sformatf("handle %0d: number %0d passed twice without a reset", handle, seq));
    passed_epoch[handle][int'(seq)] = epoch;
  endfunction

  // Events whose commits are all out are applied in every order among themselves
  function automatic void settle(int handle);
    longint oldest = 64'h7FFF_FFFF_FFFF_FFFF;
    bit needed = 0;
    pgt_candidate work[$];
    pgt_candidate result[$];
    foreach (in_flight[i])
      if (handle_of(in_flight[i].data) == handle && in_flight[i].in_cycle < oldest)
        oldest = in_flight[i].in_cycle;
    foreach (candidates[handle][i])
      foreach (candidates[handle][i].events[j])
        if (candidates[handle][i].events[j].deadline >= 0 &&
            candidates[handle][i].events[j].deadline < oldest) needed = 1;
    if (!needed) return;
    foreach (candidates[handle][i]) work.push_back(candidates[handle][i]);
    while (work.size() != 0) begin
      pgt_candidate c = work.pop_front();
      bit forced = 0;
      int visit = first_event(c, EVENT_VISIT);
      int command = first_event(c, EVENT_COMMAND);
      foreach (c.events[j]) if (c.events[j].deadline >= 0 && c.events[j].deadline < oldest) forced = 1;
      if (!forced) begin
        result.push_back(c);
        continue;
      end
      if (visit >= 0) begin
        pgt_candidate next = c.clone();
        if (apply_event(next, visit)) work.push_back(next);
      end
      if (command >= 0) begin
        pgt_candidate next = c.clone();
        if (apply_event(next, command)) work.push_back(next);
      end
    end
    if (result.size() == 0) begin
      pgt_candidate first = candidates[handle][0];
      string text = "";
      foreach (first.events[j]) begin
        if (first.events[j].kind == EVENT_COMMAND && observed.exists(first.events[j].id)) begin
          response_t seen = observed[first.events[j].id];
          text = $sformatf("%s command %0d (op %0d select %0d) read cfg %08h state %08h count %0d,",
                           text, first.events[j].id, first.events[j].op, first.events[j].counter,
                           seen.cfg, seen.state, seen.count);
        end
      end
      fail($sformatf("handle %0d: no order of scan visits and commands gives what was seen:%s model cfg %08h state %04h_%04h counts %p",
                     handle, text, frer_cfg_word(first.state), first.state.recov_seq,
                     first.state.generated, first.state.counts));

      // Carry on from the model's view so that later checks stay meaningful
      lenient = 1;
      settle(handle);
      lenient = 0;
      return;
    end
    candidates[handle] = dedup(result);
  endfunction

  // A command response is known, so drop the orders that disagree with it
  function automatic void filter_response(int handle, response_t seen);
    pgt_candidate kept[$];
    observed[seen.id] = seen;
    foreach (candidates[handle][i]) begin
      bit keep = 1;
      foreach (candidates[handle][i].responses[j]) begin
        if (candidates[handle][i].responses[j].id == seen.id &&
            candidates[handle][i].responses[j] != seen) keep = 0;
      end
      if (keep) kept.push_back(candidates[handle][i]);
    end
    if (kept.size() == 0) begin
      response_t predicted;
      predicted.cfg = frer_cfg_word(candidates[handle][0].state);
      predicted.state = {candidates[handle][0].state.recov_seq, candidates[handle][0].state.generated};
      fail($sformatf("handle %0d: read gives cfg %08h state %08h count %0d, model cfg %08h state %08h",
                     handle, seen.cfg, seen.state, seen.count, predicted.cfg, predicted.state));
      return;
    end
    foreach (kept[i])
      foreach (kept[i].events[j])
        if (kept[i].events[j].id == seen.id && kept[i].events[j].kind == EVENT_COMMAND)
          kept[i].events[j].deadline = cycle;

    // Drop the checked response, so that orders which differ only in it merge
    foreach (kept[i])
      for (int j = kept[i].responses.size() - 1; j >= 0; j--)
        if (kept[i].responses[j].id == seen.id) kept[i].responses.delete(j);
    candidates[handle] = dedup(kept);
  endfunction

  function automatic void add_event(int handle, event_t work);
    foreach (candidates[handle][i]) candidates[handle][i].events.push_back(work);
  endfunction

  // Scan visits end at the first idle cycle after their tick
  function automatic void close_ticks();
    longint closing[$];
    while (open_ticks.size() != 0 && open_ticks[0] + 2 <= cycle) closing.push_back(open_ticks.pop_front());
    if (closing.size() == 0) return;
    settle_due = 1;
    foreach (settle_handle[h]) settle_handle[h] = 1;
    for (int h = 0; h < 256; h++)
      foreach (candidates[h][i])
        foreach (candidates[h][i].events[j])
          if (candidates[h][i].events[j].kind == EVENT_VISIT &&
              candidates[h][i].events[j].deadline < 0 &&
              candidates[h][i].events[j].start + 2 <= cycle)
            candidates[h][i].events[j].deadline = cycle;
  endfunction

  // Drive commits, watch outputs, commands, ticks and events every cycle
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
      $display("FAIL %s: %s", test_name, first_error);
      $finish;
    end
    if (!rst_n) begin
      if (check_reset_ports && in_ready === 1'b1) fail("in_ready high during reset");
      if (check_reset_ports && out_valid === 1'b1) fail("out_valid high during reset");
      in_valid <= 1'b0;
      out_ready <= 1'b0;
    end else begin

      // Pending work keeps the unit busy
      if ((in_flight.size() != 0 || (command_open && !frer_cmd_done && cycle > command_start)) &&
          frer_busy !== 1'b1)
        fail($sformatf("frer_busy low with %0d commits in flight%s", in_flight.size(),
                       command_open ? " and a command open" : ""));

      // Take the accepted commit
      if (in_valid && in_ready) begin
        in_flight.push_back('{data: in_data, in_cycle: cycle});
        in_valid <= 1'b0;
      end

      // Check the commit that leaves
      if (out_valid && out_ready) begin
        if (in_flight.size() == 0) fail($sformatf("commit out without one in: %s", describe(out_data)));
        else begin
          settle_handle[handle_of(in_flight[0].data)] = 1;
          check_output(in_flight.pop_front(), out_data);
        end
        settle_due = 1;
      end

      // Record ticks and commands
      if (scan_tick) begin
        event_t work;
        tick_count++;
        work.kind = EVENT_VISIT;
        work.id = tick_count;
        work.start = cycle;
        work.deadline = -1;
        work.latent_test = cfg_frer_latent[15:0] == 16'd1;
        work.threshold = cfg_frer_latent[31:16];
        if (cfg_frer_latent[15:0] > 16'd1) fail("the testbench models latent periods 0 and 1 only");
        for (int h = 0; h < 256; h++) add_event(h, work);
        open_ticks.push_back(cycle);
      end
      if (frer_cmd_valid) begin
        event_t work;
        work.kind = EVENT_COMMAND;
        work.id = command_id;
        work.start = cycle;
        work.deadline = -1;
        work.op = frer_cmd_op;
        work.counter = frer_cmd_counter;
        work.cfg = frer_cmd_cfg;
        command_open = 1;
        command_start = cycle;
        command_handle = frer_cmd_handle;

        // A new history length can bring numbers passed before back into the window
        if (frer_cmd_op == OP_WRITE) passed_epoch[frer_cmd_handle].delete();
        if (frer_cmd_op != 0) add_event(frer_cmd_handle, work);
      end
      if (frer_cmd_done) begin
        response_t seen;
        if (!command_open) fail("frer_cmd_done without a command");
        seen.id = command_id;
        seen.cfg = frer_rsp_cfg;
        seen.state = frer_rsp_state;
        seen.count = frer_rsp_count;
        command_response = seen;
        command_done_seen = 1;
        command_open = 0;
        if (seen.cfg !== frer_rsp_cfg || ^{frer_rsp_cfg, frer_rsp_state, frer_rsp_count} === 1'bx)
          note("response carries unknown bits");
        filter_response(command_handle, seen);
        settle_handle[command_handle] = 1;
        settle_due = 1;
        command_id++;
      end
      if (evt_frer_latent === 1'b1) latent_pulses++;

      // Close scans once the unit is idle, and resolve what is settled
      if (frer_busy === 1'b0 && open_ticks.size() != 0) close_ticks();
      if (settle_due) begin
        settle_due = 0;
        for (int h = 0; h < 256; h++) begin
          if (settle_handle[h]) begin
            settle_handle[h] = 0;
            settle(h);
          end
        end
      end

      // Present the next commit
      if (!in_valid || in_ready) begin
        if (to_send.size() != 0) begin
          if (gap_left < 0) gap_left = to_send[0].gap;
          if (gap_left == 0) begin
            stimulus_t next;
            next = to_send.pop_front();
            in_valid <= 1'b1;
            in_data <= next.data;
            gap_left = -1;
          end else gap_left--;
        end
      end
      out_ready <= ($urandom % 100) >= out_ready_percent;
    end
  end

  // Stimulus helpers
  task automatic send(bit [2:0] status, bit hit, int handle, bit rtag, bit [15:0] seq,
                      int gap = 0);
    to_send.push_back('{data: make_commit(status, hit, 8'(handle), rtag, seq), gap: gap});
  endtask

  task automatic send_good(int handle, bit [15:0] seq, int gap = 0);
    send(PGT_STATUS_OK, 1, handle, 1, seq, gap);
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain(int limit = 200000);
    int waited = 0;

    // Give a tick or a command of the last cycle time to raise frer_busy
    cycles(3);
    while ((to_send.size() != 0 || in_valid || in_flight.size() != 0 || frer_busy !== 1'b0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf("not idle after %0d cycles: %0d to send, %0d in flight, busy %b", limit,
                     to_send.size(), in_flight.size(), frer_busy));
    cycles(4);
  endtask

  task automatic pulse_tick();
    @(posedge clk);
    scan_tick <= 1'b1;
    @(posedge clk);
    scan_tick <= 1'b0;
  endtask

  // One command, waiting for its answer
  task automatic command(int op, int handle, int counter = 0, bit [31:0] cfg = 0,
                         output response_t response);
    int waited = 0;
    @(posedge clk);
    frer_cmd_valid <= 1'b1;
    frer_cmd_op <= 2'(op);
    frer_cmd_handle <= 8'(handle);
    frer_cmd_counter <= 4'(counter);
    frer_cmd_cfg <= cfg;
    command_done_seen = 0;
    @(posedge clk);
    frer_cmd_valid <= 1'b0;
    frer_cmd_op <= 2'($urandom);
    frer_cmd_handle <= 8'($urandom);
    while (!command_done_seen && waited < COMMAND_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!command_done_seen) begin
      fail($sformatf("command %0d on handle %0d not done within %0d cycles", op, handle,
                     COMMAND_TIMEOUT));
      command_open = 0;
      command_id++;
    end
    response = command_response;
  endtask

  function automatic bit [31:0] cfg_word(bit generate_seq, bit recover, int history,
                                         int timeout);
    return {16'(timeout), 3'd0, 5'(history - 1), 6'd0, recover, generate_seq};
  endfunction

  task automatic configure(int handle, bit generate_seq, bit recover, int history = 8,
                           int timeout = 0);
    response_t unused;
    command(OP_WRITE, handle, 0, cfg_word(generate_seq, recover, history, timeout), unused);
  endtask

  // Read every counter select of a handle, the model checks each answer
  task automatic read_all(int handle);
    response_t response;
    for (int select = 0; select < 16; select++) command(OP_READ, handle, select, 0, response);
  endtask

  task automatic expect_counter(int handle, int select, int value, string what);
    response_t response;
    command(OP_READ, handle, select, 0, response);
    if (response.count != value)
      fail($sformatf("handle %0d %s: counter %0d reads %0d, expected %0d", handle, what, select,
                     response.count, value));
  endtask

  task automatic expect_state(int handle, bit [15:0] recov_seq, bit [15:0] generated,
                              string what);
    response_t response;
    command(OP_READ, handle, 0, 0, response);
    if (response.state !== {recov_seq, generated})
      fail($sformatf("handle %0d %s: state %08h, expected %04h_%04h", handle, what,
                     response.state, recov_seq, generated));
  endtask

  `include "pgt_frer_tests.svh"

  // Sequencer
  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pass_through";
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    $display("[0] %s: start", test_name);
    cycle = 0;
    error_count = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    cfg_frer_latent = {16'd16, 16'd0};
    scan_tick = 1'b0;
    frer_cmd_valid = 1'b0;
    frer_cmd_op = '0;
    frer_cmd_handle = '0;
    frer_cmd_counter = '0;
    frer_cmd_cfg = '0;
    gap_left = -1;
    out_ready_percent = 0;
    command_id = 0;
    command_open = 0;
    latent_pulses = 0;
    commits_checked = 0;
    passes_seen = 0;
    discards_seen = 0;
    ambiguous_commits = 0;
    check_reset_ports = 1;
    settle_due = 0;
    model_reset();

    // Release reset on a clock edge
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    note("reset released");

    run_test();
    drain();
    finish_test();
  end

endmodule
