// Express guard limits

module pgt_egress_guard (
    clk,
    rst_n,
    push,
    push_key,
    push_guard,
    push_wire,
    freeze,
    preempt_left,
    less,
    room,
    held
);

  parameter integer TIME_WIDTH = 20;
  parameter integer WIRE_WIDTH = 18;
  parameter integer DEPTH = 4;
  parameter integer CYCLE_UNITS = 25;

  localparam integer LIMIT_WIDTH = TIME_WIDTH + 1;
  localparam integer SUM_WIDTH = TIME_WIDTH + 2;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [LIMIT_WIDTH-1:0] push_key;
  input wire [WIRE_WIDTH-1:0] push_guard;
  input wire [WIRE_WIDTH-1:0] push_wire;
  input wire freeze;
  input wire [TIME_WIDTH-1:0] preempt_left;
  input wire [TIME_WIDTH-1:0] less;
  output reg [TIME_WIDTH-1:0] room;
  output wire held;

  localparam [LIMIT_WIDTH-1:0] CYCLE = CYCLE_UNITS[LIMIT_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] TIME_FAR = {TIME_WIDTH{1'b1}};

  // Sum of the preemptable wire time started, which wraps
  reg  [      SUM_WIDTH-1:0] egr_guard_sum;

  // Entries, oldest first. A limit is kept as the time to the frame's
  // limit plus the wire time started after its guarded part, so it falls by
  // a cycle in every cycle and rises by every start.
  reg  [          DEPTH-1:0] egr_guard_valid;
  reg  [DEPTH*SUM_WIDTH-1:0] egr_guard_ends;
  reg  [DEPTH*LIMIT_WIDTH-1:0] egr_guard_limits;

  wire [    LIMIT_WIDTH-1:0] egr_guard_wire;
  wire [    LIMIT_WIDTH-1:0] egr_guard_key_aged;
  wire [    LIMIT_WIDTH-1:0] egr_guard_key_counted;
  wire [    LIMIT_WIDTH-1:0] egr_guard_new_limit;
  wire [      SUM_WIDTH-1:0] egr_guard_new_end;
  wire [      SUM_WIDTH-1:0] egr_guard_drained;
  wire [    LIMIT_WIDTH-1:0] egr_guard_limit_first;
  wire [      TIME_WIDTH:0] egr_guard_room;
  wire                       egr_guard_pop;
  wire [          DEPTH-1:0] egr_guard_below;
  wire [          DEPTH-1:0] egr_guard_kept;
  wire                       egr_guard_join;
  wire [DEPTH*LIMIT_WIDTH-1:0] egr_guard_aged;

  integer                    index;

  assign egr_guard_wire = {{(LIMIT_WIDTH - WIRE_WIDTH) {1'b0}}, push_wire};

  // Add each start to the sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_guard_sum <= {SUM_WIDTH{1'b0}};
    end else if (push) begin
      egr_guard_sum <= egr_guard_sum + {{(SUM_WIDTH - WIRE_WIDTH) {1'b0}}, push_wire};
    end
  end

  // Form the new entry, aging its key like the other limits
  assign egr_guard_key_aged = push_key - CYCLE;
  assign egr_guard_key_counted = egr_guard_key_aged[LIMIT_WIDTH-1] ? {LIMIT_WIDTH{1'b0}} :
      egr_guard_key_aged;
  assign egr_guard_new_limit = egr_guard_key_counted + egr_guard_wire;
  assign egr_guard_new_end   = egr_guard_sum + {{(SUM_WIDTH - WIRE_WIDTH) {1'b0}}, push_guard};

  // Age every limit by a cycle, stopping at zero, and add a start. A limit
  // at zero keeps the room at zero until its frame drains, because the
  // projection rises by at least the wire time of every later start.
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire [LIMIT_WIDTH-1:0] limit = egr_guard_limits[e*LIMIT_WIDTH+:LIMIT_WIDTH];
      wire [LIMIT_WIDTH-1:0] counted = (limit > CYCLE) ? limit - CYCLE : {LIMIT_WIDTH{1'b0}};
      assign egr_guard_aged[e*LIMIT_WIDTH+:LIMIT_WIDTH] = push ? counted + egr_guard_wire : counted;
      assign egr_guard_below[e] = egr_guard_valid[e] & (counted < egr_guard_key_counted);
      if (e == 0) begin : g_first
        assign egr_guard_kept[e] = 1'b1;
      end else begin : g_later
        assign egr_guard_kept[e] = egr_guard_below[e-1];
      end
    end
  endgenerate

  // Drop the oldest frame once its guarded part has gone
  assign egr_guard_drained = egr_guard_sum - egr_guard_ends[SUM_WIDTH-1:0] -
      {2'b00, preempt_left};
  assign egr_guard_pop = egr_guard_valid[0] & ~egr_guard_drained[SUM_WIDTH-1] & ~freeze & ~push;

  // Push behind the older entries with lower limits, which drops the rest. A
  // push that finds every entry kept joins the newest, which keeps its lower
  // limit and takes the new end, so it binds until the new frame's guarded
  // part has gone.
  assign egr_guard_join = &egr_guard_below;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_guard_valid  <= {DEPTH{1'b0}};
      egr_guard_ends   <= {(DEPTH * SUM_WIDTH) {1'b0}};
      egr_guard_limits <= {(DEPTH * LIMIT_WIDTH) {1'b0}};
    end else if (push) begin
      egr_guard_valid <= egr_guard_below | egr_guard_kept;
      for (index = 0; index < DEPTH; index = index + 1) begin
        if (egr_guard_below[index]) begin
          egr_guard_limits[index*LIMIT_WIDTH+:LIMIT_WIDTH] <=
              egr_guard_aged[index*LIMIT_WIDTH+:LIMIT_WIDTH];
          if (egr_guard_join && (index == DEPTH - 1)) begin
            egr_guard_ends[index*SUM_WIDTH+:SUM_WIDTH] <= egr_guard_new_end;
          end
        end else begin
          egr_guard_ends[index*SUM_WIDTH+:SUM_WIDTH] <= egr_guard_new_end;
          egr_guard_limits[index*LIMIT_WIDTH+:LIMIT_WIDTH] <= egr_guard_new_limit;
        end
      end
    end else if (egr_guard_pop) begin
      egr_guard_valid <= {1'b0, egr_guard_valid[DEPTH-1:1]};
      egr_guard_ends <= {{SUM_WIDTH{1'b0}}, egr_guard_ends[DEPTH*SUM_WIDTH-1:SUM_WIDTH]};
      egr_guard_limits <= {
        {LIMIT_WIDTH{1'b0}}, egr_guard_aged[DEPTH*LIMIT_WIDTH-1:LIMIT_WIDTH]
      };
    end else begin
      egr_guard_limits <= egr_guard_aged;
    end
  end

  // Take the room from the oldest entry, which has the lowest limit
  assign egr_guard_limit_first = egr_guard_limits[LIMIT_WIDTH-1:0];
  assign egr_guard_room = egr_guard_limit_first - {1'b0, less};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= TIME_FAR;
    end else if (!egr_guard_valid[0]) begin
      room <= TIME_FAR;
    end else if (egr_guard_limit_first <= {1'b0, less}) begin
      room <= {TIME_WIDTH{1'b0}};
    end else if (egr_guard_room[TIME_WIDTH]) begin
      room <= TIME_FAR;
    end else begin
      room <= egr_guard_room[TIME_WIDTH-1:0];
    end
  end

  assign held = egr_guard_valid[0];

endmodule
