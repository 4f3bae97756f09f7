// FRER clear and timeout scan

module pgt_frer_sweep (
    clk,
    rst_n,
    scan_tick,
    cfg_latent_period,
    frer_sweep_take,
    frer_cmd_capture,
    frer_cmd_handle,
    frer_cmd_hold,
    frer_sweep_valid,
    frer_sweep_clear,
    frer_sweep_handle,
    frer_sweep_latent,
    frer_sweep_busy
);

  `include "pgt_defs.vh"

  localparam integer PENDING_WIDTH = 4;
  localparam integer PERIOD_WIDTH = 16;

  input wire clk;
  input wire rst_n;
  input wire scan_tick;
  input wire [PERIOD_WIDTH-1:0] cfg_latent_period;
  input wire frer_sweep_take;
  input wire frer_cmd_capture;
  input wire [PGT_STREAM_WIDTH-1:0] frer_cmd_handle;
  output wire frer_cmd_hold;
  output wire frer_sweep_valid;
  output reg frer_sweep_clear;
  output reg [PGT_STREAM_WIDTH-1:0] frer_sweep_handle;
  output reg frer_sweep_latent;
  output wire frer_sweep_busy;

  reg  [   PENDING_WIDTH-1:0] frer_pending;
  reg                         frer_scanning;
  reg  [    PERIOD_WIDTH-1:0] frer_scans;
  wire                        frer_start;
  wire                        frer_last;
  wire                        frer_latent_due;
  wire                        frer_pending_full;
  wire                        frer_scan_end;
  reg  [     PENDING_WIDTH:0] frer_ahead;

  assign frer_sweep_valid = frer_sweep_clear || frer_scanning;
  assign frer_last = frer_sweep_take && (frer_sweep_handle == {PGT_STREAM_WIDTH{1'b1}});
  assign frer_start = !frer_sweep_clear && !frer_scanning &&
      (frer_pending != {PENDING_WIDTH{1'b0}});
  assign frer_pending_full = (frer_pending == {PENDING_WIDTH{1'b1}});
  assign frer_latent_due = (cfg_latent_period != {PERIOD_WIDTH{1'b0}}) &&
      (frer_scans + 1'b1 >= cfg_latent_period);

  // Hold ticks that arrive during a scan or the clear. Past fifteen waiting
  // ticks a new one is dropped. The register keeps FRER_TICK at twice a scan
  // or more, so a scan ends before the next tick unless commits and commands
  // take about half of its cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_pending <= {PENDING_WIDTH{1'b0}};
    end else if (scan_tick && !frer_start && !frer_pending_full) begin
      frer_pending <= frer_pending + 1'b1;
    end else if (!scan_tick && frer_start) begin
      frer_pending <= frer_pending - 1'b1;
    end
  end

  // Clear every handle after reset, then scan them once per tick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_sweep_clear <= 1'b1;
      frer_scanning <= 1'b0;
      frer_sweep_handle <= {PGT_STREAM_WIDTH{1'b0}};
      frer_sweep_latent <= 1'b0;
      frer_scans <= {PERIOD_WIDTH{1'b0}};
    end else begin
      if (frer_sweep_take) begin
        frer_sweep_handle <= frer_sweep_handle + 1'b1;
      end
      if (frer_last) begin
        frer_sweep_clear <= 1'b0;
        frer_scanning <= 1'b0;
      end

      // Mark every scan that completes a latent test period
      if (frer_start) begin
        frer_scanning <= 1'b1;
        frer_sweep_latent <= frer_latent_due;
        frer_scans <= frer_latent_due ? {PERIOD_WIDTH{1'b0}} : frer_scans + 1'b1;
      end
    end
  end

  // Count the scans that a new command must let pass its handle first, so
  // that a command sees every tick that arrived before it
  assign frer_scan_end = frer_last && !frer_sweep_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_ahead <= {(PENDING_WIDTH + 1) {1'b0}};
    end else if (frer_cmd_capture) begin
      frer_ahead <= {1'b0, frer_pending} + {{PENDING_WIDTH{1'b0}}, scan_tick} +
          {{PENDING_WIDTH{1'b0}}, frer_scanning && !frer_scan_end};
    end else if (frer_scan_end && (frer_ahead != {(PENDING_WIDTH + 1) {1'b0}})) begin
      frer_ahead <= frer_ahead - 1'b1;
    end
  end

  assign frer_cmd_hold = (frer_ahead > 1) || ((frer_ahead == 1) &&
      !(frer_scanning && (frer_sweep_handle > frer_cmd_handle)));

  assign frer_sweep_busy = frer_sweep_valid || (frer_pending != {PENDING_WIDTH{1'b0}});

endmodule
