// APB register file

module pgt_regfile (
    clk,
    rst_n,
    strap,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
    cfg_learn_enable,
    cfg_aging_enable,
    cfg_port_enable,
    cfg_port_role,
    cfg_age_period,
    cfg_pvid,
    cfg_pcp,
    cfg_port_learn,
    cfg_path_map,
    cfg_nonstream_mask,
    cfg_queue_threshold,
    cfg_bank_low,
    cfg_bank_high,
    cfg_bank_wake_lead,
    cfg_bank_holdoff,
    cfg_frer_tick,
    cfg_frer_latent,
    cfg_min_sleep,
    atbl_cmd_valid,
    atbl_cmd_op,
    atbl_cmd_set,
    atbl_cmd_way,
    atbl_cmd_entry,
    atbl_cmd_done,
    atbl_rsp_entry,
    atbl_rsp_hit,
    atbl_rsp_set,
    atbl_rsp_way,
    stbl_cmd_valid,
    stbl_cmd_op,
    stbl_cmd_set,
    stbl_cmd_way,
    stbl_cmd_entry,
    stbl_cmd_done,
    stbl_rsp_entry,
    stbl_rsp_hit,
    stbl_rsp_set,
    stbl_rsp_way,
    stbl_rsp_set_a,
    stbl_rsp_invalid_a,
    stbl_rsp_set_b,
    stbl_rsp_invalid_b,
    frer_cmd_valid,
    frer_cmd_op,
    frer_cmd_handle,
    frer_cmd_counter,
    frer_cmd_cfg,
    frer_cmd_done,
    frer_rsp_cfg,
    frer_rsp_state,
    frer_rsp_count,
    cfg_gate_enable,
    cfg_gate_base,
    cfg_gate_cycle,
    cfg_gate_length,
    cfg_gate_hold_advance,
    cfg_gate_wake_lead,
    gcl_write,
    gcl_index,
    gcl_entry,
    gcl_commit,
    gsc_commit_pending,
    gsc_swap_armed,
    gsc_realigning,
    gsc_status,
    gsc_swap_done,
    ets_valid,
    ets_ready,
    ets_data,
    evt_port,
    evt_rx_length,
    evt_learn_fail,
    evt_frer_latent,
    bank_sleep,
    bank_usable,
    free_cells,
    free_desc
);

  `include "pgt_defs.vh"
  `include "pgt_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_STRAP_WIDTH-1:0] strap;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PGT_APB_ADDR_WIDTH-1:0] paddr;
  input wire [PGT_APB_DATA_WIDTH-1:0] pwdata;
  input wire [PGT_APB_DATA_WIDTH/8-1:0] pstrb;
  output wire [PGT_APB_DATA_WIDTH-1:0] prdata;
  output wire pready;
  output reg pslverr;
  output wire irq;

  // Configuration
  output reg cfg_learn_enable;
  output reg cfg_aging_enable;
  output reg [PGT_PORTS-1:0] cfg_port_enable;
  output reg [PGT_PORTS-1:0] cfg_port_role;
  output reg [PGT_AGE_PERIOD_WIDTH-1:0] cfg_age_period;
  output wire [PGT_PORTS*PGT_VID_WIDTH-1:0] cfg_pvid;
  output wire [PGT_PORTS*PGT_PCP_WIDTH-1:0] cfg_pcp;
  output wire [PGT_PORTS-1:0] cfg_port_learn;
  output wire [PGT_PORTS*PGT_CLASSES-1:0] cfg_path_map;
  output wire [PGT_PORTS*PGT_PORTS-1:0] cfg_nonstream_mask;
  output wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] cfg_queue_threshold;
  output reg [PGT_FREE_CELLS_WIDTH-1:0] cfg_bank_low;
  output reg [PGT_FREE_CELLS_WIDTH-1:0] cfg_bank_high;
  output reg [PGT_BANK_TIMER_WIDTH-1:0] cfg_bank_wake_lead;
  output reg [PGT_BANK_TIMER_WIDTH-1:0] cfg_bank_holdoff;
  output reg [PGT_FRER_TICK_WIDTH-1:0] cfg_frer_tick;
  output reg [PGT_FRER_LATENT_WIDTH-1:0] cfg_frer_latent;
  output reg [PGT_MIN_SLEEP_WIDTH-1:0] cfg_min_sleep;

  // Address table access
  output reg atbl_cmd_valid;
  output reg [PGT_TBL_OP_WIDTH-1:0] atbl_cmd_op;
  output reg [PGT_ATBL_SET_WIDTH-1:0] atbl_cmd_set;
  output reg [PGT_ATBL_WAY_WIDTH-1:0] atbl_cmd_way;
  output wire [PGT_ATE_WIDTH-1:0] atbl_cmd_entry;
  input wire atbl_cmd_done;
  input wire [PGT_ATE_WIDTH-1:0] atbl_rsp_entry;
  input wire atbl_rsp_hit;
  input wire [PGT_ATBL_SET_WIDTH-1:0] atbl_rsp_set;
  input wire [PGT_ATBL_WAY_WIDTH-1:0] atbl_rsp_way;

  // Stream table access
  output reg stbl_cmd_valid;
  output reg [PGT_TBL_OP_WIDTH-1:0] stbl_cmd_op;
  output reg [PGT_STBL_SET_WIDTH-1:0] stbl_cmd_set;
  output reg [PGT_STBL_WAY_WIDTH-1:0] stbl_cmd_way;
  output wire [PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  input wire stbl_cmd_done;
  input wire [PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  input wire stbl_rsp_hit;
  input wire [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set;
  input wire [PGT_STBL_WAY_WIDTH-1:0] stbl_rsp_way;
  input wire [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_a;
  input wire [PGT_STBL_WAYS-1:0] stbl_rsp_invalid_a;
  input wire [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_b;
  input wire [PGT_STBL_WAYS-1:0] stbl_rsp_invalid_b;

  // FRER access
  output reg frer_cmd_valid;
  output reg [PGT_FRER_OP_WIDTH-1:0] frer_cmd_op;
  output reg [PGT_STREAM_WIDTH-1:0] frer_cmd_handle;
  output reg [PGT_FRER_SELECT_WIDTH-1:0] frer_cmd_counter;
  output reg [PGT_FRER_CFG_WIDTH-1:0] frer_cmd_cfg;
  input wire frer_cmd_done;
  input wire [PGT_FRER_CFG_WIDTH-1:0] frer_rsp_cfg;
  input wire [PGT_FRER_STATE_WIDTH-1:0] frer_rsp_state;
  input wire [PGT_FRC_WIDTH-1:0] frer_rsp_count;

  // Gate lists
  output wire [PGT_PORTS-1:0] cfg_gate_enable;
  output wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] cfg_gate_base;
  output wire [PGT_PORTS*PGT_GATE_NS_WIDTH-1:0] cfg_gate_cycle;
  output wire [PGT_PORTS*PGT_GATE_LENGTH_WIDTH-1:0] cfg_gate_length;
  output wire [PGT_PORTS*PGT_GATE_NS_WIDTH-1:0] cfg_gate_hold_advance;
  output wire [PGT_PORTS*PGT_GATE_NS_WIDTH-1:0] cfg_gate_wake_lead;
  output wire [PGT_PORTS-1:0] gcl_write;
  output wire [PGT_PORTS*PGT_GCL_INDEX_WIDTH-1:0] gcl_index;
  output wire [PGT_PORTS*PGT_GCL_WIDTH-1:0] gcl_entry;
  output wire [PGT_PORTS-1:0] gcl_commit;
  input wire [PGT_PORTS-1:0] gsc_commit_pending;
  input wire [PGT_PORTS-1:0] gsc_swap_armed;
  input wire [PGT_PORTS-1:0] gsc_realigning;
  input wire [PGT_PORTS*PGT_GATE_STATUS_WIDTH-1:0] gsc_status;
  input wire [PGT_PORTS-1:0] gsc_swap_done;

  // Egress timestamps
  input wire [PGT_PORTS-1:0] ets_valid;
  output wire [PGT_PORTS-1:0] ets_ready;
  input wire [PGT_PORTS*PGT_ETS_WIDTH-1:0] ets_data;

  // Events and status
  input wire [PGT_PORTS*PGT_CNT_PER_PORT-1:0] evt_port;
  input wire [PGT_PORTS*PGT_LENGTH_WIDTH-1:0] evt_rx_length;
  input wire evt_learn_fail;
  input wire evt_frer_latent;
  input wire [PGT_BANKS-1:0] bank_sleep;
  input wire [PGT_BANKS-1:0] bank_usable;
  input wire [PGT_FREE_CELLS_WIDTH-1:0] free_cells;
  input wire [PGT_FREE_DESC_WIDTH-1:0] free_desc;

  localparam integer IRQ_BITS = 13;

  // Strap capture and access gating
  reg        init_done_q;
  reg [ 1:0] strap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      strap_q <= 2'd0;
    end else if (!init_done_q) begin
      init_done_q <= 1'b1;
      strap_q <= strap;
    end
  end

  // Take the reserved strap value 3 as the zone strap
  wire strap_zone = strap[1];
  wire [1:0] strap_now = init_done_q ? strap_q : strap;
  wire [7:0] port_role_strap = strap_zone ? 8'h03 : 8'hFF;

  // Decode the access
  wire        setup_phase = psel && !penable;
  wire        access_phase = psel && penable && init_done_q;

  // Sample the access again in the strap cycle. Its setup phase may have
  // fallen in reset, when the sampling flops could not load.
  wire        sample_phase = setup_phase || (psel && penable && !init_done_q);
  wire [15:0] word_address = {paddr[15:2], 2'b00};
  wire [ 2:0] port_field_global = paddr[4:2];
  wire [ 5:0] queue_field = paddr[7:2];
  wire [ 2:0] port_field_ets = paddr[7:5];
  wire [ 4:0] ets_offset = paddr[4:0];
  wire [ 2:0] port_field_block = paddr[8:6];
  wire [ 5:0] block_offset = paddr[5:0];

  wire in_port_cfg = (word_address[15:5] == PGT_REG_PORT_CFG[15:5]);
  wire in_nonstream = (word_address[15:5] == PGT_REG_NONSTREAM_MASK[15:5]);
  wire in_threshold = (word_address[15:8] == PGT_REG_QUEUE_THRESHOLD[15:8]);
  wire in_ets = (word_address[15:8] == PGT_REG_ETS[15:8]) && (ets_offset <= PGT_REG_ETS_DATA3[4:0]);
  wire in_gate = (word_address[15:9] == PGT_REG_GATE[15:9]) &&
      (block_offset <= PGT_REG_GATE_STATUS[5:0]);
  wire in_counter = (word_address[15:9] == PGT_REG_COUNTERS[15:9]) &&
      ({28'd0, block_offset[5:2]} < PGT_CNT_PER_PORT);

  reg  global_hit;
  always @(*) begin
    case (word_address)
      PGT_REG_ID, PGT_REG_CTRL, PGT_REG_PORT_ENABLE, PGT_REG_PORT_ROLE, PGT_REG_IRQ_STATUS,
      PGT_REG_IRQ_ENABLE, PGT_REG_AGE_PERIOD, PGT_REG_LEARN_FAIL, PGT_REG_BANK_MARKS,
      PGT_REG_BANK_TIMING, PGT_REG_BANK_STATUS, PGT_REG_FRER_TICK, PGT_REG_FRER_LATENT,
      PGT_REG_FREE_CELLS, PGT_REG_FREE_DESC, PGT_REG_MIN_SLEEP, PGT_REG_ATBL_CMD,
      PGT_REG_ATBL_DATA0, PGT_REG_ATBL_DATA1, PGT_REG_ATBL_DATA2, PGT_REG_STBL_CMD,
      PGT_REG_STBL_DATA0, PGT_REG_STBL_DATA1, PGT_REG_STBL_DATA2, PGT_REG_STBL_FIND,
      PGT_REG_FRER_CMD, PGT_REG_FRER_CFG, PGT_REG_FRER_STATE, PGT_REG_FRER_COUNT:
      global_hit = 1'b1;
      default: global_hit = 1'b0;
    endcase
  end

  reg atbl_busy_q;
  reg stbl_busy_q;
  reg frer_busy_q;

  wire mapped = global_hit || in_port_cfg || in_nonstream || in_threshold || in_ets || in_gate ||
      in_counter;

  // Refuse a command register write while its command runs
  wire busy_conflict = pwrite && (((word_address == PGT_REG_ATBL_CMD) && atbl_busy_q) ||
      ((word_address == PGT_REG_STBL_CMD) && stbl_busy_q) ||
      ((word_address == PGT_REG_FRER_CMD) && frer_busy_q));

  wire access_error = !mapped || (paddr[1:0] != 2'b00) || (pwrite && (pstrb != 4'hF)) ||
      busy_conflict;

  assign pready = init_done_q;

  // Hold the error decision
  reg error_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else if (sample_phase) begin
      error_q <= access_error;
    end
  end

  wire write_strobe = access_phase && pwrite && !error_q;
  wire read_strobe = access_phase && !pwrite && !error_q;

  // Global registers
  reg [IRQ_BITS-1:0] irq_enable_q;
  reg [12:8] irq_sticky_q;
  reg [31:0] learn_fail_q;
  reg [31:0] atbl_data0_q;
  reg [31:0] atbl_data1_q;
  reg [31:0] atbl_data2_q;
  reg [31:0] stbl_data0_q;
  reg [31:0] stbl_data1_q;
  reg [31:0] stbl_data2_q;
  reg        atbl_hit_q;
  reg        stbl_hit_q;
  reg [31:0] stbl_find_q;
  reg [31:0] frer_cfg_q;
  reg [31:0] frer_state_q;
  reg [31:0] frer_count_q;

  // Raise a FRER tick shorter than a scan to the shortest one. Zero is kept,
  // because it stops the ticks.
  wire [23:0] frer_tick_write = ((pwdata[23:0] != 24'd0) && (pwdata[23:0] < PGT_FRER_TICK_MIN)) ?
      PGT_FRER_TICK_MIN : pwdata[23:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_learn_enable <= 1'b1;
      cfg_aging_enable <= 1'b1;
      cfg_port_enable <= 8'h00;
      cfg_port_role <= 8'h00;
      cfg_age_period <= 24'h010000;
      cfg_bank_low <= 11'd64;
      cfg_bank_high <= 11'd192;
      cfg_bank_wake_lead <= 8'd16;
      cfg_bank_holdoff <= 8'd64;
      cfg_frer_tick <= 24'd600000;
      cfg_frer_latent <= {16'd16, 16'd1000};
      cfg_min_sleep <= 24'd10000;
      irq_enable_q <= {IRQ_BITS{1'b0}};
    end else if (!init_done_q) begin
      cfg_port_role <= port_role_strap;
    end else if (write_strobe) begin
      case (word_address)
        PGT_REG_CTRL: begin
          cfg_learn_enable <= pwdata[0];
          cfg_aging_enable <= pwdata[1];
        end
        PGT_REG_PORT_ENABLE: cfg_port_enable <= pwdata[7:0];
        PGT_REG_PORT_ROLE: cfg_port_role <= pwdata[7:0];
        PGT_REG_IRQ_ENABLE: irq_enable_q <= pwdata[IRQ_BITS-1:0];
        PGT_REG_AGE_PERIOD: cfg_age_period <= pwdata[23:0];
        PGT_REG_BANK_MARKS: begin
          cfg_bank_low <= pwdata[10:0];
          cfg_bank_high <= pwdata[26:16];
        end
        PGT_REG_BANK_TIMING: begin
          cfg_bank_wake_lead <= pwdata[7:0];
          cfg_bank_holdoff <= pwdata[23:16];
        end
        PGT_REG_FRER_TICK: cfg_frer_tick <= frer_tick_write;
        PGT_REG_FRER_LATENT: cfg_frer_latent <= pwdata;
        PGT_REG_MIN_SLEEP: cfg_min_sleep <= pwdata[23:0];
        default: ;
      endcase
    end
  end

  // Per-port and per-queue registers
  reg [31:0] port_cfg_q[0:PGT_PORTS-1];
  reg [ 7:0] nonstream_q[0:PGT_PORTS-1];
  wire [PGT_PORTS*PGT_PORTS-1:0] nonstream_strap;
  reg [10:0] threshold_q[0:PGT_QUEUES-1];

  genvar gp;
  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_cfg_q[gp] <= {7'd0, 1'b1, 8'd0, 4'd0, 12'd1};
          nonstream_q[gp] <= 8'h00;
        end else if (!init_done_q) begin
          nonstream_q[gp] <= nonstream_strap[gp*PGT_PORTS+:PGT_PORTS];
        end else if (write_strobe && in_port_cfg && (port_field_global == gp)) begin
          port_cfg_q[gp] <= {7'd0, pwdata[24:16], 1'b0, pwdata[14:0]};
        end else if (write_strobe && in_nonstream && (port_field_global == gp)) begin
          nonstream_q[gp] <= pwdata[7:0];
        end
      end

      assign cfg_pvid[gp*PGT_VID_WIDTH+:PGT_VID_WIDTH] = port_cfg_q[gp][11:0];
      assign cfg_pcp[gp*PGT_PCP_WIDTH+:PGT_PCP_WIDTH] = port_cfg_q[gp][14:12];
      assign cfg_path_map[gp*PGT_CLASSES+:PGT_CLASSES] = port_cfg_q[gp][23:16];
      assign cfg_port_learn[gp] = port_cfg_q[gp][24];
      assign nonstream_strap[gp*PGT_PORTS+:PGT_PORTS] = !strap_zone ? 8'hFF :
          ((gp == 1) ? 8'hFC : 8'hFD);
      assign cfg_nonstream_mask[gp*PGT_PORTS+:PGT_PORTS] = nonstream_q[gp];
    end

    for (gp = 0; gp < PGT_QUEUES; gp = gp + 1) begin : g_queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          threshold_q[gp] <= 11'd256;
        end else if (write_strobe && in_threshold && (queue_field == gp)) begin
          threshold_q[gp] <= pwdata[10:0];
        end
      end

      assign cfg_queue_threshold[gp*PGT_QUEUE_CELLS_WIDTH+:PGT_QUEUE_CELLS_WIDTH] = threshold_q[gp];
    end
  endgenerate

  // Table commands
  assign atbl_cmd_entry = {
    atbl_data2_q[10:8], atbl_data2_q[7:0], atbl_data1_q[27:16], atbl_data1_q[15:0], atbl_data0_q
  };
  assign stbl_cmd_entry = {
    stbl_data1_q[31], stbl_data2_q[15:8], stbl_data2_q[7:0], stbl_data1_q[27:16],
    stbl_data1_q[15:0], stbl_data0_q
  };

  wire atbl_cmd_write = write_strobe && (word_address == PGT_REG_ATBL_CMD) && (pwdata[25:24] != 2'd0);
  wire stbl_cmd_write = write_strobe && (word_address == PGT_REG_STBL_CMD) &&
      (pwdata[25:24] != 2'd0);
  wire frer_cmd_write = write_strobe && (word_address == PGT_REG_FRER_CMD) && (pwdata[25:24] != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atbl_cmd_valid <= 1'b0;
      atbl_cmd_op <= 2'd0;
      atbl_cmd_set <= 9'd0;
      atbl_cmd_way <= 2'd0;
      atbl_busy_q <= 1'b0;
      atbl_hit_q <= 1'b0;
      atbl_data0_q <= 32'd0;
      atbl_data1_q <= 32'd0;
      atbl_data2_q <= 32'd0;
    end else begin
      atbl_cmd_valid <= atbl_cmd_write;

      // Start a command
      if (atbl_cmd_write) begin
        atbl_cmd_op <= pwdata[25:24];
        atbl_cmd_set <= pwdata[8:0];
        atbl_cmd_way <= pwdata[17:16];
        atbl_busy_q <= 1'b1;
      end

      // Take the response
      if (atbl_cmd_done) begin
        atbl_busy_q <= 1'b0;
        if (atbl_cmd_op != PGT_TBL_OP_WRITE) begin
          atbl_hit_q <= atbl_rsp_hit;
          atbl_cmd_set <= atbl_rsp_set;
          atbl_cmd_way <= atbl_rsp_way;
          atbl_data0_q <= atbl_rsp_entry[31:0];
          atbl_data1_q <= {4'd0, atbl_rsp_entry[59:48], atbl_rsp_entry[47:32]};
          atbl_data2_q <= {21'd0, atbl_rsp_entry[70:60]};
        end
      end else if (write_strobe && !atbl_busy_q) begin
        case (word_address)
          PGT_REG_ATBL_DATA0: atbl_data0_q <= pwdata;
          PGT_REG_ATBL_DATA1: atbl_data1_q <= {4'd0, pwdata[27:0]};
          PGT_REG_ATBL_DATA2: atbl_data2_q <= {21'd0, pwdata[10:0]};
          default: ;
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stbl_cmd_valid <= 1'b0;
      stbl_cmd_op <= 2'd0;
      stbl_cmd_set <= 7'd0;
      stbl_cmd_way <= 2'd0;
      stbl_busy_q <= 1'b0;
      stbl_hit_q <= 1'b0;
      stbl_find_q <= 32'd0;
      stbl_data0_q <= 32'd0;
      stbl_data1_q <= 32'd0;
      stbl_data2_q <= 32'd0;
    end else begin
      stbl_cmd_valid <= stbl_cmd_write;

      // Start a command
      if (stbl_cmd_write) begin
        stbl_cmd_op <= pwdata[25:24];
        stbl_cmd_set <= pwdata[6:0];
        stbl_cmd_way <= pwdata[17:16];
        stbl_busy_q <= 1'b1;
      end

      // Take the response
      if (stbl_cmd_done) begin
        stbl_busy_q <= 1'b0;
        if (stbl_cmd_op == PGT_TBL_OP_FIND) begin
          stbl_find_q <= {
            4'd0, stbl_rsp_invalid_b, 1'b0, stbl_rsp_set_b, 4'd0, stbl_rsp_invalid_a, 1'b0,
            stbl_rsp_set_a
          };
        end
        if (stbl_cmd_op != PGT_TBL_OP_WRITE) begin
          stbl_hit_q <= stbl_rsp_hit;
          stbl_cmd_set <= stbl_rsp_set;
          stbl_cmd_way <= stbl_rsp_way;
          stbl_data0_q <= stbl_rsp_entry[31:0];
          stbl_data1_q <= {stbl_rsp_entry[76], 3'd0, stbl_rsp_entry[59:48], stbl_rsp_entry[47:32]};
          stbl_data2_q <= {16'd0, stbl_rsp_entry[75:68], stbl_rsp_entry[67:60]};
        end
      end else if (write_strobe && !stbl_busy_q) begin
        case (word_address)
          PGT_REG_STBL_DATA0: stbl_data0_q <= pwdata;
          PGT_REG_STBL_DATA1: stbl_data1_q <= {pwdata[31], 3'd0, pwdata[27:0]};
          PGT_REG_STBL_DATA2: stbl_data2_q <= {16'd0, pwdata[15:0]};
          default: ;
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frer_cmd_valid <= 1'b0;
      frer_cmd_op <= 2'd0;
      frer_cmd_handle <= 8'd0;
      frer_cmd_counter <= 4'd0;
      frer_cmd_cfg <= 32'd0;
      frer_busy_q <= 1'b0;
      frer_cfg_q <= 32'd0;
      frer_state_q <= 32'd0;
      frer_count_q <= 32'd0;
    end else begin
      frer_cmd_valid <= frer_cmd_write;

      // Start a command
      if (frer_cmd_write) begin
        frer_cmd_op <= pwdata[25:24];
        frer_cmd_handle <= pwdata[7:0];
        frer_cmd_counter <= pwdata[19:16];
        frer_cmd_cfg <= frer_cfg_q;
        frer_busy_q <= 1'b1;
      end

      // Take the response
      if (frer_cmd_done) begin
        frer_busy_q <= 1'b0;
        if (frer_cmd_op == PGT_TBL_OP_READ) begin
          frer_cfg_q <= frer_rsp_cfg;
          frer_state_q <= frer_rsp_state;
          frer_count_q <= frer_rsp_count;
        end
      end else if (write_strobe && !frer_busy_q && (word_address == PGT_REG_FRER_CFG)) begin
        frer_cfg_q <= {pwdata[31:16], 3'd0, pwdata[12:8], 6'd0, pwdata[1:0]};
      end
    end
  end

  // Gate register blocks
  wire [31:0] gate_read[0:PGT_PORTS-1];

  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_gate
      pgt_reg_gate u_gate (
          .clk              (clk),
          .rst_n            (rst_n),
          .write            (write_strobe && in_gate && (port_field_block == gp)),
          .offset           (block_offset),
          .write_data       (pwdata),
          .read_data        (gate_read[gp]),
          .gate_enable      (cfg_gate_enable[gp]),
          .gate_base        (cfg_gate_base[gp*PGT_TIME_WIDTH+:PGT_TIME_WIDTH]),
          .gate_cycle       (cfg_gate_cycle[gp*32+:32]),
          .gate_length      (cfg_gate_length[gp*7+:7]),
          .gate_hold_advance(cfg_gate_hold_advance[gp*32+:32]),
          .gate_wake_lead   (cfg_gate_wake_lead[gp*32+:32]),
          .gcl_write        (gcl_write[gp]),
          .gcl_index        (gcl_index[gp*PGT_GCL_INDEX_WIDTH+:PGT_GCL_INDEX_WIDTH]),
          .gcl_entry        (gcl_entry[gp*PGT_GCL_WIDTH+:PGT_GCL_WIDTH]),
          .gcl_commit       (gcl_commit[gp]),
          .commit_pending   (gsc_commit_pending[gp]),
          .swap_armed       (gsc_swap_armed[gp]),
          .realigning       (gsc_realigning[gp]),
          .status           (gsc_status[gp*11+:11])
      );
    end
  endgenerate

  // Egress timestamp holding registers
  reg [PGT_ETS_WIDTH-1:0] ets_hold_q[0:PGT_PORTS-1];
  reg [PGT_PORTS-1:0] ets_full_q;

  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_ets
      wire pop = read_strobe && in_ets && (port_field_ets == gp) &&
          (ets_offset == PGT_REG_ETS_DATA3[4:0]);

      assign ets_ready[gp] = !ets_full_q[gp];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ets_full_q[gp] <= 1'b0;
          ets_hold_q[gp] <= {PGT_ETS_WIDTH{1'b0}};
        end else if (ets_valid[gp] && !ets_full_q[gp]) begin
          ets_full_q[gp] <= 1'b1;
          ets_hold_q[gp] <= ets_data[gp*PGT_ETS_WIDTH+:PGT_ETS_WIDTH];
        end else if (pop) begin
          ets_full_q[gp] <= 1'b0;
        end
      end
    end
  endgenerate

  // Counters, read from their RAM before the access phase
  wire [31:0] counter_value;
  wire        counter_request = sample_phase && in_counter && !pwrite;
  reg         counter_read_q;

  pgt_reg_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .evt_port     (evt_port),
      .evt_rx_length(evt_rx_length),
      .read_request (counter_request),
      .read_port    (port_field_block),
      .read_index   (block_offset[5:2]),
      .read_value   (counter_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_fail_q <= 32'd0;
    end else if (evt_learn_fail) begin
      learn_fail_q <= learn_fail_q + 32'd1;
    end
  end

  // Interrupt
  wire [PGT_PORTS-1:0] rx_error_event;
  wire [PGT_PORTS-1:0] drop_event;

  generate
    for (gp = 0; gp < PGT_PORTS; gp = gp + 1) begin : g_irq
      wire [PGT_CNT_PER_PORT-1:0] port_events = evt_port[gp*PGT_CNT_PER_PORT+:PGT_CNT_PER_PORT];

      assign rx_error_event[gp] = port_events[PGT_CNT_RX_ERROR] || port_events[PGT_CNT_RX_RUNT] ||
          port_events[PGT_CNT_RX_OVERSIZE] || port_events[PGT_CNT_RX_TRUNCATED] ||
          port_events[PGT_CNT_RX_NO_CELL];
      assign drop_event[gp] = port_events[PGT_CNT_DROP_QUEUE] || port_events[PGT_CNT_DROP_DESC] ||
          port_events[PGT_CNT_DROP_NO_PORT];
    end
  endgenerate

  wire [12:8] irq_set = {|rx_error_event, |drop_event, |gsc_swap_done, evt_frer_latent, evt_learn_fail};
  wire [IRQ_BITS-1:0] irq_status = {irq_sticky_q, ets_full_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sticky_q <= 5'd0;
    end else if (write_strobe && (word_address == PGT_REG_IRQ_STATUS)) begin
      irq_sticky_q <= (irq_sticky_q & ~pwdata[12:8]) | irq_set;
    end else begin
      irq_sticky_q <= irq_sticky_q | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable_q);

  // Read data. A read set up in the strap cycle returns the values loaded at
  // its end, as if it had not waited.
  reg [31:0] read_mux;
  always @(*) begin
    read_mux = 32'd0;
    if (in_port_cfg) begin
      read_mux = port_cfg_q[port_field_global];
    end else if (in_nonstream) begin
      read_mux = {24'd0, init_done_q ? nonstream_q[port_field_global] :
          nonstream_strap[port_field_global*PGT_PORTS+:PGT_PORTS]};
    end else if (in_threshold) begin
      read_mux = {21'd0, threshold_q[queue_field]};
    end else if (in_ets) begin
      case (ets_offset)
        PGT_REG_ETS_STATUS[4:0]: read_mux = {31'd0, ets_full_q[port_field_ets]};
        PGT_REG_ETS_DATA0[4:0]: read_mux = ets_hold_q[port_field_ets][31:0];
        PGT_REG_ETS_DATA1[4:0]: read_mux = ets_hold_q[port_field_ets][63:32];
        PGT_REG_ETS_DATA2[4:0]:
        read_mux = {
          12'd0,
          ets_hold_q[port_field_ets][PGT_ETS_PATH],
          ets_hold_q[port_field_ets][PGT_ETS_CLASS_LSB+:PGT_CLASS_WIDTH],
          ets_hold_q[port_field_ets][79:64]
        };
        default:
        read_mux = ets_full_q[port_field_ets] ?
            ets_hold_q[port_field_ets][PGT_ETS_INGRESS_NS_LSB+:PGT_NS_WIDTH] : 32'd0;
      endcase
    end else if (in_gate) begin
      read_mux = gate_read[port_field_block];
    end else begin
      case (word_address)
        PGT_REG_ID: read_mux = {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, strap_now};
        PGT_REG_CTRL: read_mux = {30'd0, cfg_aging_enable, cfg_learn_enable};
        PGT_REG_PORT_ENABLE: read_mux = {24'd0, cfg_port_enable};
        PGT_REG_PORT_ROLE: read_mux = {24'd0, init_done_q ? cfg_port_role : port_role_strap};
        PGT_REG_IRQ_STATUS: read_mux = {19'd0, irq_status};
        PGT_REG_IRQ_ENABLE: read_mux = {19'd0, irq_enable_q};
        PGT_REG_AGE_PERIOD: read_mux = {8'd0, cfg_age_period};
        PGT_REG_LEARN_FAIL: read_mux = learn_fail_q;
        PGT_REG_BANK_MARKS: read_mux = {5'd0, cfg_bank_high, 5'd0, cfg_bank_low};
        PGT_REG_BANK_TIMING: read_mux = {8'd0, cfg_bank_holdoff, 8'd0, cfg_bank_wake_lead};
        PGT_REG_BANK_STATUS: read_mux = {16'd0, bank_usable, bank_sleep};
        PGT_REG_FRER_TICK: read_mux = {8'd0, cfg_frer_tick};
        PGT_REG_FRER_LATENT: read_mux = cfg_frer_latent;
        PGT_REG_FREE_CELLS: read_mux = {21'd0, free_cells};
        PGT_REG_FREE_DESC: read_mux = {20'd0, free_desc};
        PGT_REG_MIN_SLEEP: read_mux = {8'd0, cfg_min_sleep};
        PGT_REG_ATBL_CMD:
        read_mux = {atbl_busy_q, atbl_hit_q, 4'd0, atbl_cmd_op, 6'd0, atbl_cmd_way, 7'd0, atbl_cmd_set};
        PGT_REG_ATBL_DATA0: read_mux = atbl_data0_q;
        PGT_REG_ATBL_DATA1: read_mux = atbl_data1_q;
        PGT_REG_ATBL_DATA2: read_mux = atbl_data2_q;
        PGT_REG_STBL_CMD:
        read_mux = {stbl_busy_q, stbl_hit_q, 4'd0, stbl_cmd_op, 6'd0, stbl_cmd_way, 9'd0, stbl_cmd_set};
        PGT_REG_STBL_DATA0: read_mux = stbl_data0_q;
        PGT_REG_STBL_DATA1: read_mux = stbl_data1_q;
        PGT_REG_STBL_DATA2: read_mux = stbl_data2_q;
        PGT_REG_STBL_FIND: read_mux = stbl_find_q;
        PGT_REG_FRER_CMD:
        read_mux = {
          frer_busy_q, 5'd0, frer_cmd_op, 4'd0, frer_cmd_counter, 8'd0, frer_cmd_handle
        };
        PGT_REG_FRER_CFG: read_mux = frer_cfg_q;
        PGT_REG_FRER_STATE: read_mux = frer_state_q;
        PGT_REG_FRER_COUNT: read_mux = frer_count_q;
        default: read_mux = 32'd0;
      endcase
    end
  end

  // Register read data
  reg [31:0] read_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q    <= 32'd0;
      counter_read_q <= 1'b0;
    end else if (sample_phase) begin
      read_data_q    <= access_error ? 32'd0 : read_mux;
      counter_read_q <= counter_request && !access_error;
    end
  end

  assign prdata = counter_read_q ? counter_value : read_data_q;

  always @(*) begin
    pslverr = access_phase && error_q;
  end

endmodule
