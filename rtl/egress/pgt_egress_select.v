// Egress selection

module pgt_egress_select (
    clk,
    rst_n,
    q_nonempty,
    q_head_len,
    q_head_rtag,
    q_head_seq_valid,
    ctx_busy,
    start_valid,
    start_ready,
    start_class,
    start_path,
    start_timed,
    start_release,
    cfg_port_enable,
    cfg_backbone,
    cfg_path_map,
    preempt_active,
    abort,
    gsc_open,
    gsc_open_early,
    gsc_open_time,
    gsc_until_close,
    gsc_hold,
    gsc_until_hold,
    gsc_close_lpi,
    ptp_time,
    busy
);

  parameter integer XG = 0;
  parameter integer UNTIL_WIDTH = 24;
  parameter integer GUARD_DEPTH = (XG != 0) ? 16 : 8;

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_CLASSES-1:0] q_nonempty;
  input wire [PGT_CLASSES*PGT_LENGTH_WIDTH-1:0] q_head_len;
  input wire [PGT_CLASSES-1:0] q_head_rtag;
  input wire [PGT_CLASSES-1:0] q_head_seq_valid;
  input wire [PGT_PATHS-1:0] ctx_busy;
  output wire start_valid;
  input wire start_ready;
  output wire [PGT_CLASS_WIDTH-1:0] start_class;
  output wire start_path;
  output wire start_timed;
  output wire [PGT_RELEASE_FULL_WIDTH-1:0] start_release;
  input wire cfg_port_enable;
  input wire cfg_backbone;
  input wire [PGT_CLASSES-1:0] cfg_path_map;
  input wire preempt_active;
  /* verilator lint_off SYMRSVDWORD */
  // The interface fixes this name; it is not used as a C++ symbol
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  input wire [PGT_CLASSES-1:0] gsc_open;
  input wire [PGT_CLASSES-1:0] gsc_open_early;
  input wire [PGT_RELEASE_WIDTH-1:0] gsc_open_time;
  input wire [PGT_CLASSES*UNTIL_WIDTH-1:0] gsc_until_close;
  input wire gsc_hold;
  input wire [UNTIL_WIDTH-1:0] gsc_until_hold;
  input wire [PGT_CLASSES-1:0] gsc_close_lpi;
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  output wire busy;

  // Times are kept in units of 1/15 ns. A core cycle (5/3 ns), a 10G byte
  // (0.8 ns), a 1G byte (8 ns) and the gate scheduler's nanosecond are then
  // all whole numbers of units, and every scaling is one add of two shifts.
  // A projection can pass the longest close or hold time by one frame, its
  // tail and L_max, so two bits above the wider of the two are kept.
  localparam integer WIRE_WIDTH = 18;
  localparam integer SCALED_WIDTH = UNTIL_WIDTH + 4;
  localparam integer TIME_WIDTH = ((SCALED_WIDTH > WIRE_WIDTH) ? SCALED_WIDTH : WIRE_WIDTH) + 2;
  localparam integer CYCLE_UNITS = 25;
  localparam integer BYTE_UNITS = (XG != 0) ? 12 : 120;
  localparam integer PORT_CYCLE_UNITS = (XG != 0) ? 96 : 120;

  // Part of a preemptable frame that cannot be preempted
  localparam integer TAIL_BYTES = 123;
  localparam integer TAIL_UNITS = TAIL_BYTES * BYTE_UNITS;

  // Mcrc, gap and fragment preamble that a cut adds to a preemptable frame
  localparam integer CUT_BYTES = 24;
  localparam integer CUT_UNITS = CUT_BYTES * BYTE_UNITS;

  // Longest start latency L_max: selection, the wait for start_ready,
  // dequeue, read grants of the header and the preload, RAM read, edit and
  // FIFO write (231 core cycles, rounded up to 232), then the FIFO crossing
  // to the client
  localparam integer SELECT_CYCLES = 3;
  localparam integer START_WAIT_CYCLES = 2;
  localparam integer DEQUEUE_CYCLES = 2;
  localparam integer READ_GRANT_CYCLES = 218;
  localparam integer RAM_CYCLES = 3;
  localparam integer EDIT_CYCLES = 3;
  localparam integer ROUND_CYCLES = 1;
  localparam integer LMAX_CORE_CYCLES = SELECT_CYCLES + START_WAIT_CYCLES + DEQUEUE_CYCLES +
      READ_GRANT_CYCLES + RAM_CYCLES + EDIT_CYCLES + ROUND_CYCLES;
  localparam integer LMAX_PORT_CYCLES = 3;
  localparam integer LMAX_UNITS = LMAX_CORE_CYCLES * CYCLE_UNITS +
      LMAX_PORT_CYCLES * PORT_CYCLE_UNITS;

  // Edge tolerance of two port cycles
  localparam integer EDGE_UNITS = 2 * PORT_CYCLE_UNITS;

  // Ages of the samples at the offer cycle. The fit compares projections five
  // cycles old with gate times three cycles old, so the L_max floor is raised
  // by five cycles and the two cycles between the samples come off the
  // margin. A gate time three cycles old is exact while the whole nanoseconds
  // step by 5 in 3 cycles. The offer cycle checks projections four cycles old
  // against its own gate times, adding back the cycle of age that a
  // projection above the floor lacks and every cycle in which the preemptable
  // projection stood still.
  localparam integer FIT_AGE_CYCLES = 5;
  localparam integer CLOSE_AGE_CYCLES = 3;
  localparam integer OFFER_AGE_CYCLES = 4;
  localparam integer FLOOR_UNITS = LMAX_UNITS + FIT_AGE_CYCLES * CYCLE_UNITS;
  localparam integer OFFER_FLOOR_UNITS = LMAX_UNITS + OFFER_AGE_CYCLES * CYCLE_UNITS;
  localparam integer STALE_UNITS = CLOSE_AGE_CYCLES * CYCLE_UNITS;
  localparam integer MARGIN_UNITS = EDGE_UNITS - (FIT_AGE_CYCLES - CLOSE_AGE_CYCLES) * CYCLE_UNITS;
  localparam integer STILL_CYCLES = OFFER_AGE_CYCLES;

  // Count-down of a new projection from its start to the cycle after it
  // lands
  localparam integer LAND_CYCLES = 4;
  localparam integer LAND_UNITS = LAND_CYCLES * CYCLE_UNITS;

  // Cycles that hold stays raised for the preemptable projection after it
  // falls. The scheduler lowers hold up to 16 ns (10G) or 19 ns (1G) ahead
  // of the schedule to cover the synchronizer, and a paused frame resumes
  // only when hold falls at the client.
  localparam integer HOLD_TAIL_CYCLES = (XG != 0) ? 10 : 12;
  localparam integer HOLD_LEAD_NS = (XG != 0) ? 17 : 20;
  localparam integer HOLD_LEAD_CYCLES = (XG != 0) ? 9 : 11;
  localparam integer HOLD_TAIL_WIDTH = 4;

  // Opening lead in whole nanoseconds, L_max rounded up
  localparam integer OPEN_LEAD_NS = (LMAX_UNITS + 14) / 15;
  localparam integer SECOND_NS = 1000000000;
  localparam integer LEAD_NEXT_NS = OPEN_LEAD_NS - SECOND_NS;
  localparam integer GAP_WIDTH = PGT_RELEASE_NS_WIDTH + 1;
  localparam signed [GAP_WIDTH-1:0] LEAD_SAME = $signed(OPEN_LEAD_NS[GAP_WIDTH-1:0]);
  localparam signed [GAP_WIDTH-1:0] LEAD_NEXT = $signed(LEAD_NEXT_NS[GAP_WIDTH-1:0]);

  // Cycles before a new head or a start reaches the decision
  localparam integer AGE_WIDTH = 3;
  localparam [AGE_WIDTH-1:0] HEAD_SETTLE = 3'd6;
  localparam [AGE_WIDTH-1:0] START_SETTLE = 3'd7;

  localparam [0:0] PATH_EXPRESS = PGT_PATH_EXPRESS[0:0];
  localparam [0:0] PATH_PREEMPT = PGT_PATH_PREEMPT[0:0];
  localparam [TIME_WIDTH-1:0] TIME_FAR = {TIME_WIDTH{1'b1}};
  localparam [TIME_WIDTH-1:0] LMAX = LMAX_UNITS[TIME_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] FLOOR = FLOOR_UNITS[TIME_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] OFFER_FLOOR = OFFER_FLOOR_UNITS[TIME_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] TAIL = TAIL_UNITS[TIME_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] CYCLE = CYCLE_UNITS[TIME_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] LAND = LAND_UNITS[TIME_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] TWO_CYCLES = CYCLE + CYCLE;
  localparam [TIME_WIDTH-1:0] THREE_CYCLES = TWO_CYCLES + CYCLE;
  localparam [WIRE_WIDTH-1:0] WIRE_TAIL = TAIL_UNITS[WIRE_WIDTH-1:0];
  localparam [WIRE_WIDTH-1:0] WIRE_MARGIN = MARGIN_UNITS[WIRE_WIDTH-1:0];
  localparam [WIRE_WIDTH-1:0] WIRE_CUT = CUT_UNITS[WIRE_WIDTH-1:0];
  localparam [TIME_WIDTH:0] ROOM_AGE = {1'b0, TWO_CYCLES};
  localparam integer KEY_WIDTH = TIME_WIDTH + 1;
  localparam integer KEY_AGE_UNITS = 3 * CYCLE_UNITS;
  localparam [KEY_WIDTH-1:0] KEY_AGE = KEY_AGE_UNITS[KEY_WIDTH-1:0];
  localparam [PGT_LENGTH_WIDTH-1:0] FRAME_MIN = PGT_FRAME_MIN[PGT_LENGTH_WIDTH-1:0];
  localparam [PGT_LENGTH_WIDTH-1:0] RTAG_BYTES = PGT_RTAG_BYTES[PGT_LENGTH_WIDTH-1:0];
  localparam [PGT_LENGTH_WIDTH-1:0] OVERHEAD_BYTES = PGT_WIRE_OVERHEAD_BYTES[PGT_LENGTH_WIDTH-1:0];
  localparam integer MIN_WIRE_TOTAL = PGT_FRAME_MIN + PGT_WIRE_OVERHEAD_BYTES;
  localparam [PGT_LENGTH_WIDTH-1:0] MIN_WIRE_BYTES = MIN_WIRE_TOTAL[PGT_LENGTH_WIDTH-1:0];

  // Offer check, signed to hold 15 times a gate time less the offered end
  localparam integer CHECK_WIDTH = TIME_WIDTH + 2;
  localparam [CHECK_WIDTH-1:0] CHECK_BASE = STALE_UNITS + 2;

  // Release of an offer, the seconds in two halves with a carry and a borrow
  localparam integer RELEASE_HALF = PGT_SEC_WIDTH / 2;
  localparam integer OFFER_SPLIT_WIDTH = PGT_RELEASE_FULL_WIDTH + 2;

  integer                         class_index;

  // Per-class results
  wire    [     8*WIRE_WIDTH-1:0] egr_wire_s3_all;
  wire    [                  7:0] egr_fit_s6_all;
  wire    [                  7:0] egr_head_ready;
  wire    [                  7:0] egr_relaxed_all;
  wire    [     8*TIME_WIDTH-1:0] egr_end_s5_all;

  // Guard band
  reg     [       TIME_WIDTH-1:0] egr_hold_until_s3;
  reg     [       TIME_WIDTH-1:0] egr_lmax_express_s3;
  reg     [       TIME_WIDTH-1:0] egr_tail_floor_s3;
  reg     [       TIME_WIDTH-1:0] egr_preempt_s3;
  reg                             egr_preempt_active_s3;
  reg     [       TIME_WIDTH-1:0] egr_free_express_s4;
  reg     [       TIME_WIDTH-1:0] egr_free_preempt_s4;
  wire    [       TIME_WIDTH-1:0] egr_room_s3;
  reg     [       TIME_WIDTH-1:0] egr_guard_less;
  reg                             egr_express_above_s3;
  reg                             egr_tail_above_s3;
  reg                             egr_preempt_above_s3;
  reg                             egr_preempt_behind_s3;
  reg                             egr_above_express_s4;
  reg                             egr_above_preempt_s4;
  reg                             egr_still_express_s4;
  reg                             egr_still_preempt_s4;
  reg                             egr_above_express_s5;
  reg                             egr_above_preempt_s5;
  reg                             egr_still_express_s5;
  reg                             egr_still_preempt_s5;
  reg     [     STILL_CYCLES-1:0] egr_preempt_still;
  reg     [  HOLD_TAIL_WIDTH-1:0] egr_hold_tail;
  reg     [  HOLD_TAIL_WIDTH-1:0] egr_hold_age;
  reg                             egr_stand_q;

  // Projected wire-free times
  reg     [       TIME_WIDTH-1:0] egr_express_left;
  reg     [       TIME_WIDTH-1:0] egr_preempt_left;

  // Start update
  reg                             egr_upd_valid_s1;
  reg                             egr_upd_path_s1;
  reg                             egr_upd_side_s1;
  reg     [       TIME_WIDTH-1:0] egr_upd_free_s1;
  reg     [       TIME_WIDTH-1:0] egr_upd_left_s1;
  reg     [       TIME_WIDTH-1:0] egr_upd_floor_s1;
  reg     [       WIRE_WIDTH-1:0] egr_upd_wire_s1;
  reg                             egr_upd_cut_s1;
  reg                             egr_upd_whole_s1;
  reg     [      UNTIL_WIDTH-1:0] egr_upd_limit_s1;
  reg                             egr_upd_valid_s2;
  reg                             egr_upd_path_s2;
  reg                             egr_upd_side_s2;
  reg     [       TIME_WIDTH-1:0] egr_upd_free_s2;
  reg     [       TIME_WIDTH-1:0] egr_upd_base_s2;
  reg     [       WIRE_WIDTH-1:0] egr_upd_wire_s2;
  reg     [       WIRE_WIDTH-1:0] egr_upd_add_s2;
  reg     [       WIRE_WIDTH-1:0] egr_upd_guard_s2;
  reg     [       TIME_WIDTH-1:0] egr_upd_limit_s2;
  reg                             egr_upd_valid_s3;
  reg                             egr_upd_path_s3;
  reg                             egr_upd_side_s3;
  reg     [       TIME_WIDTH-1:0] egr_upd_express_end_s3;
  reg     [       TIME_WIDTH-1:0] egr_upd_end_s3;
  reg     [       TIME_WIDTH-1:0] egr_upd_end_less_s3;
  reg     [        KEY_WIDTH-1:0] egr_upd_key_s3;
  reg     [       WIRE_WIDTH-1:0] egr_upd_guard_s3;
  reg     [       WIRE_WIDTH-1:0] egr_upd_wire_s3;

  // Decision
  reg     [        AGE_WIDTH-1:0] egr_settle;
  reg                             egr_backbone_q;
  reg     [                  7:0] egr_path_map_q;
  reg                             egr_preempt_active_q;
  reg     [                  7:0] egr_close_lpi_q;
  reg                             egr_offer_valid;
  reg     [                  2:0] egr_offer_class;
  reg                             egr_offer_path;
  reg     [                  7:0] egr_offer_select;
  reg                             egr_offer_whole;
  reg                             egr_offer_timed;
  reg     [OFFER_SPLIT_WIDTH-1:0] egr_offer_release;
  reg     [       TIME_WIDTH-1:0] egr_offer_end;
  reg                             egr_offer_above;
  reg                             egr_offer_still;
  reg                             egr_abort_q;
  reg     [        GAP_WIDTH-1:0] egr_open_gap_s1;
  reg                             egr_open_other_s1;
  reg                             egr_open_later_s1;
  reg     [PGT_RELEASE_WIDTH-1:0] egr_open_time_s1;
  reg                             egr_open_due_s2;

  reg     [                  7:0] egr_eligible;
  reg                             egr_express_found;
  reg     [                  2:0] egr_express_class;
  reg                             egr_preempt_found;
  reg     [                  2:0] egr_preempt_class;

  wire                            egr_accept;
  wire                            egr_offer_allowed;
  reg     [      UNTIL_WIDTH-1:0] egr_offer_close_ns;
  wire    [      CHECK_WIDTH-1:0] egr_offer_end_inverse;
  wire    [      CHECK_WIDTH-1:0] egr_offer_base;
  wire    [         TIME_WIDTH:0] egr_offer_room;
  wire                            egr_offer_fits;
  wire                            egr_config_changed;
  wire                            egr_can_offer;
  wire    [       TIME_WIDTH-1:0] egr_hold_wide;
  wire    [       TIME_WIDTH-1:0] egr_lmax_express_now;
  wire    [       TIME_WIDTH-1:0] egr_floor_express_now;
  wire                            egr_preempt_max_s3;
  wire                            egr_preempt_stands;
  wire                            egr_hold_client;
  wire                            egr_update_flight;
  wire    [       TIME_WIDTH-1:0] egr_express_step;
  wire                            egr_stand_end;
  wire                            egr_stand_add;
  wire                            egr_fall_near;
  wire    [         TIME_WIDTH:0] egr_offer_lag;
  wire    [         TIME_WIDTH:0] egr_offer_late;
  wire    [       TIME_WIDTH-1:0] egr_tail_lmax_now;
  wire    [       TIME_WIDTH-1:0] egr_tail_floor_now;
  wire    [       TIME_WIDTH-1:0] egr_tail_offer_now;
  wire    [       TIME_WIDTH-1:0] egr_all_free_now;
  wire    [       TIME_WIDTH-1:0] egr_all_free_s3;
  wire    [       WIRE_WIDTH-1:0] egr_upd_wire_now;
  wire    [       TIME_WIDTH-1:0] egr_upd_limit_wide;
  wire                            egr_upd_tail_now;
  wire                            egr_upd_express_s3;
  wire                            egr_upd_preempt_s3;
  wire                            egr_upd_lands_s3;
  wire    [       TIME_WIDTH-1:0] egr_upd_counted_s2;
  wire    [       TIME_WIDTH-1:0] egr_upd_add_wide_s2;
  wire    [       TIME_WIDTH-1:0] egr_upd_counted_less_s2;
  wire    [       TIME_WIDTH-1:0] egr_upd_land_s3;
  wire                            egr_express_busy;
  wire                            egr_preempt_flight;
  wire                            egr_side_flight;
  wire    [       TIME_WIDTH-1:0] egr_guard_less_now;
  wire                            egr_guard_held;

  assign egr_accept = start_valid & start_ready;

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_class
      wire [PGT_LENGTH_WIDTH-1:0] head_length = q_head_len[c*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH];
      wire head_insert = cfg_backbone & q_head_seq_valid[c] & ~q_head_rtag[c];
      wire head_strip = ~cfg_backbone & q_head_rtag[c];
      wire [PGT_LENGTH_WIDTH+2:0] head_key = {
        q_nonempty[c], q_head_rtag[c], q_head_seq_valid[c], head_length
      };
      wire key_changed;
      wire [UNTIL_WIDTH-1:0] close_ns = gsc_until_close[c*UNTIL_WIDTH+:UNTIL_WIDTH];
      wire [TIME_WIDTH-1:0] close_wide = {{(TIME_WIDTH - UNTIL_WIDTH) {1'b0}}, close_ns};
      wire [WIRE_WIDTH-1:0] bytes_wide;
      wire relaxed = cfg_path_map[c] & preempt_active & ~gsc_close_lpi[c];
      wire [TIME_WIDTH-1:0] free_s4;
      wire [WIRE_WIDTH-1:0] amount_s4;

      reg [PGT_LENGTH_WIDTH+2:0] egr_head_key_q;
      reg [AGE_WIDTH-1:0] egr_head_age;
      reg [PGT_LENGTH_WIDTH-1:0] egr_length_s1;
      reg [PGT_LENGTH_WIDTH-1:0] egr_bytes_s2;
      reg [WIRE_WIDTH-1:0] egr_wire_s3;
      reg [WIRE_WIDTH-1:0] egr_cost_s4;
      reg [WIRE_WIDTH-1:0] egr_tail_s4;
      reg [TIME_WIDTH-1:0] egr_until_s3;
      reg [TIME_WIDTH-1:0] egr_end_s5;
      reg egr_fit_s6;

      // Restart the age on any change of the head
      assign key_changed = (head_key != egr_head_key_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_head_key_q <= {(PGT_LENGTH_WIDTH + 3) {1'b0}};
          egr_head_age   <= {AGE_WIDTH{1'b0}};
        end else begin
          egr_head_key_q <= head_key;
          if (key_changed) begin
            egr_head_age <= {AGE_WIDTH{1'b0}};
          end else if (egr_head_age != {AGE_WIDTH{1'b1}}) begin
            egr_head_age <= egr_head_age + 1'b1;
          end
        end
      end

      assign egr_head_ready[c]  = (egr_head_age >= HEAD_SETTLE) & ~key_changed;
      assign egr_relaxed_all[c] = relaxed;

      // Apply the R-tag edit to the length
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_length_s1 <= {PGT_LENGTH_WIDTH{1'b0}};
        end else if (head_insert) begin
          egr_length_s1 <= head_length + RTAG_BYTES;
        end else if (head_strip) begin
          egr_length_s1 <= head_length - RTAG_BYTES;
        end else begin
          egr_length_s1 <= head_length;
        end
      end

      // Pad to the minimum and add the wire overhead
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_bytes_s2 <= MIN_WIRE_BYTES;
        end else if (egr_length_s1 < FRAME_MIN) begin
          egr_bytes_s2 <= MIN_WIRE_BYTES;
        end else begin
          egr_bytes_s2 <= egr_length_s1 + OVERHEAD_BYTES;
        end
      end

      // Scale bytes to time units
      assign bytes_wide = {{(WIRE_WIDTH - PGT_LENGTH_WIDTH) {1'b0}}, egr_bytes_s2};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_wire_s3 <= {WIRE_WIDTH{1'b0}};
        end else if (XG != 0) begin
          egr_wire_s3 <= (bytes_wide << 3) + (bytes_wide << 2);
        end else begin
          egr_wire_s3 <= (bytes_wide << 7) - (bytes_wide << 3);
        end
      end

      assign egr_wire_s3_all[c*WIRE_WIDTH+:WIRE_WIDTH] = egr_wire_s3;

      // Add the decision margin to the whole frame and to its tail
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_cost_s4 <= {WIRE_WIDTH{1'b0}};
          egr_tail_s4 <= {WIRE_WIDTH{1'b0}};
        end else begin
          egr_cost_s4 <= egr_wire_s3 + WIRE_MARGIN;
          if (egr_wire_s3 < WIRE_TAIL) begin
            egr_tail_s4 <= egr_wire_s3 + WIRE_MARGIN;
          end else begin
            egr_tail_s4 <= WIRE_TAIL + WIRE_MARGIN;
          end
        end
      end

      // Convert the time to close into units. A saturated time is only a lower
      // bound, so it is converted like any other, never taken as unlimited.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_until_s3 <= TIME_FAR;
        end else begin
          egr_until_s3 <= (close_wide << 4) - close_wide;
        end
      end

      // Project the end of the frame, or of its tail under the relaxed rule
      assign free_s4   = cfg_path_map[c] ? egr_free_preempt_s4 : egr_free_express_s4;
      assign amount_s4 = relaxed ? egr_tail_s4 : egr_cost_s4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_end_s5 <= {TIME_WIDTH{1'b0}};
        end else begin
          egr_end_s5 <= free_s4 + {{(TIME_WIDTH - WIRE_WIDTH) {1'b0}}, amount_s4};
        end
      end

      // Compare with the close, and with the next hold or the express room
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_fit_s6 <= 1'b0;
        end else if (cfg_path_map[c]) begin
          egr_fit_s6 <= (egr_end_s5 <= egr_until_s3) & (egr_end_s5 <= egr_hold_until_s3);
        end else begin
          egr_fit_s6 <= (egr_end_s5 <= egr_until_s3) & (egr_end_s5 <= egr_room_s3);
        end
      end

      assign egr_fit_s6_all[c] = egr_fit_s6;
      assign egr_end_s5_all[c*TIME_WIDTH+:TIME_WIDTH] = egr_end_s5;
    end
  endgenerate

  // Convert the time to the next hold
  assign egr_hold_wide = {{(TIME_WIDTH - UNTIL_WIDTH) {1'b0}}, gsc_until_hold};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_hold_until_s3 <= TIME_FAR;
    end else begin
      egr_hold_until_s3 <= (egr_hold_wide << 4) - egr_hold_wide;
    end
  end

  // Floor the express end at L_max, for the decision also at its age. With
  // preemption an express frame waits for the preemptable tail from its own
  // arrival, so that tail is added to the floor rather than to Ex.
  assign egr_lmax_express_now = (egr_express_left > LMAX) ? egr_express_left : LMAX;
  assign egr_floor_express_now = (egr_express_left > FLOOR) ? egr_express_left : FLOOR;
  assign egr_tail_lmax_now = (egr_preempt_left > TAIL) ? LMAX + TAIL : LMAX + egr_preempt_left;
  assign egr_tail_floor_now = (egr_preempt_left > TAIL) ? FLOOR + TAIL : FLOOR + egr_preempt_left;
  assign egr_tail_offer_now = (egr_preempt_left > TAIL) ? OFFER_FLOOR + TAIL :
      OFFER_FLOOR + egr_preempt_left;
  assign egr_all_free_now = (egr_preempt_left > egr_lmax_express_now) ? egr_preempt_left :
      egr_lmax_express_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_lmax_express_s3   <= FLOOR;
      egr_express_above_s3  <= 1'b0;
      egr_preempt_above_s3  <= 1'b0;
      egr_preempt_behind_s3 <= 1'b0;
      egr_tail_above_s3     <= 1'b0;
      egr_tail_floor_s3     <= FLOOR;
      egr_preempt_s3        <= {TIME_WIDTH{1'b0}};
      egr_preempt_active_s3 <= 1'b0;
    end else begin
      egr_lmax_express_s3   <= egr_floor_express_now;
      egr_express_above_s3  <= (egr_express_left > OFFER_FLOOR);
      egr_preempt_above_s3  <= (egr_preempt_left > OFFER_FLOOR);
      egr_preempt_behind_s3 <= (egr_preempt_left > LMAX);
      egr_tail_above_s3     <= (egr_express_left > egr_tail_offer_now);
      egr_tail_floor_s3     <= egr_tail_floor_now;
      egr_preempt_s3        <= egr_preempt_left;
      egr_preempt_active_s3 <= preempt_active;
    end
  end

  // Project the wire-free time for each path. An express frame waits for the
  // preemptable tail after its own arrival, or for the express frame before
  // it, when preemption is active, and for every preemptable frame released
  // before it when it is not.
  assign egr_preempt_max_s3 = (egr_preempt_s3 > egr_lmax_express_s3);
  assign egr_all_free_s3 = egr_preempt_max_s3 ? egr_preempt_s3 : egr_lmax_express_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_free_express_s4 <= FLOOR;
      egr_free_preempt_s4 <= FLOOR;
    end else begin
      egr_free_preempt_s4 <= egr_all_free_s3;
      if (egr_preempt_active_s3) begin
        egr_free_express_s4 <= (egr_lmax_express_s3 > egr_tail_floor_s3) ? egr_lmax_express_s3 :
            egr_tail_floor_s3;
      end else begin
        egr_free_express_s4 <= egr_all_free_s3;
      end
    end
  end

  // Note whether a projection behind each wire-free time lies above the
  // floor of the offer cycle, and whether the preemptable one lies above L_max
  // and may have stood still since. Under preemption the express floor of the
  // offer cycle includes the tail.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_above_express_s4 <= 1'b0;
      egr_above_preempt_s4 <= 1'b0;
      egr_still_express_s4 <= 1'b0;
      egr_still_preempt_s4 <= 1'b0;
      egr_above_express_s5 <= 1'b0;
      egr_above_preempt_s5 <= 1'b0;
      egr_still_express_s5 <= 1'b0;
      egr_still_preempt_s5 <= 1'b0;
    end else begin
      egr_above_preempt_s4 <= egr_preempt_above_s3 | egr_express_above_s3;
      egr_still_preempt_s4 <= egr_preempt_behind_s3;
      if (egr_preempt_active_s3) begin
        egr_above_express_s4 <= egr_tail_above_s3;
        egr_still_express_s4 <= 1'b0;
      end else begin
        egr_above_express_s4 <= egr_preempt_above_s3 | egr_express_above_s3;
        egr_still_express_s4 <= egr_preempt_behind_s3;
      end
      egr_above_express_s5 <= egr_above_express_s4;
      egr_above_preempt_s5 <= egr_above_preempt_s4;
      egr_still_express_s5 <= egr_still_express_s4;
      egr_still_preempt_s5 <= egr_still_preempt_s4;
    end
  end

  // Start update, first the two sides of the wire-free time of the start
  // (under preemption, Ex and the floor of an express start with its
  // preemptable tail), the preemptable projection that an express start
  // extends, and the wire time. An express start extends it only while hold
  // is low at the client, and never in the upper half of its range, so that
  // it cannot wrap. A long run of express frames over the unguarded rest of a
  // preemptable frame takes it there.
  assign egr_upd_wire_now = egr_wire_s3_all[egr_offer_class*WIRE_WIDTH+:WIRE_WIDTH];
  assign egr_upd_tail_now = (egr_offer_path == PATH_EXPRESS) & preempt_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_upd_valid_s1 <= 1'b0;
      egr_upd_path_s1  <= 1'b0;
      egr_upd_side_s1  <= 1'b0;
      egr_upd_free_s1  <= {TIME_WIDTH{1'b0}};
      egr_upd_left_s1  <= {TIME_WIDTH{1'b0}};
      egr_upd_floor_s1 <= {TIME_WIDTH{1'b0}};
      egr_upd_wire_s1  <= {WIRE_WIDTH{1'b0}};
      egr_upd_cut_s1   <= 1'b0;
      egr_upd_whole_s1 <= 1'b0;
      egr_upd_limit_s1 <= {UNTIL_WIDTH{1'b0}};
    end else begin
      egr_upd_valid_s1 <= egr_accept;
      egr_upd_whole_s1 <= egr_accept & (egr_offer_path == PATH_PREEMPT) & egr_offer_whole;
      egr_upd_limit_s1 <= (egr_offer_close_ns < gsc_until_hold) ? egr_offer_close_ns :
          gsc_until_hold;
      egr_upd_path_s1 <= egr_offer_path;
      egr_upd_side_s1  <= egr_accept & (egr_offer_path == PATH_EXPRESS) & ~egr_hold_client &
          (egr_preempt_left != 0) & ~egr_preempt_left[TIME_WIDTH-1];
      egr_upd_free_s1 <= egr_upd_tail_now ? egr_lmax_express_now : egr_all_free_now;
      egr_upd_left_s1 <= egr_preempt_left;
      egr_upd_floor_s1 <= egr_upd_tail_now ? egr_tail_lmax_now : {TIME_WIDTH{1'b0}};
      egr_upd_wire_s1 <= egr_upd_wire_now;
      egr_upd_cut_s1 <= egr_upd_tail_now;
    end
  end

  // Start update, the wire-free time, the base of each new projection and the
  // time added to it, and the limit in units with the guarded part of a
  // preemptable frame. An express start under preemption adds its wire time
  // and the cut to the preemptable projection, not the tail it waits for.
  assign egr_upd_limit_wide = {{(TIME_WIDTH - UNTIL_WIDTH) {1'b0}}, egr_upd_limit_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_upd_valid_s2 <= 1'b0;
      egr_upd_path_s2  <= 1'b0;
      egr_upd_side_s2  <= 1'b0;
      egr_upd_free_s2  <= {TIME_WIDTH{1'b0}};
      egr_upd_base_s2  <= {TIME_WIDTH{1'b0}};
      egr_upd_wire_s2  <= {WIRE_WIDTH{1'b0}};
      egr_upd_add_s2   <= {WIRE_WIDTH{1'b0}};
      egr_upd_guard_s2 <= {WIRE_WIDTH{1'b0}};
      egr_upd_limit_s2 <= {TIME_WIDTH{1'b0}};
    end else begin
      egr_upd_valid_s2 <= egr_upd_valid_s1;
      egr_upd_path_s2  <= egr_upd_path_s1;
      egr_upd_side_s2  <= egr_upd_side_s1;
      egr_upd_free_s2  <= (egr_upd_free_s1 > egr_upd_floor_s1) ? egr_upd_free_s1 : egr_upd_floor_s1;
      egr_upd_base_s2  <= (egr_upd_path_s1 == PATH_EXPRESS) ? egr_upd_left_s1 : egr_upd_free_s1;
      egr_upd_wire_s2  <= egr_upd_wire_s1;
      egr_upd_add_s2   <= egr_upd_cut_s1 ? egr_upd_wire_s1 + WIRE_CUT : egr_upd_wire_s1;
      egr_upd_guard_s2 <= (egr_upd_whole_s1 || (egr_upd_wire_s1 < WIRE_TAIL)) ? egr_upd_wire_s1 :
          WIRE_TAIL;
      egr_upd_limit_s2 <= (egr_upd_limit_wide << 4) - egr_upd_limit_wide;
    end
  end

  // Start update, the new projections. The express one counts down in
  // every cycle up to its landing. The preemptable one counts down in the
  // cycles in which it did not stand still, two of them known here, and the
  // rest are taken off when it lands. A projection is replaced rather than
  // grown, so a start from no projection counts down like any other. The
  // guard key of a preemptable start is its limit less its guarded part, aged
  // to the push.
  assign egr_upd_add_wide_s2 = {{(TIME_WIDTH - WIRE_WIDTH) {1'b0}}, egr_upd_add_s2};
  assign egr_upd_counted_s2 = egr_preempt_still[1] ?
      (egr_preempt_still[0] ? {TIME_WIDTH{1'b0}} : CYCLE) :
      (egr_preempt_still[0] ? CYCLE : TWO_CYCLES);
  assign egr_upd_counted_less_s2 = egr_preempt_still[1] ?
      (egr_preempt_still[0] ? CYCLE : TWO_CYCLES) :
      (egr_preempt_still[0] ? TWO_CYCLES : THREE_CYCLES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_upd_valid_s3 <= 1'b0;
      egr_upd_path_s3 <= 1'b0;
      egr_upd_side_s3 <= 1'b0;
      egr_upd_express_end_s3 <= {TIME_WIDTH{1'b0}};
      egr_upd_end_s3 <= {TIME_WIDTH{1'b0}};
      egr_upd_end_less_s3 <= {TIME_WIDTH{1'b0}};
      egr_upd_key_s3 <= {KEY_WIDTH{1'b0}};
      egr_upd_guard_s3 <= {WIRE_WIDTH{1'b0}};
      egr_upd_wire_s3 <= {WIRE_WIDTH{1'b0}};
    end else begin
      egr_upd_valid_s3 <= egr_upd_valid_s2;
      egr_upd_path_s3 <= egr_upd_path_s2;
      egr_upd_side_s3 <= egr_upd_side_s2;
      egr_upd_express_end_s3 <= egr_upd_free_s2 +
          {{(TIME_WIDTH - WIRE_WIDTH) {1'b0}}, egr_upd_wire_s2} - LAND;
      egr_upd_end_s3 <= egr_upd_base_s2 + egr_upd_add_wide_s2 - egr_upd_counted_s2;
      egr_upd_end_less_s3 <= egr_upd_base_s2 + egr_upd_add_wide_s2 - egr_upd_counted_less_s2;
      egr_upd_key_s3 <= {1'b0, egr_upd_limit_s2} -
          {{(KEY_WIDTH - WIRE_WIDTH) {1'b0}}, egr_upd_guard_s2} - KEY_AGE;
      egr_upd_guard_s3 <= egr_upd_guard_s2;
      egr_upd_wire_s3 <= egr_upd_wire_s2;
    end
  end

  assign egr_upd_express_s3 = egr_upd_valid_s3 & (egr_upd_path_s3 == PATH_EXPRESS);
  assign egr_upd_preempt_s3 = egr_upd_valid_s3 & (egr_upd_path_s3 == PATH_PREEMPT);
  assign egr_upd_lands_s3 = egr_upd_preempt_s3 | egr_upd_side_s3;
  assign egr_upd_land_s3 = egr_preempt_still[0] ? egr_upd_end_s3 : egr_upd_end_less_s3;

  // Count the express projection down
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_express_left <= {TIME_WIDTH{1'b0}};
    end else if (egr_upd_express_s3) begin
      egr_express_left <= egr_upd_express_end_s3;
    end else if (egr_express_left > CYCLE) begin
      egr_express_left <= egr_express_left - CYCLE;
    end else begin
      egr_express_left <= {TIME_WIDTH{1'b0}};
    end
  end

  assign egr_express_step = (egr_express_left > CYCLE) ? egr_express_left - CYCLE :
      {TIME_WIDTH{1'b0}};

  assign egr_express_busy = (egr_express_left != 0) |
      (egr_upd_valid_s1 & (egr_upd_path_s1 == PATH_EXPRESS)) |
      (egr_upd_valid_s2 & (egr_upd_path_s2 == PATH_EXPRESS)) | egr_upd_express_s3;

  // Count the preemptable projection down except while hold is raised at the
  // client, when a paused frame keeps its rest. The stand lasts until the
  // starts in flight have landed, so that the rest resumes behind every
  // express frame started before the fall.
  assign egr_update_flight = egr_upd_valid_s1 | egr_upd_valid_s2 | egr_upd_valid_s3;
  assign egr_preempt_stands = egr_hold_client | (egr_stand_q & egr_update_flight);
  assign egr_stand_end = egr_stand_q & ~egr_preempt_stands;

  // Put the express projection ahead of the paused rest when the stand ends.
  // A projection in the upper half of its range takes no add, so that it
  // cannot wrap.
  assign egr_stand_add = egr_stand_end & (egr_preempt_left != 0) & (egr_express_left != 0) &
      ~egr_preempt_left[TIME_WIDTH-1];

  // Offer nothing from the cycle before hold falls at the client to the cycle
  // in which the stand ends. An offer of those cycles would stand on the
  // projection before its add.
  assign egr_fall_near = (egr_preempt_stands | egr_stand_q) & ~gsc_hold &
      (egr_hold_tail <= {{(HOLD_TAIL_WIDTH - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_stand_q <= 1'b0;
    end else begin
      egr_stand_q <= egr_preempt_stands;
    end
  end

  // Keep hold raised for the projection until it has fallen at the client
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_hold_tail <= {HOLD_TAIL_WIDTH{1'b0}};
    end else if (gsc_hold) begin
      egr_hold_tail <= HOLD_TAIL_CYCLES[HOLD_TAIL_WIDTH-1:0];
    end else if (egr_hold_tail != {HOLD_TAIL_WIDTH{1'b0}}) begin
      egr_hold_tail <= egr_hold_tail - 1'b1;
    end
  end

  // Count the cycles since gsc_hold rose, up to the scheduler's lead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_hold_age <= {HOLD_TAIL_WIDTH{1'b0}};
    end else if (!gsc_hold) begin
      egr_hold_age <= {HOLD_TAIL_WIDTH{1'b0}};
    end else if (egr_hold_age != HOLD_LEAD_CYCLES[HOLD_TAIL_WIDTH-1:0]) begin
      egr_hold_age <= egr_hold_age + 1'b1;
    end
  end

  // Raise hold at the client when the time to its rise has run out, not at
  // the early rise of gsc_hold, because the frame on the wire is paused only
  // then. The time to the rise can lag the schedule across an entry change,
  // so hold is also raised once gsc_hold has been high for the lead. A time
  // beyond the lead does not forecast this rise (a silent run), so hold is
  // then raised with gsc_hold. Both can only hold Pp higher. Once raised,
  // hold stays raised while gsc_hold is high and through the tail.
  assign egr_hold_client = (gsc_hold & ((gsc_until_hold == {UNTIL_WIDTH{1'b0}}) |
                                        (gsc_until_hold > HOLD_LEAD_NS[UNTIL_WIDTH-1:0]) |
                                        (egr_hold_age == HOLD_LEAD_CYCLES[HOLD_TAIL_WIDTH-1:0]))) |
      (egr_stand_q & (gsc_hold | (egr_hold_tail != {HOLD_TAIL_WIDTH{1'b0}})));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_preempt_left <= {TIME_WIDTH{1'b0}};
    end else if (egr_upd_lands_s3 && egr_preempt_stands) begin
      egr_preempt_left <= egr_upd_land_s3;
    end else if (egr_upd_lands_s3) begin
      egr_preempt_left <= egr_upd_land_s3 - CYCLE;
    end else if (egr_preempt_stands) begin
      egr_preempt_left <= egr_preempt_left;
    end else if (egr_stand_add) begin
      egr_preempt_left <= egr_preempt_left + egr_express_step;
    end else if (egr_preempt_left > CYCLE) begin
      egr_preempt_left <= egr_preempt_left - CYCLE;
    end else begin
      egr_preempt_left <= {TIME_WIDTH{1'b0}};
    end
  end

  // Record the cycles in which the preemptable projection stood still
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_preempt_still <= {STILL_CYCLES{1'b0}};
    end else begin
      egr_preempt_still <= {egr_preempt_still[STILL_CYCLES-2:0], egr_preempt_stands};
    end
  end

  // Keep the limit of every preemptable frame whose guarded part is unsent.
  // Entries are not dropped while a start is in flight, because the
  // preemptable projection rises only when the start lands.
  assign egr_preempt_flight = (egr_upd_valid_s1 & (egr_upd_path_s1 == PATH_PREEMPT)) |
      (egr_upd_valid_s2 & (egr_upd_path_s2 == PATH_PREEMPT)) | egr_upd_preempt_s3;
  assign egr_side_flight = egr_upd_side_s1 | egr_upd_side_s2 | egr_upd_side_s3;

  // Without preemption an express frame may go ahead of the preemptable
  // frames, so its room is measured from the later of L_max and Ex. Taking
  // the earlier of that and Pp off the limit lets the end from the later of
  // the two stand for the rule. The operand is a cycle late, which only
  // shrinks the room.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_guard_less <= {TIME_WIDTH{1'b0}};
    end else if (egr_preempt_left > egr_lmax_express_now) begin
      egr_guard_less <= egr_lmax_express_now;
    end else begin
      egr_guard_less <= egr_preempt_left;
    end
  end

  assign egr_guard_less_now = preempt_active ? egr_preempt_left : egr_guard_less;

  pgt_egress_guard #(
      .TIME_WIDTH (TIME_WIDTH),
      .WIRE_WIDTH (WIRE_WIDTH),
      .DEPTH      (GUARD_DEPTH),
      .CYCLE_UNITS(CYCLE_UNITS)
  ) u_guard (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (egr_upd_preempt_s3),
      .push_key    (egr_upd_key_s3),
      .push_guard  (egr_upd_guard_s3),
      .push_wire   (egr_upd_wire_s3),
      .freeze      (egr_preempt_flight | egr_side_flight),
      .preempt_left(egr_preempt_left),
      .less        (egr_guard_less_now),
      .room        (egr_room_s3),
      .held        (egr_guard_held)
  );

  // Hold off decisions after a start or a change of configuration
  assign egr_config_changed = (cfg_backbone != egr_backbone_q) |
      (cfg_path_map != egr_path_map_q) | (preempt_active != egr_preempt_active_q) |
      (gsc_close_lpi != egr_close_lpi_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_backbone_q       <= 1'b0;
      egr_path_map_q       <= 8'd0;
      egr_preempt_active_q <= 1'b0;
      egr_close_lpi_q      <= 8'd0;
      egr_settle           <= {AGE_WIDTH{1'b0}};
    end else begin
      egr_backbone_q       <= cfg_backbone;
      egr_path_map_q       <= cfg_path_map;
      egr_preempt_active_q <= preempt_active;
      egr_close_lpi_q      <= gsc_close_lpi;
      if (egr_accept || egr_config_changed || egr_stand_add) begin
        egr_settle <= {AGE_WIDTH{1'b0}};
      end else if (egr_settle != {AGE_WIDTH{1'b1}}) begin
        egr_settle <= egr_settle + 1'b1;
      end
    end
  end

  // Register the transmit abort. It comes straight from the bridge's reset
  // synchronizer, whose net also resets the whole core side of the bridge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_abort_q <= 1'b1;
    end else begin
      egr_abort_q <= abort;
    end
  end

  // Pick the highest eligible class on each path
  assign egr_can_offer = ~egr_offer_valid & cfg_port_enable & ~egr_abort_q &
      (egr_settle >= START_SETTLE) & ~egr_fall_near;

  always @(*) begin
    egr_express_found = 1'b0;
    egr_express_class = 3'd0;
    egr_preempt_found = 1'b0;
    egr_preempt_class = 3'd0;
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      egr_eligible[class_index] = q_nonempty[class_index] & gsc_open[class_index] &
          egr_fit_s6_all[class_index] & egr_head_ready[class_index] &
          (~gsc_open_early[class_index] | egr_open_due_s2) & ~ctx_busy[cfg_path_map[class_index]];
      if (egr_eligible[class_index] && !cfg_path_map[class_index]) begin
        egr_express_found = 1'b1;
        egr_express_class = class_index[2:0];
      end
      if (egr_eligible[class_index] && cfg_path_map[class_index] && !gsc_hold) begin
        egr_preempt_found = 1'b1;
        egr_preempt_class = class_index[2:0];
      end
    end
  end

  // Release in whole seconds
  wire                         egr_open_other;
  wire                         egr_open_later;
  wire [       RELEASE_HALF:0] egr_open_up;
  wire [       RELEASE_HALF:0] egr_open_down;
  wire [     RELEASE_HALF-1:0] egr_open_low;
  wire [OFFER_SPLIT_WIDTH-1:0] egr_open_release;
  wire                         egr_offer_carry;
  wire                         egr_offer_borrow;

  // Place the opening in whole seconds of the core time. An opening lies
  // within a second of the offer, so a seconds bit 0 that differs from the
  // core time's means the next second when the nanoseconds are smaller, and
  // the previous second otherwise. The offer keeps whole seconds, so a time
  // step before the frame reaches its bridge cannot move the release.
  assign egr_open_other = gsc_open_time[PGT_RELEASE_NS_WIDTH] ^ ptp_time[PGT_NS_WIDTH];
  assign egr_open_later = (gsc_open_time[PGT_RELEASE_NS_WIDTH-1:0] <
                           ptp_time[PGT_RELEASE_NS_WIDTH-1:0]);
  assign egr_open_up = {1'b0, ptp_time[PGT_NS_WIDTH+:RELEASE_HALF]} + 1'b1;
  assign egr_open_down = {1'b0, ptp_time[PGT_NS_WIDTH+:RELEASE_HALF]} - 1'b1;
  assign egr_open_low = !egr_open_other ? ptp_time[PGT_NS_WIDTH+:RELEASE_HALF] :
      egr_open_later ? egr_open_up[RELEASE_HALF-1:0] : egr_open_down[RELEASE_HALF-1:0];
  assign egr_open_release = {
    egr_open_other & egr_open_later & egr_open_up[RELEASE_HALF],
    egr_open_other & ~egr_open_later & egr_open_down[RELEASE_HALF],
    ptp_time[PGT_NS_WIDTH+RELEASE_HALF+:RELEASE_HALF],
    egr_open_low,
    gsc_open_time[PGT_RELEASE_NS_WIDTH-1:0]
  };

  // Hold a frame for a shown opening until ptp_time reaches the opening less
  // L_max. Two register stages put the offer three cycles after the first such
  // cycle. A changed opening time restarts the check, because the compare
  // still holds the previous opening.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_open_gap_s1   <= {GAP_WIDTH{1'b0}};
      egr_open_other_s1 <= 1'b0;
      egr_open_later_s1 <= 1'b0;
      egr_open_time_s1  <= {PGT_RELEASE_WIDTH{1'b0}};
      egr_open_due_s2   <= 1'b0;
    end else begin
      egr_open_gap_s1 <= {1'b0, gsc_open_time[PGT_RELEASE_NS_WIDTH-1:0]} -
          {1'b0, ptp_time[PGT_RELEASE_NS_WIDTH-1:0]};
      egr_open_other_s1 <= egr_open_other;
      egr_open_later_s1 <= egr_open_later;
      egr_open_time_s1 <= gsc_open_time;
      if (gsc_open_time != egr_open_time_s1) begin
        egr_open_due_s2 <= 1'b0;
      end else if (!egr_open_other_s1) begin
        egr_open_due_s2 <= ($signed(egr_open_gap_s1) <= LEAD_SAME);
      end else begin
        egr_open_due_s2 <= !egr_open_later_s1 || ($signed(egr_open_gap_s1) <= LEAD_NEXT);
      end
    end
  end

  // Age the offered end to the offer cycle: one cycle above the floor, and
  // one for every cycle in which a preemptable projection behind it stood
  // still
  function automatic [TIME_WIDTH:0] lag_units;
    input above;
    input still;
    input [STILL_CYCLES-1:0] history;
    integer cycles;
    integer bit_index;
    begin
      cycles = above ? 1 : 0;
      for (bit_index = 0; bit_index < STILL_CYCLES; bit_index = bit_index + 1) begin
        cycles = cycles + ((still && history[bit_index]) ? 1 : 0);
      end
      lag_units = cycles[3:0] * CYCLE_UNITS[TIME_WIDTH:0];
    end
  endfunction

  assign egr_offer_lag = lag_units(egr_offer_above, egr_offer_still, egr_preempt_still);
  assign egr_offer_late = {1'b0, egr_offer_end} + egr_offer_lag;

  // Tell whether a gate time in whole nanoseconds, scaled by 15, reaches the
  // offered end. The sum 16 u - u - 1 - end - 1 + base is formed in two
  // carry-save steps and one carry chain, and its sign is the answer. The
  // two terms from registers enter the first step, so a gate time passes
  // through no adder of its own on its way to start_valid.
  function automatic gate_reaches;
    input [UNTIL_WIDTH-1:0] until_ns;
    input [CHECK_WIDTH-1:0] end_inverse;
    input [CHECK_WIDTH-1:0] base;
    reg [CHECK_WIDTH-1:0] sixteen;
    reg [CHECK_WIDTH-1:0] inverse;
    reg [CHECK_WIDTH-1:0] first_sum;
    reg [CHECK_WIDTH-1:0] first_carry;
    reg [CHECK_WIDTH-1:0] second_sum;
    reg [CHECK_WIDTH-1:0] second_carry;
    reg [CHECK_WIDTH-1:0] total;
    begin
      sixteen = {{(CHECK_WIDTH - UNTIL_WIDTH - 4) {1'b0}}, until_ns, 4'd0};
      inverse = ~{{(CHECK_WIDTH - UNTIL_WIDTH) {1'b0}}, until_ns};
      first_sum = end_inverse ^ base ^ inverse;
      first_carry = ((end_inverse & base) | (end_inverse & inverse) | (base & inverse)) << 1;
      second_sum = first_sum ^ first_carry ^ sixteen;
      second_carry = ((first_sum & first_carry) | (first_sum & sixteen) |
                      (first_carry & sixteen)) << 1;
      total = second_sum + second_carry;
      gate_reaches = ~total[CHECK_WIDTH-1];
    end
  endfunction

  // Select the close time of the offered class by the one-hot select, which
  // keeps the class index off the path to start_valid
  always @(*) begin
    egr_offer_close_ns = {UNTIL_WIDTH{1'b0}};
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      egr_offer_close_ns = egr_offer_close_ns |
          (gsc_until_close[class_index*UNTIL_WIDTH+:UNTIL_WIDTH] &
           {UNTIL_WIDTH{egr_offer_select[class_index]}});
    end
  end

  // Check the offered end with its lag against the close and hold times of
  // the offer cycle plus the 3 cycles that it still carries, and an express
  // end against the room. The room was registered a cycle before, and since
  // then its limit has fallen by a cycle while its operand has not grown.
  // Adding two cycles therefore keeps it at or below the room of the offer
  // cycle with the three cycles that the offered end carries.
  assign egr_offer_end_inverse = ~{2'b00, egr_offer_end};
  assign egr_offer_base = CHECK_BASE - {{(CHECK_WIDTH - TIME_WIDTH - 1) {1'b0}}, egr_offer_lag};
  assign egr_offer_room = {1'b0, egr_room_s3} + ROOM_AGE;
  assign egr_offer_fits =
      gate_reaches(egr_offer_close_ns, egr_offer_end_inverse, egr_offer_base) &
      ((egr_offer_path == PATH_EXPRESS) |
       gate_reaches(gsc_until_hold, egr_offer_end_inverse, egr_offer_base)) &
      ((egr_offer_path == PATH_PREEMPT) | (egr_offer_late <= egr_offer_room));

  // Offer one start for one cycle, express first. The buffer takes every
  // offer of an enabled port that is not aborting in the cycle it is made, as
  // pgt_start_ready.sby proves, so no offer is held. The valid is masked if
  // the gate has closed, hold has risen over a preemptable offer, or the frame
  // no longer fits the gate times of the offer cycle, and the offer then
  // lapses.
  assign egr_offer_allowed = (|(gsc_open & egr_offer_select)) &
      ~((egr_offer_path == PATH_PREEMPT) & gsc_hold) & egr_offer_fits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_offer_valid   <= 1'b0;
      egr_offer_class   <= 3'd0;
      egr_offer_path    <= 1'b0;
      egr_offer_select  <= 8'd0;
      egr_offer_whole   <= 1'b0;
      egr_offer_timed   <= 1'b0;
      egr_offer_release <= {OFFER_SPLIT_WIDTH{1'b0}};
      egr_offer_end     <= {TIME_WIDTH{1'b0}};
      egr_offer_above   <= 1'b0;
      egr_offer_still   <= 1'b0;
    end else if (egr_abort_q || !cfg_port_enable) begin
      egr_offer_valid <= 1'b0;
    end else if (egr_offer_valid) begin
      egr_offer_valid <= 1'b0;
    end else if (egr_can_offer && egr_express_found) begin
      egr_offer_valid   <= 1'b1;
      egr_offer_class   <= egr_express_class;
      egr_offer_path    <= PATH_EXPRESS;
      egr_offer_select  <= 8'd1 << egr_express_class;
      egr_offer_whole   <= 1'b0;
      egr_offer_timed   <= gsc_open_early[egr_express_class];
      egr_offer_release <= egr_open_release;
      egr_offer_end     <= egr_end_s5_all[egr_express_class*TIME_WIDTH+:TIME_WIDTH];
      egr_offer_above   <= egr_above_express_s5;
      egr_offer_still   <= egr_still_express_s5;
    end else if (egr_can_offer && egr_preempt_found) begin
      egr_offer_valid   <= 1'b1;
      egr_offer_class   <= egr_preempt_class;
      egr_offer_path    <= PATH_PREEMPT;
      egr_offer_select  <= 8'd1 << egr_preempt_class;
      egr_offer_whole   <= ~egr_relaxed_all[egr_preempt_class];
      egr_offer_timed   <= gsc_open_early[egr_preempt_class];
      egr_offer_release <= egr_open_release;
      egr_offer_end     <= egr_end_s5_all[egr_preempt_class*TIME_WIDTH+:TIME_WIDTH];
      egr_offer_above   <= egr_above_preempt_s5;
      egr_offer_still   <= egr_still_preempt_s5;
    end
  end

  assign start_valid = egr_offer_valid & egr_offer_allowed;
  assign start_class = egr_offer_class;
  assign start_path = egr_offer_path;
  assign start_timed = egr_offer_timed;

  // Finish the high half of the seconds on the way to the buffer
  assign egr_offer_carry = egr_offer_release[OFFER_SPLIT_WIDTH-1];
  assign egr_offer_borrow = egr_offer_release[OFFER_SPLIT_WIDTH-2];
  assign start_release = {
    egr_offer_release[PGT_RELEASE_NS_WIDTH+RELEASE_HALF+:RELEASE_HALF] +
        (egr_offer_carry ? {{(RELEASE_HALF - 1) {1'b0}}, 1'b1} :
         egr_offer_borrow ? {RELEASE_HALF{1'b1}} : {RELEASE_HALF{1'b0}}),
    egr_offer_release[0+:PGT_RELEASE_NS_WIDTH+RELEASE_HALF]
  };

  // Report an offer or a projected frame for the clock enable. The wire-free
  // projection counts down in core cycles, so it must keep its clock.
  assign busy = egr_offer_valid | egr_express_busy | (egr_preempt_left != {TIME_WIDTH{1'b0}}) |
      egr_upd_valid_s1 | egr_upd_valid_s2 | egr_upd_valid_s3 | egr_guard_held |
      (egr_hold_tail != {HOLD_TAIL_WIDTH{1'b0}}) | egr_stand_q;

endmodule
