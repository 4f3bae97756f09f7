// Round-robin arbiter grant and wait harness

module pgt_arbiter_formal (
    input wire       clk,
    input wire       enable,
    input wire [7:0] request_offer
);

  reg        rst_n = 1'b0;
  reg  [7:0] pending = 8'd0;
  reg  [3:0] wait_cycles = 4'd0;
  reg  [2:0] watched;
  wire [7:0] request;
  wire [7:0] grant;

  pgt_rr_arbiter u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (enable),
      .request(request),
      .grant  (grant)
  );

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Watch one arbitrary port: its start value is free and it never changes
  always @(posedge clk) begin
    watched <= watched;
  end

  // Keep every request up until it is granted
  assign request = rst_n ? (request_offer | pending) : 8'd0;

  always @(posedge clk) begin
    pending <= request & ~grant;
  end

  // Count enabled cycles that the watched request waits
  always @(posedge clk) begin
    if (!rst_n || grant[watched] || !request[watched]) wait_cycles <= 4'd0;
    else if (enable) wait_cycles <= wait_cycles + 1'b1;
  end

  wire one_grant = (grant & (grant - 8'd1)) == 8'd0;
  wire grant_requested = (grant & ~request) == 8'd0;
  wire grant_enabled = enable || (grant == 8'd0);
  wire wait_bounded = wait_cycles <= 4'd7;

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (one_grant);
      assert (grant_requested);
      assert (grant_enabled);
      assert (wait_bounded);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) one_grant);
  assert property (@(posedge clk) disable iff (!rst_n) grant_requested);
  assert property (@(posedge clk) disable iff (!rst_n) grant_enabled);
  assert property (@(posedge clk) disable iff (!rst_n) wait_bounded);
`endif

endmodule
