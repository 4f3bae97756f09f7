// Gate scheduler

module pgt_gate_sched (
    input  wire         clk,
    input  wire         rst_n,

    // Time
    input  wire [ 79:0] ptp_time,
    input  wire         ptp_step,

    // Per-port list registers
    input  wire [  7:0] cfg_gate_enable,
    input  wire [639:0] cfg_gate_base,
    input  wire [255:0] cfg_gate_cycle,
    input  wire [ 55:0] cfg_gate_length,
    input  wire [255:0] cfg_gate_hold_advance,
    input  wire [255:0] cfg_gate_wake_lead,
    input  wire [ 23:0] cfg_min_sleep,
    input  wire [  7:0] gcl_write,
    input  wire [ 47:0] gcl_index,
    input  wire [335:0] gcl_entry,
    input  wire [  7:0] gcl_commit,

    // Status to the register file
    output wire [  7:0] gsc_commit_pending,
    output wire [  7:0] gsc_swap_armed,
    output wire [  7:0] gsc_realigning,
    output wire [ 87:0] gsc_status,
    output wire [  7:0] gsc_swap_done,

    // Ports with a queue that is not empty
    input  wire [  7:0] q_port_busy,

    // Gates and deadlines to egress selection, per port and class
    output wire [ 63:0] gsc_open,
    output wire [ 63:0] gsc_open_early,
    output wire [247:0] gsc_open_time,
    output wire [1535:0] gsc_until_close,
    output wire [ 63:0] gsc_close_lpi,
    output wire [191:0] gsc_until_hold,

    // Hold and low-power idle, evaluated early by their synchronizer latency
    output wire [  7:0] gsc_hold,
    output wire [  7:0] gsc_lpi,

    // Earliest next event of all ports, for the always-on wake comparator
    output wire         gsc_next_valid,
    output wire [ 79:0] gsc_next_event
);

  `include "pgt_defs.vh"

  // Interface stub: every gate open, nothing scheduled
  assign gsc_commit_pending = {PGT_PORTS{1'b0}};
  assign gsc_swap_armed     = {PGT_PORTS{1'b0}};
  assign gsc_realigning     = {PGT_PORTS{1'b0}};
  assign gsc_status         = {PGT_PORTS * 11{1'b0}};
  assign gsc_swap_done      = {PGT_PORTS{1'b0}};
  assign gsc_open           = {PGT_PORTS * PGT_CLASSES{1'b1}};
  assign gsc_open_early     = {PGT_PORTS * PGT_CLASSES{1'b0}};
  assign gsc_open_time      = {PGT_PORTS * PGT_RELEASE_WIDTH{1'b0}};
  assign gsc_until_close    = {PGT_PORTS * PGT_CLASSES * PGT_UNTIL_WIDTH{1'b1}};
  assign gsc_close_lpi      = {PGT_PORTS * PGT_CLASSES{1'b0}};
  assign gsc_until_hold     = {PGT_PORTS * PGT_UNTIL_WIDTH{1'b1}};
  assign gsc_hold           = {PGT_PORTS{1'b0}};
  assign gsc_lpi            = {PGT_PORTS{1'b0}};
  assign gsc_next_valid     = 1'b0;
  assign gsc_next_event     = {PGT_TIME_WIDTH{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    clk,
    rst_n,
    ptp_time,
    ptp_step,
    cfg_gate_enable,
    cfg_gate_base,
    cfg_gate_cycle,
    cfg_gate_length,
    cfg_gate_hold_advance,
    cfg_gate_wake_lead,
    cfg_min_sleep,
    gcl_write,
    gcl_index,
    gcl_entry,
    gcl_commit,
    q_port_busy
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
