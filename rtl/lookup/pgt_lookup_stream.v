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
  localparam integer COLUMN_WIDTH = 2;
  localparam integer COLUMNS = 1 << COLUMN_WIDTH;
  localparam integer ROW_WIDTH = PGT_STREAM_WIDTH - COLUMN_WIDTH;
  localparam integer ROWS = 1 << ROW_WIDTH;
  localparam integer WORD_WIDTH = COLUMNS * PGT_STE_WIDTH;
  localparam integer SEARCHES = 6;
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

  // Keep the lowest set bit
  function automatic [SEARCHES-1:0] lowest_search;
    input [SEARCHES-1:0] bits;
    integer i;
    reg below;
    begin
      lowest_search = {SEARCHES{1'b0}};
      below = 1'b0;
      for (i = 0; i < SEARCHES; i = i + 1) begin
        lowest_search[i] = bits[i] & ~below;
        below = below | bits[i];
      end
    end
  endfunction

  // Clear after reset
  reg                                clear_active;
  reg  [              ROW_WIDTH-1:0] clear_row;

  // Software command
  reg                                command_pending;
  reg                                command_issued;
  reg                                command_write;
  reg  [       PGT_STREAM_WIDTH-1:0] command_index;
  reg  [          PGT_STE_WIDTH-1:0] command_entry;
  wire [           COLUMN_WIDTH-1:0] command_column;
  wire [              ROW_WIDTH-1:0] command_row;
  wire                               command_read;
  wire                               command_store;
  reg  [             WORD_WIDTH-1:0] command_word;

  // Search queue
  reg  [              KEY_WIDTH-1:0] queue_key          [0:QUEUE_DEPTH-1];
  reg  [            QUEUE_WIDTH-1:0] queue_write_index;
  reg  [            QUEUE_WIDTH-1:0] queue_read_index;
  reg  [              QUEUE_WIDTH:0] queue_count;
  wire                               queue_ready;

  // Searches in flight
  reg  [               SEARCHES-1:0] search_busy;
  reg  [               SEARCHES-1:0] search_issuing;
  reg  [     SEARCHES*KEY_WIDTH-1:0] search_key;
  reg  [     SEARCHES*ROW_WIDTH-1:0] search_last_row;
  reg  [               SEARCHES-1:0] search_found;
  reg  [SEARCHES*PGT_STREAM_WIDTH-1:0] search_index;
  reg  [ SEARCHES*PAYLOAD_WIDTH-1:0] search_payload;
  wire                               search_join;
  wire [               SEARCHES-1:0] join_select;
  wire [               SEARCHES-1:0] issue_last;

  // Rotating row scan
  reg  [              ROW_WIDTH-1:0] scan_row;
  wire                               ram_free;
  wire                               scan_read;

  // Table RAM
  wire                               ram_enable;
  wire                               ram_write;
  wire [              ROW_WIDTH-1:0] ram_address;
  wire [             WORD_WIDTH-1:0] ram_write_data;
  wire [             WORD_WIDTH-1:0] ram_read_data;

  // Stage 1, RAM read
  reg                                valid_s1;
  reg                                command_s1;
  reg  [              ROW_WIDTH-1:0] row_s1;
  reg  [               SEARCHES-1:0] apply_s1;
  reg  [               SEARCHES-1:0] last_s1;

  // Stage 2, row word
  reg                                valid_s2;
  reg                                command_s2;
  reg  [              ROW_WIDTH-1:0] row_s2;
  reg  [               SEARCHES-1:0] apply_s2;
  reg  [               SEARCHES-1:0] last_s2;
  reg  [             WORD_WIDTH-1:0] word_s2;
  wire [       SEARCHES*COLUMNS-1:0] match_s2;
  wire [  COLUMNS*PAYLOAD_WIDTH-1:0] payload_s2;

  // Stage 3, match bits and the running results
  reg  [              ROW_WIDTH-1:0] row_s3;
  reg  [               SEARCHES-1:0] apply_s3;
  reg  [               SEARCHES-1:0] last_s3;
  reg  [       SEARCHES*COLUMNS-1:0] match_s3;
  reg  [  COLUMNS*PAYLOAD_WIDTH-1:0] payload_s3;
  wire [               SEARCHES-1:0] take_s3;
  wire [               SEARCHES-1:0] done_s3;
  wire [               SEARCHES-1:0] result_hit_s3;
  wire [ SEARCHES*PAYLOAD_WIDTH-1:0] result_payload_s3;
  wire [SEARCHES*PGT_STREAM_WIDTH-1:0] candidate_s3;
  wire [ SEARCHES*PAYLOAD_WIDTH-1:0] candidate_payload_s3;
  reg                                done_hit_s3;
  reg  [          PAYLOAD_WIDTH-1:0] done_payload_s3;
  reg  [          PAYLOAD_WIDTH-1:0] stream_payload;

  genvar search;
  genvar column;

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

  // Hold a command until the scan brings its row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending <= 1'b0;
      command_issued  <= 1'b0;
    end else if (stbl_cmd_valid) begin
      command_pending <= 1'b1;
      command_issued  <= 1'b0;
    end else if (command_s2) begin
      command_pending <= 1'b0;
      command_issued  <= 1'b0;
    end else if (command_read) begin
      command_issued <= 1'b1;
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

  assign command_column = command_index[COLUMN_WIDTH-1:0];
  assign command_row    = command_index[PGT_STREAM_WIDTH-1:COLUMN_WIDTH];

  // Take the command row from a scan read issued after the command arrived.
  // The RAM has no write mask, so a write puts back the whole word with one
  // entry replaced, and it costs the scan a single cycle.
  assign command_read = scan_read && command_pending && !command_issued &&
      (scan_row == command_row);
  assign command_store = command_s2 && command_write;

  always @(*) begin : merge_entry
    integer column_index;
    command_word = word_s2;
    for (column_index = 0; column_index < COLUMNS; column_index = column_index + 1) begin
      if (command_column == column_index[COLUMN_WIDTH-1:0]) begin
        command_word[column_index*PGT_STE_WIDTH+:PGT_STE_WIDTH] = command_entry;
      end
    end
  end

  // Answer the command once its word is back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stbl_cmd_done  <= 1'b0;
      stbl_rsp_entry <= {PGT_STE_WIDTH{1'b0}};
    end else begin
      stbl_cmd_done <= command_s2;
      if (command_s2) begin
        stbl_rsp_entry <= command_write ? command_entry :
            word_s2[command_column*PGT_STE_WIDTH+:PGT_STE_WIDTH];
      end
    end
  end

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
      if (search_join) begin
        queue_read_index <= queue_read_index + 1'b1;
      end
      queue_count <= queue_count + {{QUEUE_WIDTH{1'b0}}, match_valid} -
          {{QUEUE_WIDTH{1'b0}}, search_join};
    end
  end

  // Scan while a search or command needs rows, yielding to the clear and to
  // command writes
  assign ram_free = !clear_active && !command_store;
  assign queue_ready = (queue_count != {(QUEUE_WIDTH + 1) {1'b0}}) && !(&search_busy);
  assign scan_read = ram_free &&
      ((|search_issuing) || queue_ready || (command_pending && !command_issued));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row <= {ROW_WIDTH{1'b0}};
    end else if (scan_read) begin
      scan_row <= scan_row + 1'b1;
    end
  end

  // Start the oldest key in a free search at the current row. Only one search
  // starts per read, so at most one finishes per cycle.
  assign search_join = scan_read && queue_ready;
  assign join_select = lowest_search(~search_busy) & {SEARCHES{search_join}};

  generate
    for (search = 0; search < SEARCHES; search = search + 1) begin : g_search
      assign issue_last[search] = search_issuing[search] &&
          (scan_row == search_last_row[search*ROW_WIDTH+:ROW_WIDTH]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          search_busy[search]    <= 1'b0;
          search_issuing[search] <= 1'b0;
        end else begin
          if (join_select[search]) begin
            search_busy[search] <= 1'b1;
          end else if (done_s3[search]) begin
            search_busy[search] <= 1'b0;
          end
          if (join_select[search]) begin
            search_issuing[search] <= 1'b1;
          end else if (scan_read && issue_last[search]) begin
            search_issuing[search] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (join_select[search]) begin
          search_key[search*KEY_WIDTH+:KEY_WIDTH] <= queue_key[queue_read_index];
          search_last_row[search*ROW_WIDTH+:ROW_WIDTH] <= scan_row - 1'b1;
        end
      end
    end
  endgenerate

  // Share the RAM between clear, command write and scan
  assign ram_enable = clear_active || command_store || scan_read;
  assign ram_write = clear_active || command_store;
  assign ram_address = clear_active ? clear_row : (command_store ? command_row : scan_row);
  assign ram_write_data = clear_active ? {WORD_WIDTH{1'b0}} : command_word;

  pgt_ram_sp #(
      .WIDTH     (WORD_WIDTH),
      .DEPTH     (ROWS),
      .ADDR_WIDTH(ROW_WIDTH)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_data),
      .read_data (ram_read_data),
      .sleep     (1'b0)
  );

  // Stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      command_s1 <= 1'b0;
      apply_s1   <= {SEARCHES{1'b0}};
      last_s1    <= {SEARCHES{1'b0}};
    end else begin
      valid_s1   <= scan_read;
      command_s1 <= command_read;
      apply_s1   <= scan_read ? (search_issuing | join_select) : {SEARCHES{1'b0}};
      last_s1    <= scan_read ? issue_last : {SEARCHES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (scan_read) begin
      row_s1 <= scan_row;
    end
  end

  // Stage 2, register the word so that the compare starts from flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2   <= 1'b0;
      command_s2 <= 1'b0;
      apply_s2   <= {SEARCHES{1'b0}};
      last_s2    <= {SEARCHES{1'b0}};
    end else begin
      valid_s2   <= valid_s1;
      command_s2 <= command_s1;
      apply_s2   <= apply_s1;
      last_s2    <= last_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      row_s2  <= row_s1;
      word_s2 <= ram_read_data;
    end
  end

  // Compare every entry of the row with every search key
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      wire [PGT_STE_WIDTH-1:0] entry;

      assign entry = word_s2[column*PGT_STE_WIDTH+:PGT_STE_WIDTH];
      assign payload_s2[column*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = entry[PAYLOAD_LSB+:PAYLOAD_WIDTH];

      for (search = 0; search < SEARCHES; search = search + 1) begin : g_compare
        assign match_s2[search*COLUMNS+column] = entry[PGT_STE_VALID] &&
            (entry[PGT_STE_MAC_LSB+:KEY_WIDTH] == search_key[search*KEY_WIDTH+:KEY_WIDTH]);
      end
    end
  endgenerate

  // Stage 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_s3 <= {SEARCHES{1'b0}};
      last_s3  <= {SEARCHES{1'b0}};
    end else begin
      apply_s3 <= valid_s2 ? apply_s2 : {SEARCHES{1'b0}};
      last_s3  <= valid_s2 ? last_s2 : {SEARCHES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      row_s3     <= row_s2;
      match_s3   <= match_s2;
      payload_s3 <= payload_s2;
    end
  end

  // Keep the lowest matching index of each search. The scan starts a search
  // at any row and wraps, so the index is compared rather than the order.
  generate
    for (search = 0; search < SEARCHES; search = search + 1) begin : g_result
      wire [      COLUMNS-1:0] match;
      reg  [ COLUMN_WIDTH-1:0] first;
      wire [PGT_STREAM_WIDTH-1:0] index;

      assign match = match_s3[search*COLUMNS+:COLUMNS];
      assign index = search_index[search*PGT_STREAM_WIDTH+:PGT_STREAM_WIDTH];

      always @(*) begin : select_column
        integer column_index;
        first = {COLUMN_WIDTH{1'b0}};
        for (column_index = COLUMNS - 1; column_index >= 0; column_index = column_index - 1) begin
          if (match[column_index]) begin
            first = column_index[COLUMN_WIDTH-1:0];
          end
        end
      end

      assign candidate_s3[search*PGT_STREAM_WIDTH+:PGT_STREAM_WIDTH] = {row_s3, first};
      assign candidate_payload_s3[search*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] =
          payload_s3[first*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
      assign take_s3[search] = apply_s3[search] && (|match) &&
          (!search_found[search] || ({row_s3, first} < index));
      assign done_s3[search] = apply_s3[search] && last_s3[search];
      assign result_hit_s3[search] = search_found[search] || take_s3[search];
      assign result_payload_s3[search*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = take_s3[search] ?
          candidate_payload_s3[search*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] :
          search_payload[search*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          search_found[search] <= 1'b0;
        end else if (join_select[search]) begin
          search_found[search] <= 1'b0;
        end else if (take_s3[search]) begin
          search_found[search] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (take_s3[search]) begin
          search_index[search*PGT_STREAM_WIDTH+:PGT_STREAM_WIDTH] <=
              candidate_s3[search*PGT_STREAM_WIDTH+:PGT_STREAM_WIDTH];
          search_payload[search*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] <=
              candidate_payload_s3[search*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
        end
      end
    end
  endgenerate

  // Pick the search that finished, at most one per cycle
  always @(*) begin : select_done
    integer i;
    done_hit_s3     = 1'b0;
    done_payload_s3 = {PAYLOAD_WIDTH{1'b0}};
    for (i = 0; i < SEARCHES; i = i + 1) begin
      done_hit_s3 = done_hit_s3 | (done_s3[i] & result_hit_s3[i]);
      done_payload_s3 = done_payload_s3 |
          ({PAYLOAD_WIDTH{done_s3[i]}} & result_payload_s3[i*PAYLOAD_WIDTH+:PAYLOAD_WIDTH]);
    end
  end

  // Return the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid <= 1'b0;
      stream_hit   <= 1'b0;
    end else begin
      stream_valid <= |done_s3;
      stream_hit   <= done_hit_s3;
    end
  end

  always @(posedge clk) begin
    if (|done_s3) begin
      stream_payload <= done_payload_s3;
    end
  end

  assign stream_mask   = stream_payload[0+:PGT_PORTS];
  assign stream_handle = stream_payload[PGT_PORTS+:PGT_STREAM_WIDTH];

endmodule
