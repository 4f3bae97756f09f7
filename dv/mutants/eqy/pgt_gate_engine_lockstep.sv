// Gate engine lockstep miter

module pgt_gate_engine_lockstep (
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
    grant,
    set_data,
    gate_flags
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  localparam integer IW = PGT_GCL_INDEX_WIDTH;
  localparam integer LATENCY = 7;

  input wire clk;
  input wire rst_n;
  input wire [PGT_TIME_WIDTH-1:0] now;
  input wire [GSC_NEAR_WIDTH-1:0] ptp_ns_low;
  input wire enable;
  input wire armed;
  input wire arm_event;
  input wire new_bank;
  input wire [2*IW-1:0] bank_last;
  input wire until_live;
  input wire [GSC_LEAD_WIDTH-1:0] until_lead;
  input wire realign_freeze;
  input wire realign_load;
  input wire load_pseudo;
  input wire load_bank;
  input wire [IW-1:0] load_index;
  input wire [PGT_TIME_WIDTH-1:0] load_start;
  input wire load_hold;
  input wire load_carry_kept;
  input wire load_carry_keeps;
  input wire [PGT_TIME_WIDTH-1:0] load_cycle_start;
  input wire grant;
  input wire [GSC_SET_WIDTH-1:0] set_data;
  input wire [15:0] gate_flags;

  // Close flags of a set, the only bits in which the two readers differ
  localparam [GSC_SET_WIDTH-1:0] FLAGS = ({{(GSC_SET_WIDTH - 8) {1'b0}}, 8'hFF} <<
                                          GSC_SET_CLOSE_QUIET_LSB) |
      ({{(GSC_SET_WIDTH - 8) {1'b0}}, 8'hFF} << GSC_SET_CLOSE_QUIET_UNHELD_LSB);

  // Delay each grant by the reader latency, with the swap flag of its request
  reg [LATENCY-1:0] granted;
  reg [LATENCY-1:0] granted_swap;
  reg [LATENCY-1:0] granted_pseudo;
  reg [LATENCY-1:0] granted_bank;
  integer stage;
  wire request;
  wire request_swap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted <= {LATENCY{1'b0}};
    end else begin
      granted <= {granted[LATENCY-2:0], grant};
    end
  end

  always @(posedge clk) begin
    granted_swap <= {granted_swap[LATENCY-2:0], request_swap};
    granted_pseudo <= {granted_pseudo[LATENCY-2:0], gold.request_pseudo};
    granted_bank <= {granted_bank[LATENCY-2:0], gold.request_bank};
  end

  wire set_valid = granted[LATENCY-1];
  wire answer_swap = granted_swap[LATENCY-1];

  // The mutant reader changes the close flags of a set only for a swap request
  wire [GSC_SET_WIDTH-1:0] gate_set_data = answer_swap ?
      (set_data & ~FLAGS) |
      ({{(GSC_SET_WIDTH - 8) {1'b0}}, gate_flags[7:0]} << GSC_SET_CLOSE_QUIET_LSB) |
      ({{(GSC_SET_WIDTH - 8) {1'b0}}, gate_flags[15:8]} << GSC_SET_CLOSE_QUIET_UNHELD_LSB) :
      set_data;

  pgt_gate_engine gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .ptp_ns_low      (ptp_ns_low),
      .enable          (enable),
      .armed           (armed),
      .arm_event       (arm_event),
      .new_bank        (new_bank),
      .bank_last       (bank_last),
      .until_live      (until_live),
      .until_lead      (until_lead),
      .realign_freeze  (realign_freeze),
      .realign_load    (realign_load),
      .load_pseudo     (load_pseudo),
      .load_bank       (load_bank),
      .load_index      (load_index),
      .load_start      (load_start),
      .load_hold       (load_hold),
      .load_carry_kept (load_carry_kept),
      .load_carry_keeps(load_carry_keeps),
      .load_cycle_start(load_cycle_start),
      .realign_shown   (),
      .arm_busy        (),
      .fetching        (),
      .request         (request),
      .request_bank    (),
      .request_index   (),
      .request_start   (),
      .request_swap    (request_swap),
      .request_pseudo  (),
      .request_first   (),
      .grant           (grant),
      .set_valid       (set_valid),
      .set_data        (set_data),
      .swap_done       (),
      .cycle_start     (),
      .current_index   (),
      .event_ahead     (),
      .gate_open       (),
      .gate_open_early (),
      .gate_open_time  (),
      .until_close     (),
      .close_lpi       (),
      .until_hold      (),
      .hold            (),
      .lpi             ()
  );

  pgt_gate_engine gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .ptp_ns_low      (ptp_ns_low),
      .enable          (enable),
      .armed           (armed),
      .arm_event       (arm_event),
      .new_bank        (new_bank),
      .bank_last       (bank_last),
      .until_live      (until_live),
      .until_lead      (until_lead),
      .realign_freeze  (realign_freeze),
      .realign_load    (realign_load),
      .load_pseudo     (load_pseudo),
      .load_bank       (load_bank),
      .load_index      (load_index),
      .load_start      (load_start),
      .load_hold       (load_hold),
      .load_carry_kept (load_carry_kept),
      .load_carry_keeps(load_carry_keeps),
      .load_cycle_start(load_cycle_start),
      .realign_shown   (),
      .arm_busy        (),
      .fetching        (),
      .request         (),
      .request_bank    (),
      .request_index   (),
      .request_start   (),
      .request_swap    (),
      .request_pseudo  (),
      .request_first   (),
      .grant           (grant),
      .set_valid       (set_valid),
      .set_data        (gate_set_data),
      .swap_done       (),
      .cycle_start     (),
      .current_index   (),
      .event_ahead     (),
      .gate_open       (),
      .gate_open_early (),
      .gate_open_time  (),
      .until_close     (),
      .close_lpi       (),
      .until_hold      (),
      .hold            (),
      .lpi             ()
  );

  // Inputs of the last cycle, and the cycles that fill the elapsed time after the start
  reg started = 1'b0;
  reg [3:0] age = 4'd0;
  reg past_armed;
  reg past_enable;
  reg past_new_bank;
  reg past_swap_done;
  reg past_swap_load;
  reg past_frozen;
  reg past_stop;

  always @(posedge clk) begin
    started <= 1'b1;
    if (age != 4'd15) age <= age + 4'd1;
    past_armed <= armed;
    past_enable <= enable;
    past_new_bank <= new_bank;
    past_swap_done <= gold.swap_done;
    past_swap_load <= realign_load && !load_pseudo && load_bank == new_bank;
    past_frozen <= realign_freeze && enable;
    past_stop <= gold.stop;
  end

  // Rules of the scheduler and the realignment
  always @* begin
    if (!started) assume (!rst_n);
    if (started) begin
      // A realignment loads only a port that it has frozen
`ifndef UNFROZEN_LOAD
      if (realign_load) assume (past_frozen);
`endif
      // The swap flag falls at a swap of this port, at a realignment into the armed list, or
      // after a disable, and the armed bank changes only with it
      if (past_armed && !armed) assume (past_swap_done || past_swap_load || !past_enable);
      if (new_bank != past_new_bank) assume (!armed);
    end
    // A list is armed with its event, from no list armed
    if (arm_event) assume (armed && (!started || !past_armed));
    // The reader grants only a request, and marks only the set of a swap request as the swap
    if (grant) assume (request);
    if (set_valid && set_data[GSC_SET_SWAP]) assume (answer_swap);
    if (set_valid) assume (set_data[GSC_SET_PSEUDO] == granted_pseudo[LATENCY-1]);
    if (set_valid) assume (set_data[GSC_SET_BANK] == granted_bank[LATENCY-1]);
  end

  // Swap flag of a set that is fetched, on its way, or held, where it differs
  wire cur_differs = ((gold.cur ^ gate.cur) & FLAGS) != {GSC_SET_WIDTH{1'b0}};
  wire pend_differs = ((gold.pend ^ gate.pend) & FLAGS) != {GSC_SET_WIDTH{1'b0}};
  wire held_differs = ((gold.held ^ gate.held) & FLAGS) != {GSC_SET_WIDTH{1'b0}};
  wire cur_swap = gold.cur_valid && gold.cur[GSC_SET_SWAP];
  wire pend_swap = gold.pend_valid && gold.pend[GSC_SET_SWAP];
  wire held_swap = gold.held_valid && gold.held[GSC_SET_SWAP];
  wire flying_swap = |(granted & granted_swap) && !gold.discard;
  wire asking_swap = gold.want && gold.request_swap;

  // Sets behind the set that holds the swap belong to the armed list
  wire flying = (granted != {LATENCY{1'b0}}) && !gold.discard;
  wire flying_new = !(|(granted & granted_pseudo)) && (|(granted & granted_bank)) == new_bank;
  wire asking_new = !gold.request_pseudo && gold.request_bank == new_bank;
  wire cur_new = !gold.cur[GSC_SET_PSEUDO] && gold.cur[GSC_SET_BANK] == new_bank;
  wire pend_new = !gold.pend[GSC_SET_PSEUDO] && gold.pend[GSC_SET_BANK] == new_bank;
  wire held_new = !gold.held[GSC_SET_PSEUDO] && gold.held[GSC_SET_BANK] == new_bank;

  always @* begin
    assert (started == (age != 4'd0));
    if (started) begin
      // Same state but the close flags
      assert ((gold.cur & ~FLAGS) == (gate.cur & ~FLAGS));
      assert ((gold.pend & ~FLAGS) == (gate.pend & ~FLAGS));
      assert ((gold.held & ~FLAGS) == (gate.held & ~FLAGS));
      assert (gold.cur_valid == gate.cur_valid);
      assert (gold.pend_valid == gate.pend_valid);
      assert (gold.pend_ready == gate.pend_ready);
      assert (gold.held_valid == gate.held_valid);
      assert (gold.pend_hold_at == gate.pend_hold_at);
      assert (gold.pend_lpi_at == gate.pend_lpi_at);
      assert (gold.pend_rise_at == gate.pend_rise_at);
      assert (gold.far_open_at == gate.far_open_at);
      assert (gold.far_close == gate.far_close);
      assert (gold.hold_carried == gate.hold_carried);
      assert (gold.swap_carry == gate.swap_carry);
      assert (gold.first_cycle == gate.first_cycle);
      assert (gold.swap_held == gate.swap_held);
      assert (gold.swap_base == gate.swap_base);
      assert (gold.load_first_cycle == gate.load_first_cycle);
      assert (gold.want_held == gate.want_held);
      assert (gold.waiting_held == gate.waiting_held);
      assert (gold.want == gate.want);
      assert (gold.outstanding == gate.outstanding);
      assert (gold.discard == gate.discard);
      assert (gold.want_cur == gate.want_cur);
      assert (gold.waiting_cur == gate.waiting_cur);
      assert (gold.settle == gate.settle);
      assert (gold.step_length_d1 == gate.step_length_d1);
      assert (gold.step_length_d2 == gate.step_length_d2);
      assert (gold.steps_behind == gate.steps_behind);
      if (age >= 4'd4) assert (gold.elapsed == gate.elapsed);
      assert (gold.elapsed_valid == gate.elapsed_valid);
      assert (gold.request_bank == gate.request_bank);
      assert (gold.request_index == gate.request_index);
      assert (gold.request_start == gate.request_start);
      assert (gold.request_swap == gate.request_swap);
      assert (gold.request_pseudo == gate.request_pseudo);
      assert (gold.request_first == gate.request_first);
      assert (gold.swap_done == gate.swap_done);
      assert (gold.cycle_start == gate.cycle_start);
      assert (gold.realigning == gate.realigning);
      assert (gold.arm_busy == gate.arm_busy);
      assert (gold.shown_realigning == gate.shown_realigning);
      assert (gold.ahead_times == gate.ahead_times);
      assert (gold.trio_times == gate.trio_times);
      if (age >= 4'd1) begin
        assert (gold.u_elapsed.high_s1 == gate.u_elapsed.high_s1);
        assert (gold.u_elapsed.low_s1 == gate.u_elapsed.low_s1);
        assert (gold.u_elapsed.ns_s1 == gate.u_elapsed.ns_s1);
      end
      if (age >= 4'd2) begin
        assert (gold.u_elapsed.negative_s2 == gate.u_elapsed.negative_s2);
        assert (gold.u_elapsed.large_s2 == gate.u_elapsed.large_s2);
        assert (gold.u_elapsed.raw_s2 == gate.u_elapsed.raw_s2);
      end
      if (age >= 4'd3) assert (gold.u_elapsed.difference == gate.u_elapsed.difference);

      // Same outputs
      assert (gold.gate_open == gate.gate_open);
      assert (gold.gate_open_early == gate.gate_open_early);
      assert (gold.gate_open_time == gate.gate_open_time);
      assert (gold.until_close == gate.until_close);
      assert (gold.close_lpi == gate.close_lpi);
      assert (gold.until_hold == gate.until_hold);
      assert (gold.hold == gate.hold);
      assert (gold.lpi == gate.lpi);
      assert (gold.event_ahead == gate.event_ahead);

      // No set arrives before the elapsed time is filled
      assert (age != 4'd0);
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        if (granted[stage]) assert (age > stage + 1);
      end
      if (gold.cur_valid || gold.pend_valid || gold.held_valid) assert (age >= 4'd9);

      // One set on its way at a time, and it answers the request outstanding
      assert ((granted & (granted - 1'b1)) == {LATENCY{1'b0}});
      assert (gold.outstanding == |granted);

      // Slots fill in order, current, next and held, and a fetch goes to one free slot
      if ((gold.want && gold.want_cur) || gold.waiting_cur)
        assert (!gold.pend_valid && !gold.held_valid && !gold.want_held);
      if (gold.want && gold.want_cur) assert (!gold.waiting_held);
      if (gold.want_cur && gold.cur_valid) assert (gold.want || gold.waiting_cur);
      assert (!(gold.waiting_cur && gold.waiting_held));
      if (gold.discard) assert (gold.outstanding);
      if (past_frozen) assert (past_stop);
      if (past_stop && rst_n) begin
        assert (!gold.cur_valid && !gold.pend_valid && !gold.held_valid && !gold.want);
        assert (!gold.outstanding || gold.discard);
      end
      if (gold.pend_ready && gold.cur_valid && !armed) assert (gold.pend_valid);
      if (gold.waiting_held && gold.outstanding && !gold.discard)
        assert (gold.cur_valid && gold.pend_valid && !gold.held_valid);
      if (gold.want && gold.outstanding) assert (gold.discard);
      if (!gold.cur_valid) assert (!gold.pend_valid && !gold.held_valid && !gold.want_held);
      if (gold.want_held || gold.held_valid || (gold.waiting_held && gold.cur_valid))
        assert (gold.pend_valid);
      if (gold.held_valid) assert (!gold.want_held && !gold.waiting_held);
      if (gold.outstanding && !gold.discard && !gold.waiting_cur && !gold.waiting_held)
        assert (gold.cur_valid && !gold.pend_valid);
      if (gold.want && !gold.want_cur && !gold.want_held)
        assert (gold.cur_valid && !gold.pend_valid);

      // A set of a swap request is kept only while the swap is armed, and only ahead of the
      // set that holds the swap
      if (gold.cur_valid && cur_differs) assert (armed);
      if (gold.pend_valid && pend_differs) assert (armed && !cur_swap);
      if (gold.held_valid && held_differs) assert (armed && !cur_swap && !pend_swap);
      if (flying_swap) begin
        assert (armed);
        if (!gold.waiting_cur && !gold.waiting_held) assert (!cur_swap);
        if (gold.waiting_held) assert (!cur_swap && !pend_swap);
      end
      if (asking_swap) begin
        assert (armed);
        if (!gold.want_cur && !gold.want_held) assert (!cur_swap);
        if (gold.want_held) assert (!cur_swap && !pend_swap);
      end
      if (cur_swap || pend_swap || held_swap) assert (armed && past_armed);
      if ((gold.cur_valid && cur_differs) || (gold.pend_valid && pend_differs) ||
          (gold.held_valid && held_differs))
        assert (past_armed);
      if (cur_swap) assert (!pend_swap && !held_swap);
      if (pend_swap) assert (!held_swap);
      if (gold.swap_done) assert (!flying_swap && !asking_swap);
      if (gold.swap_done) assert (gold.cur_valid && !cur_swap && !pend_swap && !held_swap);
      if (gold.swap_done) assert (past_armed);
      if (cur_swap && gold.pend_valid) assert (pend_new);
      if ((cur_swap || pend_swap) && gold.held_valid) assert (held_new);
      if (flying && !gold.waiting_cur && !gold.waiting_held && cur_swap) assert (flying_new);
      if (flying && gold.waiting_held && (cur_swap || pend_swap)) assert (flying_new);
      if (gold.want && !gold.want_cur && !gold.want_held && cur_swap) assert (asking_new);
      if (gold.want && gold.want_held && (cur_swap || pend_swap)) assert (asking_new);
      if (gold.swap_done) begin
        if (gold.cur_valid) assert (cur_new);
        if (gold.pend_valid) assert (pend_new);
        if (gold.held_valid) assert (held_new);
        if (flying) assert (flying_new);
        if (gold.want) assert (asking_new);
      end
      if (gold.swap_done && gold.pend_valid) assert (!pend_differs);
      if (gold.swap_done && gold.cur_valid) assert (!cur_differs);
      if (gold.swap_done && gold.held_valid) assert (!held_differs);
    end
  end

  // Show a close flag that differs while the set is in force
  always @* cover (started && rst_n && gold.running && cur_differs);

endmodule
