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
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) inflight <= 3)
  else $error("%0d lookups in flight", inflight);

endmodule

bind pgt_lookup pgt_lookup_chk u_lookup_chk (
    .*,
    .read_s2      (u_table.valid_s2),
    .write_back_s4(u_table.write_back_s4)
);

bind pgt_lookup pgt_lookup_order_chk u_lookup_order_chk (.*);

// Check the stream table
module pgt_lookup_stream_chk #(
    parameter ROW_WIDTH = 616,
    parameter ROW_ADDR_WIDTH = 6
) (
    input clk,
    input rst_n,
    input match_valid,
    input match_ready,
    input [59:0] match_key,
    input clear_active,
    input command_issue,
    input valid_s2,
    input [1:0] op_s2,
    input [6:0] set_b_s2,
    input read_b_s3,
    input write_s4,
    input ram_enable,
    input ram_write,
    input [ROW_ADDR_WIDTH-1:0] ram_address,
    input [ROW_WIDTH-1:0] ram_write_data,
    input stream_valid,
    input stream_hit,
    input [7:0] stream_mask,
    input [7:0] stream_handle
);

  `include "pgt_defs.vh"

  localparam int KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;
  localparam int ROWS = 1 << ROW_ADDR_WIDTH;
  localparam int LATENCY = 6;

  // One lookup between its issue and its result
  typedef struct {
    logic [KEY_WIDTH-1:0] key;
    logic [6:0] set_a;
    logic [6:0] set_b;
    bit present_always;
    bit absent_always;
    bit written;
  } search_t;

  logic [ROW_WIDTH-1:0] shadow[ROWS];
  search_t searches[$];
  logic search_read_a;
  logic between_reads;
  logic [ROW_ADDR_WIDTH-1:0] row_b;
  logic expected_hit;
  logic kept_key_written;
  logic [15:0] expected_payload;
  logic rst_n_seen;

  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // Hash a key as the specification gives it, independent of the unit's XOR trees
  function automatic logic [6:0] key_set(input logic [KEY_WIDTH-1:0] key,
                                         input logic [31:0] polynomial);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = KEY_WIDTH - 1; i >= 0; i--) begin
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ key[i]) ? polynomial : 32'h0);
    end
    return crc[6:0];
  endfunction

  function automatic logic [PGT_STE_WIDTH-1:0] shadow_entry(input logic [6:0] set, input int way);
    return shadow[set[6:1]][(set[0]*PGT_STBL_WAYS+way)*PGT_STE_WIDTH+:PGT_STE_WIDTH];
  endfunction

  function automatic bit has_key(input logic [PGT_STE_WIDTH-1:0] entry,
                                 input logic [KEY_WIDTH-1:0] key);
    return entry[PGT_STE_VALID] && entry[PGT_STE_MAC_LSB+:KEY_WIDTH] == key;
  endfunction

  // Look a search up in the shadow, the first set's ways first
  function automatic logic [16:0] shadow_lookup(input search_t search);
    logic [PGT_STE_WIDTH-1:0] entry;
    for (int side = 0; side < 2; side++) begin
      for (int way = 0; way < PGT_STBL_WAYS; way++) begin
        entry = shadow_entry(side == 0 ? search.set_a : search.set_b, way);
        if (has_key(entry, search.key)) return {1'b1, entry[PGT_STE_MASK_LSB+:16]};
      end
    end
    return 17'd0;
  endfunction

  // Follow the table through the RAM writes, the clear after reset among them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (shadow[row]) shadow[row] <= '0;
    end else if (ram_enable && ram_write) begin
      shadow[ram_address] <= ram_write_data;
    end
  end

  // Follow each lookup and whether its key stayed in the table throughout.
  // The result checks sit here, because they need the lookup before the pop.
  always_ff @(posedge clk or negedge rst_n) begin
    search_t search;
    bit present;
    if (!rst_n) begin
      searches.delete();
    end else begin
      if (stream_valid && searches.size() != 0 && rst_n_seen) begin
        search = searches[0];
        a_kept_key_hits :
        assert (!search.present_always || stream_hit)
        else $error("stream key %015h missed though it stayed in sets %0d or %0d", search.key,
                    search.set_a, search.set_b);
        a_absent_key_misses :
        assert (!search.absent_always || !stream_hit)
        else $error("stream key %015h hit though it was never in sets %0d or %0d", search.key,
                    search.set_a, search.set_b);
        a_stable_result :
        assert (search.written || (stream_hit == expected_hit &&
            (!stream_hit || {stream_handle, stream_mask} == expected_payload)))
        else $error("stream key %015h gave hit %0d payload %04h, table holds hit %0d payload %04h",
                    search.key, stream_hit, {stream_handle, stream_mask}, expected_hit,
                    expected_payload);
      end
      foreach (searches[i]) begin
        present = shadow_lookup(searches[i]) >> 16;
        searches[i].present_always = searches[i].present_always && present;
        searches[i].absent_always = searches[i].absent_always && !present;
        searches[i].written = searches[i].written || (ram_enable && ram_write);
      end
      if (stream_valid && searches.size() != 0) void'(searches.pop_front());
      if (match_valid) begin
        search.key = match_key;
        search.set_a = key_set(match_key, 32'h04C1_1DB7);
        search.set_b = key_set(match_key, 32'h1EDC_6F41);
        present = shadow_lookup(search) >> 16;
        search.present_always = present;
        search.absent_always = !present;
        search.written = ram_enable && ram_write;
        searches.push_back(search);
      end
    end
  end

  always_comb begin
    {expected_hit, expected_payload} = (searches.size() != 0) ? shadow_lookup(searches[0]) : 17'd0;
    kept_key_written = stream_valid && (searches.size() != 0) && searches[0].present_always &&
        searches[0].written;
  end

  // Track the cycles between the two reads of a search
  assign search_read_a = valid_s2 && ((op_s2 == 2'd0) || (op_s2 == PGT_TBL_OP_FIND));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      between_reads <= 1'b0;
    end else begin
      between_reads <= search_read_a || (between_reads && !read_b_s3);
      if (search_read_a) row_b <= set_b_s2[6:1];
    end
  end

  // Check issue
  a_match_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) match_valid |-> match_ready)
  else $error("stream lookup issued while the table was not ready");

  a_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      clear_active |-> !match_valid && !command_issue)
  else $error("stream operation issued during the clear");

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !(match_valid && command_issue))
  else $error("stream lookup and command issued together");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) match_valid |-> ##LATENCY stream_valid)
  else $error("stream result not %0d cycles after its lookup", LATENCY);

  a_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) stream_valid |-> searches.size() != 0)
  else $error("stream result without a lookup");

  // Check the RAM schedule
  a_one_ram_user :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      $onehot0({clear_active, write_s4, read_b_s3, valid_s2}))
  else $error("two users of the stream table RAM in one cycle");

  a_second_read_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      search_read_a |=> read_b_s3 && ram_enable && !ram_write && ram_address == row_b)
  else $error("second set of a search not read in the cycle after the first");

  a_no_write_between_reads :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      between_reads && !read_b_s3 |-> !(ram_enable && ram_write))
  else $error("stream table write between the two reads of a search");

  a_no_write_in_second_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) read_b_s3 |-> !ram_write)
  else $error("stream table write in the cycle of a search's second read");

  // Cover writes next to a search
  c_write_before_search :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) write_s4 ##1 search_read_a);

  // A write issued two cycles after a search reads in the cycle after the second read and
  // writes two cycles later, which is the closest a write can come after a search.
  c_write_after_search :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) read_b_s3 ##3 write_s4);

  c_kept_key_written :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) kept_key_written);

endmodule

bind pgt_lookup_stream pgt_lookup_stream_chk #(
    .ROW_WIDTH     (ROW_WIDTH),
    .ROW_ADDR_WIDTH(ROW_ADDR_WIDTH)
) u_stream_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .match_valid   (match_valid),
    .match_ready   (match_ready),
    .match_key     (match_key),
    .clear_active  (clear_active),
    .command_issue (command_issue),
    .valid_s2      (valid_s2),
    .op_s2         (op_s2),
    .set_b_s2      (set_b_s2),
    .read_b_s3     (read_b_s3),
    .write_s4      (write_s4),
    .ram_enable    (ram_enable),
    .ram_write     (ram_write),
    .ram_address   (ram_address),
    .ram_write_data(ram_write_data),
    .stream_valid  (stream_valid),
    .stream_hit    (stream_hit),
    .stream_mask   (stream_mask),
    .stream_handle (stream_handle)
);
