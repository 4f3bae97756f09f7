// Lookup checker

module pgt_lookup_chk (
    input clk,
    input rst_n,
    input [7:0] lkp_req_valid,
    input [7:0] lkp_req_ready,
    input [7:0] lkp_req_learn,
    input [8*48-1:0] lkp_req_mac,
    input [8*12-1:0] lkp_req_vid,
    input [7:0] lkp_rsp_valid,
    input [8*8-1:0] lkp_rsp_mask,
    input [7:0] lkp_rsp_stream_hit,
    input atbl_cmd_valid,
    input atbl_cmd_done,
    input stbl_cmd_valid,
    input stbl_cmd_done,
    input [7:0] evt_flooded,
    input [7:0] evt_filtered,
    input ram_enable,
    input ram_write,
    input [4*71-1:0] ram_write_data,
    input read_s2,
    input write_back_s4
);

  `include "pgt_defs.vh"

  localparam int LATENCY_LIMIT = 128;
  localparam int COMMAND_LIMIT = 1024;
  localparam int KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;

  wire [PGT_PORTS-1:0] accepted = lkp_req_valid & lkp_req_ready;
  wire [PGT_PORTS-1:0] lookup_accepted = accepted & ~lkp_req_learn;
  logic [PGT_PORTS-1:0] table_issued;
  int unsigned outstanding[PGT_PORTS];
  int unsigned oldest_age[PGT_PORTS];
  longint unsigned accept_cycle[PGT_PORTS][$];
  longint unsigned cycle_count;
  int unsigned atbl_wait;
  int unsigned stbl_wait;
  logic atbl_busy;
  logic stbl_busy;

  // Check that no two valid ways of a row hold one key
  function automatic bit keys_unique(input logic [PGT_ATBL_WAYS*PGT_ATE_WIDTH-1:0] row);
    logic [PGT_ATE_WIDTH-1:0] first;
    logic [PGT_ATE_WIDTH-1:0] second;
    keys_unique = 1'b1;
    for (int i = 0; i < PGT_ATBL_WAYS; i++) begin
      for (int j = i + 1; j < PGT_ATBL_WAYS; j++) begin
        first  = row[i*PGT_ATE_WIDTH+:PGT_ATE_WIDTH];
        second = row[j*PGT_ATE_WIDTH+:PGT_ATE_WIDTH];
        if (first[PGT_ATE_VALID] && second[PGT_ATE_VALID] &&
            first[PGT_ATE_MAC_LSB+:KEY_WIDTH] == second[PGT_ATE_MAC_LSB+:KEY_WIDTH]) begin
          keys_unique = 1'b0;
        end
      end
    end
  endfunction

  // Mark requests that go to the table, leaving out learns of group addresses
  always_comb begin
    for (int p = 0; p < PGT_PORTS; p++) begin
      table_issued[p] = accepted[p] && !(lkp_req_learn[p] && lkp_req_mac[p*48+40]);
    end
  end

  // Count lookups waiting for a response and the age of the oldest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      for (int p = 0; p < PGT_PORTS; p++) begin
        outstanding[p] <= 0;
        accept_cycle[p].delete();
      end
    end else begin
      cycle_count <= cycle_count + 1;
      for (int p = 0; p < PGT_PORTS; p++) begin
        outstanding[p] <= outstanding[p] + lookup_accepted[p] - lkp_rsp_valid[p];
        if (lkp_rsp_valid[p] && accept_cycle[p].size() != 0) void'(accept_cycle[p].pop_front());
        if (lookup_accepted[p]) accept_cycle[p].push_back(cycle_count);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PGT_PORTS; p++) begin
      oldest_age[p] = (accept_cycle[p].size() == 0) ? 0 : int'(cycle_count - accept_cycle[p][0]);
    end
  end

  // Track table commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atbl_busy <= 1'b0;
      stbl_busy <= 1'b0;
      atbl_wait <= 0;
      stbl_wait <= 0;
    end else begin
      if (atbl_cmd_valid) atbl_busy <= 1'b1;
      else if (atbl_cmd_done) atbl_busy <= 1'b0;
      if (stbl_cmd_valid) stbl_busy <= 1'b1;
      else if (stbl_cmd_done) stbl_busy <= 1'b0;
      atbl_wait <= atbl_busy && !atbl_cmd_done ? atbl_wait + 1 : 0;
      stbl_wait <= stbl_busy && !stbl_cmd_done ? stbl_wait + 1 : 0;
    end
  end

  // Check the request side
  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  a_known_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !$isunknown(lkp_req_ready))
  else $error("X on lkp_req_ready");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(accepted))
  else $error("more than one request accepted in a cycle: %b", accepted);

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) (lkp_req_ready & ~lkp_req_valid) == '0)
  else $error("ready without valid: %b", lkp_req_ready & ~lkp_req_valid);

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) (|table_issued) |-> ##2 (ram_enable && !ram_write))
  else $error("accepted request found no RAM read two cycles later");

  // Check the response side
  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !$isunknown(
      {lkp_rsp_valid, evt_flooded, evt_filtered, atbl_cmd_done, stbl_cmd_done}
  ))
  else $error("X on a response valid or event");

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(lkp_rsp_valid))
  else $error("responses to several ports in one cycle: %b", lkp_rsp_valid);

  genvar port;
  generate
    for (port = 0; port < PGT_PORTS; port++) begin : g_port
      a_request_stable :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          lkp_req_valid[port] && !lkp_req_ready[port] |=> lkp_req_valid[port] &&
          $stable(
          {lkp_req_learn[port], lkp_req_mac[port*48+:48], lkp_req_vid[port*12+:12]}
      ))
      else $error("port %0d request dropped or changed before it was accepted", port);

      a_response_in_time :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          oldest_age[port] < LATENCY_LIMIT)
      else $error("port %0d lookup got no response in %0d cycles", port, LATENCY_LIMIT);

      a_response_requested :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          lkp_rsp_valid[port] |-> outstanding[port] != 0)
      else $error("port %0d response without a lookup", port);

      a_flood_event :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          evt_flooded[port] |-> lkp_rsp_valid[port] && !lkp_rsp_stream_hit[port])
      else $error("port %0d flood event without a response", port);

      a_filter_event :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          evt_filtered[port] |-> lkp_rsp_valid[port] && lkp_rsp_mask[port*8+:8] == '0 &&
          !evt_flooded[port])
      else $error("port %0d filter event without an empty response", port);
    end
  endgenerate

  // Check the table RAM
  a_port_conflict :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !(read_s2 && write_back_s4))
  else $error("read and write-back meet on the RAM port");

  a_keys_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) ram_enable && ram_write |-> keys_unique(
      ram_write_data
  ))
  else $error("write-back holds one key in two ways");

  // Check table commands
  a_atbl_single :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) atbl_cmd_valid |-> !atbl_busy)
  else $error("address table command before the previous done");

  a_atbl_done :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) atbl_cmd_done |-> atbl_busy)
  else $error("address table done without a command");

  a_atbl_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) atbl_wait < COMMAND_LIMIT)
  else $error("address table command waiting %0d cycles", atbl_wait);

  a_stbl_single :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) stbl_cmd_valid |-> !stbl_busy)
  else $error("stream table command before the previous done");

  a_stbl_done :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) stbl_cmd_done |-> stbl_busy)
  else $error("stream table done without a command");

  a_stbl_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) stbl_wait < COMMAND_LIMIT)
  else $error("stream table command waiting %0d cycles", stbl_wait);

  // Cover the forwarding and contention cases
  c_back_to_back_modify :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) write_back_s4 ##1 write_back_s4);

  c_learn_blocked :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) (|(lkp_req_valid & ~lkp_req_ready)) && !(|accepted));

endmodule

// Check that every stream result finds its address result queued
module pgt_lookup_order_chk (
    input clk,
    input rst_n,
    input result_valid_s4,
    input stream_valid,
    input [3:0] inflight
);

  int unsigned queued;
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queued <= 0;
    else queued <= queued + result_valid_s4 - stream_valid;
  end

  a_result_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      stream_valid |-> queued != 0)
  else $error("stream result with no address result queued");

  a_inflight_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) inflight <= 8)
  else $error("%0d lookups in flight", inflight);

endmodule

bind pgt_lookup pgt_lookup_chk u_lookup_chk (
    .*,
    .read_s2      (u_table.valid_s2),
    .write_back_s4(u_table.write_back_s4)
);

bind pgt_lookup pgt_lookup_order_chk u_lookup_order_chk (.*);

// Check the stream table scan
module pgt_lookup_stream_chk #(
    parameter SEARCHES = 6,
    parameter ROW_WIDTH = 6
) (
    input clk,
    input rst_n,
    input [3:0] queue_count,
    input search_join,
    input [SEARCHES-1:0] join_select,
    input [SEARCHES-1:0] search_busy,
    input [SEARCHES-1:0] apply_s3,
    input [SEARCHES-1:0] done_s3,
    input command_store,
    input [ROW_WIDTH-1:0] command_row,
    input [ROW_WIDTH-1:0] row_s2,
    input clear_active,
    input scan_read
);

  localparam int ROWS = 1 << ROW_WIDTH;

  int unsigned reads_seen[SEARCHES];
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // Count the rows each search has compared since it joined
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (reads_seen[s]) reads_seen[s] <= 0;
    end else begin
      foreach (reads_seen[s]) begin
        if (join_select[s]) reads_seen[s] <= 0;
        else if (apply_s3[s]) reads_seen[s] <= reads_seen[s] + 1;
      end
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) queue_count <= 8)
  else $error("stream search queue holds %0d keys", queue_count);

  a_join_with_key :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) search_join |-> queue_count != 0)
  else $error("stream search joined from an empty queue");

  a_join_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      $onehot0(join_select) && (join_select & search_busy) == '0)
  else $error("stream search joined into a busy slot: %b busy %b", join_select, search_busy);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(done_s3))
  else $error("several stream searches finished at once: %b", done_s3);

  genvar s;
  generate
    for (s = 0; s < SEARCHES; s++) begin : g_search
      a_full_turn :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          done_s3[s] |-> reads_seen[s] == ROWS - 1)
      else $error("stream search %0d finished after %0d rows", s, reads_seen[s] + 1);

      a_apply_busy :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          apply_s3[s] |-> search_busy[s])
      else $error("row compared for idle stream search %0d", s);
    end
  endgenerate

  a_store_row :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      command_store |-> row_s2 == command_row && !clear_active && !scan_read)
  else $error("stream write of row %0d from the word of row %0d", command_row, row_s2);

  c_write_in_search :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) command_store && (|search_busy));

endmodule

bind pgt_lookup_stream pgt_lookup_stream_chk #(
    .SEARCHES (SEARCHES),
    .ROW_WIDTH(ROW_WIDTH)
) u_stream_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_count  (queue_count),
    .search_join  (search_join),
    .join_select  (join_select),
    .search_busy  (search_busy),
    .apply_s3     (apply_s3),
    .done_s3      (done_s3),
    .command_store(command_store),
    .command_row  (command_row),
    .row_s2       (row_s2),
    .clear_active (clear_active),
    .scan_read    (scan_read)
);
