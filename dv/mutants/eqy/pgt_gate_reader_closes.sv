// Entry reader close sign check

module pgt_gate_reader_closes (
    clk,
    rst_n,
    request,
    request_bank,
    request_index,
    request_start,
    request_swap,
    request_pseudo,
    request_first,
    swap_base,
    swap_threshold,
    operating_threshold,
    operating_lead,
    operating_bank,
    read_data
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_PORTS-1:0] request;
  input wire [PGT_PORTS-1:0] request_bank;
  input wire [PGT_PORTS*PGT_GCL_INDEX_WIDTH-1:0] request_index;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] request_start;
  input wire [PGT_PORTS-1:0] request_swap;
  input wire [PGT_PORTS-1:0] request_pseudo;
  input wire [PGT_PORTS-1:0] request_first;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] swap_base;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] swap_threshold;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] operating_threshold;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] operating_lead;
  input wire [PGT_PORTS-1:0] operating_bank;
  input wire [GSC_WORD_WIDTH-1:0] read_data;

  localparam integer TW = GSC_TIME_WIDTH;

  wire set_valid;
  wire [GSC_SET_WIDTH-1:0] set_data;
  reg [7:0] close_signs;
  integer class_index;

  pgt_gate_reader dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .request            (request),
      .request_bank       (request_bank),
      .request_index      (request_index),
      .request_start      (request_start),
      .request_swap       (request_swap),
      .request_pseudo     (request_pseudo),
      .request_first      (request_first),
      .swap_base          (swap_base),
      .swap_threshold     (swap_threshold),
      .operating_threshold(operating_threshold),
      .operating_lead     (operating_lead),
      .operating_bank     (operating_bank),
      .grant              (),
      .read_valid         (),
      .read_address       (),
      .read_data          (read_data),
      .set_valid          (set_valid),
      .set_port           (),
      .set_data           (set_data)
  );

  // Sign bits of the close times
  always @* begin
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      close_signs[class_index] = set_data[GSC_SET_CLOSE_LSB+class_index*TW+TW-1];
    end
  end

  // Start in reset from any state
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
    assert (!set_valid || close_signs == 8'd0);
  end

  // Show a valid set that closes class 0 at a time other than never
  always @* cover (set_valid && set_data[GSC_SET_CLOSE_LSB+:TW] != GSC_NEVER);

endmodule
