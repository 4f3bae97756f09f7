// Address table pipeline

module pgt_lookup_table (
    clk,
    rst_n,
    lkp_req_valid,
    lkp_req_ready,
    lkp_req_learn,
    lkp_req_mac,
    lkp_req_vid,
    cfg_aging_enable,
    cfg_age_period,
    age_tick,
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
    evt_learn_fail,
    match_valid,
    match_ready,
    match_key,
    result_valid_s4,
    result_port_s4,
    result_group_s4,
    result_hit_s4,
    result_mask_s4,
    ram_enable,
    ram_write,
    ram_address,
    ram_write_data,
    table_busy,
    ram_read_data
);

  `include "pgt_defs.vh"

  localparam integer KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;
  localparam integer ROW_WIDTH = PGT_ATBL_WAYS * PGT_ATE_WIDTH;
  localparam integer AGE_WIDTH = 24;
  localparam integer OWED_WIDTH = 10;
  localparam [PGT_ATBL_SET_WIDTH-1:0] LAST_SET = {PGT_ATBL_SET_WIDTH{1'b1}};
  localparam [OWED_WIDTH-1:0] OWED_MAX = {OWED_WIDTH{1'b1}};

  // Operation codes
  localparam [2:0] OP_LOOKUP = 3'd0;
  localparam [2:0] OP_LEARN = 3'd1;
  localparam [2:0] OP_AGE = 3'd2;
  localparam [2:0] OP_READ = 3'd3;
  localparam [2:0] OP_WRITE = 3'd4;
  localparam [2:0] OP_FIND = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [PGT_PORTS-1:0] lkp_req_valid;
  output wire [PGT_PORTS-1:0] lkp_req_ready;
  input wire [PGT_PORTS-1:0] lkp_req_learn;
  input wire [PGT_PORTS*PGT_MAC_WIDTH-1:0] lkp_req_mac;
  input wire [PGT_PORTS*PGT_VID_WIDTH-1:0] lkp_req_vid;
  input wire cfg_aging_enable;
  input wire [AGE_WIDTH-1:0] cfg_age_period;
  input wire age_tick;
  input wire atbl_cmd_valid;
  input wire [PGT_TBL_OP_WIDTH-1:0] atbl_cmd_op;
  input wire [PGT_ATBL_SET_WIDTH-1:0] atbl_cmd_set;
  input wire [PGT_ATBL_WAY_WIDTH-1:0] atbl_cmd_way;
  input wire [PGT_ATE_WIDTH-1:0] atbl_cmd_entry;
  output reg atbl_cmd_done;
  output reg [PGT_ATE_WIDTH-1:0] atbl_rsp_entry;
  output reg atbl_rsp_hit;
  output reg [PGT_ATBL_SET_WIDTH-1:0] atbl_rsp_set;
  output reg [PGT_ATBL_WAY_WIDTH-1:0] atbl_rsp_way;
  output reg evt_learn_fail;
  output wire match_valid;
  input wire match_ready;
  output wire [KEY_WIDTH-1:0] match_key;
  output wire result_valid_s4;
  output wire [PGT_PORT_WIDTH-1:0] result_port_s4;
  output wire result_group_s4;
  output wire result_hit_s4;
  output wire [PGT_PORTS-1:0] result_mask_s4;
  output wire ram_enable;
  output wire ram_write;
  output wire [PGT_ATBL_SET_WIDTH-1:0] ram_address;
  output wire [ROW_WIDTH-1:0] ram_write_data;
  output wire table_busy;
  input wire [ROW_WIDTH-1:0] ram_read_data;

  // Keep the lowest set bit of a way vector
  function automatic [PGT_ATBL_WAYS-1:0] lowest_way;
    input [PGT_ATBL_WAYS-1:0] ways;
    integer i;
    reg found;
    begin
      lowest_way = {PGT_ATBL_WAYS{1'b0}};
      found = 1'b0;
      for (i = 0; i < PGT_ATBL_WAYS; i = i + 1) begin
        if (ways[i] && !found) begin
          lowest_way[i] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // Encode a one-hot way vector
  function automatic [PGT_ATBL_WAY_WIDTH-1:0] way_number;
    input [PGT_ATBL_WAYS-1:0] one_hot;
    integer i;
    begin
      way_number = {PGT_ATBL_WAY_WIDTH{1'b0}};
      for (i = 0; i < PGT_ATBL_WAYS; i = i + 1) begin
        way_number = way_number | ({PGT_ATBL_WAY_WIDTH{one_hot[i]}} & i[PGT_ATBL_WAY_WIDTH-1:0]);
      end
    end
  endfunction

  // Table clear after reset
  reg                           clear_active;
  reg  [PGT_ATBL_SET_WIDTH-1:0] clear_set;

  // Held software command
  reg                           apb_pending;
  reg  [                   1:0] apb_op;
  reg  [PGT_ATBL_SET_WIDTH-1:0] apb_set;
  reg  [PGT_ATBL_WAY_WIDTH-1:0] apb_way;
  reg  [     PGT_ATE_WIDTH-1:0] apb_entry;

  // Aging scan
  reg  [        OWED_WIDTH-1:0] age_owed;
  reg  [PGT_ATBL_SET_WIDTH-1:0] age_set;
  wire                          age_running;

  // Issue
  wire                          slot_free;
  wire                          apb_grant;
  wire                          age_grant;
  wire [         PGT_PORTS-1:0] port_request;
  wire [         PGT_PORTS-1:0] port_grant;
  wire                          port_granted;
  reg                           port_learn;
  reg  [     PGT_MAC_WIDTH-1:0] port_mac;
  reg  [     PGT_VID_WIDTH-1:0] port_vid;
  reg  [    PGT_PORT_WIDTH-1:0] port_number;
  wire                          port_group;
  wire                          issue_valid;
  reg  [                   2:0] issue_op;
  wire [         KEY_WIDTH-1:0] issue_key;
  wire [PGT_ATBL_SET_WIDTH-1:0] issue_set;

  // Stage 1, hash
  reg                           valid_s1;
  reg  [                   2:0] op_s1;
  reg  [    PGT_PORT_WIDTH-1:0] port_s1;
  reg  [         KEY_WIDTH-1:0] key_s1;
  reg  [PGT_ATBL_SET_WIDTH-1:0] given_set_s1;
  wire [PGT_ATBL_SET_WIDTH-1:0] hash_set_s1;
  wire                          hashed_s1;

  // Stage 2, RAM read
  reg                           valid_s2;
  reg  [                   2:0] op_s2;
  reg  [    PGT_PORT_WIDTH-1:0] port_s2;
  reg  [         KEY_WIDTH-1:0] key_s2;
  reg  [PGT_ATBL_SET_WIDTH-1:0] set_s2;
  wire                          modify_s2;

  // Stage 3, compare and modify
  reg                           valid_s3;
  reg  [                   2:0] op_s3;
  reg  [    PGT_PORT_WIDTH-1:0] port_s3;
  reg                           forward_s3;
  reg  [         KEY_WIDTH-1:0] key_s3;
  reg  [PGT_ATBL_SET_WIDTH-1:0] set_s3;
  wire                          modify_s3;
  wire [         ROW_WIDTH-1:0] row_s3;
  wire [     PGT_ATBL_WAYS-1:0] way_valid_s3;
  wire [     PGT_ATBL_WAYS-1:0] way_static_s3;
  wire [     PGT_ATBL_WAYS-1:0] way_match_s3;
  wire [         ROW_WIDTH-1:0] aged_row_s3;
  wire [     PGT_ATBL_WAYS-1:0] hit_first_s3;
  wire [     PGT_ATBL_WAYS-1:0] free_first_s3;
  wire                          hit_s3;
  wire                          free_s3;
  wire                          hit_static_s3;
  wire [     PGT_ATBL_WAYS-1:0] learn_ways_s3;
  reg  [     PGT_ATE_WIDTH-1:0] learn_entry_s3;
  reg  [         ROW_WIDTH-1:0] new_row_s3;
  reg                           write_s3;
  wire                          fail_s3;
  wire [PGT_ATBL_WAY_WIDTH-1:0] way_s3;

  // Stage 4, write back and respond
  reg                           valid_s4;
  reg  [                   2:0] op_s4;
  reg  [    PGT_PORT_WIDTH-1:0] port_s4;
  reg                           write_s4;
  reg                           hit_s4;
  reg                           fail_s4;
  reg  [PGT_ATBL_WAY_WIDTH-1:0] way_s4;
  reg                           group_s4;
  reg  [PGT_ATBL_SET_WIDTH-1:0] set_s4;
  reg  [         ROW_WIDTH-1:0] row_s4;
  reg  [     PGT_ATE_WIDTH-1:0] entry_s4;
  wire                          write_back_s4;
  wire                          apb_done_s4;

  genvar way;

  // Clear the table once after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active <= 1'b1;
      clear_set    <= {PGT_ATBL_SET_WIDTH{1'b0}};
    end else if (clear_active) begin
      clear_active <= (clear_set != LAST_SET);
      clear_set    <= clear_set + 1'b1;
    end
  end

  // Hold a software command until it issues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pending <= 1'b0;
    end else if (atbl_cmd_valid) begin
      apb_pending <= 1'b1;
    end else if (apb_grant) begin
      apb_pending <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_op    <= 2'd0;
      apb_set   <= {PGT_ATBL_SET_WIDTH{1'b0}};
      apb_way   <= {PGT_ATBL_WAY_WIDTH{1'b0}};
      apb_entry <= {PGT_ATE_WIDTH{1'b0}};
    end else if (atbl_cmd_valid) begin
      apb_op    <= atbl_cmd_op;
      apb_set   <= atbl_cmd_set;
      apb_way   <= atbl_cmd_way;
      apb_entry <= atbl_cmd_entry;
    end
  end

  // Run aging while it is enabled. The interval is counted outside, on the
  // free-running clock, and arrives as age_tick.
  assign age_running = cfg_aging_enable && (cfg_age_period != {AGE_WIDTH{1'b0}});

  // Track visits that are due but not yet issued, so a late visit is never lost
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_owed <= {OWED_WIDTH{1'b0}};
    end else if (!age_running) begin
      age_owed <= {OWED_WIDTH{1'b0}};
    end else if (age_tick && !age_grant) begin
      age_owed <= (age_owed == OWED_MAX) ? age_owed : age_owed + 1'b1;
    end else if (!age_tick && age_grant) begin
      age_owed <= age_owed - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_set <= {PGT_ATBL_SET_WIDTH{1'b0}};
    end else if (age_grant) begin
      age_set <= age_set + 1'b1;
    end
  end

  // Give the read slot to software, then ports, then aging. A modify in
  // stage 2 writes back two cycles later, in the cycle that a read issued
  // now would need, so nothing issues behind it.
  assign slot_free = !clear_active && !modify_s2;
  assign apb_grant = slot_free && apb_pending;
  assign age_grant = slot_free && !apb_pending && !(|port_request) && (age_owed != {OWED_WIDTH{1'b0}});

  // Hold lookups back while the stream search has no room, and let learns pass
  assign port_request = lkp_req_valid & (lkp_req_learn | {PGT_PORTS{match_ready}});

  pgt_rr_arbiter u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (slot_free && !apb_pending),
      .request(port_request),
      .grant  (port_grant)
  );

  assign lkp_req_ready = port_grant;
  assign port_granted  = |port_grant;

  // Select the granted request
  always @(*) begin : select_request
    integer port_index;
    port_learn  = 1'b0;
    port_mac    = {PGT_MAC_WIDTH{1'b0}};
    port_vid    = {PGT_VID_WIDTH{1'b0}};
    port_number = {PGT_PORT_WIDTH{1'b0}};
    for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
      port_learn = port_learn | (port_grant[port_index] & lkp_req_learn[port_index]);
      port_mac = port_mac |
          ({PGT_MAC_WIDTH{port_grant[port_index]}} & lkp_req_mac[port_index*PGT_MAC_WIDTH+:PGT_MAC_WIDTH]);
      port_vid = port_vid |
          ({PGT_VID_WIDTH{port_grant[port_index]}} & lkp_req_vid[port_index*PGT_VID_WIDTH+:PGT_VID_WIDTH]);
      port_number = port_number |
          ({PGT_PORT_WIDTH{port_grant[port_index]}} & port_index[PGT_PORT_WIDTH-1:0]);
    end
  end

  // Drop a learn of a group source address here as well
  assign port_group  = port_mac[PGT_MAC_WIDTH-8];
  assign issue_valid = apb_grant || age_grant || (port_granted && !(port_learn && port_group));

  always @(*) begin
    if (apb_grant) begin
      case (apb_op)
        PGT_TBL_OP_WRITE: issue_op = OP_WRITE;
        PGT_TBL_OP_FIND: issue_op = OP_FIND;
        default: issue_op = OP_READ;
      endcase
    end else if (port_granted) begin
      issue_op = port_learn ? OP_LEARN : OP_LOOKUP;
    end else begin
      issue_op = OP_AGE;
    end
  end

  assign issue_key   = apb_grant ? apb_entry[PGT_ATE_MAC_LSB+:KEY_WIDTH] : {port_vid, port_mac};
  assign issue_set   = apb_grant ? apb_set : age_set;

  // Start the stream match for port lookups
  assign match_valid = port_granted && !port_learn;
  assign match_key   = {port_vid, port_mac};

  // Stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      op_s1    <= OP_LOOKUP;
      port_s1  <= {PGT_PORT_WIDTH{1'b0}};
    end else begin
      valid_s1 <= issue_valid;
      op_s1    <= issue_op;
      port_s1  <= port_number;
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      key_s1       <= issue_key;
      given_set_s1 <= issue_set;
    end
  end

  // Hash the key of lookups, learns and finds
  pgt_lookup_hash u_hash (
      .key(key_s1),
      .set(hash_set_s1)
  );

  assign hashed_s1 = (op_s1 == OP_LOOKUP) || (op_s1 == OP_LEARN) || (op_s1 == OP_FIND);

  // Stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      op_s2    <= OP_LOOKUP;
      port_s2  <= {PGT_PORT_WIDTH{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      op_s2    <= op_s1;
      port_s2  <= port_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      key_s2 <= key_s1;
      set_s2 <= hashed_s1 ? hash_set_s1 : given_set_s1;
    end
  end

  assign modify_s2 = valid_s2 && ((op_s2 == OP_LEARN) || (op_s2 == OP_AGE) || (op_s2 == OP_WRITE));

  // Stage 3. Take the row from stage 4 when the operation there writes the
  // same set, because this read was one cycle ahead of that write-back.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3   <= 1'b0;
      op_s3      <= OP_LOOKUP;
      port_s3    <= {PGT_PORT_WIDTH{1'b0}};
      forward_s3 <= 1'b0;
    end else begin
      valid_s3   <= valid_s2;
      op_s3      <= op_s2;
      port_s3    <= port_s2;
      forward_s3 <= valid_s2 && valid_s3 && modify_s3 && (set_s2 == set_s3);
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      key_s3 <= key_s2;
      set_s3 <= set_s2;
    end
  end

  assign modify_s3 = (op_s3 == OP_LEARN) || (op_s3 == OP_AGE) || (op_s3 == OP_WRITE);
  assign row_s3    = (forward_s3 && write_s4) ? row_s4 : ram_read_data;

  // Compare and age every way
  generate
    for (way = 0; way < PGT_ATBL_WAYS; way = way + 1) begin : g_way
      wire [PGT_ATE_WIDTH-1:0] entry;
      reg  [PGT_ATE_WIDTH-1:0] aged_entry;

      assign entry = row_s3[way*PGT_ATE_WIDTH+:PGT_ATE_WIDTH];
      assign way_valid_s3[way] = entry[PGT_ATE_VALID];
      assign way_static_s3[way] = entry[PGT_ATE_STATIC];
      assign way_match_s3[way] = entry[PGT_ATE_VALID] && (entry[PGT_ATE_MAC_LSB+:KEY_WIDTH] == key_s3);

      always @(*) begin
        aged_entry = entry;
        if (entry[PGT_ATE_VALID] && !entry[PGT_ATE_STATIC]) begin
          if (entry[PGT_ATE_AGE]) begin
            aged_entry[PGT_ATE_AGE] = 1'b0;
          end else begin
            aged_entry[PGT_ATE_VALID] = 1'b0;
          end
        end
      end

      assign aged_row_s3[way*PGT_ATE_WIDTH+:PGT_ATE_WIDTH] = aged_entry;
    end
  endgenerate

  assign hit_first_s3 = lowest_way(way_match_s3);
  assign free_first_s3 = lowest_way(~way_valid_s3);
  assign hit_s3 = |way_match_s3;
  assign free_s3 = |(~way_valid_s3);
  assign hit_static_s3 = |(hit_first_s3 & way_static_s3);

  // Refresh and move write the same entry, so they share one path
  assign learn_ways_s3 = hit_s3 ? (hit_static_s3 ? {PGT_ATBL_WAYS{1'b0}} : hit_first_s3) : free_first_s3;
  assign fail_s3 = (op_s3 == OP_LEARN) && !hit_s3 && !free_s3;

  always @(*) begin
    learn_entry_s3                              = {PGT_ATE_WIDTH{1'b0}};
    learn_entry_s3[PGT_ATE_MAC_LSB+:KEY_WIDTH]  = key_s3;
    learn_entry_s3[PGT_ATE_MASK_LSB+:PGT_PORTS] = {{(PGT_PORTS - 1) {1'b0}}, 1'b1} << port_s3;
    learn_entry_s3[PGT_ATE_VALID]               = 1'b1;
    learn_entry_s3[PGT_ATE_AGE]                 = 1'b1;
  end

  // Build the new row
  always @(*) begin : build_row
    integer way_index;
    new_row_s3 = row_s3;
    write_s3   = 1'b0;
    case (op_s3)
      OP_LEARN: begin
        for (way_index = 0; way_index < PGT_ATBL_WAYS; way_index = way_index + 1) begin
          if (learn_ways_s3[way_index]) begin
            new_row_s3[way_index*PGT_ATE_WIDTH+:PGT_ATE_WIDTH] = learn_entry_s3;
          end
        end
        write_s3 = |learn_ways_s3;
      end
      OP_AGE: begin
        new_row_s3 = aged_row_s3;
        write_s3   = 1'b1;
      end
      OP_WRITE: begin
        for (way_index = 0; way_index < PGT_ATBL_WAYS; way_index = way_index + 1) begin
          if (apb_way == way_index[PGT_ATBL_WAY_WIDTH-1:0]) begin
            new_row_s3[way_index*PGT_ATE_WIDTH+:PGT_ATE_WIDTH] = apb_entry;
          end
        end
        write_s3 = 1'b1;
      end
      default: begin
        new_row_s3 = row_s3;
        write_s3   = 1'b0;
      end
    endcase
  end

  assign way_s3 = ((op_s3 == OP_READ) || (op_s3 == OP_WRITE)) ? apb_way : way_number(hit_first_s3);

  // Stage 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      op_s4    <= OP_LOOKUP;
      port_s4  <= {PGT_PORT_WIDTH{1'b0}};
      write_s4 <= 1'b0;
      hit_s4   <= 1'b0;
      fail_s4  <= 1'b0;
      way_s4   <= {PGT_ATBL_WAY_WIDTH{1'b0}};
      group_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
      op_s4    <= op_s3;
      port_s4  <= port_s3;
      write_s4 <= valid_s3 && write_s3;
      hit_s4   <= hit_s3;
      fail_s4  <= valid_s3 && fail_s3;
      way_s4   <= way_s3;
      group_s4 <= key_s3[PGT_MAC_WIDTH-8];
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      set_s4 <= set_s3;
      row_s4 <= new_row_s3;
    end
  end

  always @(*) begin : select_entry
    integer way_index;
    entry_s4 = {PGT_ATE_WIDTH{1'b0}};
    for (way_index = 0; way_index < PGT_ATBL_WAYS; way_index = way_index + 1) begin
      if (way_s4 == way_index[PGT_ATBL_WAY_WIDTH-1:0]) begin
        entry_s4 = row_s4[way_index*PGT_ATE_WIDTH+:PGT_ATE_WIDTH];
      end
    end
  end

  assign write_back_s4 = valid_s4 && write_s4;

  // Share the RAM port between clear, write-back and read
  assign ram_enable = clear_active || write_back_s4 || valid_s2;
  assign ram_write = clear_active || write_back_s4;
  assign ram_address = clear_active ? clear_set : (write_back_s4 ? set_s4 : set_s2);
  assign ram_write_data = clear_active ? {ROW_WIDTH{1'b0}} : row_s4;

  // Return software results
  assign apb_done_s4 = valid_s4 && ((op_s4 == OP_READ) || (op_s4 == OP_WRITE) || (op_s4 == OP_FIND));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atbl_cmd_done <= 1'b0;
    end else begin
      atbl_cmd_done <= apb_done_s4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atbl_rsp_entry <= {PGT_ATE_WIDTH{1'b0}};
      atbl_rsp_hit   <= 1'b0;
      atbl_rsp_set   <= {PGT_ATBL_SET_WIDTH{1'b0}};
      atbl_rsp_way   <= {PGT_ATBL_WAY_WIDTH{1'b0}};
    end else if (apb_done_s4) begin
      atbl_rsp_entry <= ((op_s4 == OP_FIND) && !hit_s4) ? {PGT_ATE_WIDTH{1'b0}} : entry_s4;
      atbl_rsp_hit   <= (op_s4 == OP_FIND) && hit_s4;
      atbl_rsp_set   <= set_s4;
      atbl_rsp_way   <= ((op_s4 == OP_FIND) && !hit_s4) ? {PGT_ATBL_WAY_WIDTH{1'b0}} : way_s4;
    end
  end

  // Report learns that found no free way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_learn_fail <= 1'b0;
    end else begin
      evt_learn_fail <= valid_s4 && fail_s4;
    end
  end

  // Hand lookup results to the response stage
  assign result_valid_s4 = valid_s4 && (op_s4 == OP_LOOKUP);
  assign result_port_s4  = port_s4;
  assign result_group_s4 = group_s4;
  assign result_hit_s4   = hit_s4;
  assign result_mask_s4  = entry_s4[PGT_ATE_MASK_LSB+:PGT_PORTS];

  // Report work in flight for the clock enable
  assign table_busy = clear_active | apb_pending | (age_owed != {OWED_WIDTH{1'b0}}) | valid_s1 |
      valid_s2 | valid_s3 | valid_s4 | atbl_cmd_done | evt_learn_fail;

endmodule
