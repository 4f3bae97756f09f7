// Gate next event reduction

module pgt_gate_event #(
    parameter integer TAG_WIDTH = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire                 in_live,
    input  wire [     8*34-1:0] in_times,
    input  wire [         33:0] in_elapsed,
    input  wire [         79:0] in_start,
    input  wire [TAG_WIDTH-1:0] in_tag,
    output reg                  out_valid,
    output reg  [         33:0] out_offset,
    output reg  [         79:0] out_start,
    output reg  [TAG_WIDTH-1:0] out_tag
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  localparam integer TW = GSC_TIME_WIDTH;
  localparam integer CANDIDATES = 8;

  integer candidate;

  function automatic [TW-1:0] ahead_of;
    input [TW-1:0] event_time;
    input [TW-1:0] now_offset;
    begin
      ahead_of = ($signed(event_time) > $signed(now_offset)) ? event_time : GSC_NEVER;
    end
  endfunction

  function automatic [TW-1:0] earlier_of;
    input [TW-1:0] first;
    input [TW-1:0] second;
    begin
      earlier_of = ($signed(first) < $signed(second)) ? first : second;
    end
  endfunction

  reg [CANDIDATES*TW-1:0] ahead_s1;
  reg [             79:0] start_s1;
  reg [    TAG_WIDTH-1:0] tag_s1;
  reg                     valid_s1;
  reg [         4*TW-1:0] pair_s2;
  reg [             79:0] start_s2;
  reg [    TAG_WIDTH-1:0] tag_s2;
  reg                     valid_s2;
  reg [         2*TW-1:0] quad_s3;
  reg [             79:0] start_s3;
  reg [    TAG_WIDTH-1:0] tag_s3;
  reg                     valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      out_valid <= valid_s3;
    end
  end

  always @(posedge clk) begin
    // Keep the events still ahead, or the entry start while the view settles
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      ahead_s1[candidate*TW+:TW] <= in_live ?
          ahead_of(in_times[candidate*TW+:TW], in_elapsed) : {TW{1'b0}};
    end
    start_s1 <= in_start;
    tag_s1   <= in_tag;

    // Reduce to the nearest
    for (candidate = 0; candidate < 4; candidate = candidate + 1) begin
      pair_s2[candidate*TW+:TW] <=
          earlier_of(ahead_s1[2*candidate*TW+:TW], ahead_s1[(2*candidate+1)*TW+:TW]);
    end
    start_s2 <= start_s1;
    tag_s2 <= tag_s1;

    quad_s3[0*TW+:TW] <= earlier_of(pair_s2[0*TW+:TW], pair_s2[1*TW+:TW]);
    quad_s3[1*TW+:TW] <= earlier_of(pair_s2[2*TW+:TW], pair_s2[3*TW+:TW]);
    start_s3 <= start_s2;
    tag_s3 <= tag_s2;

    out_offset <= earlier_of(quad_s3[0*TW+:TW], quad_s3[1*TW+:TW]);
    out_start <= start_s3;
    out_tag <= tag_s3;
  end

endmodule
