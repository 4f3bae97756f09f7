// Receive port pair for equivalence

module pgt_rx_port_pair (
    rx_clk,
    core_rst_n,
    port_rst_n,
    rx_valid,
    xg_rx_data,
    xg_rx_keep,
    ge_rx_data,
    ge_rx_keep,
    rx_last,
    rx_error,
    port_enable,
    port_time,
    fifo_wr_ready,
    xg_fifo_wr_used,
    ge_fifo_wr_used,
    xg_fifo_wr_valid,
    xg_fifo_wr_entry,
    ge_fifo_wr_valid,
    ge_fifo_wr_entry
);

  `include "pgt_defs.vh"

  localparam integer XG_WIDTH = 64;
  localparam integer GE_WIDTH = 8;
  localparam integer XG_DEPTH_LOG2 = 5;
  localparam integer GE_DEPTH_LOG2 = 2;
  localparam integer ENTRY_WIDTH = PGT_WORD_WIDTH + PGT_WORD_BYTE_WIDTH + 4;

  input wire rx_clk;
  input wire core_rst_n;
  input wire port_rst_n;
  input wire rx_valid;
  input wire [XG_WIDTH-1:0] xg_rx_data;
  input wire [XG_WIDTH/8-1:0] xg_rx_keep;
  input wire [GE_WIDTH-1:0] ge_rx_data;
  input wire [GE_WIDTH/8-1:0] ge_rx_keep;
  input wire rx_last;
  input wire rx_error;
  input wire port_enable;
  input wire [PGT_TIME_WIDTH-1:0] port_time;
  input wire fifo_wr_ready;
  input wire [XG_DEPTH_LOG2:0] xg_fifo_wr_used;
  input wire [GE_DEPTH_LOG2:0] ge_fifo_wr_used;
  output wire xg_fifo_wr_valid;
  output wire [ENTRY_WIDTH-1:0] xg_fifo_wr_entry;
  output wire ge_fifo_wr_valid;
  output wire [ENTRY_WIDTH-1:0] ge_fifo_wr_entry;

  // 10G port
  pgt_rx_port #(
      .DATA_WIDTH(XG_WIDTH),
      .DEPTH_LOG2(XG_DEPTH_LOG2)
  ) u_xg (
      .rx_clk           (rx_clk),
      .core_rst_n       (core_rst_n),
      .port_rst_n       (port_rst_n),
      .rx_valid         (rx_valid),
      .rx_data          (xg_rx_data),
      .rx_keep          (xg_rx_keep),
      .rx_last          (rx_last),
      .rx_error         (rx_error),
      .port_enable      (port_enable),
      .port_time        (port_time),
      .fifo_wr_valid    (xg_fifo_wr_valid),
      .fifo_wr_ready    (fifo_wr_ready),
      .fifo_wr_used     (xg_fifo_wr_used),
      .fifo_wr_header   (xg_fifo_wr_entry[ENTRY_WIDTH-1]),
      .fifo_wr_last     (xg_fifo_wr_entry[ENTRY_WIDTH-2]),
      .fifo_wr_error    (xg_fifo_wr_entry[ENTRY_WIDTH-3]),
      .fifo_wr_truncated(xg_fifo_wr_entry[ENTRY_WIDTH-4]),
      .fifo_wr_count    (xg_fifo_wr_entry[PGT_WORD_WIDTH+:PGT_WORD_BYTE_WIDTH]),
      .fifo_wr_data     (xg_fifo_wr_entry[0+:PGT_WORD_WIDTH])
  );

  // 1G port
  pgt_rx_port #(
      .DATA_WIDTH(GE_WIDTH),
      .DEPTH_LOG2(GE_DEPTH_LOG2)
  ) u_ge (
      .rx_clk           (rx_clk),
      .core_rst_n       (core_rst_n),
      .port_rst_n       (port_rst_n),
      .rx_valid         (rx_valid),
      .rx_data          (ge_rx_data),
      .rx_keep          (ge_rx_keep),
      .rx_last          (rx_last),
      .rx_error         (rx_error),
      .port_enable      (port_enable),
      .port_time        (port_time),
      .fifo_wr_valid    (ge_fifo_wr_valid),
      .fifo_wr_ready    (fifo_wr_ready),
      .fifo_wr_used     (ge_fifo_wr_used),
      .fifo_wr_header   (ge_fifo_wr_entry[ENTRY_WIDTH-1]),
      .fifo_wr_last     (ge_fifo_wr_entry[ENTRY_WIDTH-2]),
      .fifo_wr_error    (ge_fifo_wr_entry[ENTRY_WIDTH-3]),
      .fifo_wr_truncated(ge_fifo_wr_entry[ENTRY_WIDTH-4]),
      .fifo_wr_count    (ge_fifo_wr_entry[PGT_WORD_WIDTH+:PGT_WORD_BYTE_WIDTH]),
      .fifo_wr_data     (ge_fifo_wr_entry[0+:PGT_WORD_WIDTH])
  );

endmodule
