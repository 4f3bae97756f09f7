// Reset synchronizer checker

module pgt_reset_sync_chk #(
    parameter STAGES = 2
) (
    input clk,
    input rst_n_in,
    input rst_n_out
);

  int unsigned cycles_in_released;
  int unsigned cycles_out_released;

  wire input_settled;

  // Flops start random, so nothing holds before the first reset
  logic reset_seen;

  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n_in),
      .reset_seen(reset_seen)
  );

  // Conditions for the properties
  assign input_settled = cycles_in_released == STAGES;

  initial begin
    if (STAGES < 2) $error("pgt_reset_sync needs at least two stages");
  end

  // Count edges since each side was released
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) cycles_in_released <= 0;
    else if (!input_settled) cycles_in_released <= cycles_in_released + 1;
  end

  always_ff @(posedge clk or negedge rst_n_out) begin
    if (!rst_n_out) cycles_out_released <= 0;
    else if (cycles_out_released < 2) cycles_out_released <= cycles_out_released + 1;
  end

  a_not_released_early :
  assert property (@(posedge clk) disable iff (!rst_n_out || !reset_seen) input_settled)
  else $error("output released before %0d edges of released input", STAGES);

  // Judge the output only when the input stayed settled over the whole cycle.
  // A pulse of rst_n_in between two edges clears the input count, which the
  // second edge sees, while a disable would be evaluated at the edges alone.
  a_not_released_late :
  assert property (@(posedge clk) disable iff (!reset_seen)
      input_settled && $past(input_settled) |-> cycles_out_released != 0)
  else $error("output still in reset %0d edges after the input", STAGES);

  c_release :
  cover property (@(posedge clk) cycles_out_released == 1);

endmodule
