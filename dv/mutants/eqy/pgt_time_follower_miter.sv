// Time follower miter

module pgt_time_follower_miter #(
    parameter integer PERIOD_NS = 8,
    parameter integer PERIOD_FRAC_NUM = 0,
    parameter integer PERIOD_FRAC_DEN = 1
) (
    input        clk,
    input        rst_n,
    input [79:0] ptp_time,
    input        ptp_step,
    input        port_clk,
    input        port_rst_n
);

  wire [79:0] gold_time;
  wire        gold_valid;
  wire [79:0] gate_time;
  wire        gate_valid;

  pgt_time_follower #(
      .PERIOD_NS      (PERIOD_NS),
      .PERIOD_FRAC_NUM(PERIOD_FRAC_NUM),
      .PERIOD_FRAC_DEN(PERIOD_FRAC_DEN)
  ) gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .ptp_time       (ptp_time),
      .ptp_step       (ptp_step),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .port_time      (gold_time),
      .port_time_valid(gold_valid)
  );

  pgt_time_follower_gate #(
      .PERIOD_NS      (PERIOD_NS),
      .PERIOD_FRAC_NUM(PERIOD_FRAC_NUM),
      .PERIOD_FRAC_DEN(PERIOD_FRAC_DEN)
  ) gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .ptp_time       (ptp_time),
      .ptp_step       (ptp_step),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .port_time      (gate_time),
      .port_time_valid(gate_valid)
  );

  // Keep the nanoseconds field in its legal range
  always @* begin
    assume (ptp_time[31:0] < 32'd1_000_000_000);
    assert (gold_valid == gate_valid);
    assert (gold_time == gate_time);
  end

  // Show that a snapshot is loaded within the depth
  always @* cover (gold_valid);

endmodule
