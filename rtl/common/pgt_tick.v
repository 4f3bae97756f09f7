// Periodic tick

module pgt_tick #(
    parameter integer WIDTH = 24
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             enable,
    input  wire [WIDTH-1:0] period,
    output reg              tick
);

  reg [WIDTH-1:0] tick_count;

  // Count down from the period and strobe at one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= {WIDTH{1'b0}};
      tick       <= 1'b0;
    end else if (!enable || (period == {WIDTH{1'b0}})) begin
      tick_count <= {WIDTH{1'b0}};
      tick       <= 1'b0;
    end else if (tick_count <= {{(WIDTH - 1) {1'b0}}, 1'b1}) begin
      tick_count <= period;
      tick       <= (tick_count == {{(WIDTH - 1) {1'b0}}, 1'b1});
    end else if (tick_count > period) begin
      // Cut the count to a shorter new period, so that the next tick comes
      // within one new period of the write rather than after the old one
      tick_count <= period;
      tick       <= 1'b0;
    end else begin
      tick_count <= tick_count - 1'b1;
      tick       <= 1'b0;
    end
  end

endmodule
