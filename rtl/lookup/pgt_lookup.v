// Address and stream lookup

module pgt_lookup (
    clk,
    rst_n,
    lkp_req_valid,
    lkp_req_ready,
    lkp_req_learn,
    lkp_req_mac,
    lkp_req_vid,
    lkp_rsp_valid,
    lkp_rsp_mask,
    lkp_rsp_stream_hit,
    lkp_rsp_handle,
    cfg_aging_enable,
    cfg_age_period,
    age_tick,
    cfg_nonstream_mask,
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
    evt_learn_fail,
    evt_flooded,
    evt_filtered,
    lkp_busy
);

  `include "pgt_defs.vh"

  localparam integer KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;
  localparam integer ROW_WIDTH = PGT_ATBL_WAYS * PGT_ATE_WIDTH;
  localparam integer SLICE_WIDTH = 128;
  localparam integer SLICES = (ROW_WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;
  localparam integer PAD_WIDTH = SLICES * SLICE_WIDTH - ROW_WIDTH;
  localparam integer INFLIGHT_WIDTH = 3;
  localparam integer RESULT_DEPTH = 1 << INFLIGHT_WIDTH;
  localparam integer RESULT_WIDTH = PGT_PORT_WIDTH + 2 + PGT_PORTS;

  input wire clk;
  input wire rst_n;
  input wire [PGT_PORTS-1:0] lkp_req_valid;
  output wire [PGT_PORTS-1:0] lkp_req_ready;
  input wire [PGT_PORTS-1:0] lkp_req_learn;
  input wire [PGT_PORTS*PGT_MAC_WIDTH-1:0] lkp_req_mac;
  input wire [PGT_PORTS*PGT_VID_WIDTH-1:0] lkp_req_vid;
  output wire [PGT_PORTS-1:0] lkp_rsp_valid;
  output wire [PGT_PORTS*PGT_PORTS-1:0] lkp_rsp_mask;
  output wire [PGT_PORTS-1:0] lkp_rsp_stream_hit;
  output wire [PGT_PORTS*PGT_STREAM_WIDTH-1:0] lkp_rsp_handle;
  input wire cfg_aging_enable;
  input wire [PGT_AGE_PERIOD_WIDTH-1:0] cfg_age_period;
  input wire age_tick;
  input wire [PGT_PORTS*PGT_PORTS-1:0] cfg_nonstream_mask;
  input wire atbl_cmd_valid;
  input wire [PGT_TBL_OP_WIDTH-1:0] atbl_cmd_op;
  input wire [PGT_ATBL_SET_WIDTH-1:0] atbl_cmd_set;
  input wire [PGT_ATBL_WAY_WIDTH-1:0] atbl_cmd_way;
  input wire [PGT_ATE_WIDTH-1:0] atbl_cmd_entry;
  output wire atbl_cmd_done;
  output wire [PGT_ATE_WIDTH-1:0] atbl_rsp_entry;
  output wire atbl_rsp_hit;
  output wire [PGT_ATBL_SET_WIDTH-1:0] atbl_rsp_set;
  output wire [PGT_ATBL_WAY_WIDTH-1:0] atbl_rsp_way;
  input wire stbl_cmd_valid;
  input wire [PGT_TBL_OP_WIDTH-1:0] stbl_cmd_op;
  input wire [PGT_STBL_SET_WIDTH-1:0] stbl_cmd_set;
  input wire [PGT_STBL_WAY_WIDTH-1:0] stbl_cmd_way;
  input wire [PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  output wire stbl_cmd_done;
  output wire [PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  output wire stbl_rsp_hit;
  output wire [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set;
  output wire [PGT_STBL_WAY_WIDTH-1:0] stbl_rsp_way;
  output wire [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_a;
  output wire [PGT_STBL_WAYS-1:0] stbl_rsp_invalid_a;
  output wire [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_b;
  output wire [PGT_STBL_WAYS-1:0] stbl_rsp_invalid_b;
  output wire evt_learn_fail;
  output reg [PGT_PORTS-1:0] evt_flooded;
  output reg [PGT_PORTS-1:0] evt_filtered;
  output wire lkp_busy;

  // Stream search
  wire                          match_valid;
  wire                          match_ready;
  wire [         KEY_WIDTH-1:0] match_key;
  wire                          stream_valid;
  wire                          stream_hit;
  wire [         PGT_PORTS-1:0] stream_mask;
  wire [  PGT_STREAM_WIDTH-1:0] stream_handle;
  wire                          stream_busy;
  reg  [      INFLIGHT_WIDTH:0] inflight;

  // Address table result
  wire                          result_valid_s4;
  wire [    PGT_PORT_WIDTH-1:0] result_port_s4;
  wire                          result_group_s4;
  wire                          result_hit_s4;
  wire [         PGT_PORTS-1:0] result_mask_s4;

  // Address results waiting for their stream result
  reg  [      RESULT_WIDTH-1:0] result_fifo            [0:RESULT_DEPTH-1];
  reg  [    INFLIGHT_WIDTH-1:0] result_write_index;
  reg  [    INFLIGHT_WIDTH-1:0] result_read_index;
  wire [      RESULT_WIDTH-1:0] result_head;
  wire [    PGT_PORT_WIDTH-1:0] head_port;
  wire                          head_group;
  wire                          head_hit;
  wire [         PGT_PORTS-1:0] head_mask;

  // Destination mask
  wire [         PGT_PORTS-1:0] ingress;
  reg  [         PGT_PORTS-1:0] nonstream;
  wire                          filtered;
  wire                          flooded;
  wire [         PGT_PORTS-1:0] mask;
  reg  [         PGT_PORTS-1:0] response_valid;
  reg  [         PGT_PORTS-1:0] response_mask;
  reg                           response_stream_hit;
  reg  [  PGT_STREAM_WIDTH-1:0] response_handle;

  // Address table RAM
  wire                          ram_enable;
  wire                          ram_write;
  wire [PGT_ATBL_SET_WIDTH-1:0] ram_address;
  wire [         ROW_WIDTH-1:0] ram_write_data;
  wire [         ROW_WIDTH-1:0] ram_read_data;
  wire [SLICES*SLICE_WIDTH-1:0] ram_write_wide;
  // Waived: the pad bits above the row are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLICES*SLICE_WIDTH-1:0] ram_read_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          table_busy;

  genvar slice;

  pgt_lookup_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .lkp_req_valid   (lkp_req_valid),
      .lkp_req_ready   (lkp_req_ready),
      .lkp_req_learn   (lkp_req_learn),
      .lkp_req_mac     (lkp_req_mac),
      .lkp_req_vid     (lkp_req_vid),
      .cfg_aging_enable(cfg_aging_enable),
      .cfg_age_period  (cfg_age_period),
      .age_tick        (age_tick),
      .atbl_cmd_valid  (atbl_cmd_valid),
      .atbl_cmd_op     (atbl_cmd_op),
      .atbl_cmd_set    (atbl_cmd_set),
      .atbl_cmd_way    (atbl_cmd_way),
      .atbl_cmd_entry  (atbl_cmd_entry),
      .atbl_cmd_done   (atbl_cmd_done),
      .atbl_rsp_entry  (atbl_rsp_entry),
      .atbl_rsp_hit    (atbl_rsp_hit),
      .atbl_rsp_set    (atbl_rsp_set),
      .atbl_rsp_way    (atbl_rsp_way),
      .evt_learn_fail  (evt_learn_fail),
      .match_valid     (match_valid),
      .match_ready     (match_ready),
      .match_key       (match_key),
      .result_valid_s4 (result_valid_s4),
      .result_port_s4  (result_port_s4),
      .result_group_s4 (result_group_s4),
      .result_hit_s4   (result_hit_s4),
      .result_mask_s4  (result_mask_s4),
      .ram_enable      (ram_enable),
      .ram_write       (ram_write),
      .ram_address     (ram_address),
      .ram_write_data  (ram_write_data),
      .ram_read_data   (ram_read_data),
      .table_busy      (table_busy)
  );

  pgt_lookup_stream u_stream (
      .clk               (clk),
      .rst_n             (rst_n),
      .match_valid       (match_valid),
      .match_ready       (match_ready),
      .match_key         (match_key),
      .stbl_cmd_valid    (stbl_cmd_valid),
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
      .stream_valid      (stream_valid),
      .stream_hit        (stream_hit),
      .stream_mask       (stream_mask),
      .stream_handle     (stream_handle),
      .stream_busy       (stream_busy)
  );

  // Count lookups from issue to response. The stream result follows its
  // lookup by a fixed six cycles and lookups issue at most every other
  // cycle, so no more than three are in flight, and the address result is
  // always queued two cycles before its stream result.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {(INFLIGHT_WIDTH + 1) {1'b0}};
    end else begin
      inflight <= inflight + {{INFLIGHT_WIDTH{1'b0}}, match_valid} -
          {{INFLIGHT_WIDTH{1'b0}}, stream_valid};
    end
  end

  // Split the set row over RAMs 128 bits wide, so each maps to a macro
  assign ram_write_wide = {{PAD_WIDTH{1'b0}}, ram_write_data};
  assign ram_read_data  = ram_read_wide[ROW_WIDTH-1:0];

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      pgt_ram_sp #(
          .WIDTH     (SLICE_WIDTH),
          .DEPTH     (PGT_ATBL_SETS),
          .ADDR_WIDTH(PGT_ATBL_SET_WIDTH)
      ) u_ram (
          .clk       (clk),
          .enable    (ram_enable),
          .write     (ram_write),
          .address   (ram_address),
          .write_data(ram_write_wide[slice*SLICE_WIDTH+:SLICE_WIDTH]),
          .read_data (ram_read_wide[slice*SLICE_WIDTH+:SLICE_WIDTH]),
          .sleep     (1'b0)
      );
    end
  endgenerate

  // Queue address results in request order
  always @(posedge clk) begin
    if (result_valid_s4) begin
      result_fifo[result_write_index] <= {result_mask_s4, result_hit_s4, result_group_s4, result_port_s4};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_write_index <= {INFLIGHT_WIDTH{1'b0}};
      result_read_index  <= {INFLIGHT_WIDTH{1'b0}};
    end else begin
      if (result_valid_s4) begin
        result_write_index <= result_write_index + 1'b1;
      end
      if (stream_valid) begin
        result_read_index <= result_read_index + 1'b1;
      end
    end
  end

  assign result_head = result_fifo[result_read_index];
  assign head_port   = result_head[0+:PGT_PORT_WIDTH];
  assign head_group  = result_head[PGT_PORT_WIDTH];
  assign head_hit    = result_head[PGT_PORT_WIDTH+1];
  assign head_mask   = result_head[PGT_PORT_WIDTH+2+:PGT_PORTS];

  // Pick the ingress port's non-stream mask
  assign ingress = {{(PGT_PORTS - 1) {1'b0}}, 1'b1} << head_port;

  always @(*) begin : select_nonstream
    integer port_index;
    nonstream = {PGT_PORTS{1'b0}};
    for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
      nonstream = nonstream |
          ({PGT_PORTS{ingress[port_index]}} & cfg_nonstream_mask[port_index*PGT_PORTS+:PGT_PORTS]);
    end
  end

  // Resolve the destination mask
  assign filtered = !stream_hit && head_hit && !head_group && (head_mask == ingress);
  assign flooded = !stream_hit && !head_hit;
  assign mask = stream_hit ? stream_mask :
      filtered ? {PGT_PORTS{1'b0}} :
      (head_hit ? head_mask : {PGT_PORTS{1'b1}}) & nonstream;

  // Register the response and its events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= {PGT_PORTS{1'b0}};
      evt_flooded  <= {PGT_PORTS{1'b0}};
      evt_filtered <= {PGT_PORTS{1'b0}};
    end else begin
      response_valid <= stream_valid ? ingress : {PGT_PORTS{1'b0}};
      evt_flooded  <= (stream_valid && flooded) ? ingress : {PGT_PORTS{1'b0}};
      evt_filtered <= (stream_valid && filtered) ? ingress : {PGT_PORTS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_mask       <= {PGT_PORTS{1'b0}};
      response_stream_hit <= 1'b0;
      response_handle     <= {PGT_STREAM_WIDTH{1'b0}};
    end else if (stream_valid) begin
      response_mask       <= mask;
      response_stream_hit <= stream_hit;
      response_handle     <= stream_hit ? stream_handle : {PGT_STREAM_WIDTH{1'b0}};
    end
  end

  // Every port sees the same payload beside its own valid
  assign lkp_rsp_valid      = response_valid;
  assign lkp_rsp_mask       = {PGT_PORTS{response_mask}};
  assign lkp_rsp_stream_hit = {PGT_PORTS{response_stream_hit}};
  assign lkp_rsp_handle     = {PGT_PORTS{response_handle}};

  // Report work in flight for the clock enable
  assign lkp_busy = table_busy | stream_busy | (|inflight) | (|response_valid) | (|evt_flooded) |
      (|evt_filtered);

endmodule
