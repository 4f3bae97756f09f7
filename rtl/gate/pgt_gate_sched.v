// Gate scheduler

module pgt_gate_sched (
    clk,
    rst_n,

    // Time
    ptp_time,
    ptp_step,
    slice_woken,

    // Per-port list registers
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

    // Status to the register file
    gsc_commit_pending,
    gsc_swap_armed,
    gsc_realigning,
    gsc_fetching,
    gsc_status,
    gsc_swap_done,

    // Ports with a queue that is not empty
    q_port_busy,

    // Gates and deadlines to egress selection, per port and class
    gsc_open,
    gsc_open_early,
    gsc_open_time,
    gsc_until_close,
    gsc_close_lpi,
    gsc_until_hold,

    // Hold and low-power idle, evaluated early by their synchronizer latency
    gsc_hold,
    gsc_lpi,

    // Earliest next event of all ports, for the always-on wake comparator
    gsc_next_valid,
    gsc_next_event,
    gsc_far_toggle
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;

  // Time
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  input wire ptp_step;
  input wire slice_woken;

  // Per-port list registers
  input wire [PGT_PORTS-1:0] cfg_gate_enable;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] cfg_gate_base;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] cfg_gate_cycle;
  input wire [PGT_PORTS*GSC_LENGTH_WIDTH-1:0] cfg_gate_length;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] cfg_gate_hold_advance;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] cfg_gate_wake_lead;
  input wire [GSC_MIN_SLEEP_WIDTH-1:0] cfg_min_sleep;
  input wire [PGT_PORTS-1:0] gcl_write;
  input wire [PGT_PORTS*PGT_GCL_INDEX_WIDTH-1:0] gcl_index;
  input wire [PGT_PORTS*PGT_GCL_WIDTH-1:0] gcl_entry;
  input wire [PGT_PORTS-1:0] gcl_commit;

  // Status to the register file
  output wire [PGT_PORTS-1:0] gsc_commit_pending;
  output wire [PGT_PORTS-1:0] gsc_swap_armed;
  output wire [PGT_PORTS-1:0] gsc_realigning;
  output wire gsc_fetching;
  output wire [PGT_PORTS*GSC_STATUS_WIDTH-1:0] gsc_status;
  output wire [PGT_PORTS-1:0] gsc_swap_done;

  // Ports with a queue that is not empty
  input wire [PGT_PORTS-1:0] q_port_busy;

  // Gates and deadlines to egress selection, per port and class
  output wire [PGT_PORTS*PGT_CLASSES-1:0] gsc_open;
  output wire [PGT_PORTS*PGT_CLASSES-1:0] gsc_open_early;
  output wire [PGT_PORTS*PGT_RELEASE_WIDTH-1:0] gsc_open_time;
  output wire [PGT_PORTS*PGT_CLASSES*PGT_UNTIL_WIDTH-1:0] gsc_until_close;
  output wire [PGT_PORTS*PGT_CLASSES-1:0] gsc_close_lpi;
  output wire [PGT_PORTS*PGT_UNTIL_WIDTH-1:0] gsc_until_hold;

  // Hold and low-power idle, evaluated early by their synchronizer latency
  output wire [PGT_PORTS-1:0] gsc_hold;
  output wire [PGT_PORTS-1:0] gsc_lpi;

  // Earliest next event of all ports, for the always-on wake comparator
  output wire gsc_next_valid;
  output wire [PGT_TIME_WIDTH-1:0] gsc_next_event;
  output reg gsc_far_toggle;

  localparam integer IW = PGT_GCL_INDEX_WIDTH;
  localparam integer PW = PGT_PORT_WIDTH;

  // Commit lead, and the longest cycle a commit takes
  localparam [33:0] COMMIT_LEAD_NS = 34'd8000;
  localparam [31:0] CYCLE_LIMIT_NS = 32'h7FFF_FFFF;

  localparam [2:0] COMMIT_IDLE = 3'd0;
  localparam [2:0] COMMIT_PASS = 3'd1;
  localparam [2:0] COMMIT_ANNOTATE = 3'd2;
  localparam [2:0] COMMIT_POSITION = 3'd3;
  localparam [2:0] COMMIT_MODULO = 3'd4;
  localparam [2:0] COMMIT_BASE = 3'd5;
  localparam [2:0] COMMIT_ARMED = 3'd6;

  integer port_index;
  genvar gp;

  reg  [                79:0] now_q;

  // Samples of now_q for the wake pipeline, the first one cycle old
  localparam integer SAMPLE_DELAY = 9;
  reg  [  SAMPLE_DELAY*80-1:0] sample_times;

  // Commit state per port
  reg  [                 2:0] commit_state [0:PGT_PORTS-1];
  reg  [                79:0] admin_base   [0:PGT_PORTS-1];
  reg  [                31:0] admin_cycle  [0:PGT_PORTS-1];
  reg  [                31:0] admin_k      [0:PGT_PORTS-1];
  reg  [                31:0] op_cycle     [0:PGT_PORTS-1];
  reg  [                31:0] op_k         [0:PGT_PORTS-1];
  reg  [                79:0] arm_base     [0:PGT_PORTS-1];
  reg  [                79:0] admin_earliest[0:PGT_PORTS-1];
  reg  [                33:0] op_lpi_lead  [0:PGT_PORTS-1];
  reg  [        PGT_PORTS-1:0] op_bank;
  reg  [        PGT_PORTS-1:0] active;
  reg  [        PGT_PORTS-1:0] armed;
  reg  [        PGT_PORTS-1:0] arm_event;
  reg  [ PGT_PORTS*2*IW-1:0] bank_last;
  reg  [        PGT_PORTS-1:0] swap_pulse;

  // Shared units
  wire                        pass_busy;
  wire                        pass_done;
  wire [              IW-1:0] pass_last;
  reg                         pass_start;
  reg  [              PW-1:0] pass_port;
  wire [        PGT_PORTS-1:0] pass_pick;
  reg  [              PW-1:0] pass_pick_port;
  wire                        modulo_ready;
  wire                        modulo_done;
  wire                        modulo_past;
  wire [                31:0] modulo_residue;
  wire [                31:0] modulo_k;
  reg                         modulo_request;
  reg                         modulo_with_k;
  reg  [                79:0] modulo_now;
  reg  [                79:0] modulo_base;
  reg  [                31:0] modulo_cycle;
  reg  [                31:0] modulo_k_in;
  reg                         modulo_for_align;
  reg  [              PW-1:0] modulo_port;
  reg                         base_add_valid;
  reg  [                79:0] base_add_time;
  reg  [                33:0] base_add_delta;
  reg  [              PW-1:0] base_add_port;
  wire                        base_sum_valid;
  wire [                79:0] base_sum;
  wire [              PW-1:0] base_sum_port;
  reg                         lead_pick_valid;
  reg  [                33:0] lead_pick_delta;
  reg  [              PW-1:0] lead_pick_port;
  reg                         lead_add_valid;
  reg  [                33:0] lead_add_delta;
  reg  [              PW-1:0] lead_add_port;
  wire                        lead_sum_valid;
  wire [                79:0] lead_sum;
  wire [              PW-1:0] lead_sum_port;

  // Raw entry write
  reg                         raw_write;
  reg  [GSC_RAM_ADDR_WIDTH-1:0] raw_address;
  reg  [      PGT_GCL_WIDTH-1:0] raw_entry;

  // Entry reads
  wire                        reader_read;
  wire [GSC_RAM_ADDR_WIDTH-1:0] reader_address;
  wire [      GSC_WORD_WIDTH-1:0] list_data;
  wire                        align_read;
  wire [GSC_RAM_ADDR_WIDTH-1:0] list_address;
  wire [GSC_RAM_ADDR_WIDTH-1:0] align_address;
  wire                        align_want_read;
  wire                        align_wants_modulo;
  wire [                79:0] align_now;
  wire [                79:0] align_base;
  wire [                31:0] align_cycle;
  wire [                31:0] align_k;
  wire [        PGT_PORTS-1:0] align_swap_pulse;
  wire [    PGT_PORTS*32-1:0] admin_cycle_flat;
  wire [    PGT_PORTS*32-1:0] admin_k_flat;
  wire [    PGT_PORTS*32-1:0] op_cycle_flat;
  wire [    PGT_PORTS*32-1:0] op_k_flat;
  wire [    PGT_PORTS*34-1:0] op_lpi_lead_flat;

  // Engines
  wire [        PGT_PORTS-1:0] engine_request;
  wire [        PGT_PORTS-1:0] engine_request_bank;
  wire [    PGT_PORTS*IW-1:0] engine_request_index;
  wire [    PGT_PORTS*80-1:0] engine_request_start;
  wire [        PGT_PORTS-1:0] engine_request_swap;
  wire [        PGT_PORTS-1:0] engine_request_pseudo;
  wire [        PGT_PORTS-1:0] engine_request_first;
  wire [        PGT_PORTS-1:0] reader_grant;
  wire                        set_valid;
  wire [              PW-1:0] set_port;
  wire [     GSC_SET_WIDTH-1:0] set_data;
  wire [        PGT_PORTS-1:0] engine_swap_done;
  wire [        PGT_PORTS-1:0] engine_arm_busy;
  wire [        PGT_PORTS-1:0] engine_fetching;
  wire [        PGT_PORTS-1:0] engine_realign_shown;
  wire [    PGT_PORTS*80-1:0] engine_cycle_start;
  wire [    PGT_PORTS*IW-1:0] engine_index;
  wire [    PGT_PORTS*34-1:0] engine_event_ahead;
  wire [    PGT_PORTS*80-1:0] swap_base;
  reg  [    PGT_PORTS*34-1:0] swap_threshold;
  reg  [    PGT_PORTS*34-1:0] operating_threshold;
  wire [        PGT_PORTS-1:0] align_freeze;
  wire [        PGT_PORTS-1:0] align_load;
  wire                        load_pseudo;
  wire                        load_bank;
  wire [              IW-1:0] load_index;
  wire [                79:0] load_start;
  wire                        load_hold;
  wire                        load_carry_kept;
  wire                        load_carry_keeps;
  wire [                79:0] load_cycle_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= 80'd0;
    end else begin
      now_q <= ptp_time;
    end
  end

  // Measure the lead of the close and hold deadlines. The engines show them from the time
  // of 6 cycles before, so the difference to the latest ptp_time, plus the most it can
  // advance in the cycles left, makes them at most 1 ns short and never long.
  localparam integer LW = GSC_LEAD_WIDTH;

  reg [3*LW-1:0] now_low_delay;
  reg [     2:0] step_delay;
  reg [  LW-1:0] until_lead;

  // Take the largest lead while a step is inside the measured span, so that the times can
  // only be short until the realignment forces them to 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_low_delay <= {3 * LW{1'b0}};
      step_delay <= 3'd0;
      until_lead <= {LW{1'b1}};
    end else begin
      now_low_delay <= {now_low_delay[2*LW-1:0], now_q[LW-1:0]};
      step_delay <= {step_delay[1:0], ptp_step};
      if (ptp_step || step_delay != 3'd0) begin
        until_lead <= {LW{1'b1}};
      end else begin
        until_lead <= ptp_time[LW-1:0] - now_low_delay[2*LW+:LW] + GSC_LEAD_AHEAD_NS;
      end
    end
  end

  // Force the close times to 0 once every queue has been empty for STOP_IDLE cycles, and
  // until the elapsed-time pipeline has refilled, so that values frozen while the slice
  // clock is stopped are safe. An earlier clear would show 0 in the first cycle a queue
  // fills again. This relies on the slice staying enabled for more than STOP_IDLE + 2
  // cycles after q_port_busy falls.
  localparam [3:0] STOP_IDLE = 4'd8;
  localparam [2:0] REFRESH_CYCLES = 3'd6;

  reg  [                 3:0] idle_cycles;
  reg  [                 2:0] refresh_left;
  wire                        any_busy = |q_port_busy;
  wire                        until_live = (idle_cycles != STOP_IDLE) && (refresh_left == 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= STOP_IDLE;
      refresh_left <= 3'd0;
    end else begin
      if (any_busy) begin
        idle_cycles <= 4'd0;
      end else if (idle_cycles != STOP_IDLE) begin
        idle_cycles <= idle_cycles + 4'd1;
      end
      if (any_busy && idle_cycles == STOP_IDLE) begin
        refresh_left <= REFRESH_CYCLES;
      end else if (refresh_left != 3'd0) begin
        refresh_left <= refresh_left - 3'd1;
      end
    end
  end

  // Admin entry writes, ignored while a commit is pending or a swap armed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_write <= 1'b0;
      raw_address <= {GSC_RAM_ADDR_WIDTH{1'b0}};
      raw_entry <= {PGT_GCL_WIDTH{1'b0}};
    end else begin
      raw_write <= 1'b0;
      for (port_index = PGT_PORTS - 1; port_index >= 0; port_index = port_index - 1) begin
        if (gcl_write[port_index] && commit_state[port_index] == COMMIT_IDLE) begin
          raw_write <= 1'b1;
          raw_address <= {port_index[PW-1:0], ~op_bank[port_index],
                          gcl_index[port_index*IW+:IW]};
          raw_entry <= gcl_entry[port_index*PGT_GCL_WIDTH+:PGT_GCL_WIDTH];
        end
      end
    end
  end

  // Settings taken at the commit
  reg  [                 6:0] admin_length      [0:PGT_PORTS-1];
  reg  [                31:0] admin_hold_advance[0:PGT_PORTS-1];
  reg  [                31:0] admin_wake_lead   [0:PGT_PORTS-1];
  reg  [                23:0] admin_min_sleep   [0:PGT_PORTS-1];

  reg  [        PGT_PORTS-1:0] pass_wait;
  reg  [        PGT_PORTS-1:0] position_wait;
  reg                         commit_modulo_pick;
  reg  [              PW-1:0] commit_modulo_port;

  // Annotation pass, one port at a time
  pgt_rr_arbiter u_pass_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (!pass_busy && !pass_start),
      .request(pass_wait),
      .grant  (pass_pick)
  );

  always @(*) begin
    pass_pick_port = {PW{1'b0}};
    commit_modulo_pick = 1'b0;
    commit_modulo_port = {PW{1'b0}};
    for (port_index = PGT_PORTS - 1; port_index >= 0; port_index = port_index - 1) begin
      if (pass_pick[port_index]) begin
        pass_pick_port = port_index[PW-1:0];
      end
      if (position_wait[port_index]) begin
        commit_modulo_pick = 1'b1;
        commit_modulo_port = port_index[PW-1:0];
      end
    end
  end

  always @(*) begin
    for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
      pass_wait[port_index] = (commit_state[port_index] == COMMIT_PASS);
      position_wait[port_index] = (commit_state[port_index] == COMMIT_POSITION);
    end
  end

  pgt_gate_list u_list (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid      (raw_write),
      .write_address    (raw_address),
      .write_entry      (raw_entry),
      .pass_start       (pass_start),
      .pass_port        (pass_port),
      .pass_bank        (~op_bank[pass_port]),
      .pass_length      (admin_length[pass_port]),
      .pass_cycle       (admin_cycle[pass_port]),
      .pass_hold_advance(admin_hold_advance[pass_port]),
      .pass_wake_lead   (admin_wake_lead[pass_port]),
      .pass_min_sleep   (admin_min_sleep[pass_port]),
      .pass_busy        (pass_busy),
      .pass_done        (pass_done),
      .pass_last        (pass_last),
      .read_valid       (reader_read || align_want_read),
      .read_address     (list_address),
      .read_data        (list_data)
  );

  // Cycle position for a past base time and for realignment
  pgt_gate_modulo u_modulo (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (modulo_request),
      .request_with_k(modulo_with_k),
      .request_now   (modulo_now),
      .request_base  (modulo_base),
      .request_cycle (modulo_cycle),
      .request_k     (modulo_k_in),
      .ready         (modulo_ready),
      .done          (modulo_done),
      .done_past     (modulo_past),
      .done_residue  (modulo_residue),
      .done_k        (modulo_k)
  );

  // First cycle start at or after the commit
  pgt_gate_time_add #(
      .TAG_WIDTH(PW)
  ) u_base_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (base_add_valid),
      .in_time  (base_add_time),
      .in_delta (base_add_delta),
      .in_tag   (base_add_port),
      .out_valid(base_sum_valid),
      .out_time (base_sum),
      .out_tag  (base_sum_port)
  );

  // Earliest base time, the commit write plus the commit lead. Commit writes come at least
  // one APB access apart, so one adder serves every port. The commit is registered first,
  // because it arrives late from the register file, and the adder then takes the time of
  // the write from the first sample of the wake pipeline.
  always @(*) begin
    lead_pick_valid = 1'b0;
    lead_pick_port = {PW{1'b0}};
    lead_pick_delta = COMMIT_LEAD_NS;
    for (port_index = PGT_PORTS - 1; port_index >= 0; port_index = port_index - 1) begin
      if (gcl_commit[port_index] && cfg_gate_enable[port_index] &&
          commit_state[port_index] == COMMIT_IDLE) begin
        lead_pick_valid = 1'b1;
        lead_pick_port = port_index[PW-1:0];
        lead_pick_delta = gsc_lpi[port_index] ? op_lpi_lead[port_index] : COMMIT_LEAD_NS;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_add_valid <= 1'b0;
      lead_add_port <= {PW{1'b0}};
      lead_add_delta <= COMMIT_LEAD_NS;
    end else begin
      lead_add_valid <= lead_pick_valid;
      lead_add_port <= lead_pick_port;
      lead_add_delta <= lead_pick_delta;
    end
  end

  pgt_gate_time_add #(
      .TAG_WIDTH(PW)
  ) u_lead_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lead_add_valid),
      .in_time  (sample_times[79:0]),
      .in_delta (lead_add_delta),
      .in_tag   (lead_add_port),
      .out_valid(lead_sum_valid),
      .out_time (lead_sum),
      .out_tag  (lead_sum_port)
  );

  // Commit, annotation, base time and swap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
        commit_state[port_index] <= COMMIT_IDLE;
        admin_base[port_index] <= 80'd0;
        admin_cycle[port_index] <= 32'd0;
        admin_k[port_index] <= 32'd0;
        admin_length[port_index] <= 7'd0;
        admin_hold_advance[port_index] <= 32'd0;
        admin_wake_lead[port_index] <= 32'd0;
        admin_min_sleep[port_index] <= 24'd0;
        op_cycle[port_index] <= 32'd0;
        op_k[port_index] <= 32'd0;
        arm_base[port_index] <= 80'd0;
        admin_earliest[port_index] <= 80'd0;
        op_lpi_lead[port_index] <= COMMIT_LEAD_NS;
      end
      op_bank <= {PGT_PORTS{1'b0}};
      active <= {PGT_PORTS{1'b0}};
      armed <= {PGT_PORTS{1'b0}};
      arm_event <= {PGT_PORTS{1'b0}};
      bank_last <= {PGT_PORTS * 2 * IW{1'b0}};
      pass_start <= 1'b0;
      pass_port <= {PW{1'b0}};
      modulo_request <= 1'b0;
      modulo_with_k <= 1'b0;
      modulo_now <= 80'd0;
      modulo_base <= 80'd0;
      modulo_cycle <= 32'd0;
      modulo_k_in <= 32'd0;
      modulo_for_align <= 1'b0;
      modulo_port <= {PW{1'b0}};
      base_add_valid <= 1'b0;
      base_add_time <= 80'd0;
      base_add_delta <= 34'd0;
      base_add_port <= {PW{1'b0}};
      swap_pulse <= {PGT_PORTS{1'b0}};
    end else begin
      pass_start <= 1'b0;
      modulo_request <= 1'b0;
      base_add_valid <= 1'b0;
      arm_event <= {PGT_PORTS{1'b0}};
      swap_pulse <= {PGT_PORTS{1'b0}};

      // Start the pass of the port picked
      if (|pass_pick) begin
        pass_start <= 1'b1;
        pass_port <= pass_pick_port;
        commit_state[pass_pick_port] <= COMMIT_ANNOTATE;
      end

      // Position requests from the realignment go first
      if (modulo_ready && !modulo_request) begin
        if (align_wants_modulo) begin
          modulo_request <= 1'b1;
          modulo_with_k <= 1'b0;
          modulo_now <= align_now;
          modulo_base <= align_base;
          modulo_cycle <= align_cycle;
          modulo_k_in <= align_k;
          modulo_for_align <= 1'b1;
        end else if (commit_modulo_pick) begin
          modulo_request <= 1'b1;
          modulo_with_k <= 1'b1;
          modulo_now <= admin_earliest[commit_modulo_port];
          modulo_base <= admin_base[commit_modulo_port];
          modulo_cycle <= admin_cycle[commit_modulo_port];
          modulo_k_in <= 32'd0;
          modulo_for_align <= 1'b0;
          modulo_port <= commit_modulo_port;
          commit_state[commit_modulo_port] <= COMMIT_MODULO;
        end
      end

      for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
        if (lead_sum_valid && lead_sum_port == port_index[PW-1:0]) begin
          admin_earliest[port_index] <= lead_sum;
        end

        case (commit_state[port_index])
          COMMIT_IDLE: begin
            if (gcl_commit[port_index] && cfg_gate_enable[port_index]) begin
              commit_state[port_index] <= COMMIT_PASS;
              admin_base[port_index] <= cfg_gate_base[port_index*80+:80];
              admin_cycle[port_index] <= cfg_gate_cycle[port_index*32+31] ? CYCLE_LIMIT_NS :
                  cfg_gate_cycle[port_index*32+:32];
              admin_length[port_index] <= cfg_gate_length[port_index*7+:7];
              admin_hold_advance[port_index] <= cfg_gate_hold_advance[port_index*32+:32];
              admin_wake_lead[port_index] <= cfg_gate_wake_lead[port_index*32+:32];
              admin_min_sleep[port_index] <= cfg_min_sleep;
            end
          end

          COMMIT_ANNOTATE: begin
            if (pass_done && pass_port == port_index[PW-1:0]) begin
              commit_state[port_index] <= cfg_gate_enable[port_index] ? COMMIT_POSITION :
                  COMMIT_IDLE;
              bank_last[(port_index*2+{31'd0, ~op_bank[port_index]})*IW+:IW] <= pass_last;
            end
          end

          // A base time before the earliest moves to the first cycle start at or after it
          COMMIT_MODULO: begin
            if (modulo_done && !modulo_for_align && modulo_port == port_index[PW-1:0]) begin
              admin_k[port_index] <= modulo_k;
              if (!cfg_gate_enable[port_index]) begin
                commit_state[port_index] <= COMMIT_IDLE;
              end else if (modulo_past) begin
                commit_state[port_index] <= COMMIT_BASE;
                base_add_valid <= 1'b1;
                base_add_time <= modulo_now;
                base_add_delta <= (modulo_residue == 32'd0) ? 34'd0 :
                    {2'd0, admin_cycle[port_index] - modulo_residue};
                base_add_port <= port_index[PW-1:0];
              end else begin
                commit_state[port_index] <= COMMIT_ARMED;
                arm_base[port_index] <= admin_base[port_index];
                armed[port_index] <= 1'b1;
                arm_event[port_index] <= 1'b1;
              end
            end
          end

          COMMIT_BASE: begin
            if (base_sum_valid && base_sum_port == port_index[PW-1:0]) begin
              commit_state[port_index] <= COMMIT_ARMED;
              arm_base[port_index] <= base_sum;
              armed[port_index] <= 1'b1;
              arm_event[port_index] <= 1'b1;
            end
          end

          // Flip the bank at the swap
          COMMIT_ARMED: begin
            if (engine_swap_done[port_index] || align_swap_pulse[port_index]) begin
              commit_state[port_index] <= COMMIT_IDLE;
              armed[port_index] <= 1'b0;
              active[port_index] <= 1'b1;
              op_bank[port_index] <= ~op_bank[port_index];
              op_cycle[port_index] <= admin_cycle[port_index];
              op_lpi_lead[port_index] <= COMMIT_LEAD_NS + {2'd0, admin_wake_lead[port_index]};
              op_k[port_index] <= admin_k[port_index];
              swap_pulse[port_index] <= align_swap_pulse[port_index];
            end
          end

          default: ;
        endcase

        // Disabling stops the list and cancels an armed swap
        if (!cfg_gate_enable[port_index]) begin
          active[port_index] <= 1'b0;
          armed[port_index] <= 1'b0;
          if (commit_state[port_index] == COMMIT_PASS ||
              commit_state[port_index] == COMMIT_POSITION ||
              commit_state[port_index] == COMMIT_BASE ||
              commit_state[port_index] == COMMIT_ARMED) begin
            commit_state[port_index] <= COMMIT_IDLE;
          end
        end
      end
    end
  end

  // A realignment read holds the engines' requests off, so only the reader's second read
  // can come with it, and that read goes first
  assign list_address = align_read ? align_address : reader_address;

  // Realignment after a time step
  pgt_gate_align u_align (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_step        (ptp_step),
      .now             (now_q),
      .enable          (cfg_gate_enable),
      .active          (active),
      .armed           (armed),
      .committing      (gsc_commit_pending),
      .lpi             (gsc_lpi),
      .op_lpi_lead     (op_lpi_lead_flat),
      .op_bank         (op_bank),
      .arm_base        (swap_base),
      .admin_cycle     (admin_cycle_flat),
      .admin_k         (admin_k_flat),
      .op_cycle        (op_cycle_flat),
      .op_k            (op_k_flat),
      .cycle_start     (engine_cycle_start),
      .bank_last       (bank_last),
      .modulo_want     (align_wants_modulo),
      .modulo_taken    (modulo_request && modulo_for_align),
      .modulo_done     (modulo_done && modulo_for_align),
      .modulo_past     (modulo_past),
      .modulo_residue  (modulo_residue),
      .align_now       (align_now),
      .align_base      (align_base),
      .align_cycle     (align_cycle),
      .align_k         (align_k),
      .reader_read     (reader_read),
      .read            (align_read),
      .read_want       (align_want_read),
      .read_address    (align_address),
      .read_offset     (list_data[GSC_WORD_OFFSET_LSB+:32]),
      .read_hold       (list_data[GSC_WORD_HOLD_CARRIED]),
      .read_carry_kept (list_data[GSC_WORD_CARRY_KEPT]),
      .read_carry_keeps(list_data[GSC_WORD_CARRY_KEEPS]),
      .freeze          (align_freeze),
      .load            (align_load),
      .load_pseudo     (load_pseudo),
      .load_bank       (load_bank),
      .load_index      (load_index),
      .load_start      (load_start),
      .load_hold       (load_hold),
      .load_carry_kept (load_carry_kept),
      .load_carry_keeps(load_carry_keeps),
      .load_cycle_start(load_cycle_start),
      .swap_pulse      (align_swap_pulse)
  );

  // Shared entry reader
  pgt_gate_reader u_reader (
      .clk                (clk),
      .rst_n              (rst_n),
      .request            (engine_request & {PGT_PORTS{!align_want_read}}),
      .request_bank       (engine_request_bank),
      .request_index      (engine_request_index),
      .request_start      (engine_request_start),
      .request_swap       (engine_request_swap),
      .request_pseudo     (engine_request_pseudo),
      .request_first      (engine_request_first),
      .swap_base          (swap_base),
      .swap_threshold     (swap_threshold),
      .operating_threshold(operating_threshold),
      .operating_lead     (op_lpi_lead_flat),
      .operating_bank     (op_bank),
      .grant              (reader_grant),
      .read_valid         (reader_read),
      .read_address       (reader_address),
      .read_data          (list_data),
      .set_valid          (set_valid),
      .set_port           (set_port),
      .set_data           (set_data)
  );

  // Port engines
  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_engine
      assign swap_base[gp*80+:80] = arm_base[gp];
      assign admin_cycle_flat[gp*32+:32] = admin_cycle[gp];
      assign admin_k_flat[gp*32+:32] = admin_k[gp];
      assign op_cycle_flat[gp*32+:32] = op_cycle[gp];
      assign op_k_flat[gp*32+:32] = op_k[gp];
      assign op_lpi_lead_flat[gp*34+:34] = op_lpi_lead[gp];

      // Low-power idle threshold of the armed list
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          swap_threshold[gp*34+:34] <= 34'd0;
        end else begin
          swap_threshold[gp*34+:34] <= {2'd0, admin_wake_lead[gp]} + {10'd0, admin_min_sleep[gp]};
        end
      end

      // Threshold of the operating list, for a silent run that the swap ends
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          operating_threshold[gp*34+:34] <= 34'd0;
        end else if (engine_swap_done[gp] || align_swap_pulse[gp]) begin
          operating_threshold[gp*34+:34] <= swap_threshold[gp*34+:34];
        end
      end

      pgt_gate_engine #(
          .XG_PORT((gp < PGT_XG_PORTS) ? 1 : 0)
      ) u_engine (
          .clk             (clk),
          .rst_n           (rst_n),
          .now             (now_q),
          .ptp_ns_low      (ptp_time[GSC_NEAR_WIDTH-1:0]),
          .enable          (cfg_gate_enable[gp]),
          .armed           (armed[gp]),
          .arm_event       (arm_event[gp]),
          .new_bank        (~op_bank[gp]),
          .bank_last       (bank_last[gp*2*IW+:2*IW]),
          .until_live      (until_live),
          .until_lead      (until_lead),
          .realign_freeze  (align_freeze[gp]),
          .realign_load    (align_load[gp]),
          .load_pseudo     (load_pseudo),
          .load_bank       (load_bank),
          .load_index      (load_index),
          .load_start      (load_start),
          .load_hold       (load_hold),
          .load_carry_kept (load_carry_kept),
          .load_carry_keeps(load_carry_keeps),
          .load_cycle_start(load_cycle_start),
          .realign_shown   (engine_realign_shown[gp]),
          .arm_busy        (engine_arm_busy[gp]),
          .fetching        (engine_fetching[gp]),
          .request         (engine_request[gp]),
          .request_bank    (engine_request_bank[gp]),
          .request_index   (engine_request_index[gp*IW+:IW]),
          .request_start   (engine_request_start[gp*80+:80]),
          .request_swap    (engine_request_swap[gp]),
          .request_pseudo  (engine_request_pseudo[gp]),
          .request_first   (engine_request_first[gp]),
          .grant           (reader_grant[gp]),
          .set_valid       (set_valid && set_port == gp),
          .set_data        (set_data),
          .swap_done       (engine_swap_done[gp]),
          .cycle_start     (engine_cycle_start[gp*80+:80]),
          .current_index   (engine_index[gp*IW+:IW]),
          .event_ahead     (engine_event_ahead[gp*34+:34]),
          .gate_open       (gsc_open[gp*8+:8]),
          .gate_open_early (gsc_open_early[gp*8+:8]),
          .gate_open_time  (gsc_open_time[gp*PGT_RELEASE_WIDTH+:PGT_RELEASE_WIDTH]),
          .until_close     (gsc_until_close[gp*8*PGT_UNTIL_WIDTH+:8*PGT_UNTIL_WIDTH]),
          .close_lpi       (gsc_close_lpi[gp*8+:8]),
          .until_hold      (gsc_until_hold[gp*PGT_UNTIL_WIDTH+:PGT_UNTIL_WIDTH]),
          .hold            (gsc_hold[gp]),
          .lpi             (gsc_lpi[gp])
      );

      assign gsc_commit_pending[gp] = ((commit_state[gp] != COMMIT_IDLE) &&
                                       (commit_state[gp] != COMMIT_ARMED)) ||
          ((commit_state[gp] == COMMIT_IDLE) && gcl_commit[gp] && cfg_gate_enable[gp]) ||
          ((commit_state[gp] == COMMIT_ARMED) && (arm_event[gp] || engine_arm_busy[gp]));
      assign gsc_swap_armed[gp] = (commit_state[gp] == COMMIT_ARMED) && !gsc_commit_pending[gp];
      assign gsc_realigning[gp] = engine_realign_shown[gp];
      assign gsc_swap_done[gp] = engine_swap_done[gp] || swap_pulse[gp];
      assign gsc_status[gp*11+:11] = {gsc_hold[gp], gsc_lpi[gp], op_bank[gp], 2'd0,
                                      engine_index[gp*IW+:IW]};
    end
  endgenerate

  // Earliest next event of all ports. Every engine reports the time to its next event from
  // the same sample of now_q, so the times compare directly, and the sample taken with
  // them turns the nearest into a PTP time. The sample is delayed with the engines, so a
  // stopped slice clock keeps both in step.
  localparam [33:0] NEVER_AHEAD = 34'h1_FFFF_FFFF;
  localparam [31:0] LAST_NS = 32'd999_999_999;

  // An event posted this far past its sample lies more than 12 ns past the time, because the
  // sample is at most 11 cycles of 2 ns old, so the wake compare stays low for it. After a
  // stopped clock or a step the pipeline holds older samples until it has refilled.
  localparam [33:0] FAR_AHEAD_NS = 34'd48;
  localparam [3:0] REFILL_CYCLES = 4'd9;

  reg  [                 31:0] sample_room;
  reg  [             3*34-1:0] group_ahead;
  reg  [                 33:0] nearest_ahead;
  reg                          next_valid_q;
  reg  [                 79:0] next_event_q;
  reg  [                  3:0] refill_left;
  wire                         commit_write = |(gcl_commit & cfg_gate_enable);
  wire [                 79:0] nearest_sample = sample_times[(SAMPLE_DELAY-1)*80+:80];

  // Nearest of three times that are never negative
  function automatic [33:0] earliest_of;
    input [33:0] first;
    input [33:0] second;
    input [33:0] third;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_times <= {SAMPLE_DELAY * 80{1'b0}};
      sample_room <= 32'd0;
      group_ahead <= {3{NEVER_AHEAD}};
      nearest_ahead <= NEVER_AHEAD;
      next_valid_q <= 1'b0;
      next_event_q <= 80'd0;
      gsc_far_toggle <= 1'b0;
      refill_left <= REFILL_CYCLES;
    end else begin
      sample_times <= {sample_times[(SAMPLE_DELAY-1)*80-1:0], now_q};
      sample_room <= LAST_NS - sample_times[(SAMPLE_DELAY-2)*80+:32];

      // Reduce the ports in two steps of three
      group_ahead[0*34+:34] <= earliest_of(engine_event_ahead[0*34+:34],
                                           engine_event_ahead[1*34+:34],
                                           engine_event_ahead[2*34+:34]);
      group_ahead[1*34+:34] <= earliest_of(engine_event_ahead[3*34+:34],
                                           engine_event_ahead[4*34+:34],
                                           engine_event_ahead[5*34+:34]);
      group_ahead[2*34+:34] <= (engine_event_ahead[6*34+:34] <= engine_event_ahead[7*34+:34]) ?
          engine_event_ahead[6*34+:34] : engine_event_ahead[7*34+:34];
      nearest_ahead <= earliest_of(group_ahead[0*34+:34], group_ahead[1*34+:34],
                                   group_ahead[2*34+:34]);

      // Put the nearest on its sample, or a pending commit on now so that the slice stays
      // awake for the pass. An event in a later second is posted at the last ns of the
      // sample's second, which costs one early wake a second and needs no carry.
      next_valid_q <= (|gsc_commit_pending) || (nearest_ahead != NEVER_AHEAD);
      if (slice_woken || ptp_step) begin
        refill_left <= REFILL_CYCLES;
      end else if (refill_left != 4'd0) begin
        refill_left <= refill_left - 4'd1;
      end
      if (!slice_woken && !ptp_step && refill_left == 4'd0 && !(|gsc_commit_pending) &&
          nearest_ahead >= FAR_AHEAD_NS && {2'd0, sample_room} >= FAR_AHEAD_NS) begin
        gsc_far_toggle <= !gsc_far_toggle;
      end
      if (|gsc_commit_pending) begin
        next_event_q <= now_q;
      end else if (nearest_ahead > {2'd0, sample_room}) begin
        next_event_q <= {nearest_sample[79:32], LAST_NS};
      end else begin
        next_event_q <= {nearest_sample[79:32], nearest_sample[31:0] + nearest_ahead[31:0]};
      end
    end
  end

  // An entry fetch keeps the slice clocked until its set has landed, because a fetch made
  // ahead of an entry end can start after the last post that the wake compare has seen
  assign gsc_fetching = |engine_fetching;

  // A commit write counts as an event at once
  assign gsc_next_valid = commit_write || next_valid_q;
  assign gsc_next_event = commit_write ? now_q : next_event_q;

endmodule
