// Bit synchronizer checker

module pgt_sync_bit_chk #(
    parameter WIDTH = 1,
    parameter STAGES = 2,
    parameter RESET_VALUE = 1'b0
) (
    input             clk,
    input             rst_n,
    input [WIDTH-1:0] d,
    input [WIDTH-1:0] q
);

  localparam [WIDTH-1:0] RESET_WORD = {WIDTH{RESET_VALUE[0]}};

  int unsigned cycles_out_of_reset;

  wire first_cycle;
  wire settled;

  // Conditions for the properties
  assign first_cycle = cycles_out_of_reset == 0;
  assign settled = cycles_out_of_reset >= STAGES;

  initial begin
    if (STAGES < 2) $error("pgt_sync_bit needs at least two stages");
  end

  // Count cycles since reset, up to the chain length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (!settled) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  a_reset_value :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) first_cycle |-> q == RESET_WORD)
  else $error("q is not the reset value after reset");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) settled |-> q == $past(
      d, STAGES
  ))
  else $error("q does not follow d after %0d cycles", STAGES);

  c_change :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) q != $past(q));

endmodule
