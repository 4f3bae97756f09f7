// Formal harnesses under random stimulus

`timescale 1ns / 1ps

module pgt_formal_tb;

  localparam integer CYCLES = 200000;

  logic        clk = 1'b0;
  logic        wr_clk = 1'b0;
  logic        rd_clk = 1'b0;
  logic        wr_valid;
  logic        rd_ready;
  logic        enable;
  logic [ 7:0] request_offer;
  logic [ 7:0] offer_valid;
  logic        out_ready;
  logic [31:0] stimulus;
  logic [31:0] more;
  logic [31:0] frer_draw;
  logic [ 2:0] step_kind;
  logic [15:0] step_seq;
  logic [103:0] step_loose;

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

  always @(negedge wr_clk) wr_valid <= $urandom_range(0, 2) != 0;
  always @(negedge rd_clk) rd_ready <= $urandom_range(0, 2) != 0;

  // Count watched passes and refused repeats, to show the checks were exercised
  int step_passes = 0;
  int step_refused = 0;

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
    $display("formal_sim: fifo %0d words, commits %0d", u_fifo.rd_count, u_commit_order.taken_seq[0]);
    $display("formal_sim: frer step %0d watched passes, %0d repeats refused", step_passes,
             step_refused);
    $display("PASS formal_sim");
    $finish;
  end

endmodule
