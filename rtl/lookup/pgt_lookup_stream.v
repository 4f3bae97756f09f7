// Stream table search

module pgt_lookup_stream (
    clk,
    rst_n,
    match_valid,
    match_key,
    stbl_cmd_valid,
    stbl_cmd_op,
    stbl_cmd_index,
    stbl_cmd_entry,
    stbl_cmd_done,
    stbl_rsp_entry,
    stream_valid,
    stream_hit,
    stream_mask,
    stream_handle
);

  `include "pgt_defs.vh"

  localparam integer KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;
  localparam integer ROW_WIDTH = 3;
  localparam integer ROWS = 1 << ROW_WIDTH;
  localparam integer SLOTS = PGT_STREAMS / ROWS;
  localparam integer SLOT_WIDTH = PGT_STREAM_WIDTH - ROW_WIDTH;
  localparam integer GROUP_SIZE = 8;
  localparam integer GROUPS = SLOTS / GROUP_SIZE;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_WIDTH = 3;
  localparam integer PAYLOAD_LSB = PGT_STE_MASK_LSB;
  localparam integer PAYLOAD_WIDTH = PGT_PORTS + PGT_STREAM_WIDTH;
  localparam [ROW_WIDTH-1:0] LAST_ROW = {ROW_WIDTH{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire match_valid;
  input wire [KEY_WIDTH-1:0] match_key;
  input wire stbl_cmd_valid;
  input wire [1:0] stbl_cmd_op;
  input wire [PGT_STREAM_WIDTH-1:0] stbl_cmd_index;
  input wire [PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  output reg stbl_cmd_done;
  output reg [PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  output reg stream_valid;
  output reg stream_hit;
  output wire [PGT_PORTS-1:0] stream_mask;
  output wire [PGT_STREAM_WIDTH-1:0] stream_handle;

  // Keep the lowest set bit of a group
  function automatic [GROUP_SIZE-1:0] lowest_one;
    input [GROUP_SIZE-1:0] bits;
    integer i;
    reg below;
    begin
      lowest_one = {GROUP_SIZE{1'b0}};
      below = 1'b0;
      for (i = 0; i < GROUP_SIZE; i = i + 1) begin
        lowest_one[i] = bits[i] & ~below;
        below = below | bits[i];
      end
    end
  endfunction

  // Clear after reset
  reg                               clear_active;
  reg  [             ROW_WIDTH-1:0] clear_row;

  // Software command
  reg                               command_pending;
  reg                               command_write;
  reg  [      PGT_STREAM_WIDTH-1:0] command_index;
  reg  [         PGT_STE_WIDTH-1:0] command_entry;
  wire                              command_issue;
  wire [            SLOT_WIDTH-1:0] command_slot;
  wire [             ROW_WIDTH-1:0] command_row;
  reg                               answer_valid;
  reg                               answer_write;
  reg  [            SLOT_WIDTH-1:0] answer_slot;
  reg  [         PGT_STE_WIDTH-1:0] answer_entry;

  // Search queue
  reg  [             KEY_WIDTH-1:0] queue_key         [0:QUEUE_DEPTH-1];
  reg  [           QUEUE_WIDTH-1:0] queue_write_index;
  reg  [           QUEUE_WIDTH-1:0] queue_read_index;
  reg  [             QUEUE_WIDTH:0] queue_count;
  wire                              queue_pop;

  // Row scan
  reg  [             ROW_WIDTH-1:0] scan_row;
  wire                              scan_read;

  // Table RAM
  wire [                 SLOTS-1:0] ram_enable;
  wire                              ram_write;
  wire [             ROW_WIDTH-1:0] ram_address;
  wire [   SLOTS*PGT_STE_WIDTH-1:0] ram_read_data;

  // Stage 1, compare a row
  reg                               valid_s1;
  reg                               first_s1;
  reg                               last_s1;
  reg  [             KEY_WIDTH-1:0] key_s1;
  wire [                GROUPS-1:0] group_hit_s1;
  wire [  GROUPS*PAYLOAD_WIDTH-1:0] group_payload_s1;

  // Stage 2, lowest group and the running result
  reg                               valid_s2;
  reg                               first_s2;
  reg                               last_s2;
  reg  [                GROUPS-1:0] group_hit_s2;
  reg  [  GROUPS*PAYLOAD_WIDTH-1:0] group_payload_s2;
  reg                               row_hit_s2;
  reg  [         PAYLOAD_WIDTH-1:0] row_payload_s2;
  reg                               found_s2;
  reg  [         PAYLOAD_WIDTH-1:0] found_payload_s2;
  wire                              take_s2;
  wire                              search_hit_s2;
  wire [         PAYLOAD_WIDTH-1:0] search_payload_s2;
  reg  [         PAYLOAD_WIDTH-1:0] stream_payload;

  genvar slot;
  genvar group;

  // Clear every row once after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active <= 1'b1;
      clear_row    <= {ROW_WIDTH{1'b0}};
    end else if (clear_active) begin
      clear_active <= (clear_row != LAST_ROW);
      clear_row    <= clear_row + 1'b1;
    end
  end

  // Hold a command until the RAM is free of the clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending <= 1'b0;
    end else if (stbl_cmd_valid) begin
      command_pending <= 1'b1;
    end else if (command_issue) begin
      command_pending <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_write <= 1'b0;
      command_index <= {PGT_STREAM_WIDTH{1'b0}};
      command_entry <= {PGT_STE_WIDTH{1'b0}};
    end else if (stbl_cmd_valid) begin
      command_write <= (stbl_cmd_op == PGT_TBL_OP_WRITE);
      command_index <= stbl_cmd_index;
      command_entry <= stbl_cmd_entry;
    end
  end

  assign command_issue = command_pending && !clear_active;
  assign command_slot  = command_index[SLOT_WIDTH-1:0];
  assign command_row   = command_index[PGT_STREAM_WIDTH-1:SLOT_WIDTH];

  // Queue search keys in request order
  always @(posedge clk) begin
    if (match_valid) begin
      queue_key[queue_write_index] <= match_key;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_index <= {QUEUE_WIDTH{1'b0}};
      queue_read_index  <= {QUEUE_WIDTH{1'b0}};
      queue_count       <= {(QUEUE_WIDTH + 1) {1'b0}};
    end else begin
      if (match_valid) begin
        queue_write_index <= queue_write_index + 1'b1;
      end
      if (queue_pop) begin
        queue_read_index <= queue_read_index + 1'b1;
      end
      queue_count <= queue_count + {{QUEUE_WIDTH{1'b0}}, match_valid} -
          {{QUEUE_WIDTH{1'b0}}, queue_pop};
    end
  end

  // Read the rows of the head search in order, yielding to commands
  assign scan_read = (queue_count != {(QUEUE_WIDTH + 1) {1'b0}}) && !clear_active && !command_issue;
  assign queue_pop = scan_read && (scan_row == LAST_ROW);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row <= {ROW_WIDTH{1'b0}};
    end else if (scan_read) begin
      scan_row <= scan_row + 1'b1;
    end
  end

  // Share the RAM between clear, command and scan
  assign ram_write = clear_active || (command_issue && command_write);
  assign ram_address = clear_active ? clear_row : (command_issue ? command_row : scan_row);

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign ram_enable[slot] = clear_active || scan_read ||
          (command_issue && (command_slot == slot));

      pgt_ram_sp #(
          .WIDTH     (PGT_STE_WIDTH),
          .DEPTH     (ROWS),
          .ADDR_WIDTH(ROW_WIDTH)
      ) u_ram (
          .clk       (clk),
          .enable    (ram_enable[slot]),
          .write     (ram_write),
          .address   (ram_address),
          .write_data(clear_active ? {PGT_STE_WIDTH{1'b0}} : command_entry),
          .read_data (ram_read_data[slot*PGT_STE_WIDTH+:PGT_STE_WIDTH]),
          .sleep     (1'b0)
      );
    end
  endgenerate

  // Answer the command from the RAM word or the written entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
      answer_write <= 1'b0;
      answer_slot  <= {SLOT_WIDTH{1'b0}};
      answer_entry <= {PGT_STE_WIDTH{1'b0}};
    end else begin
      answer_valid <= command_issue;
      if (command_issue) begin
        answer_write <= command_write;
        answer_slot  <= command_slot;
        answer_entry <= command_entry;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stbl_cmd_done  <= 1'b0;
      stbl_rsp_entry <= {PGT_STE_WIDTH{1'b0}};
    end else begin
      stbl_cmd_done <= answer_valid;
      if (answer_valid) begin
        stbl_rsp_entry <= answer_write ? answer_entry :
            ram_read_data[answer_slot*PGT_STE_WIDTH+:PGT_STE_WIDTH];
      end
    end
  end

  // Stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= scan_read;
      first_s1 <= (scan_row == {ROW_WIDTH{1'b0}});
      last_s1  <= (scan_row == LAST_ROW);
    end
  end

  always @(posedge clk) begin
    if (scan_read) begin
      key_s1 <= queue_key[queue_read_index];
    end
  end

  // Compare the row and keep the lowest match of each group
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [   GROUP_SIZE-1:0] match;
      wire [   GROUP_SIZE-1:0] first;
      reg  [PAYLOAD_WIDTH-1:0] payload;

      for (slot = 0; slot < GROUP_SIZE; slot = slot + 1) begin : g_compare
        wire [PGT_STE_WIDTH-1:0] entry;

        assign entry = ram_read_data[(group*GROUP_SIZE+slot)*PGT_STE_WIDTH+:PGT_STE_WIDTH];
        assign match[slot] = entry[PGT_STE_VALID] && (entry[PGT_STE_MAC_LSB+:KEY_WIDTH] == key_s1);
      end

      assign first = lowest_one(match);

      always @(*) begin : select_member
        integer member;
        payload = {PAYLOAD_WIDTH{1'b0}};
        for (member = 0; member < GROUP_SIZE; member = member + 1) begin
          payload = payload | ({PAYLOAD_WIDTH{first[member]}} &
              ram_read_data[(group*GROUP_SIZE+member)*PGT_STE_WIDTH+PAYLOAD_LSB+:PAYLOAD_WIDTH]);
        end
      end

      assign group_hit_s1[group] = |match;
      assign group_payload_s1[group*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = payload;
    end
  endgenerate

  // Stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      group_hit_s2     <= group_hit_s1;
      group_payload_s2 <= group_payload_s1;
    end
  end

  // Pick the lowest group of the row
  always @(*) begin : select_group
    integer group_index;
    row_hit_s2     = 1'b0;
    row_payload_s2 = {PAYLOAD_WIDTH{1'b0}};
    for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
      if (group_hit_s2[group_index]) begin
        row_hit_s2     = 1'b1;
        row_payload_s2 = group_payload_s2[group_index*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
      end
    end
  end

  // Keep the first row that matched, because rows are read from index 0 up
  assign take_s2 = row_hit_s2 && (first_s2 || !found_s2);
  assign search_hit_s2 = row_hit_s2 || (found_s2 && !first_s2);
  assign search_payload_s2 = take_s2 ? row_payload_s2 : found_payload_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_s2 <= 1'b0;
    end else if (valid_s2) begin
      found_s2 <= search_hit_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      found_payload_s2 <= search_payload_s2;
    end
  end

  // Return the result of a search after its last row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid <= 1'b0;
      stream_hit   <= 1'b0;
    end else begin
      stream_valid <= valid_s2 && last_s2;
      stream_hit   <= valid_s2 && last_s2 && search_hit_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2 && last_s2) begin
      stream_payload <= search_payload_s2;
    end
  end

  assign stream_mask   = stream_payload[0+:PGT_PORTS];
  assign stream_handle = stream_payload[PGT_PORTS+:PGT_STREAM_WIDTH];

endmodule
