// Frame replication and elimination

module pgt_frer (
    input  wire         clk,
    input  wire         rst_n,

    // Commits from the commit arbiter
    input  wire         in_valid,
    output wire         in_ready,
    input  wire [161:0] in_data,

    // Commits to the buffer manager
    output wire         out_valid,
    input  wire         out_ready,
    output wire [161:0] out_data,

    // Configuration and the scan tick (one cycle every FRER_TICK core cycles)
    input  wire [ 31:0] cfg_frer_latent,
    input  wire         scan_tick,

    // Software access
    input  wire         frer_cmd_valid,
    input  wire [  1:0] frer_cmd_op,
    input  wire [  7:0] frer_cmd_handle,
    input  wire [  3:0] frer_cmd_counter,
    input  wire [ 31:0] frer_cmd_cfg,
    output reg          frer_cmd_done,
    output wire [ 31:0] frer_rsp_cfg,
    output wire [ 31:0] frer_rsp_state,
    output wire [ 31:0] frer_rsp_count,

    // Latent error event and pending work
    output wire         evt_frer_latent,
    output wire         frer_busy
);

  `include "pgt_defs.vh"

  // Interface stub: commits pass unchanged and commands answer zeros
  assign in_ready        = out_ready;
  assign out_valid       = in_valid;
  assign out_data        = in_data;
  assign frer_rsp_cfg    = 32'd0;
  assign frer_rsp_state  = 32'd0;
  assign frer_rsp_count  = 32'd0;
  assign evt_frer_latent = 1'b0;
  assign frer_busy       = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_cmd_done <= 1'b0;
    end else begin
      frer_cmd_done <= frer_cmd_valid;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    cfg_frer_latent,
    scan_tick,
    frer_cmd_op,
    frer_cmd_handle,
    frer_cmd_counter,
    frer_cmd_cfg
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
