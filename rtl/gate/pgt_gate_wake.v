// Always-on gate event comparator

module pgt_gate_wake (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [79:0] ptp_time,
    input  wire        ptp_step,
    input  wire        next_valid,
    input  wire [79:0] next_event,
    output wire        wake
);

  // Interface stub: no event is ever due
  assign wake = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, clk, rst_n, ptp_time, ptp_step, next_valid, next_event};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
