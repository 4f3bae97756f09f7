// Difference of two PTP times in ns

module pgt_gate_time_diff (
    clk,
    minuend,
    subtrahend,
    difference
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire [PGT_TIME_WIDTH-1:0] minuend;
  input wire [PGT_TIME_WIDTH-1:0] subtrahend;
  output reg [GSC_TIME_WIDTH-1:0] difference;

  localparam integer RAW_WIDTH = 36;
  localparam [15:0] LARGEST_SECONDS = 16'd8;

  reg  [              31:0] high_s1;
  reg  [              16:0] low_s1;
  reg  signed [       32:0] ns_s1;

  reg                       negative_s2;
  reg                       large_s2;
  reg  signed [RAW_WIDTH-1:0] raw_s2;

  wire                      borrow_s1 = low_s1[16];
  wire [              31:0] high_true_s1 = high_s1 - {31'd0, borrow_s1};
  reg  signed [RAW_WIDTH-1:0] seconds_ns_s1;

  // Select whole seconds as a constant
  always @(*) begin
    case (low_s1[3:0])
      4'd1: seconds_ns_s1 = 36'sd1000000000;
      4'd2: seconds_ns_s1 = 36'sd2000000000;
      4'd3: seconds_ns_s1 = 36'sd3000000000;
      4'd4: seconds_ns_s1 = 36'sd4000000000;
      4'd5: seconds_ns_s1 = 36'sd5000000000;
      4'd6: seconds_ns_s1 = 36'sd6000000000;
      4'd7: seconds_ns_s1 = 36'sd7000000000;
      4'd8: seconds_ns_s1 = 36'sd8000000000;
      default: seconds_ns_s1 = 36'sd0;
    endcase
  end

  always @(posedge clk) begin
    // Subtract seconds in two parts and the nanoseconds
    high_s1 <= minuend[79:48] - subtrahend[79:48];
    low_s1 <= {1'b0, minuend[47:32]} - {1'b0, subtrahend[47:32]};
    ns_s1 <= $signed({1'b0, minuend[31:0]}) - $signed({1'b0, subtrahend[31:0]});

    // Scale a small seconds difference
    negative_s2 <= high_true_s1[31];
    large_s2 <= !high_true_s1[31] && ((high_true_s1 != 32'd0) || (low_s1[15:0] > LARGEST_SECONDS));
    raw_s2 <= seconds_ns_s1 + {{(RAW_WIDTH - 33) {ns_s1[32]}}, ns_s1};

    // Saturate
    if (negative_s2 || raw_s2 < $signed({{(RAW_WIDTH - GSC_TIME_WIDTH) {1'b1}}, GSC_NEG_NEVER})) begin
      difference <= GSC_NEG_NEVER;
    end else if (large_s2 || raw_s2 > $signed({{(RAW_WIDTH - GSC_TIME_WIDTH) {1'b0}}, GSC_NEVER})) begin
      difference <= GSC_NEVER;
    end else begin
      difference <= raw_s2[GSC_TIME_WIDTH-1:0];
    end
  end

endmodule
