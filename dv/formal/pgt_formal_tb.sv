// Formal harnesses under random stimulus

`timescale 1ns / 1ps

module pgt_formal_tb;

  localparam integer CYCLES = 200000;

  logic         clk = 1'b0;
  logic         wr_clk = 1'b0;
  logic         rd_clk = 1'b0;
  logic         wr_valid;
  logic         rd_ready;
  logic         enable;
  logic [  7:0] request_offer;
  logic [  7:0] offer_valid;
  logic         out_ready;
  logic [ 31:0] stimulus;
  logic [ 31:0] more;
  logic [ 31:0] frer_draw;
  logic [  2:0] step_kind;
  logic [ 15:0] step_seq;
  logic [103:0] step_loose;
  logic [ 31:0] alloc_draw;
  logic [  7:0] alloc_request;
  logic         alloc_free;
  logic [  5:0] alloc_free_cell;
  logic [ 63:0] alloc_owned = 64'd0;
  logic [  7:0] bank_low = 8'd20;
  logic [  7:0] bank_high = 8'd12;
  logic [ 31:0] pipe_draw;
  logic [  2:0] pipe_kind;
  logic         pipe_handle;
  logic [ 15:0] pipe_seq;
  logic [ 31:0] pipe_cfg;
  logic [  2:0] pipe_length;
  int           pipe_cycle = 0;
  logic [ 31:0] guard_draw;
  logic [ 32:0] guard_close;
  logic [ 10:0] guard_hold;
  logic [ 31:0] guard_reload;
  logic [ 17:0] guard_config;
  logic [ 31:0] grant_draw;
  logic [ 63:0] grant_heads;
  logic [639:0] grant_lengths;
  logic [383:0] grant_cells;
  logic [ 31:0] start_draw;
  logic [ 31:0] start_more;
  logic         start_enable = 1'b1;
  logic [  7:0] start_path_map = 8'hf0;
  logic [  9:0] start_config = 10'd0;
  logic [ 87:0] start_lengths;

  always #1 clk = ~clk;
  always #1.3 wr_clk = ~wr_clk;
  always #1.7 rd_clk = ~rd_clk;

  pgt_fifo_formal u_fifo (
      .wr_clk  (wr_clk),
      .rd_clk  (rd_clk),
      .wr_valid(wr_valid),
      .rd_ready(rd_ready)
  );

  pgt_arbiter_formal u_arbiter (
      .clk          (clk),
      .enable       (enable),
      .request_offer(request_offer)
  );

  pgt_commit_order_formal u_commit_order (
      .clk        (clk),
      .offer_valid(offer_valid),
      .out_ready  (out_ready)
  );

  pgt_refcount_formal u_refcount (
      .clk               (clk),
      .read_offer        (stimulus[0]),
      .read_first        (stimulus[4:1]),
      .commit_offer      (stimulus[5]),
      .commit_set        (stimulus[6]),
      .commit_first      (stimulus[10:7]),
      .commit_offer_count(stimulus[13:11]),
      .abort_offer       (stimulus[14]),
      .abort_first       (stimulus[18:15]),
      .flush_offer       (stimulus[19]),
      .flush_first       (stimulus[23:20]),
      .room              (stimulus[24])
  );

  pgt_frer_step_formal u_frer_step (
      .clk  (clk),
      .kind (step_kind),
      .rtag (frer_draw[3]),
      .seq  (step_seq),
      .cfg  (more),
      .loose(step_loose)
  );

  pgt_alloc_formal u_alloc (
      .clk            (clk),
      .request        (alloc_request),
      .first          (alloc_draw[15:8]),
      .free_offer     (alloc_free),
      .free_offer_cell(alloc_free_cell),
      .bank_low       ({3'd0, bank_low}),
      .bank_high      ({3'd0, bank_high}),
      .bank_wake_lead (8'd3),
      .bank_holdoff   (8'd4)
  );

  pgt_frer_pipe_formal u_frer_pipe (
      .clk   (clk),
      .kind  (pipe_kind),
      .handle(pipe_handle),
      .rtag  (pipe_draw[3]),
      .seq   (pipe_seq),
      .cfg   (pipe_cfg)
  );

  pgt_egress_guard_formal u_egress_guard (
      .clk              (clk),
      .nonempty_offer   (guard_draw[2:0]),
      .length_pick      (guard_draw[8:3]),
      .rtag_offer       (guard_draw[11:9]),
      .seq_valid_offer  (guard_draw[14:12]),
      .ctx_busy         (guard_draw[16:15] & guard_draw[18:17]),
      .ready_offer      (guard_draw[19]),
      .open_offer       (guard_draw[22:20] | guard_draw[25:23]),
      .open_early       (guard_draw[28:26] & guard_draw[31:29]),
      .close_report     (guard_close),
      .close_reload     (guard_reload[2:0]),
      .close_reload_units(guard_reload[31:16]),
      .hold_offer       (more[4] & more[5]),
      .hold_report      (guard_hold),
      .hold_reload      (guard_reload[3]),
      .hold_reload_units(guard_reload[31:16] ^ 16'h5a5a),
      .config_offer     (guard_config),
      .watch_offer      (more[6] & more[7])
  );

  pgt_read_grant_formal u_read_grant (
      .clk          (clk),
      .port_enable  (8'hff),
      .tx_abort     (8'd0),
      .room         (grant_draw[0] | grant_draw[1]),
      .start_valid  (grant_draw[9:2] | grant_draw[17:10]),
      .start_class  ({grant_draw, grant_draw[31:24]} ^ grant_lengths[23:0]),
      .start_path   (grant_draw[25:18]),
      .start_timed  (8'd0),
      .head_valid   (grant_heads),
      .head_first   (grant_cells),
      .length_offer (grant_lengths),
      .head_cells   (grant_cells[255:0]),
      .pick_valid   (grant_draw[26]),
      .pick_bank    (grant_draw[29:27]),
      .pick_offer   (grant_draw[30]),
      .read_data    (128'd0),
      .link_data    (grant_cells[9:0]),
      .release_ready(grant_draw[31]),
      .credit_offer (grant_draw[15:0] & grant_draw[31:16])
  );

  pgt_start_ready_formal u_start_ready (
      .clk              (clk),
      .enable_offer     (start_enable),
      .abort_offer      (start_draw[7:0] == 8'd0),
      .head_offer       (start_draw[15:8] | start_draw[23:16]),
      .length_offer     (start_lengths),
      .rtag_offer       (start_more[7:0]),
      .seq_valid_offer  (start_more[15:8]),
      .open_offer       (start_more[23:16] | start_more[31:24]),
      .open_early       (start_more[23:16] & start_draw[31:24]),
      .close_report     ({8{11'h7ff}}),
      .hold_offer       (start_draw[26:24] == 3'd0),
      .hold_report      (11'h7ff),
      .close_lpi        (start_config[9:2]),
      .backbone         (start_config[0]),
      .path_map         (start_path_map),
      .preempt          (start_config[1]),
      .other_valid      (start_more[8:2]),
      .other_class      ({start_draw[20:0]}),
      .other_path       (start_more[15:9]),
      .other_heads      ({start_draw, start_more[23:0]}),
      .other_port_enable(start_more[22:16] | start_more[29:23]),
      .other_abort      (start_draw[6:0] & start_more[6:0]),
      .room             (start_draw[27]),
      .pick_valid       (start_draw[28]),
      .pick_bank        (start_more[26:24]),
      .pick_wins        (start_draw[29]),
      .release_ready    (start_draw[30]),
      .credit_offer     (start_more[15:0] & start_draw[15:0])
  );

  // Draw new inputs away from the clock edges
  always @(negedge clk) begin
    stimulus      <= $urandom;
    more          <= $urandom;
    enable        <= more[0] | more[1];
    request_offer <= more[15:8] & more[23:16];
    offer_valid   <= more[31:24] & stimulus[31:24];
    out_ready     <= more[2] | more[3];
  end

  // Offer mostly commits near the window, with the other operations now and then
  always @(negedge clk) begin
    frer_draw  <= $urandom;
    step_loose <= {$urandom, $urandom, $urandom, $urandom} & ~(104'd1 << 81) | (104'd1 << 82);
    step_kind  <= (frer_draw[8:4] != 5'd0) ? 3'd2 : frer_draw[11:9];
    step_seq   <= 16'(u_frer_step.kept[16+:16] + 16'($signed(frer_draw[15:12])));
  end

  // Request cells now and then, and free a random owned cell
  always @(negedge clk) begin
    alloc_draw      <= $urandom;
    alloc_request   <= alloc_draw[23:16] & alloc_draw[31:24] & {8{alloc_draw[0]}};
    alloc_free_cell <= 6'($urandom);
    alloc_free      <= 1'b0;
    if (alloc_owned[alloc_free_cell] && alloc_draw[1]) alloc_free <= 1'b1;
    if (alloc_draw[7:2] == 6'd0) begin
      bank_low  <= 8'($urandom_range(0, 40));
      bank_high <= 8'($urandom_range(0, 40));
    end
  end

  always @(posedge clk) begin
    for (int port = 0; port < 8; port++) begin
      if (u_alloc.ack[port] && u_alloc.ok[port])
        alloc_owned[u_alloc.answer_cell[port*6+:6]] <= 1'b1;
    end
    if (u_alloc.free_valid) alloc_owned[u_alloc.free_offer_cell] <= 1'b0;
  end

  // Clear both streams, then offer mostly commits near the window
  always @(negedge clk) begin
    pipe_cycle  <= pipe_cycle + 1;
    pipe_draw   <= $urandom;
    pipe_handle <= pipe_draw[4];
    pipe_seq    <= 16'(u_frer_pipe.model_recov + 6'($signed(pipe_draw[15:12])));
    pipe_cfg    <= {16'd3, 5'd0, pipe_length, 6'd0, 1'b1, pipe_draw[16] & pipe_draw[17]};
    if (pipe_draw[31:26] == 6'd0) pipe_length <= 3'($urandom);
    if (pipe_cycle < 4) pipe_kind <= 3'd7;
    else if (pipe_cycle < 8) pipe_kind <= 3'd5;
    else if (pipe_draw[9:5] != 5'd0) pipe_kind <= 3'd2;
    else pipe_kind <= pipe_draw[12:10];
  end

  // Start frames of random length on every port, with the write port in the way now and then
  always @(negedge clk) begin
    grant_draw  <= $urandom;
    grant_heads <= {$urandom, $urandom} | {$urandom, $urandom};
    grant_cells <= {12{$urandom}};
    for (int queue = 0; queue < 64; queue++)
      grant_lengths[queue*10+:10] <= ($urandom_range(0, 3) == 0) ? 10'($urandom) : 10'($urandom_range(0, 60));
  end

  // Report close and hold times at or a little below the true ones
  function automatic logic [10:0] report_ns(input logic [15:0] units);
    int report;
    report = int'(units) / 15 - $urandom_range(0, 2);
    return 11'((report < 0) ? 0 : (report > 2047) ? 2047 : report);
  endfunction

  always @(negedge clk) begin
    guard_draw   <= $urandom;
    guard_reload <= {16'($urandom_range(4000, 40000)), 16'($urandom)};
    guard_config <= 18'($urandom);
    for (int index = 0; index < 3; index++)
      guard_close[index*11+:11] <= report_ns(u_egress_guard.close_left[index*16+:16]);
    guard_hold <= report_ns(u_egress_guard.hold_left);
  end

  // Offer starts on port 0 with heads mostly waiting, and disable the port or
  // change its configuration now and then, so that a flush can meet a decision
  always @(negedge clk) begin
    start_draw <= $urandom;
    start_more <= $urandom;
    for (int index = 0; index < 8; index++)
      start_lengths[index*11+:11] <= 11'($urandom_range(60, 300));
    if ($urandom_range(0, 199) == 0) start_enable <= 1'b0;
    else if (!start_enable && $urandom_range(0, 2) == 0) start_enable <= 1'b1;
    if ($urandom_range(0, 499) == 0) start_path_map <= 8'($urandom);
    if ($urandom_range(0, 499) == 0) start_config <= 10'($urandom);
  end

  always @(negedge wr_clk) wr_valid <= $urandom_range(0, 2) != 0;
  always @(negedge rd_clk) rd_ready <= $urandom_range(0, 2) != 0;

  // Count watched passes and refused repeats, to show the checks were exercised
  int step_passes = 0;
  int step_refused = 0;
  int pipe_passes = 0;
  int pipe_refused = 0;
  int alloc_grants = 0;
  int guard_express = 0;
  int grant_watched = 0;
  int grant_longest = 0;
  int guard_preempt = 0;
  int start_taken = 0;
  int start_refused = 0;

  always @(posedge clk) begin
    if (u_frer_pipe.watched_passes) pipe_passes <= pipe_passes + 1;
    if (u_frer_pipe.in_window && u_frer_pipe.recovering &&
        (u_frer_pipe.seq_s4 == u_frer_pipe.watched) && !u_frer_pipe.watched_passes)
      pipe_refused <= pipe_refused + 1;
    if (u_alloc.watched_granted) alloc_grants <= alloc_grants + 1;
    if (u_read_grant.watch_start) grant_watched <= grant_watched + 1;
    if (u_read_grant.watching && u_read_grant.elapsed > grant_longest)
      grant_longest <= int'(u_read_grant.elapsed);
    if (u_egress_guard.offer_new && u_egress_guard.express) guard_express <= guard_express + 1;
    if (u_egress_guard.offer_new && !u_egress_guard.express) guard_preempt <= guard_preempt + 1;
    if (u_start_ready.rst_n && u_start_ready.start_valid && u_start_ready.start_ready)
      start_taken <= start_taken + 1;
    if (u_start_ready.rst_n && u_start_ready.start_valid && !u_start_ready.start_ready)
      start_refused <= start_refused + 1;
  end

  always @(posedge clk) begin
    if (u_frer_step.watched_passes) step_passes <= step_passes + 1;
    if (u_frer_step.in_window && u_frer_step.recovering &&
        (u_frer_step.seq[5:0] == u_frer_step.watched) && !u_frer_step.watched_passes)
      step_refused <= step_refused + 1;
  end

  initial begin
    int seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    $display("formal_sim: %0d cycles of random stimulus", CYCLES);
    repeat (CYCLES) @(posedge clk);
    $display("formal_sim: fifo %0d words, commits %0d", u_fifo.rd_count,
             u_commit_order.taken_seq[0]);
    $display("formal_sim: frer step %0d watched passes, %0d repeats refused", step_passes,
             step_refused);
    $display("formal_sim: frer pipeline %0d watched passes, %0d repeats refused", pipe_passes,
             pipe_refused);
    $display("formal_sim: allocator %0d grants of the watched cell", alloc_grants);
    $display("formal_sim: egress guard band %0d express and %0d preemptable starts",
             guard_express, guard_preempt);
    $display("formal_sim: start handshake %0d offers taken, %0d refused in an abort", start_taken,
             start_refused);
    $display("formal_sim: read grant %0d watched starts, longest wait %0d cycles", grant_watched,
             grant_longest);
    $display("PASS formal_sim");
    $finish;
  end

endmodule
