// Handshake data synchronizer checker

module pgt_sync_data_chk #(
    parameter WIDTH = 8
) (
    input             src_clk,
    input             src_rst_n,
    input             src_valid,
    input             src_ready,
    input [WIDTH-1:0] src_data,
    input             dst_clk,
    input             dst_rst_n,
    input             dst_valid,
    input [WIDTH-1:0] dst_data
);

  localparam int HISTORY = 4;

  int unsigned             sent_count;
  int unsigned             delivered_count;
  logic        [WIDTH-1:0] sent_words      [HISTORY];
  logic        [WIDTH-1:0] expected_word;

  wire                     both_rst_n;
  wire                     accept;
  wire                     src_known;
  wire                     word_owed;
  wire                     word_matches;

  // Conditions for the properties
  assign both_rst_n = src_rst_n && dst_rst_n;
  assign accept = src_valid && src_ready;
  assign src_known = !$isunknown({src_valid, src_ready});
  assign word_owed = delivered_count < sent_count;
  assign word_matches = dst_data == expected_word;

  // Record accepted words, cleared by either reset
  always_ff @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      sent_count <= 0;
    end else if (accept) begin
      sent_count <= sent_count + 1;
      sent_words[sent_count%HISTORY] <= src_data;
    end
  end

  always_ff @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) delivered_count <= 0;
    else if (dst_valid) delivered_count <= delivered_count + 1;
  end

  assign expected_word = sent_words[delivered_count%HISTORY];

  // Check the source side
  // Flops start random, so no property holds before the first reset
  logic both_rst_n_seen;
  logic dst_rst_n_seen;
  logic src_rst_n_seen;
  pgt_chk_arm u_arm_both (
      .clk       (dst_clk),
      .rst_n     (both_rst_n),
      .reset_seen(both_rst_n_seen)
  );
  pgt_chk_arm u_arm_dst (
      .clk       (dst_clk),
      .rst_n     (dst_rst_n),
      .reset_seen(dst_rst_n_seen)
  );
  pgt_chk_arm u_arm_src (
      .clk       (src_clk),
      .rst_n     (src_rst_n),
      .reset_seen(src_rst_n_seen)
  );

  a_src_known :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) src_known)
  else $error("X on src_valid or src_ready");

  a_one_word_in_flight :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) accept |=> !src_ready)
  else $error("src_ready stayed high after a transfer");

  // Check the destination side
  a_dst_known :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_rst_n_seen) !$isunknown(
      dst_valid
  ))
  else $error("X on dst_valid");

  a_single_cycle :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_rst_n_seen) dst_valid |=> !dst_valid)
  else $error("dst_valid longer than one cycle");

  // A reset of either domain clears dst_data
  a_data_held :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n || !both_rst_n_seen) !dst_valid |-> $stable(
      dst_data
  ))
  else $error("dst_data changed without dst_valid");

  a_not_invented :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n || !both_rst_n_seen) dst_valid |-> word_owed)
  else $error("dst_valid without a source transfer");

  a_data_matches :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n || !both_rst_n_seen) dst_valid |-> word_matches)
  else $error("dst_data %h differs from the word sent, %h", dst_data, expected_word);

  c_transfer :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_rst_n_seen) dst_valid);

  c_source_waits :
  cover property (@(posedge src_clk) disable iff (!src_rst_n || !src_rst_n_seen) src_valid && !src_ready);

endmodule
