// Full-size formal harnesses under random stimulus

`timescale 1ns / 1ps

module pgt_formal_full_tb;

  localparam integer CYCLES = 200000;

  logic        clk = 1'b0;
  logic [31:0] walk_draw;
  logic [ 9:0] walk_idle_data;

  always #1 clk = ~clk;

  pgt_free_walk_formal u_free_walk (
      .clk               (clk),
      .add_offer         (walk_draw[0]),
      .add_cell          (walk_draw[4:1]),
      .push_offer        (walk_draw[5] & walk_draw[6] & walk_draw[7]),
      .link_offer        (walk_draw[11]),
      .link_offer_address(walk_draw[15:12]),
      .link_offer_data   (walk_draw[19:16]),
      .idle_data         (walk_idle_data)
  );

  // Draw new inputs away from the clock edges
  always @(negedge clk) begin
    walk_draw      <= $urandom;
    walk_idle_data <= 10'($urandom);
  end

  // Count released frames and freed cells, to show the checks were exercised
  int walk_frames = 0;
  int walk_cells = 0;
  int walk_longest = 0;

  always @(posedge clk) begin
    if (u_free_walk.push_valid) walk_frames <= walk_frames + 1;
    if (u_free_walk.free_valid) walk_cells <= walk_cells + 1;
    if (u_free_walk.rst_n && (int'(u_free_walk.u_free.buf_count) > walk_longest))
      walk_longest <= int'(u_free_walk.u_free.buf_count);
  end

  initial begin
    int seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    $display("formal_sim_full: %0d cycles of random stimulus", CYCLES);
    repeat (CYCLES) @(posedge clk);
    $display("formal_sim_full: free walker %0d frames released, %0d cells freed, queue up to %0d",
             walk_frames, walk_cells, walk_longest);
    $display("PASS formal_sim_full");
    $finish;
  end

endmodule
