// Empty transmit bridge parts

// The parts around the frame editors are the same modules in both copies of
// the bridge. Their outputs are left undriven here and are made free inputs
// of the miter, which ties the two copies of each together.

module pgt_tx_port #(
    parameter integer DATA_WIDTH = 8,
    parameter integer START_WORDS = 2,
    parameter integer FIFO_USED_WIDTH = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       out_rst_n,
    input  wire                       fifo_rd_valid,
    output wire                       fifo_rd_ready,
    input  wire [              132:0] fifo_rd_data,
    input  wire [FIFO_USED_WIDTH-1:0] fifo_rd_used,
    input  wire                       desc_rd_valid,
    output wire                       desc_rd_ready,
    input  wire [              120:0] desc_rd_data,
    input  wire                       order_wait,
    output wire [                4:0] read_count_gray,
    input  wire [               77:0] port_time,
    input  wire                       port_time_valid,
    input  wire                       port_time_step,
    output wire                       client_valid,
    output wire [     DATA_WIDTH-1:0] client_data,
    output wire [   DATA_WIDTH/8-1:0] client_keep,
    output wire                       client_last,
    output wire                       client_error,
    input  wire                       client_ready,
    output wire                       stamp_valid,
    output wire [                2:0] stamp_class,
    output wire [               31:0] stamp_ns,
    output wire                       underrun,
    output wire                       idle
);
endmodule

module pgt_async_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 4
) (
    input                 wr_clk,
    input                 wr_rst_n,
    input                 wr_valid,
    output                wr_ready,
    input  [   WIDTH-1:0] wr_data,
    output [DEPTH_LOG2:0] wr_used,
    input                 rd_clk,
    input                 rd_rst_n,
    output                rd_valid,
    input                 rd_ready,
    output [   WIDTH-1:0] rd_data,
    output [DEPTH_LOG2:0] rd_used
);
endmodule

module pgt_time_follower #(
    parameter integer PERIOD_NS = 8,
    parameter integer PERIOD_FRAC_NUM = 0,
    parameter integer PERIOD_FRAC_DEN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [79:0] ptp_time,
    input  wire        ptp_step,
    input  wire        port_clk_en,
    input  wire        port_clk,
    input  wire        port_rst_n,
    output wire [79:0] port_time,
    output wire        port_time_valid,
    output wire        port_time_step
);
endmodule

module pgt_reset_sync #(
    parameter STAGES = 2
) (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);
endmodule

module pgt_sync_bit #(
    parameter WIDTH = 1,
    parameter STAGES = 2,
    parameter RESET_VALUE = 1'b0
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);
endmodule

module pgt_sync_pulse (
    input  src_clk,
    input  src_rst_n,
    input  src_pulse,
    output src_busy,
    input  dst_clk,
    input  dst_rst_n,
    output dst_pulse
);
endmodule
