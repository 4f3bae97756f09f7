// Port-domain time follower

module pgt_time_follower (
    clk,
    rst_n,
    ptp_time,
    ptp_step,
    port_clk_en,
    port_clk,
    port_rst_n,
    port_time,
    port_time_valid,
    port_time_step
);

  parameter integer PERIOD_NS = 8;
  parameter integer PERIOD_FRAC_NUM = 0;
  parameter integer PERIOD_FRAC_DEN = 1;

  `include "pgt_defs.vh"

  localparam integer POST_INTERVAL_WIDTH = 8;

  // Raise post_due at this timer value, so that the post is accepted 256
  // cycles after the previous one, in the cycle after post_due rises
  localparam [POST_INTERVAL_WIDTH-1:0] POST_LAST = 8'd254;

  // Start the timer so that post_due first rises 32 cycles after a reset and
  // the first snapshot waits until the port side of the synchronizer has left
  // reset too. A snapshot caught by a port side still in reset would load
  // late and read early.
  localparam [POST_INTERVAL_WIDTH-1:0] POST_START = 8'd223;

  localparam [PGT_NS_WIDTH-1:0] NS_PER_SECOND = 32'd1_000_000_000;
  localparam integer FRAC_WIDTH = 8;

  // Add the crossing delay on load. A snapshot is one core cycle old when it is
  // sampled and is loaded 3.5 port cycles later on average (phase, two
  // synchronizer stages, capture flop). port_time is meant to read the time of
  // the edge that ends the current port cycle, which adds one more period.
  localparam integer CORE_PERIOD_NS = 2;
  localparam integer COMP_NS = (9 * (PERIOD_NS * PERIOD_FRAC_DEN + PERIOD_FRAC_NUM)) /
      (2 * PERIOD_FRAC_DEN) + CORE_PERIOD_NS;

  localparam [PGT_NS_WIDTH-1:0] STEP_SHORT = PERIOD_NS;
  localparam [PGT_NS_WIDTH-1:0] STEP_LONG = PERIOD_NS + 1;
  localparam [PGT_NS_WIDTH-1:0] STEP_SHORT_WRAP = STEP_SHORT - NS_PER_SECOND;
  localparam [PGT_NS_WIDTH-1:0] STEP_LONG_WRAP = STEP_LONG - NS_PER_SECOND;
  localparam [PGT_NS_WIDTH-1:0] COMP = COMP_NS;
  localparam [PGT_NS_WIDTH-1:0] COMP_WRAP = COMP - NS_PER_SECOND;
  localparam [FRAC_WIDTH-1:0] FRAC_NUM = PERIOD_FRAC_NUM[FRAC_WIDTH-1:0];
  localparam [FRAC_WIDTH-1:0] FRAC_DEN = PERIOD_FRAC_DEN[FRAC_WIDTH-1:0];

  input wire clk;
  input wire rst_n;
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  input wire ptp_step;
  input wire port_clk_en;
  input wire port_clk;
  input wire port_rst_n;
  output wire [PGT_TIME_WIDTH-1:0] port_time;
  output wire port_time_valid;
  output wire port_time_step;

  wire                           post_rst_n;
  reg  [POST_INTERVAL_WIDTH-1:0] post_timer;
  reg                            post_due;
  wire                           post_ready;
  wire                           post_accept;
  reg                            snapshot_stale;
  reg                            step_pending;
  wire                           post_step;
  wire                           timer_due;
  wire                           stale_repost;
  wire                           follow_rst_n;

  wire                           snap_valid;
  wire                           snap_step;
  wire [     PGT_TIME_WIDTH-1:0] snap_time;

  reg  [      PGT_SEC_WIDTH-1:0] follow_sec;
  reg  [       PGT_NS_WIDTH-1:0] follow_ns;
  reg                            follow_valid;
  reg  [         FRAC_WIDTH-1:0] frac_acc;
  wire [           FRAC_WIDTH:0] frac_sum;
  wire                           frac_carry;
  wire [         FRAC_WIDTH-1:0] frac_next;
  wire [       PGT_NS_WIDTH-1:0] step_ns;
  wire [       PGT_NS_WIDTH-1:0] step_wrap;
  wire [         PGT_NS_WIDTH:0] run_wrap_sum;
  wire [       PGT_NS_WIDTH-1:0] run_sum;
  wire [         PGT_NS_WIDTH:0] load_wrap_sum;
  wire [       PGT_NS_WIDTH-1:0] load_sum;
  wire [      PGT_SEC_WIDTH-1:0] snap_sec;
  wire [       PGT_NS_WIDTH-1:0] snap_ns;

  // Post a snapshot on the timer, right after a step and after either reset
  pgt_reset_sync u_post_reset (
      .clk      (clk),
      .rst_n_in (rst_n & port_rst_n),
      .rst_n_out(post_rst_n)
  );

  // Count from the last post, so that a post held back by a stopped port
  // clock moves the next one with it
  always @(posedge clk or negedge post_rst_n) begin
    if (!post_rst_n) begin
      post_timer     <= POST_START;
      post_due       <= 1'b0;
      snapshot_stale <= 1'b0;
      step_pending   <= 1'b0;
    end else begin
      if (post_accept) begin
        post_timer <= {POST_INTERVAL_WIDTH{1'b0}};
      end else begin
        post_timer <= post_timer + 1'b1;
      end

      if (ptp_step || timer_due || stale_repost) begin
        post_due <= 1'b1;
      end else if (post_accept) begin
        post_due <= 1'b0;
      end

      // The port clocks may stop while port_clk_en is low, so every snapshot
      // posted before the rise is stale. The first one accepted after it
      // clears the mark.
      if (!port_clk_en) begin
        snapshot_stale <= 1'b1;
      end else if (post_accept) begin
        snapshot_stale <= 1'b0;
      end

      if (post_accept) begin
        step_pending <= 1'b0;
      end else if (ptp_step) begin
        step_pending <= 1'b1;
      end
    end
  end

  assign post_accept = post_due & post_ready;

  // Raise a post only while none is pending. A timer value reached again
  // while a held post waits must not raise a second post in its accept cycle.
  assign timer_due = (post_timer == POST_LAST) & ~post_due;

  // Replace a stale snapshot once the clocks may run and it is acknowledged
  assign stale_repost = snapshot_stale & port_clk_en & post_ready & ~post_due;

  // Flag the first snapshot taken at or after a step
  assign post_step = ptp_step | step_pending;

  // Mark the follower invalid while a stale snapshot is on its way
  //
  // The mark reaches the port side as an asynchronous reset, because the port
  // clock may be stopped. A stale snapshot loads under it, and the mark
  // clears when the next post is accepted, which releases the reset at least
  // two port edges before that snapshot can load.
  pgt_reset_sync u_follow_reset (
      .clk      (port_clk),
      .rst_n_in (port_rst_n & ~snapshot_stale),
      .rst_n_out(follow_rst_n)
  );

  pgt_sync_data #(
      .WIDTH(PGT_TIME_WIDTH + 1)
  ) u_snapshot_sync (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(post_due),
      .src_ready(post_ready),
      .src_data ({post_step, ptp_time}),
      .dst_clk  (port_clk),
      .dst_rst_n(port_rst_n),
      .dst_valid(snap_valid),
      .dst_data ({snap_step, snap_time})
  );

  // Spread the fractional period over the cycles
  assign frac_sum = {1'b0, frac_acc} + {1'b0, FRAC_NUM};
  assign frac_carry = (frac_sum >= {1'b0, FRAC_DEN});
  assign frac_next = frac_carry ? (frac_sum[FRAC_WIDTH-1:0] - FRAC_DEN) : frac_sum[FRAC_WIDTH-1:0];
  assign step_ns = frac_carry ? STEP_LONG : STEP_SHORT;
  assign step_wrap = frac_carry ? STEP_LONG_WRAP : STEP_SHORT_WRAP;

  // Add the period and wrap at one second
  assign run_sum = follow_ns + step_ns;
  assign run_wrap_sum = {1'b0, follow_ns} + {1'b0, step_wrap};

  // Add the crossing delay to a new snapshot
  assign snap_sec = snap_time[PGT_TIME_WIDTH-1:PGT_NS_WIDTH];
  assign snap_ns = snap_time[PGT_NS_WIDTH-1:0];
  assign load_sum = snap_ns + COMP;
  assign load_wrap_sum = {1'b0, snap_ns} + {1'b0, COMP_WRAP};

  always @(posedge port_clk or negedge follow_rst_n) begin
    if (!follow_rst_n) begin
      follow_valid <= 1'b0;
    end else if (snap_valid) begin
      follow_valid <= 1'b1;
    end
  end

  // Keep counting through a port reset
  //
  // The time registers carry no reset. Stamps read zero until the first
  // snapshot after a port reset has loaded them.
  always @(posedge port_clk) begin
    if (snap_valid) begin
      frac_acc <= {FRAC_WIDTH{1'b0}};
      if (load_wrap_sum[PGT_NS_WIDTH]) begin
        follow_sec <= snap_sec + 1'b1;
        follow_ns  <= load_wrap_sum[PGT_NS_WIDTH-1:0];
      end else begin
        follow_sec <= snap_sec;
        follow_ns  <= load_sum;
      end
    end else begin
      frac_acc <= frac_next;
      if (run_wrap_sum[PGT_NS_WIDTH]) begin
        follow_sec <= follow_sec + 1'b1;
        follow_ns  <= run_wrap_sum[PGT_NS_WIDTH-1:0];
      end else begin
        follow_ns <= run_sum;
      end
    end
  end

  assign port_time       = follow_valid ? {follow_sec, follow_ns} : {PGT_TIME_WIDTH{1'b0}};
  assign port_time_valid = follow_valid;

  // Warn the release logic one cycle ahead of a stepped time
  assign port_time_step  = snap_valid & snap_step;

endmodule
