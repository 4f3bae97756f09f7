// Stream table search

module pgt_lookup_stream (
    clk,
    rst_n,
    match_valid,
    match_ready,
    match_key,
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
    stream_valid,
    stream_hit,
    stream_mask,
    stream_handle,
    stream_busy
);

  `include "pgt_defs.vh"

  localparam integer KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;
  localparam [31:0] POLYNOMIAL_A = 32'h04C11DB7;
  localparam [31:0] POLYNOMIAL_B = 32'h1EDC6F41;
  localparam integer SET_WORD_WIDTH = PGT_STBL_WAYS * PGT_STE_WIDTH;
  localparam integer ROW_SETS = 2;
  localparam integer ROW_WIDTH = ROW_SETS * SET_WORD_WIDTH;
  localparam integer ROW_ADDR_WIDTH = PGT_STBL_SET_WIDTH - 1;
  localparam integer ROWS = PGT_STBL_SETS / ROW_SETS;
  localparam [ROW_ADDR_WIDTH-1:0] LAST_ROW = {ROW_ADDR_WIDTH{1'b1}};
  localparam integer PAYLOAD_LSB = PGT_STE_MASK_LSB;
  localparam integer PAYLOAD_WIDTH = PGT_PORTS + PGT_STREAM_WIDTH;
  localparam integer HOLD_WIDTH = 2;

  // Lookups share the operation field with the command codes
  localparam [1:0] OP_LOOKUP = 2'd0;

  // Cycles closed to issue after an operation. A search needs the RAM in
  // its second and third cycles, a write in its second and fourth.
  localparam [HOLD_WIDTH-1:0] HOLD_SEARCH = 2'd1;
  localparam [HOLD_WIDTH-1:0] HOLD_WRITE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire match_valid;
  output wire match_ready;
  input wire [KEY_WIDTH-1:0] match_key;
  input wire stbl_cmd_valid;
  input wire [PGT_TBL_OP_WIDTH-1:0] stbl_cmd_op;
  input wire [PGT_STBL_SET_WIDTH-1:0] stbl_cmd_set;
  input wire [PGT_STBL_WAY_WIDTH-1:0] stbl_cmd_way;
  input wire [PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  output reg stbl_cmd_done;
  output reg [PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  output reg stbl_rsp_hit;
  output reg [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set;
  output reg [PGT_STBL_WAY_WIDTH-1:0] stbl_rsp_way;
  output reg [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_a;
  output reg [PGT_STBL_WAYS-1:0] stbl_rsp_invalid_a;
  output reg [PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_b;
  output reg [PGT_STBL_WAYS-1:0] stbl_rsp_invalid_b;
  output reg stream_valid;
  output reg stream_hit;
  output wire [PGT_PORTS-1:0] stream_mask;
  output wire [PGT_STREAM_WIDTH-1:0] stream_handle;
  output wire stream_busy;

  // Encode the lowest set bit of a way vector
  function automatic [PGT_STBL_WAY_WIDTH-1:0] first_way;
    input [PGT_STBL_WAYS-1:0] ways;
    integer i;
    begin
      first_way = {PGT_STBL_WAY_WIDTH{1'b0}};
      for (i = PGT_STBL_WAYS - 1; i >= 0; i = i - 1) begin
        if (ways[i]) begin
          first_way = i[PGT_STBL_WAY_WIDTH-1:0];
        end
      end
    end
  endfunction

  // Pick one set out of a RAM row
  function automatic [SET_WORD_WIDTH-1:0] set_word;
    input [ROW_WIDTH-1:0] row;
    input half;
    begin
      set_word = half ? row[SET_WORD_WIDTH+:SET_WORD_WIDTH] : row[0+:SET_WORD_WIDTH];
    end
  endfunction

  // Clear after reset
  reg                           clear_active;
  reg  [    ROW_ADDR_WIDTH-1:0] clear_row;

  // Held software command
  reg                           command_pending;
  reg  [                   1:0] command_op;
  reg  [PGT_STBL_SET_WIDTH-1:0] command_set;
  reg  [PGT_STBL_WAY_WIDTH-1:0] command_way;
  reg  [     PGT_STE_WIDTH-1:0] command_entry;

  // Issue
  reg  [        HOLD_WIDTH-1:0] issue_hold;
  wire                          issue_open;
  wire                          command_issue;
  wire                          issue_valid;

  // Stage 1, hash
  reg                           valid_s1;
  reg  [                   1:0] op_s1;
  reg  [         KEY_WIDTH-1:0] key_s1;
  wire                          search_s1;
  wire [PGT_STBL_SET_WIDTH-1:0] hash_a_s1;
  wire [PGT_STBL_SET_WIDTH-1:0] hash_b_s1;

  // Stage 2, read the first set
  reg                           valid_s2;
  reg  [                   1:0] op_s2;
  reg  [         KEY_WIDTH-1:0] key_s2;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_a_s2;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_b_s2;

  // Stage 3, read the second set
  reg                           valid_s3;
  reg  [                   1:0] op_s3;
  reg  [         KEY_WIDTH-1:0] key_s3;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_a_s3;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_b_s3;
  wire                          read_b_s3;

  // Stage 4, compare the first set or write the row back
  reg                           valid_s4;
  reg  [                   1:0] op_s4;
  reg  [         KEY_WIDTH-1:0] key_s4;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_a_s4;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_b_s4;
  wire                          write_s4;
  wire [    SET_WORD_WIDTH-1:0] word_a_s4;
  wire [     PGT_STBL_WAYS-1:0] match_a_s4;
  wire [     PGT_STBL_WAYS-1:0] invalid_a_s4;
  wire [PGT_STBL_WAY_WIDTH-1:0] way_a_s4;
  reg  [         ROW_WIDTH-1:0] new_row_s4;

  // Stage 5, compare the second set and merge
  reg                           valid_s5;
  reg  [                   1:0] op_s5;
  reg  [         KEY_WIDTH-1:0] key_s5;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_a_s5;
  reg  [PGT_STBL_SET_WIDTH-1:0] set_b_s5;
  reg                           hit_a_s5;
  reg  [PGT_STBL_WAY_WIDTH-1:0] way_a_s5;
  reg  [     PGT_STE_WIDTH-1:0] entry_a_s5;
  reg  [     PGT_STBL_WAYS-1:0] invalid_a_s5;
  wire                          search_s5;
  wire [    SET_WORD_WIDTH-1:0] word_b_s5;
  wire [     PGT_STBL_WAYS-1:0] match_b_s5;
  wire [     PGT_STBL_WAYS-1:0] invalid_b_s5;
  wire [PGT_STBL_WAY_WIDTH-1:0] way_b_s5;
  wire                          hit_b_s5;
  wire [     PGT_STE_WIDTH-1:0] entry_b_s5;
  wire                          hit_s5;
  wire [     PGT_STE_WIDTH-1:0] entry_s5;
  wire [PGT_STBL_SET_WIDTH-1:0] set_s5;
  wire [PGT_STBL_WAY_WIDTH-1:0] way_s5;
  wire                          lookup_done_s5;
  wire                          command_done_s5;
  reg  [     PAYLOAD_WIDTH-1:0] stream_payload;

  // Table RAM
  wire                          ram_enable;
  wire                          ram_write;
  wire [    ROW_ADDR_WIDTH-1:0] ram_address;
  wire [         ROW_WIDTH-1:0] ram_write_data;
  wire [         ROW_WIDTH-1:0] ram_read_data;
  reg                           row_loaded;
  reg  [         ROW_WIDTH-1:0] row_q;

  genvar way;

  // Clear every row once after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active <= 1'b1;
      clear_row    <= {ROW_ADDR_WIDTH{1'b0}};
    end else if (clear_active) begin
      clear_active <= (clear_row != LAST_ROW);
      clear_row    <= clear_row + 1'b1;
    end
  end

  // Hold a software command until it issues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending <= 1'b0;
    end else if (stbl_cmd_valid) begin
      command_pending <= 1'b1;
    end else if (command_issue) begin
      command_pending <= 1'b0;
    end
  end

  // Keep the command fields until done, because no new command starts before it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_op    <= OP_LOOKUP;
      command_set   <= {PGT_STBL_SET_WIDTH{1'b0}};
      command_way   <= {PGT_STBL_WAY_WIDTH{1'b0}};
      command_entry <= {PGT_STE_WIDTH{1'b0}};
    end else if (stbl_cmd_valid) begin
      command_op    <= stbl_cmd_op;
      command_set   <= stbl_cmd_set;
      command_way   <= stbl_cmd_way;
      command_entry <= stbl_cmd_entry;
    end
  end

  // Issue one operation at a time into the fixed RAM schedule. A pending
  // command goes first and closes the lookup side until it has issued.
  assign issue_open = !clear_active && (issue_hold == {HOLD_WIDTH{1'b0}});
  assign command_issue = issue_open && command_pending;
  assign match_ready = issue_open && !command_pending;
  assign issue_valid = command_issue || match_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_hold <= {HOLD_WIDTH{1'b0}};
    end else if (command_issue) begin
      issue_hold <= (command_op == PGT_TBL_OP_WRITE) ? HOLD_WRITE : HOLD_SEARCH;
    end else if (match_valid) begin
      issue_hold <= HOLD_SEARCH;
    end else if (issue_hold != {HOLD_WIDTH{1'b0}}) begin
      issue_hold <= issue_hold - 1'b1;
    end
  end

  // Stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      op_s1    <= OP_LOOKUP;
    end else begin
      valid_s1 <= issue_valid;
      op_s1    <= command_issue ? command_op : OP_LOOKUP;
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      key_s1 <= command_issue ? command_entry[PGT_STE_MAC_LSB+:KEY_WIDTH] : match_key;
    end
  end

  // Hash both candidate sets
  pgt_lookup_hash #(
      .POLYNOMIAL(POLYNOMIAL_A),
      .SET_WIDTH (PGT_STBL_SET_WIDTH)
  ) u_hash_a (
      .key(key_s1),
      .set(hash_a_s1)
  );

  pgt_lookup_hash #(
      .POLYNOMIAL(POLYNOMIAL_B),
      .SET_WIDTH (PGT_STBL_SET_WIDTH)
  ) u_hash_b (
      .key(key_s1),
      .set(hash_b_s1)
  );

  assign search_s1 = (op_s1 == OP_LOOKUP) || (op_s1 == PGT_TBL_OP_FIND);

  // Stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      op_s2    <= OP_LOOKUP;
    end else begin
      valid_s2 <= valid_s1;
      op_s2    <= op_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      key_s2   <= key_s1;
      set_a_s2 <= search_s1 ? hash_a_s1 : command_set;
      set_b_s2 <= hash_b_s1;
    end
  end

  // Stage 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      op_s3    <= OP_LOOKUP;
    end else begin
      valid_s3 <= valid_s2;
      op_s3    <= op_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      key_s3   <= key_s2;
      set_a_s3 <= set_a_s2;
      set_b_s3 <= set_b_s2;
    end
  end

  assign read_b_s3 = valid_s3 && ((op_s3 == OP_LOOKUP) || (op_s3 == PGT_TBL_OP_FIND));

  // Share the RAM between the clear, the write-back and the two set reads.
  // The issue hold keeps them in separate cycles, and it keeps every write
  // out of the cycle between the two reads of a search.
  assign write_s4 = valid_s4 && (op_s4 == PGT_TBL_OP_WRITE);
  assign ram_enable = clear_active || write_s4 || read_b_s3 || valid_s2;
  assign ram_write = clear_active || write_s4;
  assign ram_address = clear_active ? clear_row :
      write_s4 ? set_a_s4[PGT_STBL_SET_WIDTH-1:1] :
      read_b_s3 ? set_b_s3[PGT_STBL_SET_WIDTH-1:1] : set_a_s2[PGT_STBL_SET_WIDTH-1:1];
  assign ram_write_data = clear_active ? {ROW_WIDTH{1'b0}} : new_row_s4;

  pgt_ram_sp #(
      .WIDTH     (ROW_WIDTH),
      .DEPTH     (ROWS),
      .ADDR_WIDTH(ROW_ADDR_WIDTH)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_data),
      .read_data (ram_read_data),
      .sleep     (1'b0)
  );

  // Register each row read so that the compare starts from flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_loaded <= 1'b0;
    end else begin
      row_loaded <= ram_enable && !ram_write;
    end
  end

  always @(posedge clk) begin
    if (row_loaded) begin
      row_q <= ram_read_data;
    end
  end

  // Stage 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      op_s4    <= OP_LOOKUP;
    end else begin
      valid_s4 <= valid_s3;
      op_s4    <= op_s3;
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      key_s4   <= key_s3;
      set_a_s4 <= set_a_s3;
      set_b_s4 <= set_b_s3;
    end
  end

  // Compare the first set
  assign word_a_s4 = set_word(row_q, set_a_s4[0]);

  generate
    for (way = 0; way < PGT_STBL_WAYS; way = way + 1) begin : g_way_a
      wire [PGT_STE_WIDTH-1:0] entry;

      assign entry = word_a_s4[way*PGT_STE_WIDTH+:PGT_STE_WIDTH];
      assign match_a_s4[way] = entry[PGT_STE_VALID] && (entry[PGT_STE_MAC_LSB+:KEY_WIDTH] == key_s4);
      assign invalid_a_s4[way] = !entry[PGT_STE_VALID];
    end
  endgenerate

  assign way_a_s4 = (op_s4 == PGT_TBL_OP_READ) ? command_way : first_way(match_a_s4);

  // Replace one entry of the row for a write
  always @(*) begin : build_row
    integer entry_index;
    new_row_s4 = row_q;
    for (
        entry_index = 0; entry_index < ROW_SETS * PGT_STBL_WAYS; entry_index = entry_index + 1
    ) begin
      if ({set_a_s4[0], command_way} == entry_index[PGT_STBL_WAY_WIDTH:0]) begin
        new_row_s4[entry_index*PGT_STE_WIDTH+:PGT_STE_WIDTH] = command_entry;
      end
    end
  end

  // Stage 5
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      op_s5    <= OP_LOOKUP;
    end else begin
      valid_s5 <= valid_s4;
      op_s5    <= op_s4;
    end
  end

  always @(posedge clk) begin
    if (valid_s4) begin
      key_s5       <= key_s4;
      set_a_s5     <= set_a_s4;
      set_b_s5     <= set_b_s4;
      hit_a_s5     <= |match_a_s4;
      way_a_s5     <= way_a_s4;
      entry_a_s5   <= word_a_s4[way_a_s4*PGT_STE_WIDTH+:PGT_STE_WIDTH];
      invalid_a_s5 <= invalid_a_s4;
    end
  end

  // Compare the second set, which the row register now holds
  assign search_s5 = (op_s5 == OP_LOOKUP) || (op_s5 == PGT_TBL_OP_FIND);
  assign word_b_s5 = set_word(row_q, set_b_s5[0]);

  generate
    for (way = 0; way < PGT_STBL_WAYS; way = way + 1) begin : g_way_b
      wire [PGT_STE_WIDTH-1:0] entry;

      assign entry = word_b_s5[way*PGT_STE_WIDTH+:PGT_STE_WIDTH];
      assign match_b_s5[way] = entry[PGT_STE_VALID] && (entry[PGT_STE_MAC_LSB+:KEY_WIDTH] == key_s5);
      assign invalid_b_s5[way] = !entry[PGT_STE_VALID];
    end
  endgenerate

  assign way_b_s5 = first_way(match_b_s5);
  assign hit_b_s5 = |match_b_s5;
  assign entry_b_s5 = word_b_s5[way_b_s5*PGT_STE_WIDTH+:PGT_STE_WIDTH];

  // Let the first set win, then the lower way
  assign hit_s5 = search_s5 && (hit_a_s5 || hit_b_s5);
  assign entry_s5 = !search_s5 ? entry_a_s5 :
      hit_a_s5 ? entry_a_s5 : (hit_b_s5 ? entry_b_s5 : {PGT_STE_WIDTH{1'b0}});
  assign set_s5 = (search_s5 && !hit_a_s5 && hit_b_s5) ? set_b_s5 : set_a_s5;
  assign way_s5 = !search_s5 ? way_a_s5 :
      hit_a_s5 ? way_a_s5 : (hit_b_s5 ? way_b_s5 : {PGT_STBL_WAY_WIDTH{1'b0}});

  assign lookup_done_s5 = valid_s5 && (op_s5 == OP_LOOKUP);
  assign command_done_s5 = valid_s5 && (op_s5 != OP_LOOKUP);

  // Return the lookup result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid <= 1'b0;
      stream_hit   <= 1'b0;
    end else begin
      stream_valid <= lookup_done_s5;
      stream_hit   <= lookup_done_s5 && hit_s5;
    end
  end

  always @(posedge clk) begin
    if (lookup_done_s5) begin
      stream_payload <= entry_s5[PAYLOAD_LSB+:PAYLOAD_WIDTH];
    end
  end

  assign stream_mask   = stream_payload[0+:PGT_PORTS];
  assign stream_handle = stream_payload[PGT_PORTS+:PGT_STREAM_WIDTH];

  // Answer the command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stbl_cmd_done <= 1'b0;
    end else begin
      stbl_cmd_done <= command_done_s5;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stbl_rsp_entry     <= {PGT_STE_WIDTH{1'b0}};
      stbl_rsp_hit       <= 1'b0;
      stbl_rsp_set       <= {PGT_STBL_SET_WIDTH{1'b0}};
      stbl_rsp_way       <= {PGT_STBL_WAY_WIDTH{1'b0}};
      stbl_rsp_set_a     <= {PGT_STBL_SET_WIDTH{1'b0}};
      stbl_rsp_invalid_a <= {PGT_STBL_WAYS{1'b0}};
      stbl_rsp_set_b     <= {PGT_STBL_SET_WIDTH{1'b0}};
      stbl_rsp_invalid_b <= {PGT_STBL_WAYS{1'b0}};
    end else if (command_done_s5) begin
      stbl_rsp_entry     <= entry_s5;
      stbl_rsp_hit       <= hit_s5;
      stbl_rsp_set       <= set_s5;
      stbl_rsp_way       <= way_s5;
      stbl_rsp_set_a     <= set_a_s5;
      stbl_rsp_invalid_a <= invalid_a_s5;
      stbl_rsp_set_b     <= set_b_s5;
      stbl_rsp_invalid_b <= invalid_b_s5;
    end
  end

  // Report work in flight for the clock enable
  assign stream_busy = clear_active | command_pending | valid_s1 | valid_s2 | valid_s3 | valid_s4 |
      valid_s5 | stream_valid | stbl_cmd_done;

endmodule
