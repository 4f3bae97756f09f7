// Gate event engine of one port

module pgt_gate_engine #(
    parameter integer XG_PORT = 0
) (
    clk,
    rst_n,
    now,
    ptp_ns_low,
    enable,
    armed,
    arm_event,
    new_bank,
    bank_last,
    until_live,
    until_lead,
    realign_freeze,
    realign_load,
    load_pseudo,
    load_bank,
    load_index,
    load_start,
    load_hold,
    load_carry_kept,
    load_carry_keeps,
    load_cycle_start,
    realign_shown,
    arm_busy,
    fetching,
    request,
    request_bank,
    request_index,
    request_start,
    request_swap,
    request_pseudo,
    request_first,
    grant,
    set_valid,
    set_data,
    swap_done,
    cycle_start,
    current_index,
    event_ahead,
    gate_open,
    gate_open_early,
    gate_open_time,
    until_close,
    close_lpi,
    until_hold,
    hold,
    lpi
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_TIME_WIDTH-1:0] now;
  input wire [GSC_NEAR_WIDTH-1:0] ptp_ns_low;

  // List state from the scheduler
  input wire enable;
  input wire armed;
  input wire arm_event;
  input wire new_bank;
  input wire [2*PGT_GCL_INDEX_WIDTH-1:0] bank_last;
  input wire until_live;
  input wire [GSC_LEAD_WIDTH-1:0] until_lead;

  // Realignment
  input wire realign_freeze;
  input wire realign_load;
  input wire load_pseudo;
  input wire load_bank;
  input wire [PGT_GCL_INDEX_WIDTH-1:0] load_index;
  input wire [PGT_TIME_WIDTH-1:0] load_start;
  input wire load_hold;
  input wire load_carry_kept;
  input wire load_carry_keeps;
  input wire [PGT_TIME_WIDTH-1:0] load_cycle_start;
  output wire realign_shown;
  output reg arm_busy;
  output wire fetching;

  // Entry reader
  output wire request;
  output reg request_bank;
  output reg [PGT_GCL_INDEX_WIDTH-1:0] request_index;
  output reg [PGT_TIME_WIDTH-1:0] request_start;
  output reg request_swap;
  output reg request_pseudo;
  output reg request_first;
  input wire grant;
  input wire set_valid;
  input wire [GSC_SET_WIDTH-1:0] set_data;

  // Schedule state
  output reg swap_done;
  output reg [PGT_TIME_WIDTH-1:0] cycle_start;
  output wire [PGT_GCL_INDEX_WIDTH-1:0] current_index;
  output reg [GSC_TIME_WIDTH-1:0] event_ahead;

  // Gates and deadlines
  output wire [PGT_CLASSES-1:0] gate_open;
  output reg [PGT_CLASSES-1:0] gate_open_early;
  output reg [PGT_RELEASE_WIDTH-1:0] gate_open_time;
  output reg [PGT_CLASSES*PGT_UNTIL_WIDTH-1:0] until_close;
  output reg [PGT_CLASSES-1:0] close_lpi;
  output reg [PGT_UNTIL_WIDTH-1:0] until_hold;
  output reg hold;
  output reg lpi;

  localparam integer TW = GSC_TIME_WIDTH;
  localparam integer UW = PGT_UNTIL_WIDTH;
  localparam integer IW = PGT_GCL_INDEX_WIDTH;
  localparam integer SETTLE_CYCLES = 5;
  localparam [GSC_NEAR_WIDTH-1:0] FETCH_AHEAD_NS = 16'd16;

  // Leads of the port
  localparam [TW-1:0] OPEN_LEAD = (XG_PORT != 0) ? GSC_LMAX_XG_NS + GSC_PIPE_NS :
      GSC_LMAX_GE_NS + GSC_PIPE_NS;
  localparam [TW-1:0] SYNC_LEAD = (XG_PORT != 0) ? GSC_SYNC_XG_NS + GSC_PIPE_NS :
      GSC_SYNC_GE_NS + GSC_PIPE_NS;

  reg                       realigning;
  integer                   class_index;

  // Current entry, with its lead points
  reg                       cur_valid;
  reg  [ GSC_SET_WIDTH-1:0] cur;
  reg  [            TW-1:0] cur_open_at;
  reg  [            TW-1:0] cur_switch_at;
  reg  [            TW-1:0] cur_hold_at;

  // Next entry. Its event times are kept only as offsets from the current entry start, each
  // with a flag for never: LPI, hold rise, then the closes.
  reg                       pend_valid;
  reg                       pend_ready;
  reg  [GSC_SET_TIMES_LSB-1:0] pend;
  reg  [               9:0] pend_never;
  reg  [            TW-1:0] pend_hold_at;
  reg  [            TW-1:0] pend_lpi_at;
  reg  [            TW-1:0] pend_rise_at;
  reg  [            TW-1:0] far_open_at;
  reg  [        8*TW-1:0] far_close;
  reg                       hold_carried;
  reg                       swap_carry;
  reg                       first_cycle;

  // Hold carried into the list at its last swap, and the start of its first cycle
  reg                       swap_held;
  reg  [              79:0] swap_base;
  reg                       load_first_cycle;

  // Entry 0 of the armed list, fetched once the entry that the swap cuts is next. A held set
  // starts where the next set ends, so its start is not kept.
  reg                       held_valid;
  reg  [GSC_SET_WIDTH-1:GSC_SET_END_LSB] held;
  reg                       want_held;
  reg                       waiting_held;

  // Request to the entry reader
  reg                       want;
  reg                       outstanding;
  reg                       discard;
  reg                       want_cur;
  reg                       waiting_cur;
  reg  [               2:0] settle;

  // Elapsed time in the current entry
  wire [            TW-1:0] difference;
  reg  [            TW-1:0] step_length_d1;
  reg  [            TW-1:0] step_length_d2;
  reg  [            TW-1:0] steps_behind;
  reg  [            TW-1:0] elapsed;
  reg                       elapsed_valid;

  wire [            79:0] cur_start = cur[GSC_SET_START_LSB+:80];
  wire [PGT_RELEASE_WIDTH-1:0] cur_open_time = {cur[GSC_SET_END_LSB+32], cur[GSC_SET_END_LSB+:30]};
  wire [PGT_RELEASE_WIDTH-1:0] pend_open_time = {pend[GSC_SET_END_LSB+32],
                                                 pend[GSC_SET_END_LSB+:30]};
  wire [            TW-1:0] cur_length = cur[GSC_SET_LENGTH_LSB+:TW];
  wire [            TW-1:0] cur_lpi_at = cur[GSC_SET_LPI_AT_LSB+:TW];
  wire [            TW-1:0] cur_rise = cur[GSC_SET_RISE_LSB+:TW];
  wire [               7:0] cur_gates = cur[GSC_SET_GATES_LSB+:8];
  wire [               7:0] pend_gates = pend[GSC_SET_GATES_LSB+:8];
  wire [               1:0] pend_op = pend[GSC_SET_OPERATION_LSB+:2];
  wire                      cur_pseudo = cur[GSC_SET_PSEUDO];
  wire                      cur_bank = cur[GSC_SET_BANK];
  wire [            IW-1:0] cur_index = cur[GSC_SET_INDEX_LSB+:IW];
  wire                      settled = (settle == 3'd0);
  wire                      running = cur_valid && settled && elapsed_valid;
  wire                      ended = running && ($signed(elapsed) >= $signed(cur_length));
  wire                      advance = ended && pend_valid && pend_ready && !realigning;
  wire                      set_here = set_valid && !discard;
  wire                      stop = !enable || realign_freeze;
  wire [            TW-1:0] step_length = advance ? cur_length : {TW{1'b0}};

  // A set for the next slot arrives from the reader, or comes from the held slot when the
  // current entry ends. A held fetch that lands at the step counts from the next start.
  wire [ GSC_SET_WIDTH-1:0] held_set = {held, pend[GSC_SET_END_LSB+:PGT_TIME_WIDTH]};
  wire [ GSC_SET_WIDTH-1:0] fill_set = set_here ? set_data : held_set;
  wire [            TW-1:0] fill_after = (set_here && !waiting_held) ? cur_length :
      pend[GSC_SET_LENGTH_LSB+:TW];
  wire                      held_to_pend = advance && !held_valid && (want_held || waiting_held);

  // Request of the list entry after the next one
  wire                      pend_last = pend[GSC_SET_INDEX_LSB+:IW] ==
      bank_last[pend[GSC_SET_BANK]*IW+:IW];
  wire [            IW-1:0] after_pend_index = pend_last ? {IW{1'b0}} :
      pend[GSC_SET_INDEX_LSB+:IW] + 1'b1;
  wire                      after_pend_first = (cur[GSC_SET_SWAP] || (first_cycle &&
      pend[GSC_SET_INDEX_LSB+:IW] != {IW{1'b0}})) && !pend_last;
  wire                      after_pend_swap = armed && !cur[GSC_SET_SWAP] &&
      (pend[GSC_SET_BANK] != new_bank);

  // Fetch the set after the next one as the entry end comes near, so that the fetch runs
  // while the elapsed time catches up after a wake. The low bits of the end and of ptp_time
  // suffice, because a set fetched early only waits in the held slot. An armed swap keeps
  // the fetch at the step, because the fetched set could then end at the base time.
  wire [GSC_NEAR_WIDTH-1:0] end_distance = cur[GSC_SET_END_LSB+:GSC_NEAR_WIDTH] - ptp_ns_low;
  wire                      fetch_ahead = (end_distance < FETCH_AHEAD_NS) && running && !ended &&
      pend_ready && !pend[GSC_SET_SWAP] && !pend[GSC_SET_PSEUDO] && !armed && !held_valid &&
      !want && !outstanding && !waiting_held && !waiting_cur && !realigning;

  wire                      pend_silent = ~|pend_gates;
  wire                      cur_silent = ~|cur_gates;
  // A hold carried over a swap also falls where the first silent run ends
  wire                      carry_ends = (swap_carry || cur[GSC_SET_SWAP]) && cur_silent &&
      !pend_silent;
  wire                      carry_in = hold_carried || (cur[GSC_SET_SWAP] && cur[GSC_SET_CARRY]);
  wire                      pend_carried = (pend_op == PGT_GCL_OP_SET_HOLD) ||
      ((pend_op != PGT_GCL_OP_SET_RELEASE) && carry_in && !carry_ends);

  // After a realignment in the same list, a hold carried in by the swap is still high when no
  // entry since the swap has ended it. Within the first cycle that is entry 0 up to the loaded
  // entry, and in a later cycle the whole list.
  wire                      load_carried = swap_held && !load_pseudo && (load_bank == cur_bank) &&
      (load_first_cycle ? load_carry_kept : load_carry_keeps);

  // Saturated time until an event, for the egress deadlines
  function automatic [UW-1:0] until_of;
    input [TW-1:0] event_time;
    input [TW-1:0] now_offset;
    input [GSC_LEAD_WIDTH-1:0] lead;
    reg [TW-1:0] left;
    begin
      left = event_time - now_offset - {{(TW - GSC_LEAD_WIDTH) {1'b0}}, lead};
      if (event_time == GSC_NEVER) begin
        until_of = {UW{1'b1}};
      end else if (left[TW-1]) begin
        until_of = {UW{1'b0}};
      end else if (|left[TW-2:UW]) begin
        until_of = {UW{1'b1}};
      end else begin
        until_of = left[UW-1:0];
      end
    end
  endfunction

  // Signed sum that keeps never
  function automatic [TW-1:0] shift_time;
    input [TW-1:0] base;
    input [TW-1:0] offset;
    begin
      shift_time = (offset == GSC_NEVER) ? GSC_NEVER : base + offset;
    end
  endfunction

  // A time less a fixed lead, never kept as never
  function automatic [TW-1:0] less_lead;
    input [TW-1:0] time_value;
    input [TW-1:0] lead;
    begin
      less_lead = (time_value == GSC_NEVER) ? GSC_NEVER : time_value - lead;
    end
  endfunction

  // Offsets of the next set from the current entry start
  wire [            TW-1:0] fill_hold_at =
      shift_time(fill_after, less_lead(fill_set[GSC_SET_RISE_LSB+:TW], SYNC_LEAD));
  wire [            TW-1:0] fill_lpi_at = shift_time(fill_after, fill_set[GSC_SET_LPI_AT_LSB+:TW]);
  wire [            TW-1:0] fill_rise_at = shift_time(fill_after, fill_set[GSC_SET_RISE_LSB+:TW]);
  wire [            TW-1:0] fill_open_at = fill_after + fill_set[GSC_SET_LENGTH_LSB+:TW] - OPEN_LEAD;
  reg  [          8*TW-1:0] fill_close;
  reg  [               9:0] fill_never;
  integer                   fill_class;

  always @(*) begin
    fill_never[0] = fill_set[GSC_SET_LPI_AT_LSB+:TW] == GSC_NEVER;
    fill_never[1] = fill_set[GSC_SET_RISE_LSB+:TW] == GSC_NEVER;
    for (fill_class = 0; fill_class < 8; fill_class = fill_class + 1) begin
      fill_close[fill_class*TW+:TW] =
          shift_time(fill_after, fill_set[GSC_SET_CLOSE_LSB+fill_class*TW+:TW]);
      fill_never[2+fill_class] = fill_set[GSC_SET_CLOSE_LSB+fill_class*TW+:TW] == GSC_NEVER;
    end
  end

  // Times of the next set from its own start, taken back at the entry change
  reg  [GSC_SET_WIDTH-1:GSC_SET_TIMES_LSB] pend_times;
  integer                   pend_class;

  always @(*) begin
    pend_times[GSC_SET_LPI_AT_LSB+:TW] = pend_never[0] ? GSC_NEVER : pend_lpi_at - cur_length;
    pend_times[GSC_SET_RISE_LSB+:TW] = pend_never[1] ? GSC_NEVER : pend_rise_at - cur_length;
    for (pend_class = 0; pend_class < 8; pend_class = pend_class + 1) begin
      pend_times[GSC_SET_CLOSE_LSB+pend_class*TW+:TW] = pend_never[2+pend_class] ? GSC_NEVER :
          far_close[pend_class*TW+:TW] - cur_length;
    end
  end

  assign request = want && !outstanding;
  assign fetching = want || outstanding;
  assign current_index = cur_valid && !cur_pseudo ? cur_index : {IW{1'b0}};

  // Elapsed time, less the entries stepped over while the difference was in flight
  pgt_gate_time_diff u_elapsed (
      .clk       (clk),
      .minuend   (now),
      .subtrahend(cur_start),
      .difference(difference)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_length_d1 <= {TW{1'b0}};
      step_length_d2 <= {TW{1'b0}};
      steps_behind <= {TW{1'b0}};
      elapsed <= {TW{1'b0}};
      elapsed_valid <= 1'b0;
    end else begin
      step_length_d1 <= step_length;
      step_length_d2 <= step_length_d1;
      steps_behind <= step_length + step_length_d1 + step_length_d2;
      elapsed_valid <= cur_valid;
      if (advance || steps_behind != {TW{1'b0}}) begin
        elapsed <= difference - steps_behind - step_length;
      end else if (difference[TW-1]) begin
        elapsed <= {TW{1'b0}};
      end else begin
        elapsed <= difference;
      end
    end
  end

  // Entry sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur <= {GSC_SET_WIDTH{1'b0}};
      cur_open_at <= {TW{1'b0}};
      cur_switch_at <= {TW{1'b0}};
      cur_hold_at <= {TW{1'b0}};
      pend_valid <= 1'b0;
      pend_ready <= 1'b0;
      pend <= {GSC_SET_TIMES_LSB{1'b0}};
      pend_never <= 10'd0;
      pend_hold_at <= {TW{1'b0}};
      pend_lpi_at <= {TW{1'b0}};
      pend_rise_at <= {TW{1'b0}};
      far_open_at <= {TW{1'b0}};
      far_close <= {8 * TW{1'b0}};
      hold_carried <= 1'b0;
      swap_carry <= 1'b0;
      swap_held <= 1'b0;
      swap_base <= 80'd0;
      load_first_cycle <= 1'b0;
      want <= 1'b0;
      want_cur <= 1'b0;
      waiting_cur <= 1'b0;
      outstanding <= 1'b0;
      discard <= 1'b0;
      settle <= 3'd0;
      request_bank <= 1'b0;
      request_index <= {IW{1'b0}};
      request_start <= 80'd0;
      request_swap <= 1'b0;
      request_pseudo <= 1'b0;
      request_first <= 1'b0;
      first_cycle <= 1'b0;
      held_valid <= 1'b0;
      held <= {(GSC_SET_WIDTH - GSC_SET_END_LSB) {1'b0}};
      want_held <= 1'b0;
      waiting_held <= 1'b0;
      swap_done <= 1'b0;
      cycle_start <= 80'd0;
      realigning <= 1'b0;
      arm_busy <= 1'b0;
    end else begin
      swap_done <= 1'b0;
      pend_ready <= pend_valid;
      load_first_cycle <= (load_cycle_start == swap_base);
      if (arm_busy && cur_valid && settled && pend_ready && !waiting_cur && !want_cur) begin
        arm_busy <= 1'b0;
      end
      if (settle != 3'd0) begin
        settle <= settle - 3'd1;
      end

      // Track the request in flight
      if (request && grant) begin
        outstanding <= 1'b1;
        want <= 1'b0;
      end
      if (set_valid) begin
        outstanding <= 1'b0;
        discard <= 1'b0;
      end

      if (stop) begin
        // Drop the schedule and any set still in flight
        cur_valid <= 1'b0;
        pend_valid <= 1'b0;
        want <= 1'b0;
        waiting_cur <= 1'b0;
        held_valid <= 1'b0;
        want_held <= 1'b0;
        waiting_held <= 1'b0;
        if (outstanding && !set_valid) begin
          discard <= 1'b1;
        end
        if (request && grant) begin
          discard <= 1'b1;
        end
        realigning <= realign_freeze && enable;
        arm_busy <= 1'b0;
        if (!enable) begin
          swap_held <= 1'b0;
        end
      end else if (realign_load) begin
        // Start again from the entry the realignment found
        realigning <= 1'b1;
        want <= 1'b1;
        want_cur <= 1'b1;
        request_bank <= load_bank;
        request_index <= load_index;
        request_start <= load_start;
        request_swap <= armed && !load_pseudo && (load_bank != new_bank);
        request_pseudo <= load_pseudo;
        hold_carried <= load_hold || load_carried;
        swap_carry <= load_carried;
        swap_held <= swap_held && !load_pseudo && (load_bank == cur_bank);
        first_cycle <= 1'b0;
        request_first <= 1'b0;
        held_valid <= 1'b0;
        want_held <= 1'b0;
        waiting_held <= 1'b0;
        cycle_start <= load_cycle_start;
      end else if (!cur_valid && !waiting_cur && !want && !outstanding && armed) begin
        // No list yet: run an open entry up to the base time
        want <= 1'b1;
        want_cur <= 1'b1;
        arm_busy <= 1'b1;
        request_bank <= ~new_bank;
        request_index <= {IW{1'b0}};
        request_start <= now;
        request_swap <= 1'b1;
        request_pseudo <= 1'b1;
        hold_carried <= 1'b0;
        swap_carry <= 1'b0;
        swap_held <= 1'b0;
        first_cycle <= 1'b0;
        request_first <= 1'b0;
        held_valid <= 1'b0;
        want_held <= 1'b0;
        waiting_held <= 1'b0;
      end else if (arm_event && cur_valid) begin
        // Take the new list's closes into the current entry
        want <= 1'b1;
        want_cur <= 1'b1;
        arm_busy <= 1'b1;
        pend_valid <= 1'b0;
        request_bank <= cur_bank;
        request_index <= cur_index;
        request_start <= cur_start;
        request_swap <= 1'b1;
        request_pseudo <= cur_pseudo;
        request_first <= first_cycle;
        held_valid <= 1'b0;
        want_held <= 1'b0;
        waiting_held <= 1'b0;
        if (outstanding && !set_valid) begin
          discard <= 1'b1;
        end
      end else if (set_here && waiting_held && !advance) begin
        waiting_held <= 1'b0;
        held_valid <= 1'b1;
        held <= set_data[GSC_SET_WIDTH-1:GSC_SET_END_LSB];
      end else if (set_here && waiting_cur) begin
        // Current entry in place, fetch the next
        waiting_cur <= 1'b0;
        if (!cur_valid || cur_start != set_data[GSC_SET_START_LSB+:80]) begin
          settle <= SETTLE_CYCLES[2:0];
        end
        cur_valid <= 1'b1;
        cur <= set_data;
        cur_open_at <= set_data[GSC_SET_LENGTH_LSB+:TW] - OPEN_LEAD;
        cur_switch_at <= set_data[GSC_SET_LENGTH_LSB+:TW] - SYNC_LEAD;
        cur_hold_at <= less_lead(set_data[GSC_SET_RISE_LSB+:TW], SYNC_LEAD);
        realigning <= 1'b0;
        want <= 1'b1;
        want_cur <= 1'b0;
        request_start <= set_data[GSC_SET_END_LSB+:80];
        if (set_data[GSC_SET_SWAP]) begin
          request_bank <= new_bank;
          request_index <= {IW{1'b0}};
          request_swap <= 1'b0;
          request_pseudo <= 1'b0;
          request_first <= 1'b1;
        end else if (set_data[GSC_SET_PSEUDO]) begin
          request_swap <= armed;
          request_pseudo <= 1'b1;
          request_first <= 1'b0;
        end else begin
          request_bank <= set_data[GSC_SET_BANK];
          request_index <= (set_data[GSC_SET_INDEX_LSB+:IW] ==
                            bank_last[set_data[GSC_SET_BANK]*IW+:IW]) ? {IW{1'b0}} :
              set_data[GSC_SET_INDEX_LSB+:IW] + 1'b1;
          request_swap <= armed && (set_data[GSC_SET_BANK] != new_bank);
          request_pseudo <= 1'b0;
          request_first <= first_cycle && (set_data[GSC_SET_INDEX_LSB+:IW] !=
                                           bank_last[set_data[GSC_SET_BANK]*IW+:IW]);
        end
      end else if (set_here && !waiting_held) begin
        pend_valid <= 1'b1;
        pend <= set_data[GSC_SET_TIMES_LSB-1:0];
        pend_never <= fill_never;
        pend_hold_at <= fill_hold_at;
        pend_lpi_at <= fill_lpi_at;
        pend_rise_at <= fill_rise_at;
        far_open_at <= fill_open_at;
        far_close <= fill_close;

        // Fetch entry 0 of the armed list behind an entry that the swap cuts, because the cut
        // can leave less time than a fetch takes
        if (set_data[GSC_SET_SWAP]) begin
          want <= 1'b1;
          want_held <= 1'b1;
          request_bank <= new_bank;
          request_index <= {IW{1'b0}};
          request_start <= set_data[GSC_SET_END_LSB+:80];
          request_swap <= 1'b0;
          request_pseudo <= 1'b0;
          request_first <= 1'b1;
        end
      end else if (advance) begin
        // Step into the next entry
        cur <= {pend_times, pend};
        cur_open_at <= pend[GSC_SET_LENGTH_LSB+:TW] - OPEN_LEAD;
        cur_switch_at <= pend[GSC_SET_LENGTH_LSB+:TW] - SYNC_LEAD;
        cur_hold_at <= pend_never[1] ? GSC_NEVER : pend_hold_at - cur_length;
        pend_valid <= 1'b0;
        pend_ready <= 1'b0;
        hold_carried <= pend_carried;
        swap_carry <= (cur[GSC_SET_SWAP] || swap_carry) && pend_carried &&
            (pend_op != PGT_GCL_OP_SET_HOLD);
        if (!pend[GSC_SET_PSEUDO] && pend[GSC_SET_INDEX_LSB+:IW] == {IW{1'b0}}) begin
          cycle_start <= pend[GSC_SET_START_LSB+:80];
        end
        swap_done <= cur[GSC_SET_SWAP];
        if (cur[GSC_SET_SWAP]) begin
          first_cycle <= 1'b1;
          swap_held <= pend_carried && (pend_op != PGT_GCL_OP_SET_HOLD);
          swap_base <= pend[GSC_SET_START_LSB+:80];
        end else if (pend[GSC_SET_INDEX_LSB+:IW] == {IW{1'b0}}) begin
          first_cycle <= 1'b0;
        end
        if (held_valid) begin
          // The set fetched ahead is next at once
          held_valid <= 1'b0;
          pend_valid <= 1'b1;
          pend <= held_set[GSC_SET_TIMES_LSB-1:0];
          pend_never <= fill_never;
          pend_hold_at <= fill_hold_at;
          pend_lpi_at <= fill_lpi_at;
          pend_rise_at <= fill_rise_at;
          far_open_at <= fill_open_at;
          far_close <= fill_close;
        end else if (set_here && waiting_held) begin
          // It arrives with the step
          waiting_held <= 1'b0;
          pend_valid <= 1'b1;
          pend <= set_data[GSC_SET_TIMES_LSB-1:0];
          pend_never <= fill_never;
          pend_hold_at <= fill_hold_at;
          pend_lpi_at <= fill_lpi_at;
          pend_rise_at <= fill_rise_at;
          far_open_at <= fill_open_at;
          far_close <= fill_close;
        end else if (held_to_pend) begin
          // Its fetch is still on the way and fills the next slot
          want_held <= 1'b0;
          waiting_held <= 1'b0;
        end else begin
          want <= 1'b1;
          request_start <= pend[GSC_SET_END_LSB+:80];
          if (pend[GSC_SET_SWAP]) begin
            request_bank <= new_bank;
            request_index <= {IW{1'b0}};
            request_swap <= 1'b0;
            request_pseudo <= 1'b0;
            request_first <= 1'b1;
          end else if (pend[GSC_SET_PSEUDO]) begin
            request_swap <= armed;
            request_pseudo <= 1'b1;
            request_first <= 1'b0;
          end else begin
            request_first <= after_pend_first;
            request_bank <= pend[GSC_SET_BANK];
            request_index <= after_pend_index;
            request_swap <= after_pend_swap;
            request_pseudo <= 1'b0;
          end
        end
      end else if (fetch_ahead) begin
        // Fetch the set after the next into the held slot
        want <= 1'b1;
        want_held <= 1'b1;
        request_start <= pend[GSC_SET_END_LSB+:80];
        request_first <= after_pend_first;
        request_bank <= pend[GSC_SET_BANK];
        request_index <= after_pend_index;
        request_swap <= after_pend_swap;
        request_pseudo <= 1'b0;
      end

      // Leave the wait flags clear in a stop, because the set that the reader grants in that
      // cycle is discarded and would never end the wait
      if (want && want_cur && request && grant && !stop) begin
        waiting_cur <= 1'b1;
      end
      if (want && want_held && request && grant && !held_to_pend && !stop) begin
        want_held <= 1'b0;
        waiting_held <= 1'b1;
      end
    end
  end

  reg  [               7:0] open_q;
  reg                       shown_realigning;

  // Every gate opens and realignment ends as soon as the port is disabled
  assign gate_open = open_q | {8{~enable}};
  assign realign_shown = shown_realigning && enable;

  // Outputs of the current view
  wire                      stall = ended && !pend_ready;
  // Past the base time the next set is entry 0 of the new list, whose gates and closes the
  // entry that the swap cuts already carries
  wire                      swap_wait = stall && cur[GSC_SET_SWAP];
  wire [               7:0] cur_next_gates = cur[GSC_SET_NEXT_GATES_LSB+:8];
  wire [               7:0] pend_next_gates = pend[GSC_SET_NEXT_GATES_LSB+:8];
  wire                      early_window = $signed(elapsed) >= $signed(cur_open_at);
  wire                      far_window = pend_ready && ($signed(elapsed) >= $signed(far_open_at));
  wire [               7:0] near_gates = early_window ? (cur_next_gates & ~cur_gates) : 8'd0;

  // The near opening is due once the entry end, led by the pipeline, has passed. Its classes
  // then count as open, because the entry change itself lags by that pipeline.
  wire                      near_due = $signed(elapsed) >= $signed(cur_length - GSC_PIPE_NS);

  // Show later openings only while no nearer one is shown, because the port carries a single
  // opening time. A later opening shown after the nearer one has passed only loses lead.
  wire [               7:0] far_gates = (far_window && (near_gates == 8'd0 || near_due)) ?
      (pend_next_gates & ~cur_gates & ~cur_next_gates) : 8'd0;
  wire [               7:0] early_gates = (near_due ? 8'd0 : near_gates) | far_gates;

  // A class that the next entry closes and that reopens at its end within the lead stays
  // shown across the entry change. From the entry end, count it to the close of the reopened
  // window, or it would show no time left until the change lands. The switch waits for the
  // output lag and not the pipeline lead, because a close time shown early is safe and one
  // shown late is not.
  wire                      end_seen = $signed(elapsed) >= $signed(cur_length - GSC_OUTPUT_LAG_NS);
  wire [               7:0] reopen_gates = (far_window && end_seen) ?
      (pend_next_gates & cur_gates & ~cur_next_gates) : 8'd0;
  wire [               7:0] far_close_gates = far_gates | reopen_gates;
  wire [               7:0] shown_gates = cur_gates | near_gates | far_gates;
  wire                      next_view = pend_ready && ($signed(elapsed) >= $signed(cur_switch_at));
  wire                      cur_hold = cur_silent || hold_carried ||
      ($signed(elapsed) >= $signed(cur_hold_at));
  wire                      next_hold = pend_silent || pend_carried ||
      ($signed(elapsed) >= $signed(pend_hold_at));
  // Hold falls at the view switch when a set-and-release entry is next, ahead of the entry
  // change, so from the switch count to the next set's rise. The current set would give 0
  // with hold low until the change lands.
  wire [              UW-1:0] cur_until_hold = (cur_silent || hold_carried) ? {UW{1'b0}} :
      until_of(cur_rise, elapsed, until_lead);
  wire [              UW-1:0] next_until_hold = (pend_silent || pend_carried) ? {UW{1'b0}} :
      until_of(pend_rise_at, elapsed, until_lead);
  wire                      cur_lpi = cur[GSC_SET_ELIGIBLE] && ($signed(elapsed) < $signed(cur_lpi_at));
  wire                      next_lpi = pend[GSC_SET_ELIGIBLE] &&
      ($signed(elapsed) < $signed(pend_lpi_at));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 8'hFF;
      gate_open_early <= 8'd0;
      gate_open_time <= {PGT_RELEASE_WIDTH{1'b0}};
      until_close <= {8 * UW{1'b1}};
      close_lpi <= 8'd0;
      until_hold <= {UW{1'b1}};
      hold <= 1'b0;
      lpi <= 1'b0;
      shown_realigning <= 1'b0;
    end else if (!enable || (!cur_valid && !realigning)) begin
      shown_realigning <= 1'b0;
      // No list: every gate open, nothing scheduled
      open_q <= 8'hFF;
      gate_open_early <= 8'd0;
      until_close <= {8 * UW{1'b1}};
      close_lpi <= 8'd0;
      until_hold <= {UW{1'b1}};
      hold <= 1'b0;
      lpi <= 1'b0;
    end else if (realigning) begin
      // Gates closed and no low-power idle while realigning, hold kept
      shown_realigning <= 1'b1;
      open_q <= 8'd0;
      gate_open_early <= 8'd0;
      until_close <= {8 * UW{1'b0}};
      close_lpi <= 8'd0;
      until_hold <= {UW{1'b0}};
      lpi <= 1'b0;
    end else if (running) begin
      shown_realigning <= 1'b0;
      open_q <= stall ? (swap_wait ? cur_next_gates : 8'd0) : shown_gates;
      gate_open_early <= stall ? 8'd0 : early_gates;
      gate_open_time <= (far_gates != 8'd0) ? pend_open_time : cur_open_time;
      for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
        if (until_live && (stall ? (swap_wait && cur_next_gates[class_index]) :
                           shown_gates[class_index])) begin
          until_close[class_index*UW+:UW] <= far_close_gates[class_index] ?
              until_of(far_close[class_index*TW+:TW], elapsed, until_lead) :
              until_of(cur[GSC_SET_CLOSE_LSB+class_index*TW+:TW], elapsed, until_lead);
        end else begin
          until_close[class_index*UW+:UW] <= {UW{1'b0}};
        end
      end
      // Flag every close while a swap is armed. A hold chain that crosses the base
      // time would need the new list's runs, and the whole-frame rule is always safe.
      close_lpi <= hold_carried ? (cur[GSC_SET_CLOSE_QUIET_LSB+:8] | {8{cur[GSC_SET_RISE_QUIET] | armed}}) :
          (cur[GSC_SET_CLOSE_QUIET_UNHELD_LSB+:8] | {8{cur[GSC_SET_RISE_QUIET_UNHELD] | armed}});
      until_hold <= next_view ? next_until_hold : cur_until_hold;
      hold <= next_view ? next_hold : cur_hold;
      lpi <= (!stall || swap_wait) && (next_view ? next_lpi : cur_lpi);
    end
  end

  // Next event of the port for the wake comparator, as the time from the sample of now
  // that elapsed was taken from
  reg  [8*TW-1:0] ahead_times;
  reg  [3*TW-1:0] trio_times;

  // Time from now_offset to an event still ahead, else never
  function automatic [TW-1:0] ahead_of;
    input [TW-1:0] event_time;
    input [TW-1:0] now_offset;
    reg [TW:0] left;
    begin
      left = {event_time[TW-1], event_time} - {now_offset[TW-1], now_offset};
      if (event_time == GSC_NEVER || left[TW] || left == {(TW + 1) {1'b0}} || left[TW-1]) begin
        ahead_of = GSC_NEVER;
      end else begin
        ahead_of = left[TW-1:0];
      end
    end
  endfunction

  // Nearest of three times that are never negative
  function automatic [TW-1:0] earliest_of;
    input [TW-1:0] first;
    input [TW-1:0] second;
    input [TW-1:0] third;
    reg first_before_second;
    reg first_before_third;
    reg second_before_third;
    begin
      first_before_second = first <= second;
      first_before_third = first <= third;
      second_before_third = second <= third;
      if (first_before_second && first_before_third) begin
        earliest_of = first;
      end else if (second_before_third) begin
        earliest_of = second;
      end else begin
        earliest_of = third;
      end
    end
  endfunction

  // The view switch moves hold and LPI to the next entry's values, and it is an event only
  // when they differ there. Levels that change within a few ns after the switch have their
  // own event, which the wake lead covers.
  wire switch_cur_hold = cur_silent || hold_carried ||
      ($signed(cur_switch_at) >= $signed(cur_hold_at));
  wire switch_next_hold = pend_silent || pend_carried ||
      ($signed(cur_switch_at) >= $signed(pend_hold_at));
  wire switch_cur_lpi = cur[GSC_SET_ELIGIBLE] && ($signed(cur_switch_at) < $signed(cur_lpi_at));
  wire switch_next_lpi = pend[GSC_SET_ELIGIBLE] &&
      ($signed(cur_switch_at) < $signed(pend_lpi_at));
  wire switch_changes = (switch_cur_hold != switch_next_hold) ||
      (switch_cur_lpi != switch_next_lpi);

  // An early window is an event only when it opens a gate
  wire near_opens = (cur_next_gates & ~cur_gates) != 8'd0;
  wire far_opens = (pend_next_gates & ~cur_gates & ~cur_next_gates) != 8'd0;
  wire event_live = enable && (cur_valid || armed || realigning);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_times <= {8 * TW{1'b0}};
      trio_times <= {3 * TW{1'b0}};
      event_ahead <= GSC_NEVER;
    end else begin
      // Report now until the view and the next set are in place and no fetch is in
      // flight, so that the slice stays awake through an entry change and its fetches.
      // The next set counts from the cycle it is written, one before pend_ready.
      if (!event_live) begin
        ahead_times <= {8{GSC_NEVER}};
      end else if (!running || ended || !pend_valid || realigning || want || outstanding) begin
        ahead_times <= {8 * TW{1'b0}};
      end else begin
        ahead_times[0*TW+:TW] <= switch_changes ? ahead_of(cur_switch_at, elapsed) : GSC_NEVER;
        ahead_times[1*TW+:TW] <= (cur_silent || hold_carried) ? GSC_NEVER :
            ahead_of(cur_hold_at, elapsed);
        ahead_times[2*TW+:TW] <= cur[GSC_SET_ELIGIBLE] ? ahead_of(cur_lpi_at, elapsed) :
            GSC_NEVER;
        ahead_times[3*TW+:TW] <= ahead_of(cur_length, elapsed);
        ahead_times[4*TW+:TW] <= (pend_silent || pend_carried) ? GSC_NEVER :
            ahead_of(pend_hold_at, elapsed);
        ahead_times[5*TW+:TW] <= pend[GSC_SET_ELIGIBLE] ? ahead_of(pend_lpi_at, elapsed) :
            GSC_NEVER;
        ahead_times[6*TW+:TW] <= near_opens ? ahead_of(cur_open_at, elapsed) : GSC_NEVER;
        ahead_times[7*TW+:TW] <= far_opens ? ahead_of(far_open_at, elapsed) : GSC_NEVER;
      end

      // Reduce to the nearest
      trio_times[0*TW+:TW] <= earliest_of(ahead_times[0*TW+:TW], ahead_times[1*TW+:TW],
                                          ahead_times[2*TW+:TW]);
      trio_times[1*TW+:TW] <= earliest_of(ahead_times[3*TW+:TW], ahead_times[4*TW+:TW],
                                          ahead_times[5*TW+:TW]);
      trio_times[2*TW+:TW] <= (ahead_times[6*TW+:TW] <= ahead_times[7*TW+:TW]) ?
          ahead_times[6*TW+:TW] : ahead_times[7*TW+:TW];
      event_ahead <= earliest_of(trio_times[0*TW+:TW], trio_times[1*TW+:TW],
                                 trio_times[2*TW+:TW]);
    end
  end

endmodule
