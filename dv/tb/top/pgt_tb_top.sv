// Switch top-level testbench

`timescale 1ns / 1fs

module pgt_tb_top;
  import pgt_tb_pkg::*;

  `include "pgt_defs.vh"
  `include "pgt_regs.vh"

  localparam real CORE_PERIOD = 1000.0 / 600.0;
  localparam real XG_PERIOD = 6.4;
  localparam real GE_PERIOD = 8.0;

  // Clocks
  logic clk = 0;
  logic [7:0] rx_clk = '0;
  logic [7:0] tx_clk = '0;
  real rx_period[8];
  real tx_period[8];
  int ppm = 0;
  bit spread_phase = 0;

  // Resets
  logic core_rst_n = 1;
  logic [7:0] rx_rst_n = '1;
  logic [7:0] tx_rst_n = '1;

  logic [1:0] strap = PGT_STRAP_ZONE;
  logic test_en = 0;

  // Set up per-port periods with an optional ppm spread
  initial begin
    if (!$value$plusargs("PPM=%d", ppm)) ppm = 0;
    spread_phase = $test$plusargs("SPREAD_PHASE");
    for (int port = 0; port < 8; port++) begin
      real nominal;
      real rx_offset;
      real tx_offset;
      nominal = port < PGT_XG_PORTS ? XG_PERIOD : GE_PERIOD;
      rx_offset = ppm * (((port * 5) % 7) - 3) / 3.0;
      tx_offset = ppm * (((port * 3 + 2) % 7) - 3) / 3.0;
      rx_period[port] = nominal * (1.0 + rx_offset * 1.0e-6);
      tx_period[port] = nominal * (1.0 + tx_offset * 1.0e-6);
    end
  end

  // A test can lower the core clock for a phase. The time-sync unit then advances by the new
  // period, so ptp_time still follows real time.
  real core_period = CORE_PERIOD;

  always #(core_period / 2.0) clk = ~clk;

  task automatic set_core_clock(real mhz);
    @(posedge clk);
    core_period = 1000.0 / mhz;
    u_tsu.period_fs = longint'(core_period * 1.0e6 + 0.5);
  endtask

  // Port clocks share one phase unless asked to spread, because every distinct edge time
  // costs a full evaluation of the design. A stopped port clock halts low and starts again on
  // its own grid.
  bit [7:0] clock_stop = '0;

  for (genvar port = 0; port < 8; port++) begin : g_clock
    initial begin
      #0.01;
      #(spread_phase ? 0.37 * (port + 1) : 0.37);
      forever begin
        #(rx_period[port] / 2.0);
        if (!clock_stop[port] || rx_clk[port]) rx_clk[port] = ~rx_clk[port];
      end
    end
    initial begin
      #0.01;
      #(spread_phase ? 0.53 * (port + 1) : 0.37);
      forever begin
        #(tx_period[port] / 2.0);
        if (!clock_stop[port] || tx_clk[port]) tx_clk[port] = ~tx_clk[port];
      end
    end
  end

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  // Time
  logic [79:0] ptp_time;
  logic        ptp_step;

  // Receive clients
  logic [1:0] xg_rx_valid;
  logic [127:0] xg_rx_data;
  logic [15:0] xg_rx_keep;
  logic [1:0] xg_rx_last;
  logic [1:0] xg_rx_error;
  logic [5:0] ge_rx_valid;
  logic [47:0] ge_rx_data;
  logic [5:0] ge_rx_last;
  logic [5:0] ge_rx_error;

  // Transmit clients
  logic [1:0] xg_tx_e_valid;
  logic [127:0] xg_tx_e_data;
  logic [15:0] xg_tx_e_keep;
  logic [1:0] xg_tx_e_last;
  logic [1:0] xg_tx_e_error;
  logic [1:0] xg_tx_e_ready;
  logic [1:0] xg_tx_p_valid;
  logic [127:0] xg_tx_p_data;
  logic [15:0] xg_tx_p_keep;
  logic [1:0] xg_tx_p_last;
  logic [1:0] xg_tx_p_error;
  logic [1:0] xg_tx_p_ready;
  logic [1:0] xg_tx_hold;
  logic [1:0] xg_tx_lpi_req;
  logic [1:0] xg_tx_preempt_active;
  logic [5:0] ge_tx_e_valid;
  logic [47:0] ge_tx_e_data;
  logic [5:0] ge_tx_e_last;
  logic [5:0] ge_tx_e_error;
  logic [5:0] ge_tx_e_ready;
  logic [5:0] ge_tx_p_valid;
  logic [47:0] ge_tx_p_data;
  logic [5:0] ge_tx_p_last;
  logic [5:0] ge_tx_p_error;
  logic [5:0] ge_tx_p_ready;
  logic [5:0] ge_tx_hold;
  logic [5:0] ge_tx_lpi_req;
  logic [5:0] ge_tx_preempt_active;

  // Power status
  logic [7:0] port_clk_en;
  logic [7:0] bank_sleep;
  logic [20:0] slice_clk_en;

  pgt_switch u_dut (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .test_en             (test_en),
      .strap               (strap),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .ptp_time            (ptp_time),
      .ptp_step            (ptp_step),
      .xg_rx_clk           (rx_clk[1:0]),
      .xg_rx_rst_n         (rx_rst_n[1:0]),
      .xg_rx_valid         (xg_rx_valid),
      .xg_rx_data          (xg_rx_data),
      .xg_rx_keep          (xg_rx_keep),
      .xg_rx_last          (xg_rx_last),
      .xg_rx_error         (xg_rx_error),
      .xg_tx_clk           (tx_clk[1:0]),
      .xg_tx_rst_n         (tx_rst_n[1:0]),
      .xg_tx_e_valid       (xg_tx_e_valid),
      .xg_tx_e_data        (xg_tx_e_data),
      .xg_tx_e_keep        (xg_tx_e_keep),
      .xg_tx_e_last        (xg_tx_e_last),
      .xg_tx_e_error       (xg_tx_e_error),
      .xg_tx_e_ready       (xg_tx_e_ready),
      .xg_tx_p_valid       (xg_tx_p_valid),
      .xg_tx_p_data        (xg_tx_p_data),
      .xg_tx_p_keep        (xg_tx_p_keep),
      .xg_tx_p_last        (xg_tx_p_last),
      .xg_tx_p_error       (xg_tx_p_error),
      .xg_tx_p_ready       (xg_tx_p_ready),
      .xg_tx_hold          (xg_tx_hold),
      .xg_tx_lpi_req       (xg_tx_lpi_req),
      .xg_tx_preempt_active(xg_tx_preempt_active),
      .ge_rx_clk           (rx_clk[7:2]),
      .ge_rx_rst_n         (rx_rst_n[7:2]),
      .ge_rx_valid         (ge_rx_valid),
      .ge_rx_data          (ge_rx_data),
      .ge_rx_last          (ge_rx_last),
      .ge_rx_error         (ge_rx_error),
      .ge_tx_clk           (tx_clk[7:2]),
      .ge_tx_rst_n         (tx_rst_n[7:2]),
      .ge_tx_e_valid       (ge_tx_e_valid),
      .ge_tx_e_data        (ge_tx_e_data),
      .ge_tx_e_last        (ge_tx_e_last),
      .ge_tx_e_error       (ge_tx_e_error),
      .ge_tx_e_ready       (ge_tx_e_ready),
      .ge_tx_p_valid       (ge_tx_p_valid),
      .ge_tx_p_data        (ge_tx_p_data),
      .ge_tx_p_last        (ge_tx_p_last),
      .ge_tx_p_error       (ge_tx_p_error),
      .ge_tx_p_ready       (ge_tx_p_ready),
      .ge_tx_hold          (ge_tx_hold),
      .ge_tx_lpi_req       (ge_tx_lpi_req),
      .ge_tx_preempt_active(ge_tx_preempt_active),
      .port_clk_en         (port_clk_en),
      .bank_sleep          (bank_sleep),
      .slice_clk_en        (slice_clk_en)
  );

  pgt_apb_bfm u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  pgt_tsu_bfm u_tsu (
      .clk     (clk),
      .ptp_time(ptp_time),
      .ptp_step(ptp_step)
  );

  // 10G clients
  for (genvar port = 0; port < PGT_XG_PORTS; port++) begin : g_xg
    pgt_rx_bfm #(
        .BYTES(8),
        .PORT (port)
    ) u_rx (
        .clk  (rx_clk[port]),
        .rst_n(rx_rst_n[port]),
        .valid(xg_rx_valid[port]),
        .data (xg_rx_data[64*port+:64]),
        .keep (xg_rx_keep[8*port+:8]),
        .last (xg_rx_last[port]),
        .error(xg_rx_error[port])
    );

    pgt_tx_merge_bfm #(
        .BYTES(8),
        .PORT (port)
    ) u_tx (
        .clk           (tx_clk[port]),
        .rst_n         (tx_rst_n[port]),
        .e_valid       (xg_tx_e_valid[port]),
        .e_data        (xg_tx_e_data[64*port+:64]),
        .e_keep        (xg_tx_e_keep[8*port+:8]),
        .e_last        (xg_tx_e_last[port]),
        .e_error       (xg_tx_e_error[port]),
        .e_ready       (xg_tx_e_ready[port]),
        .p_valid       (xg_tx_p_valid[port]),
        .p_data        (xg_tx_p_data[64*port+:64]),
        .p_keep        (xg_tx_p_keep[8*port+:8]),
        .p_last        (xg_tx_p_last[port]),
        .p_error       (xg_tx_p_error[port]),
        .p_ready       (xg_tx_p_ready[port]),
        .hold          (xg_tx_hold[port]),
        .lpi_req       (xg_tx_lpi_req[port]),
        .preempt_active(xg_tx_preempt_active[port])
    );
  end

  // 1G clients
  for (genvar index = 0; index < PGT_GE_PORTS; index++) begin : g_ge
    logic unused_keep;

    pgt_rx_bfm #(
        .BYTES(1),
        .PORT (index + PGT_XG_PORTS)
    ) u_rx (
        .clk  (rx_clk[index+PGT_XG_PORTS]),
        .rst_n(rx_rst_n[index+PGT_XG_PORTS]),
        .valid(ge_rx_valid[index]),
        .data (ge_rx_data[8*index+:8]),
        .keep (unused_keep),
        .last (ge_rx_last[index]),
        .error(ge_rx_error[index])
    );

    pgt_tx_merge_bfm #(
        .BYTES(1),
        .PORT (index + PGT_XG_PORTS)
    ) u_tx (
        .clk           (tx_clk[index+PGT_XG_PORTS]),
        .rst_n         (tx_rst_n[index+PGT_XG_PORTS]),
        .e_valid       (ge_tx_e_valid[index]),
        .e_data        (ge_tx_e_data[8*index+:8]),
        .e_keep        (1'b1),
        .e_last        (ge_tx_e_last[index]),
        .e_error       (ge_tx_e_error[index]),
        .e_ready       (ge_tx_e_ready[index]),
        .p_valid       (ge_tx_p_valid[index]),
        .p_data        (ge_tx_p_data[8*index+:8]),
        .p_keep        (1'b1),
        .p_last        (ge_tx_p_last[index]),
        .p_error       (ge_tx_p_error[index]),
        .p_ready       (ge_tx_p_ready[index]),
        .hold          (ge_tx_hold[index]),
        .lpi_req       (ge_tx_lpi_req[index]),
        .preempt_active(ge_tx_preempt_active[index])
    );
  end

  // Port-indexed access to the client models
  task automatic rx_send(int port, pgt_frame frame);
    case (port)
      0: g_xg[0].u_rx.send(frame);
      1: g_xg[1].u_rx.send(frame);
      2: g_ge[0].u_rx.send(frame);
      3: g_ge[1].u_rx.send(frame);
      4: g_ge[2].u_rx.send(frame);
      5: g_ge[3].u_rx.send(frame);
      6: g_ge[4].u_rx.send(frame);
      default: g_ge[5].u_rx.send(frame);
    endcase
  endtask

  task automatic rx_stream(int port, pgt_frame list[$], longint until_ns);
    case (port)
      0: g_xg[0].u_rx.stream(list, until_ns);
      1: g_xg[1].u_rx.stream(list, until_ns);
      2: g_ge[0].u_rx.stream(list, until_ns);
      3: g_ge[1].u_rx.stream(list, until_ns);
      4: g_ge[2].u_rx.stream(list, until_ns);
      5: g_ge[3].u_rx.stream(list, until_ns);
      6: g_ge[4].u_rx.stream(list, until_ns);
      default: g_ge[5].u_rx.stream(list, until_ns);
    endcase
  endtask

  function automatic int rx_pending(int port);
    case (port)
      0: return g_xg[0].u_rx.pending.size() + int'(g_xg[0].u_rx.busy);
      1: return g_xg[1].u_rx.pending.size() + int'(g_xg[1].u_rx.busy);
      2: return g_ge[0].u_rx.pending.size() + int'(g_ge[0].u_rx.busy);
      3: return g_ge[1].u_rx.pending.size() + int'(g_ge[1].u_rx.busy);
      4: return g_ge[2].u_rx.pending.size() + int'(g_ge[2].u_rx.busy);
      5: return g_ge[3].u_rx.pending.size() + int'(g_ge[3].u_rx.busy);
      6: return g_ge[4].u_rx.pending.size() + int'(g_ge[4].u_rx.busy);
      default: return g_ge[5].u_rx.pending.size() + int'(g_ge[5].u_rx.busy);
    endcase
  endfunction

  function automatic void rx_ignore_reset(int port, bit value);
    case (port)
      0: g_xg[0].u_rx.ignore_reset = value;
      1: g_xg[1].u_rx.ignore_reset = value;
      2: g_ge[0].u_rx.ignore_reset = value;
      3: g_ge[1].u_rx.ignore_reset = value;
      4: g_ge[2].u_rx.ignore_reset = value;
      5: g_ge[3].u_rx.ignore_reset = value;
      6: g_ge[4].u_rx.ignore_reset = value;
      default: g_ge[5].u_rx.ignore_reset = value;
    endcase
  endfunction

  function automatic void rx_line_rate(int port, bit value);
    case (port)
      0: g_xg[0].u_rx.line_rate = value;
      1: g_xg[1].u_rx.line_rate = value;
      2: g_ge[0].u_rx.line_rate = value;
      3: g_ge[1].u_rx.line_rate = value;
      4: g_ge[2].u_rx.line_rate = value;
      5: g_ge[3].u_rx.line_rate = value;
      6: g_ge[4].u_rx.line_rate = value;
      default: g_ge[5].u_rx.line_rate = value;
    endcase
  endfunction

  function automatic void tx_backpressure(int port, int percent);
    case (port)
      0: g_xg[0].u_tx.bp_percent = percent;
      1: g_xg[1].u_tx.bp_percent = percent;
      2: g_ge[0].u_tx.bp_percent = percent;
      3: g_ge[1].u_tx.bp_percent = percent;
      4: g_ge[2].u_tx.bp_percent = percent;
      5: g_ge[3].u_tx.bp_percent = percent;
      6: g_ge[4].u_tx.bp_percent = percent;
      default: g_ge[5].u_tx.bp_percent = percent;
    endcase
  endfunction

  function automatic void tx_stall(int port, bit value);
    case (port)
      0: g_xg[0].u_tx.stall = value;
      1: g_xg[1].u_tx.stall = value;
      2: g_ge[0].u_tx.stall = value;
      3: g_ge[1].u_tx.stall = value;
      4: g_ge[2].u_tx.stall = value;
      5: g_ge[3].u_tx.stall = value;
      6: g_ge[4].u_tx.stall = value;
      default: g_ge[5].u_tx.stall = value;
    endcase
  endfunction

  function automatic void tx_preempt_stall(int port, bit value);
    case (port)
      0: g_xg[0].u_tx.p_stall = value;
      1: g_xg[1].u_tx.p_stall = value;
      2: g_ge[0].u_tx.p_stall = value;
      3: g_ge[1].u_tx.p_stall = value;
      4: g_ge[2].u_tx.p_stall = value;
      5: g_ge[3].u_tx.p_stall = value;
      6: g_ge[4].u_tx.p_stall = value;
      default: g_ge[5].u_tx.p_stall = value;
    endcase
  endfunction

  function automatic void tx_preempt(int port, bit value);
    case (port)
      0: g_xg[0].u_tx.preempt_enable = value;
      1: g_xg[1].u_tx.preempt_enable = value;
      2: g_ge[0].u_tx.preempt_enable = value;
      3: g_ge[1].u_tx.preempt_enable = value;
      4: g_ge[2].u_tx.preempt_enable = value;
      5: g_ge[3].u_tx.preempt_enable = value;
      6: g_ge[4].u_tx.preempt_enable = value;
      default: g_ge[5].u_tx.preempt_enable = value;
    endcase
  endfunction

  function automatic int tx_errors(int port);
    case (port)
      0: return g_xg[0].u_tx.keep_errors + g_xg[0].u_tx.hold_violations;
      1: return g_xg[1].u_tx.keep_errors + g_xg[1].u_tx.hold_violations;
      2: return g_ge[0].u_tx.keep_errors + g_ge[0].u_tx.hold_violations;
      3: return g_ge[1].u_tx.keep_errors + g_ge[1].u_tx.hold_violations;
      4: return g_ge[2].u_tx.keep_errors + g_ge[2].u_tx.hold_violations;
      5: return g_ge[3].u_tx.keep_errors + g_ge[3].u_tx.hold_violations;
      6: return g_ge[4].u_tx.keep_errors + g_ge[4].u_tx.hold_violations;
      default: return g_ge[5].u_tx.keep_errors + g_ge[5].u_tx.hold_violations;
    endcase
  endfunction

  // Domain clock edges by port
  task automatic rx_edge(int port);
    case (port)
      0: @(posedge rx_clk[0]);
      1: @(posedge rx_clk[1]);
      2: @(posedge rx_clk[2]);
      3: @(posedge rx_clk[3]);
      4: @(posedge rx_clk[4]);
      5: @(posedge rx_clk[5]);
      6: @(posedge rx_clk[6]);
      default: @(posedge rx_clk[7]);
    endcase
  endtask

  task automatic tx_edge(int port);
    case (port)
      0: @(posedge tx_clk[0]);
      1: @(posedge tx_clk[1]);
      2: @(posedge tx_clk[2]);
      3: @(posedge tx_clk[3]);
      4: @(posedge tx_clk[4]);
      5: @(posedge tx_clk[5]);
      6: @(posedge tx_clk[6]);
      default: @(posedge tx_clk[7]);
    endcase
  endtask

  // Errors counted by the simulator, assertion failures among them
  import "DPI-C" function int pgt_error_count();

  // Cycle counter and watchdog
  longint unsigned cycles = 0;
  longint unsigned watchdog = 2_000_000;
  string test_name = "none";
  bit test_done = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!test_done && cycles > watchdog) begin
      $display("FAIL %s: watchdog expired after %0d core cycles", test_name, cycles);
      $finish;
    end
  end

  // Progress every 20 us
  always begin
    #20000;
    $display("[%0t] %s: %0d frames matched, %0d expected", $time, test_name,
             pgt_model_pkg::matched, pgt_model_pkg::calls::pending());
  end

  `include "pgt_tests.svh"
  `include "pgt_tests_gate.svh"
  `include "pgt_tests_frer.svh"
  `include "pgt_tests_power.svh"
  `include "pgt_tests_edges.svh"
  `include "pgt_tests_gate_rules.svh"
  `include "pgt_tests_stream.svh"
  `include "pgt_tests_schedule.svh"
  `include "pgt_tests_ports.svh"
  `include "pgt_tests_preempt.svh"
  `include "pgt_tests_load.svh"
  `include "pgt_tests_far.svh"
  `include "pgt_tests_realign.svh"

  initial begin
    int seed;
    $timeformat(-9, 1, "", 0);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 2_000_000;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    run_test(test_name);
    test_done = 1;
    $finish;
  end

endmodule

// Scheduler outputs against the schedule model, in this bench only
bind pgt_switch pgt_gate_close_chk #(
    .UNTIL_WIDTH(PGT_UNTIL_WIDTH)
) u_gate_close_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ptp_time          (ptp_time),
    .ptp_step          (ptp_step),
    .cfg_gate_enable   (u_gate_sched.cfg_gate_enable),
    .gcl_commit        (u_gate_sched.gcl_commit),
    .gsc_commit_pending(u_gate_sched.gsc_commit_pending),
    .gsc_realigning    (u_gate_sched.gsc_realigning),
    .q_port_busy       (u_gate_sched.q_port_busy),
    .gsc_open          (u_gate_sched.gsc_open),
    .gsc_until_close   (u_gate_sched.gsc_until_close),
    .gsc_until_hold    (u_gate_sched.gsc_until_hold),
    .gsc_hold          (u_gate_sched.gsc_hold),
    .gsc_lpi           (u_gate_sched.gsc_lpi)
);
