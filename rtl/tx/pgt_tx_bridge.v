// Port transmit bridge

module pgt_tx_bridge (
    clk,
    rst_n,
    slice_clk,
    slice_en,
    tx_clk,
    tx_rst_n,
    txw_valid,
    txw_path,
    txw_first,
    txw_last,
    txw_data,
    txw_timed,
    txw_release,
    txw_credit,
    egr_start_taken,
    egr_start_path,
    ctx_busy,
    ctx_timed,
    txb_abort,
    cfg_port_enable,
    cfg_backbone,
    gsc_hold,
    gsc_lpi,
    preempt_active,
    ptp_time,
    ptp_step,
    port_clk_en,
    tx_e_valid,
    tx_e_data,
    tx_e_keep,
    tx_e_last,
    tx_e_error,
    tx_e_ready,
    tx_p_valid,
    tx_p_data,
    tx_p_keep,
    tx_p_last,
    tx_p_error,
    tx_p_ready,
    tx_hold,
    tx_lpi_req,
    tx_preempt_active,
    ets_valid,
    ets_ready,
    ets_data,
    evt_tx_underrun,
    tx_pending,
    clients_idle,
    evt_tx_frame
);

  // PORT only names the instance for the checker and in waveforms
  /* verilator lint_off UNUSEDPARAM */
  parameter integer PORT = 0;
  /* verilator lint_on UNUSEDPARAM */
  parameter integer DATA_WIDTH = 8;

  `include "pgt_defs.vh"

  localparam integer KEEP_WIDTH = DATA_WIDTH / 8;
  localparam integer XG = (DATA_WIDTH == PGT_XG_DATA_WIDTH) ? 1 : 0;

  // Preload before a frame is presented, unless the frame is shorter. The
  // longest wait for one word read of a frame in progress is 132 ns, in which
  // a 10G client uses 10.3 words and a 1G client 1.1 words.
  localparam integer START_WORDS = (XG != 0) ? 12 : 2;

  // Port clock period for the time follower
  localparam integer PERIOD_NS = (XG != 0) ? 6 : 8;
  localparam integer PERIOD_FRAC_NUM = (XG != 0) ? 2 : 0;
  localparam integer PERIOD_FRAC_DEN = (XG != 0) ? 5 : 1;

  // Word and descriptor FIFOs, sized for the port's rate
  localparam integer TXF_DEPTH_LOG2 = (XG != 0) ? PGT_TXF_DEPTH_LOG2_XG : PGT_TXF_DEPTH_LOG2_GE;
  localparam integer TXF_USED_WIDTH = TXF_DEPTH_LOG2 + 1;
  localparam integer TXD_DEPTH_LOG2 = (XG != 0) ? PGT_TXD_DEPTH_LOG2_XG : PGT_TXD_DEPTH_LOG2_GE;
  localparam integer TXD_USED_WIDTH = TXD_DEPTH_LOG2 + 1;
  localparam integer ETS_DEPTH_LOG2 = 2;
  localparam integer COUNT_WIDTH = PGT_TXF_CREDIT_WIDTH;

  // Start order counts. Each path holds at most a descriptor FIFO of frames
  // and one more in the core that are started and not yet presented, and the
  // counts wrap at a larger value.
  localparam integer ORDER_WIDTH = TXD_DEPTH_LOG2 + 1;
  localparam integer DESC_WIDTH = PGT_TXD_WIDTH + ORDER_WIDTH;
  localparam [ORDER_WIDTH-1:0] ORDER_ONE = {{(ORDER_WIDTH - 1) {1'b0}}, 1'b1};

  // Core cycles that a finished read keeps the port busy for low-power idle,
  // so that the level covers the frame until its descriptor has crossed
  localparam integer SENDING_WIDTH = 4;
  localparam [SENDING_WIDTH-1:0] SENDING_STRETCH = {SENDING_WIDTH{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire slice_clk;
  input wire slice_en;
  input wire tx_clk;
  input wire tx_rst_n;
  input wire txw_valid;
  input wire txw_path;
  input wire txw_first;
  input wire txw_last;
  input wire [PGT_WORD_WIDTH-1:0] txw_data;
  input wire txw_timed;
  input wire [PGT_RELEASE_FULL_WIDTH-1:0] txw_release;
  output wire [PGT_PATHS-1:0] txw_credit;
  input wire egr_start_taken;
  input wire egr_start_path;
  input wire [PGT_PATHS-1:0] ctx_busy;
  input wire [PGT_PATHS-1:0] ctx_timed;
  output wire txb_abort;
  input wire cfg_port_enable;
  input wire cfg_backbone;
  input wire gsc_hold;
  input wire gsc_lpi;
  output wire preempt_active;
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  input wire ptp_step;
  input wire port_clk_en;
  output wire tx_e_valid;
  output wire [DATA_WIDTH-1:0] tx_e_data;
  output wire [KEEP_WIDTH-1:0] tx_e_keep;
  output wire tx_e_last;
  output wire tx_e_error;
  input wire tx_e_ready;
  output wire tx_p_valid;
  output wire [DATA_WIDTH-1:0] tx_p_data;
  output wire [KEEP_WIDTH-1:0] tx_p_keep;
  output wire tx_p_last;
  output wire tx_p_error;
  input wire tx_p_ready;
  output wire tx_hold;
  output wire tx_lpi_req;
  input wire tx_preempt_active;
  output wire ets_valid;
  input wire ets_ready;
  output wire [PGT_ETS_WIDTH-1:0] ets_data;
  output wire evt_tx_underrun;
  output wire tx_pending;
  output wire clients_idle;
  output wire [PGT_PATHS-1:0] evt_tx_frame;

  // Resets
  reg                               txb_enable_q;
  wire                              txb_joint_rst_n;
  wire                              txb_port_rst_n;
  wire                              txb_core_rst_n;
  wire                              txb_count_rst_n;

  // Input word
  reg                               txb_valid_s1;
  reg                               txb_path_s1;
  reg                               txb_first_s1;
  reg                               txb_last_s1;
  reg  [                     127:0] txb_data_s1;
  reg                               txb_timed_s1;
  reg  [PGT_RELEASE_FULL_WIDTH-1:0] txb_release_s1;

  // Write ready and fill levels are only checked. Credits keep every word
  // write within the free space, and the frame count bounds the descriptors.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       1:0] txb_fifo_wr_ready;
  wire [                       1:0] txb_desc_wr_ready;
  wire [      2*TXF_USED_WIDTH-1:0] txb_fifo_wr_used;
  wire [      2*TXD_USED_WIDTH-1:0] txb_desc_wr_used;
  wire [      2*TXD_USED_WIDTH-1:0] txb_desc_rd_used;
  wire [                       2:0] txb_ets_wr_used;
  wire [                       2:0] txb_ets_rd_used;
  /* verilator lint_on UNUSEDSIGNAL */

  // Express and preemptable paths, index PGT_PATH_*
  wire [                       1:0] txb_fifo_wr_valid;
  wire [       2*PGT_TXF_WIDTH-1:0] txb_fifo_wr_data;
  wire [                       1:0] txb_fifo_rd_valid;
  wire [                       1:0] txb_fifo_rd_ready;
  wire [       2*PGT_TXF_WIDTH-1:0] txb_fifo_rd_data;
  wire [      2*TXF_USED_WIDTH-1:0] txb_fifo_rd_used;
  wire [                       1:0] txb_desc_wr_valid;
  wire [       2*PGT_TXD_WIDTH-1:0] txb_desc_wr_data;
  wire [                       1:0] txb_desc_rd_valid;
  wire [                       1:0] txb_desc_rd_ready;
  wire [       2*PGT_TXD_WIDTH-1:0] txb_desc_rd_data;
  wire [         2*ORDER_WIDTH-1:0] txb_desc_rd_order;
  wire [                       1:0] txb_order_wait;
  wire [         2*COUNT_WIDTH-1:0] txb_read_count_gray;
  wire [                       1:0] txb_client_valid;
  wire [          2*DATA_WIDTH-1:0] txb_client_data;
  wire [          2*KEEP_WIDTH-1:0] txb_client_keep;
  wire [                       1:0] txb_client_last;
  wire [                       1:0] txb_client_error;
  wire [                       1:0] txb_client_ready;
  wire [                       1:0] txb_stamp_valid;
  wire [                       5:0] txb_stamp_class;
  wire [                      63:0] txb_stamp_ns;
  wire [                       1:0] txb_underrun;
  wire [                       1:0] txb_idle;

  // Egress timestamp records
  wire [        PGT_TIME_WIDTH-1:0] txb_port_time;
  wire                              txb_port_time_valid;
  wire                              txb_port_time_step;
  wire [                       1:0] txb_records_valid;
  wire [       2*PGT_ETS_WIDTH-1:0] txb_records;
  wire                              txb_record_path;
  wire [                       1:0] txb_record_load;
  reg                               txb_preempt_older;
  wire                              txb_ets_wr_valid;
  wire                              txb_ets_wr_ready;
  wire [         PGT_ETS_WIDTH-1:0] txb_ets_wr_data;

  // Start order. An express frame carries the number of preemptable starts
  // taken before it, and a preemptable frame the number of express starts
  // taken since the preemptable start before it.
  reg  [           ORDER_WIDTH-1:0] txb_preempt_starts;
  reg  [           ORDER_WIDTH-1:0] txb_express_since;
  reg  [         2*ORDER_WIDTH-1:0] txb_start_order;
  reg                               txb_express_seen;
  reg  [           ORDER_WIDTH-1:0] txb_express_order;
  reg  [           ORDER_WIDTH-1:0] txb_express_run;
  reg  [           ORDER_WIDTH-1:0] txb_preempt_index;
  wire [           ORDER_WIDTH-1:0] txb_presented_order;
  wire [           ORDER_WIDTH-1:0] txb_head_order;
  wire                              txb_express_behind;
  wire                              txb_seen_kept;

  // Levels
  wire                              txb_hold_sync;
  wire                              txb_lpi_sync;
  wire                              txb_sending;
  reg  [         SENDING_WIDTH-1:0] txb_sending_count;
  reg                               txb_sending_level;
  wire                              txb_sending_sync;
  reg                               txb_lpi_req;
  wire                              txb_underrun_busy;
  reg  [                       1:0] txb_underrun_count;
  wire                              txb_underrun_send;
  wire [                       1:0] txb_frame_done;
  wire [                       1:0] txb_frame_queued;
  reg                               txb_counting_port;
  wire                              txb_counting_core;
  reg                               txb_idle_port;

  // Join the resets. A reset of either domain, or a disabled port, resets the
  // FIFOs and the port-side datapath on both sides, and the core side is
  // released last so that txb_abort covers the whole sequence.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_enable_q <= 1'b0;
    end else begin
      txb_enable_q <= cfg_port_enable;
    end
  end

  assign txb_joint_rst_n = rst_n & tx_rst_n & txb_enable_q;

  pgt_reset_sync u_port_reset_sync (
      .clk      (tx_clk),
      .rst_n_in (txb_joint_rst_n),
      .rst_n_out(txb_port_rst_n)
  );

  pgt_reset_sync u_core_reset_sync (
      .clk      (clk),
      .rst_n_in (txb_port_rst_n),
      .rst_n_out(txb_core_rst_n)
  );

  assign txb_abort = ~txb_core_rst_n;

  // Reset the event counts by the core reset alone, so that a count already
  // on its way survives a port reset or a disable that follows at once
  pgt_reset_sync u_count_reset_sync (
      .clk      (tx_clk),
      .rst_n_in (rst_n),
      .rst_n_out(txb_count_rst_n)
  );

  // Register the read bus
  always @(posedge slice_clk or negedge txb_core_rst_n) begin
    if (!txb_core_rst_n) begin
      txb_valid_s1 <= 1'b0;
      txb_path_s1 <= 1'b0;
      txb_first_s1 <= 1'b0;
      txb_last_s1 <= 1'b0;
      txb_data_s1 <= 128'd0;
      txb_timed_s1 <= 1'b0;
      txb_release_s1 <= {PGT_RELEASE_FULL_WIDTH{1'b0}};
    end else begin
      txb_valid_s1 <= txw_valid;
      if (txw_valid) begin
        txb_path_s1  <= txw_path;
        txb_first_s1 <= txw_first;
        txb_last_s1  <= txw_last;
        txb_data_s1  <= txw_data;
        txb_timed_s1 <= txw_timed;
      end
      if (txw_valid && txw_first) begin
        txb_release_s1 <= txw_release;
      end
    end
  end

  assign txb_client_ready = {tx_p_ready, tx_e_ready};

  genvar path;
  generate
    for (path = 0; path < 2; path = path + 1) begin : g_path

      // Edit the frame in the core domain
      pgt_tx_core u_core (
          .clk            (slice_clk),
          .rst_n          (txb_core_rst_n),
          .word_valid     (txb_valid_s1 & (txb_path_s1 == path)),
          .word_first     (txb_first_s1),
          .word_last      (txb_last_s1),
          .word_data      (txb_data_s1),
          .word_timed     (txb_timed_s1),
          .word_release   (txb_release_s1),
          .cfg_backbone   (cfg_backbone),
          .fifo_wr_valid  (txb_fifo_wr_valid[path]),
          .fifo_wr_data   (txb_fifo_wr_data[path*PGT_TXF_WIDTH+:PGT_TXF_WIDTH]),
          .desc_wr_valid  (txb_desc_wr_valid[path]),
          .desc_wr_data   (txb_desc_wr_data[path*PGT_TXD_WIDTH+:PGT_TXD_WIDTH]),
          .read_count_gray(txb_read_count_gray[path*COUNT_WIDTH+:COUNT_WIDTH]),
          .credit         (txw_credit[path])
      );

      // Cross the words. The FIFOs run on the free-running clock, and take a
      // write only in a cycle that clocks the frame editor.
      pgt_async_fifo #(
          .WIDTH     (PGT_TXF_WIDTH),
          .DEPTH_LOG2(TXF_DEPTH_LOG2)
      ) u_word_fifo (
          .wr_clk  (clk),
          .wr_rst_n(txb_core_rst_n),
          .wr_valid(txb_fifo_wr_valid[path] & slice_en),
          .wr_ready(txb_fifo_wr_ready[path]),
          .wr_data (txb_fifo_wr_data[path*PGT_TXF_WIDTH+:PGT_TXF_WIDTH]),
          .wr_used (txb_fifo_wr_used[path*TXF_USED_WIDTH+:TXF_USED_WIDTH]),
          .rd_clk  (tx_clk),
          .rd_rst_n(txb_port_rst_n),
          .rd_valid(txb_fifo_rd_valid[path]),
          .rd_ready(txb_fifo_rd_ready[path]),
          .rd_data (txb_fifo_rd_data[path*PGT_TXF_WIDTH+:PGT_TXF_WIDTH]),
          .rd_used (txb_fifo_rd_used[path*TXF_USED_WIDTH+:TXF_USED_WIDTH])
      );

      // Cross the descriptors with the start order of their frames
      pgt_async_fifo #(
          .WIDTH     (DESC_WIDTH),
          .DEPTH_LOG2(TXD_DEPTH_LOG2)
      ) u_desc_fifo (
          .wr_clk  (clk),
          .wr_rst_n(txb_core_rst_n),
          .wr_valid(txb_desc_wr_valid[path] & slice_en),
          .wr_ready(txb_desc_wr_ready[path]),
          .wr_data ({
            txb_start_order[path*ORDER_WIDTH+:ORDER_WIDTH],
            txb_desc_wr_data[path*PGT_TXD_WIDTH+:PGT_TXD_WIDTH]
          }),
          .wr_used (txb_desc_wr_used[path*TXD_USED_WIDTH+:TXD_USED_WIDTH]),
          .rd_clk  (tx_clk),
          .rd_rst_n(txb_port_rst_n),
          .rd_valid(txb_desc_rd_valid[path]),
          .rd_ready(txb_desc_rd_ready[path]),
          .rd_data ({
            txb_desc_rd_order[path*ORDER_WIDTH+:ORDER_WIDTH],
            txb_desc_rd_data[path*PGT_TXD_WIDTH+:PGT_TXD_WIDTH]
          }),
          .rd_used (txb_desc_rd_used[path*TXD_USED_WIDTH+:TXD_USED_WIDTH])
      );

      // Present the frame to the client
      pgt_tx_port #(
          .DATA_WIDTH     (DATA_WIDTH),
          .START_WORDS    (START_WORDS),
          .FIFO_USED_WIDTH(TXF_USED_WIDTH)
      ) u_port (
          .clk(tx_clk),
          .rst_n(txb_port_rst_n),
          .out_rst_n(tx_rst_n),
          .fifo_rd_valid(txb_fifo_rd_valid[path]),
          .fifo_rd_ready(txb_fifo_rd_ready[path]),
          .fifo_rd_data(txb_fifo_rd_data[path*PGT_TXF_WIDTH+:PGT_TXF_WIDTH]),
          .fifo_rd_used(txb_fifo_rd_used[path*TXF_USED_WIDTH+:TXF_USED_WIDTH]),
          .desc_rd_valid(txb_desc_rd_valid[path]),
          .desc_rd_ready(txb_desc_rd_ready[path]),
          .desc_rd_data(txb_desc_rd_data[path*PGT_TXD_WIDTH+:PGT_TXD_WIDTH]),
          .order_wait(txb_order_wait[path]),
          .read_count_gray(txb_read_count_gray[path*COUNT_WIDTH+:COUNT_WIDTH]),
          .port_time({
            txb_port_time[PGT_NS_WIDTH+:PGT_SEC_WIDTH], txb_port_time[PGT_RELEASE_NS_WIDTH-1:0]
          }),
          .port_time_valid(txb_port_time_valid),
          .port_time_step(txb_port_time_step),
          .client_valid(txb_client_valid[path]),
          .client_data(txb_client_data[path*DATA_WIDTH+:DATA_WIDTH]),
          .client_keep(txb_client_keep[path*KEEP_WIDTH+:KEEP_WIDTH]),
          .client_last(txb_client_last[path]),
          .client_error(txb_client_error[path]),
          .client_ready(txb_client_ready[path]),
          .stamp_valid(txb_stamp_valid[path]),
          .stamp_class(txb_stamp_class[path*3+:3]),
          .stamp_ns(txb_stamp_ns[path*32+:32]),
          .underrun(txb_underrun[path]),
          .idle(txb_idle[path])
      );

      // Hold the egress record until the record FIFO takes it. A stamp that
      // finds the previous record of its path still waiting is dropped.
      reg                     txb_record_valid;
      reg [PGT_ETS_WIDTH-1:0] txb_record;

      always @(posedge tx_clk or negedge txb_port_rst_n) begin
        if (!txb_port_rst_n) begin
          txb_record_valid <= 1'b0;
          txb_record       <= {PGT_ETS_WIDTH{1'b0}};
        end else if (txb_stamp_valid[path] && !txb_record_valid) begin
          txb_record_valid <= 1'b1;
          txb_record[PGT_ETS_TS_LSB+:PGT_TIME_WIDTH] <= txb_port_time;
          txb_record[PGT_ETS_INGRESS_NS_LSB+:PGT_NS_WIDTH] <= txb_stamp_ns[path*32+:32];
          txb_record[PGT_ETS_CLASS_LSB+:PGT_CLASS_WIDTH] <= txb_stamp_class[path*3+:3];
          txb_record[PGT_ETS_PATH] <= (path == PGT_PATH_PREEMPT);
        end else if (txb_ets_wr_ready && (txb_record_path == (path == PGT_PATH_PREEMPT))) begin
          txb_record_valid <= 1'b0;
        end
      end

      assign txb_record_load[path] = txb_stamp_valid[path] && !txb_record_valid;
      assign txb_records_valid[path] = txb_record_valid;
      assign txb_records[path*PGT_ETS_WIDTH+:PGT_ETS_WIDTH] = txb_record;
    end
  endgenerate

  // Count the starts in the core. The count of a frame waits in its path's
  // register until the header writes its descriptor, which comes before the
  // next start of that path because the buffer reads one frame per path.
  always @(posedge slice_clk or negedge txb_core_rst_n) begin
    if (!txb_core_rst_n) begin
      txb_preempt_starts <= {ORDER_WIDTH{1'b0}};
      txb_express_since  <= {ORDER_WIDTH{1'b0}};
      txb_start_order    <= {(2 * ORDER_WIDTH) {1'b0}};
    end else if (egr_start_taken && (egr_start_path == PGT_PATH_EXPRESS[0])) begin
      txb_start_order[PGT_PATH_EXPRESS*ORDER_WIDTH+:ORDER_WIDTH] <= txb_preempt_starts;
      txb_express_since <= txb_express_since + ORDER_ONE;
    end else if (egr_start_taken) begin
      txb_start_order[PGT_PATH_PREEMPT*ORDER_WIDTH+:ORDER_WIDTH] <= txb_express_since;
      txb_express_since  <= {ORDER_WIDTH{1'b0}};
      txb_preempt_starts <= txb_preempt_starts + ORDER_ONE;
    end
  end

  // Follow the express frames presented at the port. They come in start
  // order, so every express frame started before the preemptable frame at
  // the head has been presented once an express frame counted after that
  // frame's start has been, or once all those counted since the preemptable
  // start before it have been. The last express order seen is dropped when
  // the head moves past it, which keeps the compare within the count range.
  assign txb_presented_order = txb_desc_rd_order[PGT_PATH_EXPRESS*ORDER_WIDTH+:ORDER_WIDTH];
  assign txb_head_order = txb_desc_rd_order[PGT_PATH_PREEMPT*ORDER_WIDTH+:ORDER_WIDTH];
  assign txb_seen_kept = txb_express_seen & ~(txb_desc_rd_ready[PGT_PATH_PREEMPT] &
      (txb_express_order == txb_preempt_index));

  always @(posedge tx_clk or negedge txb_port_rst_n) begin
    if (!txb_port_rst_n) begin
      txb_express_seen  <= 1'b0;
      txb_express_order <= {ORDER_WIDTH{1'b0}};
      txb_express_run   <= {ORDER_WIDTH{1'b0}};
      txb_preempt_index <= {ORDER_WIDTH{1'b0}};
    end else begin
      if (txb_desc_rd_ready[PGT_PATH_EXPRESS]) begin
        txb_express_seen <= 1'b1;
        if (txb_seen_kept && (txb_presented_order == txb_express_order)) begin
          txb_express_run <= txb_express_run + ORDER_ONE;
        end else begin
          txb_express_order <= txb_presented_order;
          txb_express_run   <= ORDER_ONE;
        end
      end else begin
        txb_express_seen <= txb_seen_kept;
      end
      if (txb_desc_rd_ready[PGT_PATH_PREEMPT]) begin
        txb_preempt_index <= txb_preempt_index + ORDER_ONE;
      end
    end
  end

  // Hold the preemptable head until the express frames started before it
  // have presented their first beats, from the port cycle after the last
  assign txb_express_behind = txb_express_seen ?
      ((txb_express_order == txb_preempt_index) && (txb_express_run != txb_head_order)) :
      (txb_head_order != {ORDER_WIDTH{1'b0}});
  assign txb_order_wait[PGT_PATH_EXPRESS] = 1'b0;
  assign txb_order_wait[PGT_PATH_PREEMPT] = txb_express_behind;

  assign tx_e_valid = txb_client_valid[PGT_PATH_EXPRESS];
  assign tx_e_data  = txb_client_data[PGT_PATH_EXPRESS*DATA_WIDTH+:DATA_WIDTH];
  assign tx_e_keep  = txb_client_keep[PGT_PATH_EXPRESS*KEEP_WIDTH+:KEEP_WIDTH];
  assign tx_e_last  = txb_client_last[PGT_PATH_EXPRESS];
  assign tx_e_error = txb_client_error[PGT_PATH_EXPRESS];
  assign tx_p_valid = txb_client_valid[PGT_PATH_PREEMPT];
  assign tx_p_data  = txb_client_data[PGT_PATH_PREEMPT*DATA_WIDTH+:DATA_WIDTH];
  assign tx_p_keep  = txb_client_keep[PGT_PATH_PREEMPT*KEEP_WIDTH+:KEEP_WIDTH];
  assign tx_p_last  = txb_client_last[PGT_PATH_PREEMPT];
  assign tx_p_error = txb_client_error[PGT_PATH_PREEMPT];

  // Follow the time in the port domain
  pgt_time_follower #(
      .PERIOD_NS      (PERIOD_NS),
      .PERIOD_FRAC_NUM(PERIOD_FRAC_NUM),
      .PERIOD_FRAC_DEN(PERIOD_FRAC_DEN)
  ) u_time_follower (
      .clk            (clk),
      .rst_n          (rst_n),
      .ptp_time       (ptp_time),
      .ptp_step       (ptp_step),
      .port_clk_en    (port_clk_en),
      .port_clk       (tx_clk),
      .port_rst_n     (tx_rst_n),
      .port_time      (txb_port_time),
      .port_time_valid(txb_port_time_valid),
      .port_time_step (txb_port_time_step)
  );

  // Order the two waiting records
  always @(posedge tx_clk or negedge txb_port_rst_n) begin
    if (!txb_port_rst_n) begin
      txb_preempt_older <= 1'b0;
    end else if (|txb_record_load) begin
      txb_preempt_older <= txb_record_load[PGT_PATH_EXPRESS] && txb_records_valid[PGT_PATH_PREEMPT];
    end
  end

  // Write the older record first, and express first when both loaded together.
  // The offered record must stay offered until the FIFO takes it.
  assign txb_record_path = ~txb_records_valid[PGT_PATH_EXPRESS] ||
      (txb_records_valid[PGT_PATH_PREEMPT] && txb_preempt_older);
  assign txb_ets_wr_valid = |txb_records_valid;
  assign txb_ets_wr_data  = txb_records[txb_record_path*PGT_ETS_WIDTH+:PGT_ETS_WIDTH];

  pgt_async_fifo #(
      .WIDTH     (PGT_ETS_WIDTH),
      .DEPTH_LOG2(ETS_DEPTH_LOG2)
  ) u_ets_fifo (
      .wr_clk  (tx_clk),
      .wr_rst_n(txb_port_rst_n),
      .wr_valid(txb_ets_wr_valid),
      .wr_ready(txb_ets_wr_ready),
      .wr_data (txb_ets_wr_data),
      .wr_used (txb_ets_wr_used),
      .rd_clk  (clk),
      .rd_rst_n(txb_core_rst_n),
      .rd_valid(ets_valid),
      .rd_ready(ets_ready),
      .rd_data (ets_data),
      .rd_used (txb_ets_rd_used)
  );

  // Flag frames started in the core that go out without waiting for a
  // release, until their descriptors are surely at the port side
  assign txb_sending = |(ctx_busy & ~ctx_timed);

  always @(posedge clk or negedge txb_core_rst_n) begin
    if (!txb_core_rst_n) begin
      txb_sending_count <= {SENDING_WIDTH{1'b0}};
      txb_sending_level <= 1'b0;
    end else begin
      if (txb_sending) begin
        txb_sending_count <= SENDING_STRETCH;
      end else if (txb_sending_count != {SENDING_WIDTH{1'b0}}) begin
        txb_sending_count <= txb_sending_count - 1'b1;
      end
      txb_sending_level <= txb_sending | (txb_sending_count != {SENDING_WIDTH{1'b0}});
    end
  end

  // Pass hold, the low-power request and the sending flag to the port as
  // levels, low while the core is in reset or the port is disabled
  pgt_sync_bit #(
      .WIDTH(3)
  ) u_level_sync (
      .clk  (tx_clk),
      .rst_n(txb_port_rst_n),
      .d    ({txb_sending_level, gsc_lpi, gsc_hold}),
      .q    ({txb_sending_sync, txb_lpi_sync, txb_hold_sync})
  );

  // Withhold the low-power request while a frame of either path is in flight
  always @(posedge tx_clk or negedge txb_port_rst_n) begin
    if (!txb_port_rst_n) begin
      txb_lpi_req <= 1'b0;
    end else begin
      txb_lpi_req <= txb_lpi_sync & ~txb_sending_sync & (&txb_idle);
    end
  end

  // Drop the request in the cycle a frame appears, because a beat is presented
  // straight from the FIFO
  assign tx_hold    = txb_hold_sync;
  assign tx_lpi_req = txb_lpi_req & (&txb_idle);

  // Tell the core when both clients are idle. A frame cut by a disable stays
  // open at the client until the MAC takes its error beat, and the port
  // clocks must run until then.
  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      txb_idle_port <= 1'b1;
    end else begin
      txb_idle_port <= &txb_idle;
    end
  end

  pgt_sync_bit #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_idle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (txb_idle_port),
      .q    (clients_idle)
  );

  // Return the preemption status to the core
  pgt_sync_bit #(
      .WIDTH(1)
  ) u_preempt_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tx_preempt_active),
      .q    (preempt_active)
  );

  // Count underruns until the pulse synchronizer can carry them
  always @(posedge tx_clk or negedge txb_count_rst_n) begin
    if (!txb_count_rst_n) begin
      txb_underrun_count <= 2'd0;
    end else begin
      txb_underrun_count <= txb_underrun_count + {1'b0, txb_underrun[0]} + {1'b0, txb_underrun[1]} -
          {1'b0, txb_underrun_send};
    end
  end

  assign txb_underrun_send = (txb_underrun_count != 2'd0) & ~txb_underrun_busy;

  // Count each frame whose last beat transferred without the error flag. A
  // frame cut after its last word was read is therefore not counted.
  assign txb_frame_done = txb_client_valid & txb_client_ready & txb_client_last & ~txb_client_error;

  generate
    for (path = 0; path < 2; path = path + 1) begin : g_frame_count
      reg  [1:0] txb_frame_count;
      wire       txb_frame_busy;
      wire       txb_frame_send;

      always @(posedge tx_clk or negedge txb_count_rst_n) begin
        if (!txb_count_rst_n) begin
          txb_frame_count <= 2'd0;
        end else begin
          txb_frame_count <= txb_frame_count + {1'b0, txb_frame_done[path]} -
              {1'b0, txb_frame_send};
        end
      end

      assign txb_frame_send = (txb_frame_count != 2'd0) & ~txb_frame_busy;
      assign txb_frame_queued[path] = (txb_frame_count != 2'd0) | txb_frame_busy;

      pgt_sync_pulse u_frame_sync (
          .src_clk  (tx_clk),
          .src_rst_n(txb_count_rst_n),
          .src_pulse(txb_frame_send),
          .src_busy (txb_frame_busy),
          .dst_clk  (clk),
          .dst_rst_n(rst_n),
          .dst_pulse(evt_tx_frame[path])
      );
    end
  endgenerate

  pgt_sync_pulse u_underrun_sync (
      .src_clk  (tx_clk),
      .src_rst_n(txb_count_rst_n),
      .src_pulse(txb_underrun_send),
      .src_busy (txb_underrun_busy),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(evt_tx_underrun)
  );

  // Flag frame counts on their way to the core, from the edge that takes
  // a frame's last beat until the pulse synchronizer has delivered its count.
  // The level then leads the count pulse by a port cycle, so the slices that
  // count it are clocked however long the client stalled that beat.
  always @(posedge tx_clk or negedge txb_count_rst_n) begin
    if (!txb_count_rst_n) begin
      txb_counting_port <= 1'b0;
    end else begin
      txb_counting_port <= (|txb_frame_done) | (|txb_frame_queued);
    end
  end

  pgt_sync_bit #(
      .WIDTH(1)
  ) u_counting_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (txb_counting_port),
      .q    (txb_counting_core)
  );

  // Report words not yet sent, whose slots still owe credits to the core,
  // and frame counts still in the crossing
  assign tx_pending = (|txb_fifo_wr_used) | (|txb_desc_wr_used) | txb_counting_core;

endmodule
