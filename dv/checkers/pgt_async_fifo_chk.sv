// Asynchronous FIFO checker

module pgt_async_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 4
) (
    input                wr_clk,
    input                wr_rst_n,
    input                wr_valid,
    input                wr_ready,
    input [   WIDTH-1:0] wr_data,
    input [DEPTH_LOG2:0] wr_used,
    input                rd_clk,
    input                rd_rst_n,
    input                rd_valid,
    input                rd_ready,
    input [   WIDTH-1:0] rd_data,
    input [DEPTH_LOG2:0] rd_used,
    input                wr_push,
    input [DEPTH_LOG2:0] wr_bin_q,
    input                rd_read,
    input [DEPTH_LOG2:0] rd_bin_next,
    input [DEPTH_LOG2:0] rd_wr_gray
);

  localparam int DEPTH = 1 << DEPTH_LOG2;

  int unsigned                push_count;
  int unsigned                pop_count;
  int unsigned                occupancy;
  int unsigned                wr_level;
  int unsigned                rd_level;
  logic        [   WIDTH-1:0] wr_data_q;
  logic        [   WIDTH-1:0] rd_data_q;
  logic        [DEPTH_LOG2:0] rd_wr_bin;
  logic        [DEPTH_LOG2:0] rd_seen_words;

  wire                        push;
  wire                        pop;
  wire                        wr_waiting;
  wire                        rd_waiting;
  wire                        wr_offer_held;
  wire                        rd_head_held;
  wire                        wr_known;
  wire                        rd_known;
  wire                        rd_row_written;

  // Conditions for the properties
  assign push = wr_valid && wr_ready;
  assign pop = rd_valid && rd_ready;
  assign wr_waiting = wr_valid && !wr_ready;
  assign rd_waiting = rd_valid && !rd_ready;
  assign wr_offer_held = wr_valid && wr_data == wr_data_q;
  assign rd_head_held = rd_valid && rd_data == rd_data_q;
  assign wr_known = !$isunknown({wr_valid, wr_ready, wr_used});
  assign rd_known = !$isunknown({rd_ready, rd_valid, rd_used});
  assign occupancy = push_count - pop_count;
  assign wr_level = 32'(wr_used);
  assign rd_level = 32'(rd_used);

  // Count the words that the read side has seen written, from the row it reads
  always_comb begin
    rd_wr_bin = rd_wr_gray;
    for (int shift = 1; shift <= DEPTH_LOG2; shift++) rd_wr_bin ^= rd_wr_gray >> shift;
  end

  assign rd_seen_words = rd_wr_bin - rd_bin_next;
  assign rd_row_written = wr_push && wr_bin_q[DEPTH_LOG2-1:0] == rd_bin_next[DEPTH_LOG2-1:0];

  initial begin
    if (DEPTH_LOG2 < 1) $error("pgt_async_fifo needs DEPTH_LOG2 of at least 1");
  end

  // Count words in each domain
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) push_count <= 0;
    else if (push) push_count <= push_count + 1;
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) pop_count <= 0;
    else if (pop) pop_count <= pop_count + 1;
  end

  // Keep the last data of each side for the stability checks
  always_ff @(posedge wr_clk) wr_data_q <= wr_data;

  always_ff @(posedge rd_clk) rd_data_q <= rd_data;

  // Check the write side
  // Flops start random, so no property holds before the first reset
  logic rd_rst_n_seen;
  logic wr_rst_n_seen;
  pgt_chk_arm u_arm_rd (
      .clk       (rd_clk),
      .rst_n     (rd_rst_n),
      .reset_seen(rd_rst_n_seen)
  );
  pgt_chk_arm u_arm_wr (
      .clk       (wr_clk),
      .rst_n     (wr_rst_n),
      .reset_seen(wr_rst_n_seen)
  );

  a_wr_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) wr_known)
  else $error("X on write controls");

  // A word offered while full must be held until it is taken. Dropping it is
  // a push into a full FIFO, and the word is lost.
  a_push_held_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) wr_waiting |=> wr_offer_held)
  else $error("push withdrawn while full");

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) push |-> occupancy < DEPTH)
  else $error("push accepted into a full FIFO");

  // A fill level that disagrees here can also mean that the two resets were
  // not asserted together
  a_wr_used_covers_fill :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) wr_level >= occupancy)
  else $error("wr_used %0d below fill %0d", wr_used, occupancy);

  a_ready_below_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) wr_ready |-> wr_level < DEPTH)
  else $error("wr_ready while wr_used is %0d", wr_used);

  // Check the read side
  a_rd_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) rd_known)
  else $error("X on read controls");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) pop |-> occupancy > 0)
  else $error("pop taken from an empty FIFO");

  a_rd_used_within_fill :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) rd_level <= occupancy)
  else $error("rd_used %0d above fill %0d", rd_used, occupancy);

  a_valid_matches_used :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) rd_valid == (rd_level != 0))
  else $error("rd_valid disagrees with rd_used");

  a_head_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) rd_waiting |=> rd_head_held)
  else $error("head word changed before it was taken");

  // A register file row is read only after the read side has seen it written,
  // so its write ended at least two read cycles earlier
  a_read_seen_written :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen)
      rd_read |-> rd_seen_words != 0 && 32'(rd_seen_words) <= DEPTH)
  else $error("row %0d read with %0d words seen written", rd_bin_next, rd_seen_words);

  a_read_not_written :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen)
      rd_read |-> !rd_row_written)
  else $error("row %0d read while it is written", rd_bin_next);

  // Cover full, empty and back-to-back traffic
  c_full :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) wr_valid && wr_level == DEPTH);

  c_back_to_back_push :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_rst_n_seen) push ##1 push);

  c_back_to_back_pop :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) pop ##1 pop);

  c_drained :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_rst_n_seen) pop ##1 !rd_valid);

endmodule
