// Power output checker

module pgt_power_out_chk (
    input        clk,
    input        rst_n,
    input        test_en,
    input [ 7:0] port_clk_en,
    input [ 7:0] bank_sleep,
    input [20:0] slice_clk_en,
    input [ 7:0] tx_clk,
    input [ 7:0] tx_rst_n,
    input [ 7:0] tx_e_valid,
    input [ 7:0] tx_e_ready,
    input [ 7:0] tx_e_last,
    input [ 7:0] tx_p_valid,
    input [ 7:0] tx_p_ready,
    input [ 7:0] tx_p_last
);

  // Track the frames open at each transmit client in its own clock domain
  wire [7:0] express_open;
  wire [7:0] preempt_open;

  for (genvar port = 0; port < 8; port++) begin : g_open
    logic express = 1'b0;
    logic preempt = 1'b0;

    always @(posedge tx_clk[port] or negedge tx_rst_n[port]) begin
      if (!tx_rst_n[port]) begin
        express <= 1'b0;
        preempt <= 1'b0;
      end else begin
        if (tx_e_valid[port] === 1'b1 && tx_e_ready[port] === 1'b1)
          express <= tx_e_last[port] !== 1'b1;
        if (tx_p_valid[port] === 1'b1 && tx_p_ready[port] === 1'b1)
          preempt <= tx_p_last[port] !== 1'b1;
      end
    end

    assign express_open[port] = express;
    assign preempt_open[port] = preempt;
  end

  logic [7:0] port_clk_en_last = '0;

  always @(posedge clk) port_clk_en_last <= port_clk_en;

  // A disabled port ends its frames with the error beat before its clock enable falls
  for (genvar port = 0; port < 8; port++) begin : g_clk_en
    a_clk_en_after_frames :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_clk_en_last[port] === 1'b1 && port_clk_en[port] === 1'b0 |->
        !express_open[port] && !preempt_open[port])
    else $error("port_clk_en[%0d] fell with a transmit frame open (express %b, preemptable %b)",
                port, express_open[port], preempt_open[port]);
  end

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
    .slice_clk_en(slice_clk_en),
    .tx_clk      ({ge_tx_clk, xg_tx_clk}),
    .tx_rst_n    ({ge_tx_rst_n, xg_tx_rst_n}),
    .tx_e_valid  ({ge_tx_e_valid, xg_tx_e_valid}),
    .tx_e_ready  ({ge_tx_e_ready, xg_tx_e_ready}),
    .tx_e_last   ({ge_tx_e_last, xg_tx_e_last}),
    .tx_p_valid  ({ge_tx_p_valid, xg_tx_p_valid}),
    .tx_p_ready  ({ge_tx_p_ready, xg_tx_p_ready}),
    .tx_p_last   ({ge_tx_p_last, xg_tx_p_last})
);
