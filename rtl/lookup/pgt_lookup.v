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
    stbl_cmd_index,
    stbl_cmd_entry,
    stbl_cmd_done,
    stbl_rsp_entry,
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
  input wire [23:0] cfg_age_period;
  input wire age_tick;
  input wire [PGT_PORTS*PGT_PORTS-1:0] cfg_nonstream_mask;
  input wire atbl_cmd_valid;
  input wire [1:0] atbl_cmd_op;
  input wire [PGT_ATBL_SET_WIDTH-1:0] atbl_cmd_set;
  input wire [PGT_ATBL_WAY_WIDTH-1:0] atbl_cmd_way;
  input wire [PGT_ATE_WIDTH-1:0] atbl_cmd_entry;
  output wire atbl_cmd_done;
  output wire [PGT_ATE_WIDTH-1:0] atbl_rsp_entry;
  output wire atbl_rsp_hit;
  output wire [PGT_ATBL_SET_WIDTH-1:0] atbl_rsp_set;
  output wire [PGT_ATBL_WAY_WIDTH-1:0] atbl_rsp_way;
  input wire stbl_cmd_valid;
  input wire [1:0] stbl_cmd_op;
  input wire [PGT_STREAM_WIDTH-1:0] stbl_cmd_index;
  input wire [PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  output wire stbl_cmd_done;
  output wire [PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  output wire evt_learn_fail;
  output reg [PGT_PORTS-1:0] evt_flooded;
  output reg [PGT_PORTS-1:0] evt_filtered;
  output wire lkp_busy;

  // Stream match
  wire                          match_valid;
  wire [         KEY_WIDTH-1:0] match_key;
  wire                          stream_hit_s4;
  wire [         PGT_PORTS-1:0] stream_mask_s4;
  wire [  PGT_STREAM_WIDTH-1:0] stream_handle_s4;

  // Address table result
  wire                          result_valid_s4;
  wire [    PGT_PORT_WIDTH-1:0] result_port_s4;
  wire                          result_group_s4;
  wire                          result_hit_s4;
  wire [         PGT_PORTS-1:0] result_mask_s4;

  // Destination mask
  wire [         PGT_PORTS-1:0] ingress_s4;
  reg  [         PGT_PORTS-1:0] nonstream_s4;
  wire                          filtered_s4;
  wire                          flooded_s4;
  wire [         PGT_PORTS-1:0] mask_s4;
  reg  [         PGT_PORTS-1:0] rsp_valid_s5;
  reg  [         PGT_PORTS-1:0] rsp_mask_s5;
  reg                           rsp_stream_hit_s5;
  reg  [  PGT_STREAM_WIDTH-1:0] rsp_handle_s5;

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
      .clk             (clk),
      .rst_n           (rst_n),
      .match_valid     (match_valid),
      .match_key       (match_key),
      .stbl_cmd_valid  (stbl_cmd_valid),
      .stbl_cmd_op     (stbl_cmd_op),
      .stbl_cmd_index  (stbl_cmd_index),
      .stbl_cmd_entry  (stbl_cmd_entry),
      .stbl_cmd_done   (stbl_cmd_done),
      .stbl_rsp_entry  (stbl_rsp_entry),
      .stream_hit_s4   (stream_hit_s4),
      .stream_mask_s4  (stream_mask_s4),
      .stream_handle_s4(stream_handle_s4)
  );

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

  // Pick the ingress port's non-stream mask
  assign ingress_s4 = {{(PGT_PORTS - 1) {1'b0}}, 1'b1} << result_port_s4;

  always @(*) begin : select_nonstream
    integer port_index;
    nonstream_s4 = {PGT_PORTS{1'b0}};
    for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
      nonstream_s4 = nonstream_s4 |
          ({PGT_PORTS{ingress_s4[port_index]}} & cfg_nonstream_mask[port_index*PGT_PORTS+:PGT_PORTS]);
    end
  end

  // Resolve the destination mask
  assign filtered_s4 = !stream_hit_s4 && result_hit_s4 && !result_group_s4 &&
      (result_mask_s4 == ingress_s4);
  assign flooded_s4 = !stream_hit_s4 && !result_hit_s4;
  assign mask_s4 = stream_hit_s4 ? stream_mask_s4 :
      filtered_s4 ? {PGT_PORTS{1'b0}} :
      (result_hit_s4 ? result_mask_s4 : {PGT_PORTS{1'b1}}) & nonstream_s4;

  // Register the response and its events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s5 <= {PGT_PORTS{1'b0}};
      evt_flooded  <= {PGT_PORTS{1'b0}};
      evt_filtered <= {PGT_PORTS{1'b0}};
    end else begin
      rsp_valid_s5 <= result_valid_s4 ? ingress_s4 : {PGT_PORTS{1'b0}};
      evt_flooded  <= (result_valid_s4 && flooded_s4) ? ingress_s4 : {PGT_PORTS{1'b0}};
      evt_filtered <= (result_valid_s4 && filtered_s4) ? ingress_s4 : {PGT_PORTS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_mask_s5       <= {PGT_PORTS{1'b0}};
      rsp_stream_hit_s5 <= 1'b0;
      rsp_handle_s5     <= {PGT_STREAM_WIDTH{1'b0}};
    end else if (result_valid_s4) begin
      rsp_mask_s5       <= mask_s4;
      rsp_stream_hit_s5 <= stream_hit_s4;
      rsp_handle_s5     <= stream_hit_s4 ? stream_handle_s4 : {PGT_STREAM_WIDTH{1'b0}};
    end
  end

  // Every port sees the same payload beside its own valid
  assign lkp_rsp_valid      = rsp_valid_s5;
  assign lkp_rsp_mask       = {PGT_PORTS{rsp_mask_s5}};
  assign lkp_rsp_stream_hit = {PGT_PORTS{rsp_stream_hit_s5}};
  assign lkp_rsp_handle     = {PGT_PORTS{rsp_handle_s5}};

  // Report work in flight for the clock enable
  assign lkp_busy = table_busy | (|rsp_valid_s5) | (|evt_flooded) | (|evt_filtered);

endmodule
