// Always-on gate event comparator

module pgt_gate_wake (
    clk,
    rst_n,
    ptp_time,
    ptp_step,
    next_valid,
    next_event,
    far_toggle,
    wake
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  input wire ptp_step;
  input wire next_valid;
  input wire [PGT_TIME_WIDTH-1:0] next_event;
  input wire far_toggle;
  output wire wake;

  // Lead of the wake ahead of the earliest event, in ns. The slice clock must run
  // in the cycle in which ptp_time reaches the event, and this comparator and the
  // registered enable take 6 cycles of at most 2 ns.
  localparam [32:0] WAKE_LEAD_NS = 33'd12;
  localparam [32:0] SECOND = 33'd1000000000;
  localparam [3:0] STEP_HOLD_CYCLES = 4'd15;

  reg  [32:0] ns_s1;
  reg  [47:0] sec_s1;
  reg  [31:0] ns_s2;
  reg  [24:0] low_s2;
  reg  [23:0] high_s2;
  reg  [79:0] lead_s3;
  reg  [ 2:0] greater_s4;
  reg  [ 2:0] equal_s4;
  reg  [ 3:0] step_hold;
  reg         step_wake;
  reg         event_wake;
  reg  [ 1:0] far_seen;
  wire        far_fresh;

  // Time plus the lead, then compare in three parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_s1 <= 33'd0;
      sec_s1 <= 48'd0;
      ns_s2 <= 32'd0;
      low_s2 <= 25'd0;
      high_s2 <= 24'd0;
      lead_s3 <= 80'd0;
      greater_s4 <= 3'd0;
      equal_s4 <= 3'd0;
      step_hold <= 4'd0;
      step_wake <= 1'b0;
      event_wake <= 1'b0;
      far_seen <= 2'd0;
    end else begin
      ns_s1 <= {1'b0, ptp_time[31:0]} + WAKE_LEAD_NS;
      sec_s1 <= ptp_time[79:32];

      if (ns_s1 >= SECOND) begin
        ns_s2 <= ns_s1[31:0] - SECOND[31:0];
        low_s2 <= {1'b0, sec_s1[23:0]} + 25'd1;
      end else begin
        ns_s2 <= ns_s1[31:0];
        low_s2 <= {1'b0, sec_s1[23:0]};
      end
      high_s2 <= sec_s1[47:24];

      lead_s3 <= {high_s2 + {23'd0, low_s2[24]}, low_s2[23:0], ns_s2};

      greater_s4 <= {lead_s3[79:56] > next_event[79:56], lead_s3[55:32] > next_event[55:32],
                     lead_s3[31:0] > next_event[31:0]};
      equal_s4 <= {lead_s3[79:56] == next_event[79:56], lead_s3[55:32] == next_event[55:32],
                   lead_s3[31:0] == next_event[31:0]};

      // Keep the slice awake a little after a step, until realignment shows
      if (ptp_step) begin
        step_hold <= STEP_HOLD_CYCLES;
      end else if (step_hold != 4'd0) begin
        step_hold <= step_hold - 4'd1;
      end

      step_wake <= ptp_step || (step_hold != 4'd0);
      event_wake <= next_valid && (greater_s4[2] || (equal_s4[2] && greater_s4[1]) ||
                                   (equal_s4[2] && equal_s4[1] && (greater_s4[0] || equal_s4[0])));
      far_seen <= {far_seen[0], far_toggle};
    end
  end

  // Drop the compare of the older event for the two cycles it takes to see a new one. The
  // scheduler toggles far_toggle only with an event that cannot come due in them.
  assign far_fresh = (far_toggle != far_seen[0]) || (far_seen[0] != far_seen[1]);
  assign wake = step_wake || (event_wake && !far_fresh);

endmodule
