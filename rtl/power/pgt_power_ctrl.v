// Power control

module pgt_power_ctrl (
    clk,
    rst_n,
    test_en,
    psel,
    ptp_step,
    rx_word_valid,
    rx_reset_active,
    lkp_req_valid,
    lkp_req_fire,
    lkp_rsp_seen,
    alc_req,
    bwr_valid,
    port_cmt_valid,
    lkp_busy,
    atbl_cmd_seen,
    atbl_done_seen,
    stbl_cmd_seen,
    stbl_done_seen,
    cfg_aging_enable,
    cfg_age_period,
    age_tick,
    cmt_valid,
    frer_out_valid,
    frer_busy,
    frer_cmd_seen,
    frer_done_seen,
    cfg_frer_tick,
    frer_scan_tick,
    buf_busy,
    egr_start_valid,
    ctx_busy,
    q_port_busy,
    txb_abort,
    cfg_port_enable,
    egr_busy,
    tx_pending,
    tx_clients_idle,
    gsc_wake,
    gsc_commit_pending,
    gsc_swap_armed,
    gsc_realigning,
    gsc_fetching,
    gate_ptp_step,
    gate_woken,
    ets_waiting,
    evt_tx_underrun,
    reg_tx_underrun,
    port_clk_en,
    slice_en,
    slice_clk
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;

  // APB and time
  input wire psel;
  input wire ptp_step;

  // Ingress work
  input wire [PGT_PORTS-1:0] rx_word_valid;
  input wire [PGT_PORTS-1:0] rx_reset_active;
  input wire [PGT_PORTS-1:0] lkp_req_valid;
  input wire [PGT_PORTS-1:0] lkp_req_fire;
  input wire [PGT_PORTS-1:0] lkp_rsp_seen;
  input wire [PGT_PORTS-1:0] alc_req;
  input wire [PGT_PORTS-1:0] bwr_valid;
  input wire [PGT_PORTS-1:0] port_cmt_valid;

  // Lookup work and aging
  input wire lkp_busy;
  input wire atbl_cmd_seen;
  input wire atbl_done_seen;
  input wire stbl_cmd_seen;
  input wire stbl_done_seen;
  input wire cfg_aging_enable;
  input wire [PGT_AGE_PERIOD_WIDTH-1:0] cfg_age_period;
  output wire age_tick;

  // FRER work and scan tick
  input wire cmt_valid;
  input wire frer_out_valid;
  input wire frer_busy;
  input wire frer_cmd_seen;
  input wire frer_done_seen;
  input wire [PGT_FRER_TICK_WIDTH-1:0] cfg_frer_tick;
  output wire frer_scan_tick;

  // Buffer work
  input wire buf_busy;
  input wire [PGT_PORTS-1:0] egr_start_valid;
  input wire [PGT_PORTS*PGT_PATHS-1:0] ctx_busy;
  input wire [PGT_PORTS-1:0] q_port_busy;
  input wire [PGT_PORTS-1:0] txb_abort;
  input wire [PGT_PORTS-1:0] cfg_port_enable;

  // Egress work
  input wire [PGT_PORTS-1:0] egr_busy;
  input wire [PGT_PORTS-1:0] tx_pending;
  input wire [PGT_PORTS-1:0] tx_clients_idle;

  // Gate scheduler work
  input wire gsc_wake;
  input wire [PGT_PORTS-1:0] gsc_commit_pending;
  input wire [PGT_PORTS-1:0] gsc_swap_armed;
  input wire [PGT_PORTS-1:0] gsc_realigning;
  input wire gsc_fetching;
  output wire gate_ptp_step;
  output wire gate_woken;

  // Register file work
  input wire [PGT_PORTS-1:0] ets_waiting;
  input wire [PGT_PORTS-1:0] evt_tx_underrun;
  output wire [PGT_PORTS-1:0] reg_tx_underrun;

  // Enables and clocks
  output reg [PGT_PORTS-1:0] port_clk_en;
  output wire [PGT_SLICES-1:0] slice_en;
  output wire [PGT_SLICES-1:0] slice_clk;

  localparam integer LINGER_WIDTH = 6;
  localparam [LINGER_WIDTH-1:0] INGRESS_LINGER = 6'd16;
  localparam [LINGER_WIDTH-1:0] EGRESS_LINGER = 6'd12;
  localparam [LINGER_WIDTH-1:0] LOOKUP_LINGER = 6'd4;
  localparam [LINGER_WIDTH-1:0] FRER_LINGER = 6'd4;
  localparam [LINGER_WIDTH-1:0] BUFFER_LINGER = 6'd16;

  // Gate scheduler: gsc_wake follows the posted event, and an engine posts now while its
  // view or next set is not in place, so the slice needs no hold after gsc_wake. Every
  // other work term can change a port's events, so the slice runs on until the event
  // pipeline has posted the result and the wake comparator has seen it. The queue term
  // also needs more than 8 cycles for the scheduler to clear its close times.
  localparam integer GATE_VIEW_STAGES = 5;
  localparam integer GATE_EVENT_STAGES = 3;
  localparam integer GATE_REDUCE_STAGES = 2;
  localparam integer GATE_POST_STAGES = 1;
  localparam integer GATE_WAKE_COMPARE = 2;
  localparam integer GATE_SETTLE = GATE_VIEW_STAGES + GATE_EVENT_STAGES + GATE_REDUCE_STAGES +
      GATE_POST_STAGES + GATE_WAKE_COMPARE;
  localparam [LINGER_WIDTH-1:0] GATE_LINGER = 6'd0;

  // Register file: the counter sweep writes its word two stages after the read
  localparam integer COUNTER_SWEEP_STAGES = 2;
  localparam [LINGER_WIDTH-1:0] REGFILE_LINGER = COUNTER_SWEEP_STAGES[LINGER_WIDTH-1:0];

  localparam integer OUTSTANDING_WIDTH = 3;
  localparam integer DRAIN_WIDTH = 6;
  localparam [DRAIN_WIDTH-1:0] PORT_DRAIN = 6'd40;

  reg  [         PGT_PORTS-1:0] pwr_rx_reset_q;
  reg  [         PGT_PORTS-1:0] pwr_abort_q;
  reg  [ OUTSTANDING_WIDTH-1:0] pwr_lookups        [0:PGT_PORTS-1];
  reg                           pwr_atbl_pending;
  reg                           pwr_stbl_pending;
  reg                           pwr_frer_pending;
  wire                          pwr_age_strobe;
  wire                          pwr_scan_strobe;
  reg                           pwr_age_pending;
  reg                           pwr_scan_pending;
  reg                           pwr_step_pending;
  reg                           pwr_gate_slept;
  reg  [         PGT_PORTS-1:0] pwr_underrun_pending;
  reg  [         PGT_PORTS-1:0] pwr_lookup_wait;
  wire                          pwr_gate_other;
  reg  [      LINGER_WIDTH-1:0] pwr_gate_settle;
  reg  [        PGT_SLICES-1:0] pwr_work;
  reg  [        PGT_SLICES-1:0] pwr_enable_q;
  wire [        PGT_SLICES-1:0] pwr_lingering;
  wire [        PGT_SLICES-1:0] pwr_enable_next;
  wire                          pwr_swap_possible;
  reg  [LINGER_WIDTH*PGT_SLICES-1:0] pwr_linger_load;
  reg  [       DRAIN_WIDTH-1:0] pwr_drain         [0:PGT_PORTS-1];
  integer p;
  genvar s;

  // Count lookups in flight per port. A learn gets no response, so the fire
  // input leaves learns out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < PGT_PORTS; p = p + 1) begin
        pwr_lookups[p] <= {OUTSTANDING_WIDTH{1'b0}};
      end
    end else begin
      for (p = 0; p < PGT_PORTS; p = p + 1) begin
        if (lkp_req_fire[p] && !lkp_rsp_seen[p]) begin
          pwr_lookups[p] <= pwr_lookups[p] + 1'b1;
        end else if (!lkp_req_fire[p] && lkp_rsp_seen[p]) begin
          pwr_lookups[p] <= pwr_lookups[p] - 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (p = 0; p < PGT_PORTS; p = p + 1) begin
      pwr_lookup_wait[p] = (pwr_lookups[p] != {OUTSTANDING_WIDTH{1'b0}});
    end
  end

  // Track commands until they are answered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_atbl_pending <= 1'b0;
      pwr_stbl_pending <= 1'b0;
      pwr_frer_pending <= 1'b0;
    end else begin
      pwr_atbl_pending <= atbl_cmd_seen | (pwr_atbl_pending & ~atbl_done_seen);
      pwr_stbl_pending <= stbl_cmd_seen | (pwr_stbl_pending & ~stbl_done_seen);
      pwr_frer_pending <= frer_cmd_seen | (pwr_frer_pending & ~frer_done_seen);
    end
  end

  // Count the aging interval and the FRER scan period here, because both
  // must run while their slices sleep
  pgt_tick #(
      .WIDTH(24)
  ) u_age_tick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(cfg_aging_enable),
      .period(cfg_age_period),
      .tick  (pwr_age_strobe)
  );

  pgt_tick #(
      .WIDTH(24)
  ) u_scan_tick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .period(cfg_frer_tick),
      .tick  (pwr_scan_strobe)
  );

  // Hold each strobe into a slice until the slice is clocked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_age_pending      <= 1'b0;
      pwr_scan_pending     <= 1'b0;
      pwr_step_pending     <= 1'b0;
      pwr_underrun_pending <= {PGT_PORTS{1'b0}};
    end else begin
      pwr_age_pending <= pwr_age_strobe | (pwr_age_pending & ~slice_en[PGT_SLICE_LOOKUP]);
      pwr_scan_pending <= pwr_scan_strobe | (pwr_scan_pending & ~slice_en[PGT_SLICE_FRER]);
      pwr_step_pending <= ptp_step | (pwr_step_pending & ~slice_en[PGT_SLICE_GATE]);
      pwr_underrun_pending <= evt_tx_underrun |
          (pwr_underrun_pending & ~{PGT_PORTS{slice_en[PGT_SLICE_REGFILE]}});
    end
  end

  assign age_tick        = pwr_age_pending & slice_en[PGT_SLICE_LOOKUP];
  assign frer_scan_tick  = pwr_scan_pending & slice_en[PGT_SLICE_FRER];
  assign gate_ptp_step   = pwr_step_pending & slice_en[PGT_SLICE_GATE];

  // Mark the first gate slice clock after a stop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_gate_slept <= 1'b1;
    end else begin
      pwr_gate_slept <= !slice_en[PGT_SLICE_GATE];
    end
  end

  assign gate_woken = slice_en[PGT_SLICE_GATE] & pwr_gate_slept;
  assign reg_tx_underrun = pwr_underrun_pending & {PGT_PORTS{slice_en[PGT_SLICE_REGFILE]}};

  // Remember the reset levels, so a change wakes the slices that sample them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_rx_reset_q <= {PGT_PORTS{1'b1}};
      pwr_abort_q    <= {PGT_PORTS{1'b1}};
    end else begin
      pwr_rx_reset_q <= rx_reset_active;
      pwr_abort_q    <= txb_abort;
    end
  end

  // Collect the work of each slice
  always @(*) begin
    pwr_work = {PGT_SLICES{1'b0}};
    for (p = 0; p < PGT_PORTS; p = p + 1) begin
      pwr_work[PGT_SLICE_INGRESS_LSB+p] = rx_word_valid[p] |
          (rx_reset_active[p] ^ pwr_rx_reset_q[p]) | lkp_req_valid[p] | pwr_lookup_wait[p] |
          alc_req[p] | bwr_valid[p] | port_cmt_valid[p];
      pwr_work[PGT_SLICE_EGRESS_LSB+p] = q_port_busy[p] | (|ctx_busy[p*PGT_PATHS+:PGT_PATHS]) |
          egr_busy[p] | tx_pending[p] | (txb_abort[p] ^ pwr_abort_q[p]);
    end
    pwr_work[PGT_SLICE_LOOKUP] = lkp_busy | (|lkp_req_valid) | pwr_atbl_pending |
        pwr_stbl_pending | pwr_age_pending | psel;
    pwr_work[PGT_SLICE_FRER] = (|port_cmt_valid) | cmt_valid | frer_out_valid | frer_busy |
        pwr_frer_pending | pwr_scan_pending | psel;
    pwr_work[PGT_SLICE_BUFFER] = buf_busy | (|alc_req) | (|bwr_valid) | frer_out_valid |
        (|egr_start_valid) | (|ctx_busy) | (|(q_port_busy & ~cfg_port_enable)) |
        (|(txb_abort ^ pwr_abort_q)) | psel;
    pwr_work[PGT_SLICE_GATE] = gsc_wake | gsc_fetching | pwr_gate_other |
        (pwr_gate_settle != {LINGER_WIDTH{1'b0}});
    pwr_work[PGT_SLICE_REGFILE] = psel | (|ets_waiting) | (|pwr_underrun_pending) |
        atbl_cmd_seen | stbl_cmd_seen | frer_cmd_seen | pwr_atbl_pending | pwr_stbl_pending |
        pwr_frer_pending;
  end

  // Let the gate scheduler post its events after work other than its own
  assign pwr_gate_other = pwr_step_pending | (|q_port_busy) | (|gsc_commit_pending) |
      (|gsc_realigning) | psel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_gate_settle <= GATE_SETTLE[LINGER_WIDTH-1:0];
    end else if (pwr_gate_other) begin
      pwr_gate_settle <= GATE_SETTLE[LINGER_WIDTH-1:0];
    end else if (pwr_gate_settle != {LINGER_WIDTH{1'b0}}) begin
      pwr_gate_settle <= pwr_gate_settle - 1'b1;
    end
  end

  // Keep each slice clocked a few cycles after its work, to cover the
  // pipeline stages that the work signals do not show
  always @(*) begin
    for (p = 0; p < PGT_PORTS; p = p + 1) begin
      pwr_linger_load[(PGT_SLICE_INGRESS_LSB+p)*LINGER_WIDTH+:LINGER_WIDTH] = INGRESS_LINGER;
      pwr_linger_load[(PGT_SLICE_EGRESS_LSB+p)*LINGER_WIDTH+:LINGER_WIDTH]  = EGRESS_LINGER;
    end
    pwr_linger_load[PGT_SLICE_LOOKUP*LINGER_WIDTH+:LINGER_WIDTH]  = LOOKUP_LINGER;
    pwr_linger_load[PGT_SLICE_FRER*LINGER_WIDTH+:LINGER_WIDTH]    = FRER_LINGER;
    pwr_linger_load[PGT_SLICE_BUFFER*LINGER_WIDTH+:LINGER_WIDTH]  = BUFFER_LINGER;
    pwr_linger_load[PGT_SLICE_GATE*LINGER_WIDTH+:LINGER_WIDTH]    = GATE_LINGER;
    pwr_linger_load[PGT_SLICE_REGFILE*LINGER_WIDTH+:LINGER_WIDTH] = REGFILE_LINGER;
  end

  generate
    for (s = 0; s < PGT_SLICES; s = s + 1) begin : g_slice
      reg [LINGER_WIDTH-1:0] pwr_linger;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pwr_linger <= pwr_linger_load[s*LINGER_WIDTH+:LINGER_WIDTH];
        end else if (pwr_work[s]) begin
          pwr_linger <= pwr_linger_load[s*LINGER_WIDTH+:LINGER_WIDTH];
        end else if (pwr_lingering[s]) begin
          pwr_linger <= pwr_linger - 1'b1;
        end
      end

      assign pwr_lingering[s] = (pwr_linger != {LINGER_WIDTH{1'b0}});

      // Gate the slice clock with the registered enable
      pgt_clock_gate u_gate (
          .clk        (clk),
          .enable     (slice_en[s]),
          .test_enable(test_en),
          .gated_clk  (slice_clk[s])
      );
    end
  endgenerate

  // Clock the buffer whenever an egress slice runs, because an egress slice
  // returns read credits to it at any time. Clock the register file with every
  // slice that can send it an event. The gate scheduler sends one only at a
  // swap, so it counts only while a swap is pending or armed.
  assign pwr_swap_possible = |(gsc_swap_armed | gsc_commit_pending);

  assign pwr_enable_next[PGT_SLICE_BUFFER-1:0] = pwr_work[PGT_SLICE_BUFFER-1:0] |
      pwr_lingering[PGT_SLICE_BUFFER-1:0];
  assign pwr_enable_next[PGT_SLICE_BUFFER] = pwr_work[PGT_SLICE_BUFFER] |
      pwr_lingering[PGT_SLICE_BUFFER] |
      (|pwr_enable_next[PGT_SLICE_EGRESS_LSB+:PGT_PORTS]);
  assign pwr_enable_next[PGT_SLICE_REGFILE-1:PGT_SLICE_BUFFER+1] =
      pwr_work[PGT_SLICE_REGFILE-1:PGT_SLICE_BUFFER+1] |
      pwr_lingering[PGT_SLICE_REGFILE-1:PGT_SLICE_BUFFER+1];
  assign pwr_enable_next[PGT_SLICE_REGFILE] = pwr_work[PGT_SLICE_REGFILE] |
      pwr_lingering[PGT_SLICE_REGFILE] | (|pwr_enable_next[PGT_SLICE_GATE-1:0]) |
      (pwr_enable_next[PGT_SLICE_GATE] & pwr_swap_possible);

  // Register the enables, all high out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_enable_q <= {PGT_SLICES{1'b1}};
    end else begin
      pwr_enable_q <= pwr_enable_next | {PGT_SLICES{test_en}};
    end
  end

  // Open the register file gate on psel directly, because the slave starts
  // counter reads at the edge that ends the setup phase and has no wait state
  // to spare. The gate latch only passes psel while clk is low, when the gated
  // clock is low anyway, so psel needs only the enable setup time of the gate.
  assign slice_en = pwr_enable_q | ({{(PGT_SLICES - 1) {1'b0}}, psel} << PGT_SLICE_REGFILE);

  // Raise a port clock enable in the cycle after the port is enabled. Lower
  // it once the transmit side has been aborted and both clients are idle. The
  // drain count outlasts the idle level's crossing, so an idle level from
  // before the abort is never taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_clk_en <= {PGT_PORTS{1'b0}};
      for (p = 0; p < PGT_PORTS; p = p + 1) begin
        pwr_drain[p] <= PORT_DRAIN;
      end
    end else begin
      for (p = 0; p < PGT_PORTS; p = p + 1) begin
        if (cfg_port_enable[p] || !txb_abort[p]) begin
          pwr_drain[p] <= PORT_DRAIN;
        end else if (pwr_drain[p] != {DRAIN_WIDTH{1'b0}}) begin
          pwr_drain[p] <= pwr_drain[p] - 1'b1;
        end
        port_clk_en[p] <= cfg_port_enable[p] |
            (port_clk_en[p] & ((pwr_drain[p] != {DRAIN_WIDTH{1'b0}}) | ~tx_clients_idle[p]));
      end
    end
  end

endmodule
