// Receive bridge

module pgt_rx_bridge (
    clk,
    rst_n,
    slice_clk,
    slice_en,
    rx_clk,
    rx_rst_n,
    rx_valid,
    rx_data,
    rx_keep,
    rx_last,
    rx_error,
    ptp_time,
    ptp_step,
    port_clk_en,
    cfg_port_enable,
    cfg_pvid,
    cfg_pcp,
    cfg_learn_enable,
    lkp_req_valid,
    lkp_req_ready,
    lkp_req_learn,
    lkp_req_mac,
    lkp_req_vid,
    lkp_rsp_valid,
    lkp_rsp_mask,
    lkp_rsp_stream_hit,
    lkp_rsp_handle,
    alc_req,
    alc_first,
    alc_prev,
    alc_ack,
    alc_ok,
    alc_cell,
    bwr_valid,
    bwr_ready,
    bwr_addr,
    bwr_data,
    cmt_valid,
    cmt_ready,
    cmt_data,
    evt_port,
    evt_rx_length,
    rx_reset_active,
    rx_word_valid
);

  parameter integer PORT = 0;
  parameter integer DATA_WIDTH = 8;

  `include "pgt_defs.vh"

  localparam integer KEEP_WIDTH = DATA_WIDTH / 8;
  localparam XG = DATA_WIDTH > PGT_GE_DATA_WIDTH;

  // Size the FIFO and the commit queue for the port's rate. A 1G port
  // delivers a word every 128 ns, ten times more slowly than a 10G port, so
  // four entries cover the same core stall as 32 do at 10G.
  localparam integer FIFO_DEPTH_LOG2 = XG ? 5 : 2;
  localparam integer PEND_INDEX_WIDTH = XG ? 2 : 1;
  localparam integer QUEUE_ENTRIES = XG ? 2 : 1;

  localparam integer PERIOD_NS = XG ? 6 : 8;
  localparam integer PERIOD_FRAC_NUM = XG ? 2 : 0;
  localparam integer PERIOD_FRAC_DEN = XG ? 5 : 1;

  // FIFO entry layout
  localparam integer ENTRY_DATA_LSB = 0;
  localparam integer ENTRY_COUNT_LSB = PGT_WORD_WIDTH;
  localparam integer ENTRY_TRUNCATED = ENTRY_COUNT_LSB + PGT_WORD_BYTE_WIDTH;
  localparam integer ENTRY_ERROR = ENTRY_TRUNCATED + 1;
  localparam integer ENTRY_LAST = ENTRY_ERROR + 1;
  localparam integer ENTRY_HEADER = ENTRY_LAST + 1;
  localparam integer ENTRY_WIDTH = ENTRY_HEADER + 1;
  localparam integer LOW_WIDTH = ENTRY_WIDTH / 2;
  localparam integer HIGH_WIDTH = ENTRY_WIDTH - LOW_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire slice_clk;
  input wire slice_en;
  input wire rx_clk;
  // rx_rst_n is also sampled as data, on purpose, to give the core side its
  // reset level. The level falls a port cycle or more before the first entry
  // written after the reset can reach the core.
  /* verilator lint_off SYNCASYNCNET */
  input wire rx_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire rx_valid;
  input wire [DATA_WIDTH-1:0] rx_data;
  input wire [KEEP_WIDTH-1:0] rx_keep;
  input wire rx_last;
  input wire rx_error;
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  input wire ptp_step;
  input wire port_clk_en;
  input wire cfg_port_enable;
  input wire [PGT_VID_WIDTH-1:0] cfg_pvid;
  input wire [PGT_PCP_WIDTH-1:0] cfg_pcp;
  input wire cfg_learn_enable;
  output wire lkp_req_valid;
  input wire lkp_req_ready;
  output wire lkp_req_learn;
  output wire [PGT_MAC_WIDTH-1:0] lkp_req_mac;
  output wire [PGT_VID_WIDTH-1:0] lkp_req_vid;
  input wire lkp_rsp_valid;
  input wire [PGT_PORTS-1:0] lkp_rsp_mask;
  input wire lkp_rsp_stream_hit;
  input wire [PGT_STREAM_WIDTH-1:0] lkp_rsp_handle;
  output wire alc_req;
  output wire alc_first;
  output wire [PGT_CELL_WIDTH-1:0] alc_prev;
  input wire alc_ack;
  input wire alc_ok;
  input wire [PGT_CELL_WIDTH-1:0] alc_cell;
  output wire bwr_valid;
  input wire bwr_ready;
  output wire [PGT_WORD_ADDR_WIDTH-1:0] bwr_addr;
  output wire [PGT_WORD_WIDTH-1:0] bwr_data;
  output wire cmt_valid;
  input wire cmt_ready;
  output wire [PGT_CMT_WIDTH-1:0] cmt_data;
  output wire [PGT_CNT_PER_PORT-1:0] evt_port;
  output wire [PGT_LENGTH_WIDTH-1:0] evt_rx_length;
  output reg rx_reset_active;
  output wire rx_word_valid;

  // Resets and levels
  wire                            core_alive_port;
  wire                            port_rst_n;
  wire                            rx_alive_core;
  reg                             port_reset_core;
  reg                             enable_core;
  wire                            enable_port;

  // Port time
  wire [      PGT_TIME_WIDTH-1:0] port_time;

  // A frame is stamped whether or not the follower has loaded its first
  // snapshot, and the core side reads the FIFO by its valid flag alone. The
  // receive side holds no frame for a release, so it ignores time steps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            port_time_valid;
  wire                            port_time_step;
  wire [       FIFO_DEPTH_LOG2:0] low_rd_used;
  wire [       FIFO_DEPTH_LOG2:0] high_rd_used;
  /* verilator lint_on UNUSEDSIGNAL */

  // FIFO
  wire                            fifo_wr_valid;
  wire                            fifo_wr_ready;
  wire [       FIFO_DEPTH_LOG2:0] fifo_wr_used;
  wire                            fifo_wr_header;
  wire                            fifo_wr_last;
  wire                            fifo_wr_error;
  wire                            fifo_wr_truncated;
  wire [ PGT_WORD_BYTE_WIDTH-1:0] fifo_wr_count;
  wire [      PGT_WORD_WIDTH-1:0] fifo_wr_data;
  wire [         ENTRY_WIDTH-1:0] fifo_wr_entry;
  wire                            fifo_rd_valid;
  wire                            fifo_rd_ready;
  wire [         ENTRY_WIDTH-1:0] fifo_rd_entry;

  // FIFO halves
  wire                            half_wr_valid;
  wire                            low_wr_ready;
  wire                            high_wr_ready;
  wire [       FIFO_DEPTH_LOG2:0] low_wr_used;
  wire [       FIFO_DEPTH_LOG2:0] high_wr_used;
  wire                            half_rd_ready;
  wire                            low_rd_valid;
  wire                            high_rd_valid;

  // Engine to commit
  wire                            look_valid;
  wire                            look_free;
  wire [       PGT_MAC_WIDTH-1:0] look_mac;
  wire [       PGT_VID_WIDTH-1:0] look_vid;
  wire                            end_valid;
  wire                            end_free;
  wire [      PGT_CELL_WIDTH-1:0] end_first_cell;
  wire [      PGT_CELL_WIDTH-1:0] end_last_cell;
  wire [PGT_CELL_COUNT_WIDTH-1:0] end_cells;
  wire [    PGT_LENGTH_WIDTH-1:0] end_length;
  wire [    PGT_STATUS_WIDTH-1:0] end_status;
  wire [        PGT_NS_WIDTH-1:0] end_ns;
  wire [       PGT_VID_WIDTH-1:0] end_vid;
  wire [       PGT_PCP_WIDTH-1:0] end_pcp;
  wire                            end_vlan;
  wire                            end_rtag;
  wire [       PGT_SEQ_WIDTH-1:0] end_seq;
  wire [       PGT_MAC_WIDTH-1:0] end_source;
  wire                            end_has_lookup;
  wire                            end_has_write;
  wire                            end_spare;
  wire                            write_done;

  // Carry a core reset into the port domain
  //
  // The port side and the FIFO write pointer leave reset with rx_rst_n itself,
  // which is released synchronously to rx_clk, so a frame that starts in the
  // first port cycle after a port reset is taken.
  pgt_reset_sync u_core_reset_port (
      .clk      (rx_clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_alive_port)
  );

  assign port_rst_n = rx_rst_n & core_alive_port;

  // Carry a port reset into the core domain
  pgt_sync_bit #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_port_reset_level (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n),
      .q    (rx_alive_core)
  );

  // Register the enable and pass it to the port
  //
  // The port copy is kept under the core reset alone, so that it is already
  // valid in the first port cycle after a port reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_core     <= 1'b0;
      port_reset_core <= 1'b1;
      rx_reset_active <= 1'b1;
    end else begin
      enable_core     <= cfg_port_enable;
      port_reset_core <= ~rx_alive_core;
      rx_reset_active <= ~rx_alive_core | ~enable_core;
    end
  end

  pgt_sync_bit #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_enable_port (
      .clk  (rx_clk),
      .rst_n(core_alive_port),
      .d    (enable_core),
      .q    (enable_port)
  );

  // Follow the PTP time in the port domain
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
      .port_clk       (rx_clk),
      .port_rst_n     (rx_rst_n),
      .port_time      (port_time),
      .port_time_valid(port_time_valid),
      .port_time_step (port_time_step)
  );

  // Pack the client into words
  pgt_rx_port #(
      .DATA_WIDTH(DATA_WIDTH),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_port (
      .rx_clk           (rx_clk),
      .core_rst_n       (core_alive_port),
      .port_rst_n       (port_rst_n),
      .rx_valid         (rx_valid),
      .rx_data          (rx_data),
      .rx_keep          (rx_keep),
      .rx_last          (rx_last),
      .rx_error         (rx_error),
      .port_enable      (enable_port),
      .port_time        (port_time),
      .fifo_wr_valid    (fifo_wr_valid),
      .fifo_wr_ready    (fifo_wr_ready),
      .fifo_wr_used     (fifo_wr_used),
      .fifo_wr_header   (fifo_wr_header),
      .fifo_wr_last     (fifo_wr_last),
      .fifo_wr_error    (fifo_wr_error),
      .fifo_wr_truncated(fifo_wr_truncated),
      .fifo_wr_count    (fifo_wr_count),
      .fifo_wr_data     (fifo_wr_data)
  );

  // Cross into the core
  assign fifo_wr_entry = {
    fifo_wr_header, fifo_wr_last, fifo_wr_error, fifo_wr_truncated, fifo_wr_count, fifo_wr_data
  };

  // Split the entry over two FIFOs that move in step, so that each array
  // stays within the flop-array limit of the synthesis flow. A half is
  // offered a push only when both have room, and a pop only when both hold
  // a word, so their pointers never part.
  //
  // Both FIFOs are reset by the core reset alone. The port side writes
  // nothing during a port reset, so the core side can still drain and count
  // the frames that were already in them.
  assign half_wr_valid = fifo_wr_valid & low_wr_ready & high_wr_ready;
  assign fifo_wr_ready = low_wr_ready & high_wr_ready;
  assign fifo_wr_used = (low_wr_used > high_wr_used) ? low_wr_used : high_wr_used;
  assign half_rd_ready = fifo_rd_ready & slice_en & low_rd_valid & high_rd_valid;
  assign fifo_rd_valid = low_rd_valid & high_rd_valid;

  pgt_async_fifo #(
      .WIDTH     (LOW_WIDTH),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo_low (
      .wr_clk  (rx_clk),
      .wr_rst_n(core_alive_port),
      .wr_valid(half_wr_valid),
      .wr_ready(low_wr_ready),
      .wr_data (fifo_wr_entry[0+:LOW_WIDTH]),
      .wr_used (low_wr_used),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(low_rd_valid),
      .rd_ready(half_rd_ready),
      .rd_data (fifo_rd_entry[0+:LOW_WIDTH]),
      .rd_used (low_rd_used)
  );

  pgt_async_fifo #(
      .WIDTH     (HIGH_WIDTH),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo_high (
      .wr_clk  (rx_clk),
      .wr_rst_n(core_alive_port),
      .wr_valid(half_wr_valid),
      .wr_ready(high_wr_ready),
      .wr_data (fifo_wr_entry[LOW_WIDTH+:HIGH_WIDTH]),
      .wr_used (high_wr_used),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(high_rd_valid),
      .rd_ready(half_rd_ready),
      .rd_data (fifo_rd_entry[LOW_WIDTH+:HIGH_WIDTH]),
      .rd_used (high_rd_used)
  );

  // Read the FIFO on the free-running clock, and pop only in a cycle that
  // clocks the frame engine
  assign rx_word_valid = fifo_rd_valid;

  // Parse, store and close frames
  pgt_rx_core #(
      .QUEUE_ENTRIES(QUEUE_ENTRIES)
  ) u_core (
      .clk              (slice_clk),
      .rst_n            (rst_n),
      .rx_reset         (rx_reset_active),
      .port_reset       (port_reset_core),
      .port_disabled    (~enable_core),
      .fifo_rd_valid    (fifo_rd_valid),
      .fifo_rd_ready    (fifo_rd_ready),
      .fifo_rd_header   (fifo_rd_entry[ENTRY_HEADER]),
      .fifo_rd_last     (fifo_rd_entry[ENTRY_LAST]),
      .fifo_rd_error    (fifo_rd_entry[ENTRY_ERROR]),
      .fifo_rd_truncated(fifo_rd_entry[ENTRY_TRUNCATED]),
      .fifo_rd_count    (fifo_rd_entry[ENTRY_COUNT_LSB+:PGT_WORD_BYTE_WIDTH]),
      .fifo_rd_data     (fifo_rd_entry[ENTRY_DATA_LSB+:PGT_WORD_WIDTH]),
      .cfg_pvid         (cfg_pvid),
      .cfg_pcp          (cfg_pcp),
      .alc_req          (alc_req),
      .alc_first        (alc_first),
      .alc_prev         (alc_prev),
      .alc_ack          (alc_ack),
      .alc_ok           (alc_ok),
      .alc_cell         (alc_cell),
      .bwr_valid        (bwr_valid),
      .bwr_ready        (bwr_ready),
      .bwr_addr         (bwr_addr),
      .bwr_data         (bwr_data),
      .look_valid       (look_valid),
      .look_free        (look_free),
      .look_mac         (look_mac),
      .look_vid         (look_vid),
      .end_valid        (end_valid),
      .end_free         (end_free),
      .end_first_cell   (end_first_cell),
      .end_last_cell    (end_last_cell),
      .end_cells        (end_cells),
      .end_length       (end_length),
      .end_status       (end_status),
      .end_ns           (end_ns),
      .end_vid          (end_vid),
      .end_pcp          (end_pcp),
      .end_vlan         (end_vlan),
      .end_rtag         (end_rtag),
      .end_seq          (end_seq),
      .end_source       (end_source),
      .end_has_lookup   (end_has_lookup),
      .end_has_write    (end_has_write),
      .end_spare        (end_spare),
      .write_done       (write_done)
  );

  // Issue lookups and commits
  pgt_rx_commit #(
      .PORT            (PORT),
      .PEND_INDEX_WIDTH(PEND_INDEX_WIDTH)
  ) u_commit (
      .clk               (slice_clk),
      .rst_n             (rst_n),
      .cfg_learn_enable  (cfg_learn_enable),
      .look_valid        (look_valid),
      .look_free         (look_free),
      .look_mac          (look_mac),
      .look_vid          (look_vid),
      .end_valid         (end_valid),
      .end_free          (end_free),
      .end_first_cell    (end_first_cell),
      .end_last_cell     (end_last_cell),
      .end_cells         (end_cells),
      .end_length        (end_length),
      .end_status        (end_status),
      .end_ns            (end_ns),
      .end_vid           (end_vid),
      .end_pcp           (end_pcp),
      .end_vlan          (end_vlan),
      .end_rtag          (end_rtag),
      .end_seq           (end_seq),
      .end_source        (end_source),
      .end_has_lookup    (end_has_lookup),
      .end_has_write     (end_has_write),
      .end_spare         (end_spare),
      .write_done        (write_done),
      .alc_req           (alc_req),
      .alc_first         (alc_first),
      .alc_prev          (alc_prev),
      .lkp_req_valid     (lkp_req_valid),
      .lkp_req_ready     (lkp_req_ready),
      .lkp_req_learn     (lkp_req_learn),
      .lkp_req_mac       (lkp_req_mac),
      .lkp_req_vid       (lkp_req_vid),
      .lkp_rsp_valid     (lkp_rsp_valid),
      .lkp_rsp_mask      (lkp_rsp_mask),
      .lkp_rsp_stream_hit(lkp_rsp_stream_hit),
      .lkp_rsp_handle    (lkp_rsp_handle),
      .cmt_valid         (cmt_valid),
      .cmt_ready         (cmt_ready),
      .cmt_data          (cmt_data),
      .evt_port          (evt_port),
      .evt_rx_length     (evt_rx_length)
  );

endmodule
