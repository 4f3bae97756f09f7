// PTP time plus a linear offset

module pgt_gate_time_add #(
    parameter integer TAG_WIDTH = 1
) (
    clk,
    rst_n,
    in_valid,
    in_time,
    in_delta,
    in_tag,
    out_valid,
    out_time,
    out_tag
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [PGT_TIME_WIDTH-1:0] in_time;
  input wire [GSC_TIME_WIDTH-1:0] in_delta;
  input wire [TAG_WIDTH-1:0] in_tag;
  output reg out_valid;
  output wire [PGT_TIME_WIDTH-1:0] out_time;
  output reg [TAG_WIDTH-1:0] out_tag;

  localparam integer SUM_WIDTH = 36;
  localparam integer LOW_SEC_WIDTH = 24;
  localparam signed [SUM_WIDTH-1:0] SECOND = 36'sd1000000000;

  reg                        valid_s1;
  reg  [               47:0] sec_s1;
  reg  signed [SUM_WIDTH-1:0] sum_s1;
  reg  [      TAG_WIDTH-1:0] tag_s1;

  reg                        valid_s2;
  reg  [               47:0] sec_s2;
  // The corrected nanoseconds are below one second, so only their low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg  signed [SUM_WIDTH-1:0] sum_s2;
  reg  signed [          4:0] carry_s2;
  reg  [      TAG_WIDTH-1:0] tag_s2;

  reg                        valid_s3;
  reg  [               23:0] sec_high_s3;
  reg  [  LOW_SEC_WIDTH-1:0] sec_low_s3;
  reg  signed [          1:0] sec_carry_s3;
  reg  [               31:0] ns_s3;
  reg  [      TAG_WIDTH-1:0] tag_s3;

  reg  [               23:0] sec_high_s4;
  reg  [  LOW_SEC_WIDTH-1:0] sec_low_s4;
  reg  [               31:0] ns_s4;

  // Whole seconds in a sum of up to about nine seconds either way
  function automatic signed [4:0] seconds_of;
    input signed [SUM_WIDTH-1:0] sum;
    integer step;
    begin
      seconds_of = -5'sd9;
      for (step = -8; step <= 9; step = step + 1) begin
        if (sum >= $signed(step) * SECOND) begin
          seconds_of = step[4:0];
        end
      end
    end
  endfunction

  reg  signed [SUM_WIDTH-1:0] carry_ns_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the carried seconds as a constant
  always @(*) begin
    case (carry_s2)
      -5'sd9: carry_ns_s2 = -36'sd9000000000;
      -5'sd8: carry_ns_s2 = -36'sd8000000000;
      -5'sd7: carry_ns_s2 = -36'sd7000000000;
      -5'sd6: carry_ns_s2 = -36'sd6000000000;
      -5'sd5: carry_ns_s2 = -36'sd5000000000;
      -5'sd4: carry_ns_s2 = -36'sd4000000000;
      -5'sd3: carry_ns_s2 = -36'sd3000000000;
      -5'sd2: carry_ns_s2 = -36'sd2000000000;
      -5'sd1: carry_ns_s2 = -36'sd1000000000;
      5'sd1: carry_ns_s2 = 36'sd1000000000;
      5'sd2: carry_ns_s2 = 36'sd2000000000;
      5'sd3: carry_ns_s2 = 36'sd3000000000;
      5'sd4: carry_ns_s2 = 36'sd4000000000;
      5'sd5: carry_ns_s2 = 36'sd5000000000;
      5'sd6: carry_ns_s2 = 36'sd6000000000;
      5'sd7: carry_ns_s2 = 36'sd7000000000;
      5'sd8: carry_ns_s2 = 36'sd8000000000;
      5'sd9: carry_ns_s2 = 36'sd9000000000;
      default: carry_ns_s2 = 36'sd0;
    endcase
  end
  wire signed [LOW_SEC_WIDTH:0] low_sum_s2 = {1'b0, sec_s2[LOW_SEC_WIDTH-1:0]} +
      {{(LOW_SEC_WIDTH - 4) {carry_s2[4]}}, carry_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      out_valid <= valid_s3;
    end
  end

  always @(posedge clk) begin
    // Add the offset to the nanoseconds
    sec_s1 <= in_time[79:32];
    sum_s1 <= $signed({4'd0, in_time[31:0]}) + $signed({{2{in_delta[33]}}, in_delta});
    tag_s1 <= in_tag;

    // Find the whole seconds carried
    sec_s2 <= sec_s1;
    sum_s2 <= sum_s1;
    carry_s2 <= seconds_of(sum_s1);
    tag_s2 <= tag_s1;

    // Remove them from the nanoseconds, add them to the low seconds. For a negative carry the
    // top bit of the low sum is set when the low seconds borrow.
    ns_s3 <= sum_s2[31:0] - carry_ns_s2[31:0];
    sec_low_s3 <= low_sum_s2[LOW_SEC_WIDTH-1:0];
    sec_high_s3 <= sec_s2[47:24];
    sec_carry_s3 <= carry_s2[4] ? (low_sum_s2[LOW_SEC_WIDTH] ? -2'sd1 : 2'sd0) :
        (low_sum_s2[LOW_SEC_WIDTH] ? 2'sd1 : 2'sd0);
    tag_s3 <= tag_s2;

    // Carry into the high seconds
    ns_s4 <= ns_s3;
    sec_low_s4 <= sec_low_s3;
    sec_high_s4 <= sec_high_s3 + {{22{sec_carry_s3[1]}}, sec_carry_s3};
    out_tag <= tag_s3;
  end

  assign out_time = {sec_high_s4, sec_low_s4, ns_s4};

endmodule
