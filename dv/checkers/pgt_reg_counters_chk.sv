// Event counter checker

module pgt_reg_counters_chk (
    input clk,
    input rst_n,
    input [119:0] carry,
    input [119:0] carry_clear,
    input [119:0] carry_out
);

  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // A second carry while one is pending would be lost
  a_carry_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      (carry & ~carry_clear & carry_out) == '0)
  else $error("counter carried again before its high part was updated: %h",
              carry & ~carry_clear & carry_out);

  c_carry_applied :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) |carry_clear);

endmodule

bind pgt_reg_counters pgt_reg_counters_chk u_counters_chk (.*);
