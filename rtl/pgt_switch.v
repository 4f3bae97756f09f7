// Phosgenite-TSN switch core

module pgt_switch (
    clk,
    rst_n,
    test_en,
    strap,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    ptp_time,
    ptp_step,
    xg_rx_clk,
    xg_rx_rst_n,
    xg_rx_valid,
    xg_rx_data,
    xg_rx_keep,
    xg_rx_last,
    xg_rx_error,
    xg_tx_clk,
    xg_tx_rst_n,
    xg_tx_e_valid,
    xg_tx_e_data,
    xg_tx_e_keep,
    xg_tx_e_last,
    xg_tx_e_error,
    xg_tx_e_ready,
    xg_tx_p_valid,
    xg_tx_p_data,
    xg_tx_p_keep,
    xg_tx_p_last,
    xg_tx_p_error,
    xg_tx_p_ready,
    xg_tx_hold,
    xg_tx_lpi_req,
    xg_tx_preempt_active,
    ge_rx_clk,
    ge_rx_rst_n,
    ge_rx_valid,
    ge_rx_data,
    ge_rx_last,
    ge_rx_error,
    ge_tx_clk,
    ge_tx_rst_n,
    ge_tx_e_valid,
    ge_tx_e_data,
    ge_tx_e_last,
    ge_tx_e_error,
    ge_tx_e_ready,
    ge_tx_p_valid,
    ge_tx_p_data,
    ge_tx_p_last,
    ge_tx_p_error,
    ge_tx_p_ready,
    ge_tx_hold,
    ge_tx_lpi_req,
    ge_tx_preempt_active,
    port_clk_en,
    bank_sleep,
    slice_clk_en
);

  `include "pgt_defs.vh"
  `include "pgt_regs.vh"

  // Core clock, reset and strap
  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire [PGT_STRAP_WIDTH-1:0] strap;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PGT_APB_ADDR_WIDTH-1:0] paddr;
  input wire [PGT_APB_DATA_WIDTH-1:0] pwdata;
  input wire [PGT_APB_DATA_WIDTH/8-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [PGT_APB_DATA_WIDTH-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Time from the time-sync unit
  input wire [PGT_TIME_WIDTH-1:0] ptp_time;
  input wire ptp_step;

  // 10G receive clients, ports 0 and 1
  input wire [PGT_XG_PORTS-1:0] xg_rx_clk;
  // Receive resets are also sampled as data by their bridges for the core-side reset level
  /* verilator lint_off SYNCASYNCNET */
  input wire [PGT_XG_PORTS-1:0] xg_rx_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire [PGT_XG_PORTS-1:0] xg_rx_valid;
  input wire [PGT_XG_PORTS*PGT_XG_DATA_WIDTH-1:0] xg_rx_data;
  input wire [PGT_XG_PORTS*PGT_XG_KEEP_WIDTH-1:0] xg_rx_keep;
  input wire [PGT_XG_PORTS-1:0] xg_rx_last;
  input wire [PGT_XG_PORTS-1:0] xg_rx_error;

  // 10G transmit clients, ports 0 and 1
  input wire [PGT_XG_PORTS-1:0] xg_tx_clk;
  input wire [PGT_XG_PORTS-1:0] xg_tx_rst_n;
  output wire [PGT_XG_PORTS-1:0] xg_tx_e_valid;
  output wire [PGT_XG_PORTS*PGT_XG_DATA_WIDTH-1:0] xg_tx_e_data;
  output wire [PGT_XG_PORTS*PGT_XG_KEEP_WIDTH-1:0] xg_tx_e_keep;
  output wire [PGT_XG_PORTS-1:0] xg_tx_e_last;
  output wire [PGT_XG_PORTS-1:0] xg_tx_e_error;
  input wire [PGT_XG_PORTS-1:0] xg_tx_e_ready;
  output wire [PGT_XG_PORTS-1:0] xg_tx_p_valid;
  output wire [PGT_XG_PORTS*PGT_XG_DATA_WIDTH-1:0] xg_tx_p_data;
  output wire [PGT_XG_PORTS*PGT_XG_KEEP_WIDTH-1:0] xg_tx_p_keep;
  output wire [PGT_XG_PORTS-1:0] xg_tx_p_last;
  output wire [PGT_XG_PORTS-1:0] xg_tx_p_error;
  input wire [PGT_XG_PORTS-1:0] xg_tx_p_ready;
  output wire [PGT_XG_PORTS-1:0] xg_tx_hold;
  output wire [PGT_XG_PORTS-1:0] xg_tx_lpi_req;
  input wire [PGT_XG_PORTS-1:0] xg_tx_preempt_active;

  // 1G receive clients, ports 2 to 7
  input wire [PGT_GE_PORTS-1:0] ge_rx_clk;
  /* verilator lint_off SYNCASYNCNET */
  input wire [PGT_GE_PORTS-1:0] ge_rx_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire [PGT_GE_PORTS-1:0] ge_rx_valid;
  input wire [PGT_GE_PORTS*PGT_GE_DATA_WIDTH-1:0] ge_rx_data;
  input wire [PGT_GE_PORTS-1:0] ge_rx_last;
  input wire [PGT_GE_PORTS-1:0] ge_rx_error;

  // 1G transmit clients, ports 2 to 7
  input wire [PGT_GE_PORTS-1:0] ge_tx_clk;
  input wire [PGT_GE_PORTS-1:0] ge_tx_rst_n;
  output wire [PGT_GE_PORTS-1:0] ge_tx_e_valid;
  output wire [PGT_GE_PORTS*PGT_GE_DATA_WIDTH-1:0] ge_tx_e_data;
  output wire [PGT_GE_PORTS-1:0] ge_tx_e_last;
  output wire [PGT_GE_PORTS-1:0] ge_tx_e_error;
  input wire [PGT_GE_PORTS-1:0] ge_tx_e_ready;
  output wire [PGT_GE_PORTS-1:0] ge_tx_p_valid;
  output wire [PGT_GE_PORTS*PGT_GE_DATA_WIDTH-1:0] ge_tx_p_data;
  output wire [PGT_GE_PORTS-1:0] ge_tx_p_last;
  output wire [PGT_GE_PORTS-1:0] ge_tx_p_error;
  input wire [PGT_GE_PORTS-1:0] ge_tx_p_ready;
  output wire [PGT_GE_PORTS-1:0] ge_tx_hold;
  output wire [PGT_GE_PORTS-1:0] ge_tx_lpi_req;
  input wire [PGT_GE_PORTS-1:0] ge_tx_preempt_active;

  // Power status
  output wire [PGT_PORTS-1:0] port_clk_en;
  output wire [PGT_BANKS-1:0] bank_sleep;
  output wire [PGT_SLICES-1:0] slice_clk_en;

  // Configuration from the register file
  wire                                   cfg_learn_enable;
  wire                                   cfg_aging_enable;
  wire [                  PGT_PORTS-1:0] cfg_port_enable;
  wire [                  PGT_PORTS-1:0] cfg_port_role;
  wire [                           23:0] cfg_age_period;
  wire [      PGT_PORTS*PGT_VID_WIDTH-1:0] cfg_pvid;
  wire [      PGT_PORTS*PGT_PCP_WIDTH-1:0] cfg_pcp;
  wire [                  PGT_PORTS-1:0] cfg_port_learn;
  wire [        PGT_PORTS*PGT_CLASSES-1:0] cfg_path_map;
  wire [          PGT_PORTS*PGT_PORTS-1:0] cfg_nonstream_mask;
  wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] cfg_queue_threshold;
  wire [                           10:0] cfg_bank_low;
  wire [                           10:0] cfg_bank_high;
  wire [                            7:0] cfg_bank_wake_lead;
  wire [                            7:0] cfg_bank_holdoff;
  wire [                           23:0] cfg_frer_tick;
  wire [                           31:0] cfg_frer_latent;
  wire [                           23:0] cfg_min_sleep;

  // Table and FRER access
  wire                                   atbl_cmd_valid;
  wire [                            1:0] atbl_cmd_op;
  wire [         PGT_ATBL_SET_WIDTH-1:0] atbl_cmd_set;
  wire [         PGT_ATBL_WAY_WIDTH-1:0] atbl_cmd_way;
  wire [              PGT_ATE_WIDTH-1:0] atbl_cmd_entry;
  wire                                   atbl_cmd_done;
  wire [              PGT_ATE_WIDTH-1:0] atbl_rsp_entry;
  wire                                   atbl_rsp_hit;
  wire [         PGT_ATBL_SET_WIDTH-1:0] atbl_rsp_set;
  wire [         PGT_ATBL_WAY_WIDTH-1:0] atbl_rsp_way;
  wire                                   stbl_cmd_valid;
  wire [                            1:0] stbl_cmd_op;
  wire [         PGT_STBL_SET_WIDTH-1:0] stbl_cmd_set;
  wire [         PGT_STBL_WAY_WIDTH-1:0] stbl_cmd_way;
  wire [              PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  wire                                   stbl_cmd_done;
  wire [              PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  wire                                   stbl_rsp_hit;
  wire [         PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set;
  wire [         PGT_STBL_WAY_WIDTH-1:0] stbl_rsp_way;
  wire [         PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_a;
  wire [              PGT_STBL_WAYS-1:0] stbl_rsp_invalid_a;
  wire [         PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_b;
  wire [              PGT_STBL_WAYS-1:0] stbl_rsp_invalid_b;
  wire                                   frer_cmd_valid;
  wire [                            1:0] frer_cmd_op;
  wire [           PGT_STREAM_WIDTH-1:0] frer_cmd_handle;
  wire [                            3:0] frer_cmd_counter;
  wire [                           31:0] frer_cmd_cfg;
  wire                                   frer_cmd_done;

  // Gate list registers
  wire [                  PGT_PORTS-1:0] cfg_gate_enable;
  wire [     PGT_PORTS*PGT_TIME_WIDTH-1:0] cfg_gate_base;
  wire [                 PGT_PORTS*32-1:0] cfg_gate_cycle;
  wire [                  PGT_PORTS*7-1:0] cfg_gate_length;
  wire [                 PGT_PORTS*32-1:0] cfg_gate_hold_advance;
  wire [                 PGT_PORTS*32-1:0] cfg_gate_wake_lead;
  wire [                  PGT_PORTS-1:0] gcl_write;
  wire [PGT_PORTS*PGT_GCL_INDEX_WIDTH-1:0] gcl_index;
  wire [      PGT_PORTS*PGT_GCL_WIDTH-1:0] gcl_entry;
  wire [                  PGT_PORTS-1:0] gcl_commit;

  // Lookup requests
  wire [                  PGT_PORTS-1:0] lkp_req_valid;
  wire [                  PGT_PORTS-1:0] lkp_req_ready;
  wire [                  PGT_PORTS-1:0] lkp_req_learn;
  wire [      PGT_PORTS*PGT_MAC_WIDTH-1:0] lkp_req_mac;
  wire [      PGT_PORTS*PGT_VID_WIDTH-1:0] lkp_req_vid;
  wire [                  PGT_PORTS-1:0] lkp_rsp_valid;
  wire [          PGT_PORTS*PGT_PORTS-1:0] lkp_rsp_mask;
  wire [                  PGT_PORTS-1:0] lkp_rsp_stream_hit;
  wire [   PGT_PORTS*PGT_STREAM_WIDTH-1:0] lkp_rsp_handle;

  // Cell allocation and buffer writes
  wire [                  PGT_PORTS-1:0] alc_req;
  wire [                  PGT_PORTS-1:0] alc_first;
  wire [     PGT_PORTS*PGT_CELL_WIDTH-1:0] alc_prev;
  wire [                  PGT_PORTS-1:0] alc_ack;
  wire [                  PGT_PORTS-1:0] alc_ok;
  wire [     PGT_PORTS*PGT_CELL_WIDTH-1:0] alc_cell;
  wire [                  PGT_PORTS-1:0] bwr_valid;
  wire [                  PGT_PORTS-1:0] bwr_ready;
  wire [PGT_PORTS*PGT_WORD_ADDR_WIDTH-1:0] bwr_addr;
  wire [     PGT_PORTS*PGT_WORD_WIDTH-1:0] bwr_data;

  // Commits
  wire [                  PGT_PORTS-1:0] port_cmt_valid;
  wire [                  PGT_PORTS-1:0] port_cmt_ready;
  wire [      PGT_PORTS*PGT_CMT_WIDTH-1:0] port_cmt_data;
  wire                                   cmt_valid;
  wire                                   cmt_ready;
  wire [              PGT_CMT_WIDTH-1:0] cmt_data;

  // Queues, egress selection and reads
  wire [                 PGT_QUEUES-1:0] q_nonempty;
  wire [  PGT_QUEUES*PGT_LENGTH_WIDTH-1:0] q_head_len;
  wire [                 PGT_QUEUES-1:0] q_head_rtag;
  wire [                 PGT_QUEUES-1:0] q_head_seq_valid;
  wire [                  PGT_PORTS-1:0] egr_start_valid;
  wire [                  PGT_PORTS-1:0] egr_start_ready;
  wire [    PGT_PORTS*PGT_CLASS_WIDTH-1:0] egr_start_class;
  wire [                  PGT_PORTS-1:0] egr_start_path;
  wire [                  PGT_PORTS-1:0] egr_start_timed;
  wire [PGT_PORTS*PGT_RELEASE_FULL_WIDTH-1:0] egr_start_release;
  wire [               PGT_CONTEXTS-1:0] ctx_busy;
  wire [               PGT_CONTEXTS-1:0] ctx_timed;
  wire [                  PGT_PORTS-1:0] txw_valid;
  wire                                   txw_path;
  wire                                   txw_first;
  wire                                   txw_last;
  wire [             PGT_WORD_WIDTH-1:0] txw_data;
  wire                                   txw_timed;
  wire [     PGT_RELEASE_FULL_WIDTH-1:0] txw_release;
  wire [               PGT_CONTEXTS-1:0] txw_credit;
  wire [                  PGT_PORTS-1:0] txb_abort;
  wire [                  PGT_PORTS-1:0] preempt_active;

  // Gate scheduler outputs
  wire [        PGT_PORTS*PGT_CLASSES-1:0] gsc_open;
  wire [        PGT_PORTS*PGT_CLASSES-1:0] gsc_open_early;
  wire [  PGT_PORTS*PGT_RELEASE_WIDTH-1:0] gsc_open_time;
  wire [PGT_PORTS*PGT_CLASSES*PGT_UNTIL_WIDTH-1:0] gsc_until_close;
  wire [                  PGT_PORTS-1:0] gsc_hold;
  wire [  PGT_PORTS*PGT_UNTIL_WIDTH-1:0] gsc_until_hold;
  wire [        PGT_PORTS*PGT_CLASSES-1:0] gsc_close_lpi;
  wire [                  PGT_PORTS-1:0] gsc_lpi;
  wire [                  PGT_PORTS-1:0] gsc_commit_pending;
  wire [                  PGT_PORTS-1:0] gsc_swap_armed;
  wire [                  PGT_PORTS-1:0] gsc_realigning;
  wire [                 PGT_PORTS*11-1:0] gsc_status;
  wire [                  PGT_PORTS-1:0] gsc_swap_done;
  wire                                   gsc_next_valid;
  wire [             PGT_TIME_WIDTH-1:0] gsc_next_event;
  wire                                   gsc_far_toggle;
  wire                                   gsc_fetching;
  wire                                   gsc_wake;
  reg  [                  PGT_PORTS-1:0] q_port_busy;

  // FRER path and scan tick
  wire                                   frer_out_valid;
  wire                                   frer_out_ready;
  wire [              PGT_CMT_WIDTH-1:0] frer_out_data;
  wire [                           31:0] frer_rsp_cfg;
  wire [                           31:0] frer_rsp_state;
  wire [                           31:0] frer_rsp_count;
  wire                                   evt_frer_latent;
  wire                                   frer_busy;
  wire                                   frer_scan_tick;

  // Slice clocks and the signals that cross between slices
  wire [                 PGT_SLICES-1:0] slice_clk;
  wire [                 PGT_SLICES-1:0] slice_en;
  wire [                  PGT_PORTS-1:0] ing_en;
  wire [                  PGT_PORTS-1:0] egr_en;
  wire                                   lkp_en;
  wire                                   frer_en;
  wire                                   buf_en;
  wire                                   gate_en;
  wire                                   reg_en;
  wire [                  PGT_PORTS-1:0] rx_word_valid;
  wire [                  PGT_PORTS-1:0] lkp_req_valid_lkp;
  wire [                  PGT_PORTS-1:0] lkp_req_ready_ing;
  wire [                  PGT_PORTS-1:0] lkp_rsp_valid_ing;
  wire [                  PGT_PORTS-1:0] alc_req_buf;
  wire [                  PGT_PORTS-1:0] alc_ack_ing;
  wire [                  PGT_PORTS-1:0] bwr_valid_buf;
  wire [                  PGT_PORTS-1:0] bwr_ready_ing;
  wire [                  PGT_PORTS-1:0] port_cmt_valid_arb;
  wire [                  PGT_PORTS-1:0] port_cmt_ready_ing;
  wire                                   frer_out_valid_buf;
  wire                                   cmt_ready_frer;
  wire [                  PGT_PORTS-1:0] egr_start_valid_buf;
  wire [                  PGT_PORTS-1:0] egr_start_ready_egr;
  wire [                  PGT_PORTS-1:0] txw_valid_egr;
  wire                                   atbl_cmd_valid_lkp;
  wire                                   atbl_cmd_done_reg;
  wire                                   stbl_cmd_valid_lkp;
  wire                                   stbl_cmd_done_reg;
  wire                                   frer_cmd_valid_frer;
  wire                                   frer_cmd_done_reg;
  wire [                  PGT_PORTS-1:0] gcl_write_gate;
  wire [                  PGT_PORTS-1:0] gcl_commit_gate;
  wire [                  PGT_PORTS-1:0] ets_ready_egr;
  wire [                  PGT_PORTS-1:0] evt_tx_underrun_reg;
  wire                                   age_tick;
  wire                                   gate_ptp_step;
  wire                                   gate_woken;
  wire                                   lkp_busy;
  wire                                   buf_busy;
  wire [                  PGT_PORTS-1:0] egr_busy;
  wire [                  PGT_PORTS-1:0] tx_pending;
  wire [                  PGT_PORTS-1:0] tx_clients_idle;
  wire [               PGT_CONTEXTS-1:0] txw_credit_egr;
  reg  [               PGT_CONTEXTS-1:0] txw_credit_en;

  // Events and status
  wire [   PGT_PORTS*PGT_CNT_PER_PORT-1:0] rx_evt_port;
  wire [   PGT_PORTS*PGT_LENGTH_WIDTH-1:0] evt_rx_length;
  wire [                  PGT_PORTS-1:0] rx_reset_active;
  wire                                   evt_learn_fail;
  wire [                  PGT_PORTS-1:0] evt_flooded;
  wire [                  PGT_PORTS-1:0] evt_filtered;
  wire [                  PGT_PORTS-1:0] evt_drop_queue;
  wire [                  PGT_PORTS-1:0] evt_drop_desc;
  wire [                  PGT_PORTS-1:0] evt_drop_no_port;
  wire [               PGT_CONTEXTS-1:0] evt_tx_frame;
  wire [               PGT_CONTEXTS-1:0] txb_evt_frame;
  wire [                  PGT_PORTS-1:0] evt_tx_underrun;
  reg  [   PGT_PORTS*PGT_CNT_PER_PORT-1:0] evt_port;
  wire [                  PGT_PORTS-1:0] ets_valid;
  wire [                  PGT_PORTS-1:0] ets_ready;
  wire [     PGT_PORTS*PGT_ETS_WIDTH-1:0] ets_data;
  wire [                  PGT_BANKS-1:0] bank_usable;
  wire [                           10:0] free_cells;
  wire [                           11:0] free_desc;

  // Register file
  pgt_regfile u_regfile (
      .clk                  (slice_clk[PGT_SLICE_REGFILE]),
      .rst_n                (rst_n),
      .strap                (strap),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .irq                  (irq),
      .cfg_learn_enable     (cfg_learn_enable),
      .cfg_aging_enable     (cfg_aging_enable),
      .cfg_port_enable      (cfg_port_enable),
      .cfg_port_role        (cfg_port_role),
      .cfg_age_period       (cfg_age_period),
      .cfg_pvid             (cfg_pvid),
      .cfg_pcp              (cfg_pcp),
      .cfg_port_learn       (cfg_port_learn),
      .cfg_path_map         (cfg_path_map),
      .cfg_nonstream_mask   (cfg_nonstream_mask),
      .cfg_queue_threshold  (cfg_queue_threshold),
      .cfg_bank_low         (cfg_bank_low),
      .cfg_bank_high        (cfg_bank_high),
      .cfg_bank_wake_lead   (cfg_bank_wake_lead),
      .cfg_bank_holdoff     (cfg_bank_holdoff),
      .cfg_frer_tick        (cfg_frer_tick),
      .cfg_frer_latent      (cfg_frer_latent),
      .cfg_min_sleep        (cfg_min_sleep),
      .atbl_cmd_valid       (atbl_cmd_valid),
      .atbl_cmd_op          (atbl_cmd_op),
      .atbl_cmd_set         (atbl_cmd_set),
      .atbl_cmd_way         (atbl_cmd_way),
      .atbl_cmd_entry       (atbl_cmd_entry),
      .atbl_cmd_done        (atbl_cmd_done_reg),
      .atbl_rsp_entry       (atbl_rsp_entry),
      .atbl_rsp_hit         (atbl_rsp_hit),
      .atbl_rsp_set         (atbl_rsp_set),
      .atbl_rsp_way         (atbl_rsp_way),
      .stbl_cmd_valid       (stbl_cmd_valid),
      .stbl_cmd_op          (stbl_cmd_op),
      .stbl_cmd_set         (stbl_cmd_set),
      .stbl_cmd_way         (stbl_cmd_way),
      .stbl_cmd_entry       (stbl_cmd_entry),
      .stbl_cmd_done        (stbl_cmd_done_reg),
      .stbl_rsp_entry       (stbl_rsp_entry),
      .stbl_rsp_hit         (stbl_rsp_hit),
      .stbl_rsp_set         (stbl_rsp_set),
      .stbl_rsp_way         (stbl_rsp_way),
      .stbl_rsp_set_a       (stbl_rsp_set_a),
      .stbl_rsp_invalid_a   (stbl_rsp_invalid_a),
      .stbl_rsp_set_b       (stbl_rsp_set_b),
      .stbl_rsp_invalid_b   (stbl_rsp_invalid_b),
      .frer_cmd_valid       (frer_cmd_valid),
      .frer_cmd_op          (frer_cmd_op),
      .frer_cmd_handle      (frer_cmd_handle),
      .frer_cmd_counter     (frer_cmd_counter),
      .frer_cmd_cfg         (frer_cmd_cfg),
      .frer_cmd_done        (frer_cmd_done_reg),
      .frer_rsp_cfg         (frer_rsp_cfg),
      .frer_rsp_state       (frer_rsp_state),
      .frer_rsp_count       (frer_rsp_count),
      .cfg_gate_enable      (cfg_gate_enable),
      .cfg_gate_base        (cfg_gate_base),
      .cfg_gate_cycle       (cfg_gate_cycle),
      .cfg_gate_length      (cfg_gate_length),
      .cfg_gate_hold_advance(cfg_gate_hold_advance),
      .cfg_gate_wake_lead   (cfg_gate_wake_lead),
      .gcl_write            (gcl_write),
      .gcl_index            (gcl_index),
      .gcl_entry            (gcl_entry),
      .gcl_commit           (gcl_commit),
      .gsc_commit_pending   (gsc_commit_pending),
      .gsc_swap_armed       (gsc_swap_armed),
      .gsc_realigning       (gsc_realigning),
      .gsc_status           (gsc_status),
      .gsc_swap_done        (gsc_swap_done & {PGT_PORTS{gate_en}}),
      .ets_valid            (ets_valid),
      .ets_ready            (ets_ready),
      .ets_data             (ets_data),
      .evt_port             (evt_port),
      .evt_rx_length        (evt_rx_length),
      .evt_learn_fail       (evt_learn_fail & lkp_en),
      .evt_frer_latent      (evt_frer_latent & frer_en),
      .bank_sleep           (bank_sleep),
      .bank_usable          (bank_usable),
      .free_cells           (free_cells),
      .free_desc            (free_desc)
  );

  // Receive bridges
  genvar gp;
  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_rx
      if (gp < PGT_XG_PORTS) begin : g_xg
        pgt_rx_bridge #(
            .PORT      (gp),
            .DATA_WIDTH(PGT_XG_DATA_WIDTH)
        ) u_rx_bridge (
            .clk               (clk),
            .rst_n             (rst_n),
            .slice_clk         (slice_clk[PGT_SLICE_INGRESS_LSB+gp]),
            .slice_en          (ing_en[gp]),
            .rx_clk            (xg_rx_clk[gp]),
            .rx_rst_n          (xg_rx_rst_n[gp]),
            .rx_valid          (xg_rx_valid[gp]),
            .rx_data           (xg_rx_data[gp*PGT_XG_DATA_WIDTH+:PGT_XG_DATA_WIDTH]),
            .rx_keep           (xg_rx_keep[gp*PGT_XG_KEEP_WIDTH+:PGT_XG_KEEP_WIDTH]),
            .rx_last           (xg_rx_last[gp]),
            .rx_error          (xg_rx_error[gp]),
            .ptp_time          (ptp_time),
            .ptp_step          (ptp_step),
            .port_clk_en       (port_clk_en[gp]),
            .cfg_port_enable   (cfg_port_enable[gp]),
            .cfg_pvid          (cfg_pvid[gp*PGT_VID_WIDTH+:PGT_VID_WIDTH]),
            .cfg_pcp           (cfg_pcp[gp*PGT_PCP_WIDTH+:PGT_PCP_WIDTH]),
            .cfg_learn_enable  (cfg_learn_enable & cfg_port_learn[gp]),
            .lkp_req_valid     (lkp_req_valid[gp]),
            .lkp_req_ready     (lkp_req_ready_ing[gp]),
            .lkp_req_learn     (lkp_req_learn[gp]),
            .lkp_req_mac       (lkp_req_mac[gp*PGT_MAC_WIDTH+:PGT_MAC_WIDTH]),
            .lkp_req_vid       (lkp_req_vid[gp*PGT_VID_WIDTH+:PGT_VID_WIDTH]),
            .lkp_rsp_valid     (lkp_rsp_valid_ing[gp]),
            .lkp_rsp_mask      (lkp_rsp_mask[gp*PGT_PORTS+:PGT_PORTS]),
            .lkp_rsp_stream_hit(lkp_rsp_stream_hit[gp]),
            .lkp_rsp_handle    (lkp_rsp_handle[gp*PGT_STREAM_WIDTH+:PGT_STREAM_WIDTH]),
            .alc_req           (alc_req[gp]),
            .alc_first         (alc_first[gp]),
            .alc_prev          (alc_prev[gp*PGT_CELL_WIDTH+:PGT_CELL_WIDTH]),
            .alc_ack           (alc_ack_ing[gp]),
            .alc_ok            (alc_ok[gp]),
            .alc_cell          (alc_cell[gp*PGT_CELL_WIDTH+:PGT_CELL_WIDTH]),
            .bwr_valid         (bwr_valid[gp]),
            .bwr_ready         (bwr_ready_ing[gp]),
            .bwr_addr          (bwr_addr[gp*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH]),
            .bwr_data          (bwr_data[gp*PGT_WORD_WIDTH+:PGT_WORD_WIDTH]),
            .cmt_valid         (port_cmt_valid[gp]),
            .cmt_ready         (port_cmt_ready_ing[gp]),
            .cmt_data          (port_cmt_data[gp*PGT_CMT_WIDTH+:PGT_CMT_WIDTH]),
            .evt_port          (rx_evt_port[gp*PGT_CNT_PER_PORT+:PGT_CNT_PER_PORT]),
            .evt_rx_length     (evt_rx_length[gp*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH]),
            .rx_reset_active   (rx_reset_active[gp]),
            .rx_word_valid     (rx_word_valid[gp])
        );
      end else begin : g_ge
        localparam integer GE = gp - PGT_XG_PORTS;

        pgt_rx_bridge #(
            .PORT      (gp),
            .DATA_WIDTH(PGT_GE_DATA_WIDTH)
        ) u_rx_bridge (
            .clk               (clk),
            .rst_n             (rst_n),
            .slice_clk         (slice_clk[PGT_SLICE_INGRESS_LSB+gp]),
            .slice_en          (ing_en[gp]),
            .rx_clk            (ge_rx_clk[GE]),
            .rx_rst_n          (ge_rx_rst_n[GE]),
            .rx_valid          (ge_rx_valid[GE]),
            .rx_data           (ge_rx_data[GE*PGT_GE_DATA_WIDTH+:PGT_GE_DATA_WIDTH]),
            .rx_keep           (1'b1),
            .rx_last           (ge_rx_last[GE]),
            .rx_error          (ge_rx_error[GE]),
            .ptp_time          (ptp_time),
            .ptp_step          (ptp_step),
            .port_clk_en       (port_clk_en[gp]),
            .cfg_port_enable   (cfg_port_enable[gp]),
            .cfg_pvid          (cfg_pvid[gp*PGT_VID_WIDTH+:PGT_VID_WIDTH]),
            .cfg_pcp           (cfg_pcp[gp*PGT_PCP_WIDTH+:PGT_PCP_WIDTH]),
            .cfg_learn_enable  (cfg_learn_enable & cfg_port_learn[gp]),
            .lkp_req_valid     (lkp_req_valid[gp]),
            .lkp_req_ready     (lkp_req_ready_ing[gp]),
            .lkp_req_learn     (lkp_req_learn[gp]),
            .lkp_req_mac       (lkp_req_mac[gp*PGT_MAC_WIDTH+:PGT_MAC_WIDTH]),
            .lkp_req_vid       (lkp_req_vid[gp*PGT_VID_WIDTH+:PGT_VID_WIDTH]),
            .lkp_rsp_valid     (lkp_rsp_valid_ing[gp]),
            .lkp_rsp_mask      (lkp_rsp_mask[gp*PGT_PORTS+:PGT_PORTS]),
            .lkp_rsp_stream_hit(lkp_rsp_stream_hit[gp]),
            .lkp_rsp_handle    (lkp_rsp_handle[gp*PGT_STREAM_WIDTH+:PGT_STREAM_WIDTH]),
            .alc_req           (alc_req[gp]),
            .alc_first         (alc_first[gp]),
            .alc_prev          (alc_prev[gp*PGT_CELL_WIDTH+:PGT_CELL_WIDTH]),
            .alc_ack           (alc_ack_ing[gp]),
            .alc_ok            (alc_ok[gp]),
            .alc_cell          (alc_cell[gp*PGT_CELL_WIDTH+:PGT_CELL_WIDTH]),
            .bwr_valid         (bwr_valid[gp]),
            .bwr_ready         (bwr_ready_ing[gp]),
            .bwr_addr          (bwr_addr[gp*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH]),
            .bwr_data          (bwr_data[gp*PGT_WORD_WIDTH+:PGT_WORD_WIDTH]),
            .cmt_valid         (port_cmt_valid[gp]),
            .cmt_ready         (port_cmt_ready_ing[gp]),
            .cmt_data          (port_cmt_data[gp*PGT_CMT_WIDTH+:PGT_CMT_WIDTH]),
            .evt_port          (rx_evt_port[gp*PGT_CNT_PER_PORT+:PGT_CNT_PER_PORT]),
            .evt_rx_length     (evt_rx_length[gp*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH]),
            .rx_reset_active   (rx_reset_active[gp]),
            .rx_word_valid     (rx_word_valid[gp])
        );
      end
    end
  endgenerate

  // Lookup
  pgt_lookup u_lookup (
      .clk               (slice_clk[PGT_SLICE_LOOKUP]),
      .rst_n             (rst_n),
      .lkp_req_valid     (lkp_req_valid_lkp),
      .lkp_req_ready     (lkp_req_ready),
      .lkp_req_learn     (lkp_req_learn),
      .lkp_req_mac       (lkp_req_mac),
      .lkp_req_vid       (lkp_req_vid),
      .lkp_rsp_valid     (lkp_rsp_valid),
      .lkp_rsp_mask      (lkp_rsp_mask),
      .lkp_rsp_stream_hit(lkp_rsp_stream_hit),
      .lkp_rsp_handle    (lkp_rsp_handle),
      .cfg_aging_enable  (cfg_aging_enable),
      .cfg_age_period    (cfg_age_period),
      .age_tick          (age_tick),
      .cfg_nonstream_mask(cfg_nonstream_mask),
      .atbl_cmd_valid    (atbl_cmd_valid_lkp),
      .atbl_cmd_op       (atbl_cmd_op),
      .atbl_cmd_set      (atbl_cmd_set),
      .atbl_cmd_way      (atbl_cmd_way),
      .atbl_cmd_entry    (atbl_cmd_entry),
      .atbl_cmd_done     (atbl_cmd_done),
      .atbl_rsp_entry    (atbl_rsp_entry),
      .atbl_rsp_hit      (atbl_rsp_hit),
      .atbl_rsp_set      (atbl_rsp_set),
      .atbl_rsp_way      (atbl_rsp_way),
      .stbl_cmd_valid    (stbl_cmd_valid_lkp),
      .stbl_cmd_op       (stbl_cmd_op),
      .stbl_cmd_set      (stbl_cmd_set),
      .stbl_cmd_way      (stbl_cmd_way),
      .stbl_cmd_entry    (stbl_cmd_entry),
      .stbl_cmd_done     (stbl_cmd_done),
      .stbl_rsp_entry    (stbl_rsp_entry),
      .stbl_rsp_hit      (stbl_rsp_hit),
      .stbl_rsp_set      (stbl_rsp_set),
      .stbl_rsp_way      (stbl_rsp_way),
      .stbl_rsp_set_a    (stbl_rsp_set_a),
      .stbl_rsp_invalid_a(stbl_rsp_invalid_a),
      .stbl_rsp_set_b    (stbl_rsp_set_b),
      .stbl_rsp_invalid_b(stbl_rsp_invalid_b),
      .evt_learn_fail    (evt_learn_fail),
      .evt_flooded       (evt_flooded),
      .evt_filtered      (evt_filtered),
      .lkp_busy          (lkp_busy)
  );

  // Commit order
  pgt_commit_arb u_commit_arb (
      .clk      (slice_clk[PGT_SLICE_FRER]),
      .rst_n    (rst_n),
      .in_valid (port_cmt_valid_arb),
      .in_ready (port_cmt_ready),
      .in_data  (port_cmt_data),
      .out_valid(cmt_valid),
      .out_ready(cmt_ready),
      .out_data (cmt_data)
  );


  // Frame replication and elimination
  pgt_frer u_frer (
      .clk             (slice_clk[PGT_SLICE_FRER]),
      .rst_n           (rst_n),
      .in_valid        (cmt_valid),
      .in_ready        (cmt_ready),
      .in_data         (cmt_data),
      .out_valid       (frer_out_valid),
      .out_ready       (cmt_ready_frer),
      .out_data        (frer_out_data),
      .cfg_frer_latent (cfg_frer_latent),
      .scan_tick       (frer_scan_tick),
      .frer_cmd_valid  (frer_cmd_valid_frer),
      .frer_cmd_op     (frer_cmd_op),
      .frer_cmd_handle (frer_cmd_handle),
      .frer_cmd_counter(frer_cmd_counter),
      .frer_cmd_cfg    (frer_cmd_cfg),
      .frer_cmd_done   (frer_cmd_done),
      .frer_rsp_cfg    (frer_rsp_cfg),
      .frer_rsp_state  (frer_rsp_state),
      .frer_rsp_count  (frer_rsp_count),
      .evt_frer_latent (evt_frer_latent),
      .frer_busy       (frer_busy)
  );

  // Shared buffer
  pgt_buffer u_buffer (
      .clk                (slice_clk[PGT_SLICE_BUFFER]),
      .rst_n              (rst_n),
      .alc_req            (alc_req_buf),
      .alc_first          (alc_first),
      .alc_prev           (alc_prev),
      .alc_ack            (alc_ack),
      .alc_ok             (alc_ok),
      .alc_cell           (alc_cell),
      .bwr_valid          (bwr_valid_buf),
      .bwr_ready          (bwr_ready),
      .bwr_addr           (bwr_addr),
      .bwr_data           (bwr_data),
      .cmt_valid          (frer_out_valid_buf),
      .cmt_ready          (frer_out_ready),
      .cmt_data           (frer_out_data),
      .q_nonempty         (q_nonempty),
      .q_head_len         (q_head_len),
      .q_head_rtag        (q_head_rtag),
      .q_head_seq_valid   (q_head_seq_valid),
      .egr_start_valid    (egr_start_valid_buf),
      .egr_start_ready    (egr_start_ready),
      .egr_start_class    (egr_start_class),
      .egr_start_path     (egr_start_path),
      .egr_start_timed    (egr_start_timed),
      .egr_start_release  (egr_start_release),
      .ctx_busy           (ctx_busy),
      .ctx_timed          (ctx_timed),
      .txw_valid          (txw_valid),
      .txw_path           (txw_path),
      .txw_first          (txw_first),
      .txw_last           (txw_last),
      .txw_data           (txw_data),
      .txw_timed          (txw_timed),
      .txw_release        (txw_release),
      .txw_credit         (txw_credit),
      .txb_abort          (txb_abort),
      .cfg_port_enable    (cfg_port_enable),
      .cfg_queue_threshold(cfg_queue_threshold),
      .cfg_bank_low       (cfg_bank_low),
      .cfg_bank_high      (cfg_bank_high),
      .cfg_bank_wake_lead (cfg_bank_wake_lead),
      .cfg_bank_holdoff   (cfg_bank_holdoff),
      .bank_sleep         (bank_sleep),
      .bank_usable        (bank_usable),
      .buf_busy           (buf_busy),
      .free_cells         (free_cells),
      .free_desc          (free_desc),
      .evt_drop_queue     (evt_drop_queue),
      .evt_drop_desc      (evt_drop_desc),
      .evt_drop_no_port   (evt_drop_no_port),
      .evt_tx_frame       (evt_tx_frame)
  );

  // Ports with a queue that is not empty
  integer busy_port;
  always @(*) begin
    for (busy_port = 0; busy_port < PGT_PORTS; busy_port = busy_port + 1) begin
      q_port_busy[busy_port] = |q_nonempty[busy_port*PGT_CLASSES+:PGT_CLASSES];
    end
  end

  // Gate scheduler
  pgt_gate_sched u_gate_sched (
      .clk                  (slice_clk[PGT_SLICE_GATE]),
      .rst_n                (rst_n),
      .ptp_time             (ptp_time),
      .ptp_step             (gate_ptp_step),
      .slice_woken          (gate_woken),
      .cfg_gate_enable      (cfg_gate_enable),
      .cfg_gate_base        (cfg_gate_base),
      .cfg_gate_cycle       (cfg_gate_cycle),
      .cfg_gate_length      (cfg_gate_length),
      .cfg_gate_hold_advance(cfg_gate_hold_advance),
      .cfg_gate_wake_lead   (cfg_gate_wake_lead),
      .cfg_min_sleep        (cfg_min_sleep),
      .gcl_write            (gcl_write_gate),
      .gcl_index            (gcl_index),
      .gcl_entry            (gcl_entry),
      .gcl_commit           (gcl_commit_gate),
      .gsc_commit_pending   (gsc_commit_pending),
      .gsc_swap_armed       (gsc_swap_armed),
      .gsc_realigning       (gsc_realigning),
      .gsc_fetching         (gsc_fetching),
      .gsc_status           (gsc_status),
      .gsc_swap_done        (gsc_swap_done),
      .q_port_busy          (q_port_busy),
      .gsc_open             (gsc_open),
      .gsc_open_early       (gsc_open_early),
      .gsc_open_time        (gsc_open_time),
      .gsc_until_close      (gsc_until_close),
      .gsc_close_lpi        (gsc_close_lpi),
      .gsc_until_hold       (gsc_until_hold),
      .gsc_hold             (gsc_hold),
      .gsc_lpi              (gsc_lpi),
      .gsc_next_valid       (gsc_next_valid),
      .gsc_next_event       (gsc_next_event),
      .gsc_far_toggle       (gsc_far_toggle)
  );

  // Always-on gate event comparator
  pgt_gate_wake u_gate_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .ptp_time  (ptp_time),
      .ptp_step  (ptp_step),
      .next_valid(gsc_next_valid),
      .next_event(gsc_next_event),
      .far_toggle(gsc_far_toggle),
      .wake      (gsc_wake)
  );

  // Egress selection and transmit bridges
  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_tx
      pgt_egress_select #(
          .XG         ((gp < PGT_XG_PORTS) ? 1 : 0),
          .UNTIL_WIDTH(PGT_UNTIL_WIDTH)
      ) u_egress_select (
          .clk             (slice_clk[PGT_SLICE_EGRESS_LSB+gp]),
          .rst_n           (rst_n),
          .q_nonempty      (q_nonempty[gp*PGT_CLASSES+:PGT_CLASSES]),
          .q_head_len      (q_head_len[gp*PGT_CLASSES*PGT_LENGTH_WIDTH+:PGT_CLASSES*PGT_LENGTH_WIDTH]),
          .q_head_rtag     (q_head_rtag[gp*PGT_CLASSES+:PGT_CLASSES]),
          .q_head_seq_valid(q_head_seq_valid[gp*PGT_CLASSES+:PGT_CLASSES]),
          .ctx_busy        (ctx_busy[gp*PGT_PATHS+:PGT_PATHS]),
          .start_valid     (egr_start_valid[gp]),
          .start_ready     (egr_start_ready_egr[gp]),
          .start_class     (egr_start_class[gp*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH]),
          .start_path      (egr_start_path[gp]),
          .start_timed     (egr_start_timed[gp]),
          .start_release   (egr_start_release[gp*PGT_RELEASE_FULL_WIDTH+:PGT_RELEASE_FULL_WIDTH]),
          .cfg_port_enable (cfg_port_enable[gp]),
          .cfg_backbone    (cfg_port_role[gp]),
          .cfg_path_map    (cfg_path_map[gp*PGT_CLASSES+:PGT_CLASSES]),
          .preempt_active  (preempt_active[gp]),
          .abort           (txb_abort[gp]),
          .gsc_open        (gsc_open[gp*PGT_CLASSES+:PGT_CLASSES]),
          .gsc_open_early  (gsc_open_early[gp*PGT_CLASSES+:PGT_CLASSES]),
          .gsc_open_time   (gsc_open_time[gp*PGT_RELEASE_WIDTH+:PGT_RELEASE_WIDTH]),
          .gsc_until_close (gsc_until_close[gp*PGT_CLASSES*PGT_UNTIL_WIDTH+:PGT_CLASSES*PGT_UNTIL_WIDTH]),
          .gsc_hold        (gsc_hold[gp]),
          .gsc_until_hold  (gsc_until_hold[gp*PGT_UNTIL_WIDTH+:PGT_UNTIL_WIDTH]),
          .gsc_close_lpi   (gsc_close_lpi[gp*PGT_CLASSES+:PGT_CLASSES]),
          .ptp_time        (ptp_time),
          .busy            (egr_busy[gp])
      );

      if (gp < PGT_XG_PORTS) begin : g_xg
        pgt_tx_bridge #(
            .PORT      (gp),
            .DATA_WIDTH(PGT_XG_DATA_WIDTH)
        ) u_tx_bridge (
            .clk              (clk),
            .rst_n            (rst_n),
            .slice_clk        (slice_clk[PGT_SLICE_EGRESS_LSB+gp]),
            .slice_en         (egr_en[gp]),
            .tx_clk           (xg_tx_clk[gp]),
            .tx_rst_n         (xg_tx_rst_n[gp]),
            .txw_valid        (txw_valid_egr[gp]),
            .txw_path         (txw_path),
            .txw_first        (txw_first),
            .txw_last         (txw_last),
            .txw_data         (txw_data),
            .txw_timed        (txw_timed),
            .txw_release      (txw_release),
            .txw_credit       (txw_credit_egr[gp*PGT_PATHS+:PGT_PATHS]),
            .egr_start_taken  (egr_start_valid[gp] & egr_start_ready_egr[gp]),
            .egr_start_path   (egr_start_path[gp]),
            .ctx_busy         (ctx_busy[gp*PGT_PATHS+:PGT_PATHS]),
            .ctx_timed        (ctx_timed[gp*PGT_PATHS+:PGT_PATHS]),
            .txb_abort        (txb_abort[gp]),
            .cfg_port_enable  (cfg_port_enable[gp]),
            .cfg_backbone     (cfg_port_role[gp]),
            .gsc_hold         (gsc_hold[gp]),
            .gsc_lpi          (gsc_lpi[gp]),
            .preempt_active   (preempt_active[gp]),
            .ptp_time         (ptp_time),
            .ptp_step         (ptp_step),
            .port_clk_en      (port_clk_en[gp]),
            .tx_e_valid       (xg_tx_e_valid[gp]),
            .tx_e_data        (xg_tx_e_data[gp*PGT_XG_DATA_WIDTH+:PGT_XG_DATA_WIDTH]),
            .tx_e_keep        (xg_tx_e_keep[gp*PGT_XG_KEEP_WIDTH+:PGT_XG_KEEP_WIDTH]),
            .tx_e_last        (xg_tx_e_last[gp]),
            .tx_e_error       (xg_tx_e_error[gp]),
            .tx_e_ready       (xg_tx_e_ready[gp]),
            .tx_p_valid       (xg_tx_p_valid[gp]),
            .tx_p_data        (xg_tx_p_data[gp*PGT_XG_DATA_WIDTH+:PGT_XG_DATA_WIDTH]),
            .tx_p_keep        (xg_tx_p_keep[gp*PGT_XG_KEEP_WIDTH+:PGT_XG_KEEP_WIDTH]),
            .tx_p_last        (xg_tx_p_last[gp]),
            .tx_p_error       (xg_tx_p_error[gp]),
            .tx_p_ready       (xg_tx_p_ready[gp]),
            .tx_hold          (xg_tx_hold[gp]),
            .tx_lpi_req       (xg_tx_lpi_req[gp]),
            .tx_preempt_active(xg_tx_preempt_active[gp]),
            .ets_valid        (ets_valid[gp]),
            .ets_ready        (ets_ready_egr[gp]),
            .ets_data         (ets_data[gp*PGT_ETS_WIDTH+:PGT_ETS_WIDTH]),
            .evt_tx_underrun  (evt_tx_underrun[gp]),
            .tx_pending       (tx_pending[gp]),
            .clients_idle     (tx_clients_idle[gp]),
            .evt_tx_frame     (txb_evt_frame[gp*PGT_PATHS+:PGT_PATHS])
        );
      end else begin : g_ge
        localparam integer GE = gp - PGT_XG_PORTS;

        // Keep outputs of an 8-bit client are always one
        wire tx_e_keep_unused;
        wire tx_p_keep_unused;

        pgt_tx_bridge #(
            .PORT      (gp),
            .DATA_WIDTH(PGT_GE_DATA_WIDTH)
        ) u_tx_bridge (
            .clk              (clk),
            .rst_n            (rst_n),
            .slice_clk        (slice_clk[PGT_SLICE_EGRESS_LSB+gp]),
            .slice_en         (egr_en[gp]),
            .tx_clk           (ge_tx_clk[GE]),
            .tx_rst_n         (ge_tx_rst_n[GE]),
            .txw_valid        (txw_valid_egr[gp]),
            .txw_path         (txw_path),
            .txw_first        (txw_first),
            .txw_last         (txw_last),
            .txw_data         (txw_data),
            .txw_timed        (txw_timed),
            .txw_release      (txw_release),
            .txw_credit       (txw_credit_egr[gp*PGT_PATHS+:PGT_PATHS]),
            .egr_start_taken  (egr_start_valid[gp] & egr_start_ready_egr[gp]),
            .egr_start_path   (egr_start_path[gp]),
            .ctx_busy         (ctx_busy[gp*PGT_PATHS+:PGT_PATHS]),
            .ctx_timed        (ctx_timed[gp*PGT_PATHS+:PGT_PATHS]),
            .txb_abort        (txb_abort[gp]),
            .cfg_port_enable  (cfg_port_enable[gp]),
            .cfg_backbone     (cfg_port_role[gp]),
            .gsc_hold         (gsc_hold[gp]),
            .gsc_lpi          (gsc_lpi[gp]),
            .preempt_active   (preempt_active[gp]),
            .ptp_time         (ptp_time),
            .ptp_step         (ptp_step),
            .port_clk_en      (port_clk_en[gp]),
            .tx_e_valid       (ge_tx_e_valid[GE]),
            .tx_e_data        (ge_tx_e_data[GE*PGT_GE_DATA_WIDTH+:PGT_GE_DATA_WIDTH]),
            .tx_e_keep        (tx_e_keep_unused),
            .tx_e_last        (ge_tx_e_last[GE]),
            .tx_e_error       (ge_tx_e_error[GE]),
            .tx_e_ready       (ge_tx_e_ready[GE]),
            .tx_p_valid       (ge_tx_p_valid[GE]),
            .tx_p_data        (ge_tx_p_data[GE*PGT_GE_DATA_WIDTH+:PGT_GE_DATA_WIDTH]),
            .tx_p_keep        (tx_p_keep_unused),
            .tx_p_last        (ge_tx_p_last[GE]),
            .tx_p_error       (ge_tx_p_error[GE]),
            .tx_p_ready       (ge_tx_p_ready[GE]),
            .tx_hold          (ge_tx_hold[GE]),
            .tx_lpi_req       (ge_tx_lpi_req[GE]),
            .tx_preempt_active(ge_tx_preempt_active[GE]),
            .ets_valid        (ets_valid[gp]),
            .ets_ready        (ets_ready_egr[gp]),
            .ets_data         (ets_data[gp*PGT_ETS_WIDTH+:PGT_ETS_WIDTH]),
            .evt_tx_underrun  (evt_tx_underrun[gp]),
            .tx_pending       (tx_pending[gp]),
            .clients_idle     (tx_clients_idle[gp]),
            .evt_tx_frame     (txb_evt_frame[gp*PGT_PATHS+:PGT_PATHS])
        );
      end
    end
  endgenerate

  // Merge counter events
  integer port_index;
  always @(*) begin
    for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
      evt_port[port_index*PGT_CNT_PER_PORT+:PGT_CNT_PER_PORT] =
          rx_evt_port[port_index*PGT_CNT_PER_PORT+:PGT_CNT_PER_PORT] &
          {PGT_CNT_PER_PORT{ing_en[port_index]}};
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_TX_EXPRESS] =
          txb_evt_frame[port_index*PGT_PATHS+PGT_PATH_EXPRESS];
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_TX_PREEMPT] =
          txb_evt_frame[port_index*PGT_PATHS+PGT_PATH_PREEMPT];
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_DROP_QUEUE] = evt_drop_queue[port_index] & buf_en;
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_DROP_DESC] = evt_drop_desc[port_index] & buf_en;
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_TX_UNDERRUN] = evt_tx_underrun_reg[port_index];
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_FLOODED] = evt_flooded[port_index] & lkp_en;
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_FILTERED] = evt_filtered[port_index] & lkp_en;
      evt_port[port_index*PGT_CNT_PER_PORT+PGT_CNT_DROP_NO_PORT] =
          evt_drop_no_port[port_index] & buf_en;
    end
  end

  // Transmitted frames are counted at the clients, so the read engine's count
  // at the last word read is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_read_count = &{1'b0, evt_tx_frame};
  /* verilator lint_on UNUSEDSIGNAL */

  // Sink signals whose consumers are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, pprot};
  /* verilator lint_on UNUSEDSIGNAL */

  // Mask every transfer between slices with the enables of both sides, so
  // that it takes effect only at an edge that clocks both
  assign ing_en  = slice_en[PGT_SLICE_INGRESS_LSB+:PGT_PORTS];
  assign egr_en  = slice_en[PGT_SLICE_EGRESS_LSB+:PGT_PORTS];
  assign lkp_en  = slice_en[PGT_SLICE_LOOKUP];
  assign frer_en = slice_en[PGT_SLICE_FRER];
  assign buf_en  = slice_en[PGT_SLICE_BUFFER];
  assign gate_en = slice_en[PGT_SLICE_GATE];
  assign reg_en  = slice_en[PGT_SLICE_REGFILE];

  assign lkp_req_valid_lkp   = lkp_req_valid & ing_en;
  assign lkp_req_ready_ing   = lkp_req_ready & {PGT_PORTS{lkp_en}};
  assign lkp_rsp_valid_ing   = lkp_rsp_valid & {PGT_PORTS{lkp_en}};
  assign alc_req_buf         = alc_req & ing_en;
  assign alc_ack_ing         = alc_ack & {PGT_PORTS{buf_en}};
  assign bwr_valid_buf       = bwr_valid & ing_en;
  assign bwr_ready_ing       = bwr_ready & {PGT_PORTS{buf_en}};
  assign port_cmt_valid_arb  = port_cmt_valid & ing_en;
  assign port_cmt_ready_ing  = port_cmt_ready & {PGT_PORTS{frer_en}};
  assign frer_out_valid_buf  = frer_out_valid & frer_en;
  assign cmt_ready_frer      = frer_out_ready & buf_en;
  assign egr_start_valid_buf = egr_start_valid & egr_en;
  assign egr_start_ready_egr = egr_start_ready & {PGT_PORTS{buf_en}};
  assign txw_valid_egr       = txw_valid & {PGT_PORTS{buf_en}};
  assign txw_credit          = txw_credit_egr & txw_credit_en;
  assign atbl_cmd_valid_lkp  = atbl_cmd_valid & reg_en;
  assign atbl_cmd_done_reg   = atbl_cmd_done & lkp_en;
  assign stbl_cmd_valid_lkp  = stbl_cmd_valid & reg_en;
  assign stbl_cmd_done_reg   = stbl_cmd_done & lkp_en;
  assign frer_cmd_valid_frer = frer_cmd_valid & reg_en;
  assign frer_cmd_done_reg   = frer_cmd_done & frer_en;
  assign gcl_write_gate      = gcl_write & {PGT_PORTS{reg_en}};
  assign gcl_commit_gate     = gcl_commit & {PGT_PORTS{reg_en}};
  assign ets_ready_egr       = ets_ready & {PGT_PORTS{reg_en}};

  // Widen the egress enables to both paths for the credit returns
  integer credit_port;
  always @(*) begin
    for (credit_port = 0; credit_port < PGT_PORTS; credit_port = credit_port + 1) begin
      txw_credit_en[credit_port*PGT_PATHS+:PGT_PATHS] = {PGT_PATHS{egr_en[credit_port]}};
    end
  end

  // Slice clock enables and gates
  pgt_power_ctrl u_power_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .psel              (psel),
      .ptp_step          (ptp_step),
      .rx_word_valid     (rx_word_valid),
      .rx_reset_active   (rx_reset_active),
      .lkp_req_valid     (lkp_req_valid),
      .lkp_req_fire      (lkp_req_valid_lkp & lkp_req_ready_ing & ~lkp_req_learn),
      .lkp_rsp_seen      (lkp_rsp_valid_ing),
      .alc_req           (alc_req),
      .bwr_valid         (bwr_valid),
      .port_cmt_valid    (port_cmt_valid),
      .lkp_busy          (lkp_busy),
      .atbl_cmd_seen     (atbl_cmd_valid_lkp),
      .atbl_done_seen    (atbl_cmd_done_reg),
      .stbl_cmd_seen     (stbl_cmd_valid_lkp),
      .stbl_done_seen    (stbl_cmd_done_reg),
      .cfg_aging_enable  (cfg_aging_enable),
      .cfg_age_period    (cfg_age_period),
      .age_tick          (age_tick),
      .cmt_valid         (cmt_valid),
      .frer_out_valid    (frer_out_valid),
      .frer_busy         (frer_busy),
      .frer_cmd_seen     (frer_cmd_valid_frer),
      .frer_done_seen    (frer_cmd_done_reg),
      .cfg_frer_tick     (cfg_frer_tick),
      .frer_scan_tick    (frer_scan_tick),
      .buf_busy          (buf_busy),
      .egr_start_valid   (egr_start_valid),
      .ctx_busy          (ctx_busy),
      .q_port_busy       (q_port_busy),
      .txb_abort         (txb_abort),
      .cfg_port_enable   (cfg_port_enable),
      .egr_busy          (egr_busy),
      .tx_pending        (tx_pending),
      .tx_clients_idle   (tx_clients_idle),
      .gsc_wake          (gsc_wake),
      .gsc_commit_pending(gsc_commit_pending),
      .gsc_swap_armed    (gsc_swap_armed),
      .gsc_realigning    (gsc_realigning),
      .gsc_fetching      (gsc_fetching),
      .gate_ptp_step     (gate_ptp_step),
      .gate_woken        (gate_woken),
      .ets_waiting       (ets_valid & ets_ready),
      .evt_tx_underrun   (evt_tx_underrun),
      .reg_tx_underrun   (evt_tx_underrun_reg),
      .port_clk_en       (port_clk_en),
      .slice_en          (slice_en),
      .slice_clk         (slice_clk)
  );

  assign slice_clk_en = slice_en;

endmodule
