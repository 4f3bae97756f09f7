// Power output checker

module pgt_power_out_chk (
    input        clk,
    input        rst_n,
    input        test_en,
    input [ 7:0] port_clk_en,
    input [ 7:0] bank_sleep,
    input [20:0] slice_clk_en
);

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({port_clk_en, bank_sleep, slice_clk_en}))
  else $error("unknown power output: port_clk_en %b, bank_sleep %b, slice_clk_en %b",
              port_clk_en, bank_sleep, slice_clk_en);

  a_awake_in_reset :
  assert property (@(posedge clk) !rst_n |-> bank_sleep == 8'd0)
  else $error("bank_sleep %b during core reset", bank_sleep);

  a_test_enables :
  assert property (@(posedge clk) test_en |-> &slice_clk_en)
  else $error("slice_clk_en %b while test_en is high", slice_clk_en);

endmodule

bind pgt_switch pgt_power_out_chk u_power_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_en     (test_en),
    .port_clk_en (port_clk_en),
    .bank_sleep  (bank_sleep),
    .slice_clk_en(slice_clk_en)
);
