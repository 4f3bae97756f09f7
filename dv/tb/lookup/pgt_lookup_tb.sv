// Lookup unit testbench

module pgt_lookup_tb;

  `include "pgt_defs.vh"
  `include "pgt_lookup_model.svh"

  localparam real HALF_PERIOD = 0.8333;
  localparam real CLOCK_MHZ = 600.0;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int REPORT_LIMIT = 20;

  typedef struct {
    bit        learn;
    bit [47:0] mac;
    bit [11:0] vid;
    int        gap;
  } request_t;

  // A lookup can queue behind seven stream searches, so it can overlap many
  // stream table writes and see the entry of any of them
  localparam int OUTCOMES = 24;

  typedef struct {
    outcome_t  allowed[OUTCOMES];
    int        count;
    bit [47:0] mac;
    bit [11:0] vid;
    longint    accepted;
  } expected_t;

  typedef struct {
    bit [47:0] mac;
    bit [11:0] vid;
  } key_t;

  // Design ports
  logic                                         clk;
  logic                                         rst_n;
  logic        [                 PGT_PORTS-1:0] lkp_req_valid;
  logic        [                 PGT_PORTS-1:0] lkp_req_ready;
  logic        [                 PGT_PORTS-1:0] lkp_req_learn;
  logic        [   PGT_PORTS*PGT_MAC_WIDTH-1:0] lkp_req_mac;
  logic        [   PGT_PORTS*PGT_VID_WIDTH-1:0] lkp_req_vid;
  logic        [                 PGT_PORTS-1:0] lkp_rsp_valid;
  logic        [       PGT_PORTS*PGT_PORTS-1:0] lkp_rsp_mask;
  logic        [                 PGT_PORTS-1:0] lkp_rsp_stream_hit;
  logic        [PGT_PORTS*PGT_STREAM_WIDTH-1:0] lkp_rsp_handle;
  logic                                         cfg_aging_enable;
  logic        [                          23:0] cfg_age_period;
  logic        [       PGT_PORTS*PGT_PORTS-1:0] cfg_nonstream_mask;
  logic                                         atbl_cmd_valid;
  logic        [                           1:0] atbl_cmd_op;
  logic        [        PGT_ATBL_SET_WIDTH-1:0] atbl_cmd_set;
  logic        [        PGT_ATBL_WAY_WIDTH-1:0] atbl_cmd_way;
  logic        [             PGT_ATE_WIDTH-1:0] atbl_cmd_entry;
  logic                                         atbl_cmd_done;
  logic        [             PGT_ATE_WIDTH-1:0] atbl_rsp_entry;
  logic                                         atbl_rsp_hit;
  logic        [        PGT_ATBL_SET_WIDTH-1:0] atbl_rsp_set;
  logic        [        PGT_ATBL_WAY_WIDTH-1:0] atbl_rsp_way;
  logic                                         stbl_cmd_valid;
  logic        [                           1:0] stbl_cmd_op;
  logic        [        PGT_STBL_SET_WIDTH-1:0] stbl_cmd_set;
  logic        [        PGT_STBL_WAY_WIDTH-1:0] stbl_cmd_way;
  logic        [             PGT_STE_WIDTH-1:0] stbl_cmd_entry;
  logic                                         stbl_cmd_done;
  logic        [             PGT_STE_WIDTH-1:0] stbl_rsp_entry;
  logic                                         stbl_rsp_hit;
  logic        [        PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set;
  logic        [        PGT_STBL_WAY_WIDTH-1:0] stbl_rsp_way;
  logic        [        PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_a;
  logic        [             PGT_STBL_WAYS-1:0] stbl_rsp_invalid_a;
  logic        [        PGT_STBL_SET_WIDTH-1:0] stbl_rsp_set_b;
  logic        [             PGT_STBL_WAYS-1:0] stbl_rsp_invalid_b;
  logic                                         evt_learn_fail;
  logic        [                 PGT_PORTS-1:0] evt_flooded;
  logic        [                 PGT_PORTS-1:0] evt_filtered;

  // Port drivers
  request_t                                     port_queue           [PGT_PORTS] [$];
  request_t                                     current              [PGT_PORTS];
  bit                                           staged               [PGT_PORTS];
  bit                                           presented            [PGT_PORTS];
  int                                           wait_left            [PGT_PORTS];
  expected_t                                    expected             [PGT_PORTS] [$];

  // Run state
  string                                        test_name;
  int unsigned                                  seed;
  longint                                       cycle;
  int                                           error_count;
  string                                        first_error;
  int                                           seen_learn_fails;
  longint                                       lookups_checked;
  longint                                       learns_accepted;
  bit                                           stream_window;
  bit                                           measuring;
  bit                                           accepting;
  longint                                       measure_cycles;
  longint                                       measure_accepted;
  longint                                       measure_learns;
  longint                                       measure_stall_cycles;
  longint                                       request_wait         [PGT_PORTS];
  longint                                       longest_wait;
  bit                                           model_aging;
  int                                           model_age_timer;
  logic                                         age_tick;
  int                                           age_count;
  longint                                       command_cycle;
  bit                                           tracking;
  key_t                                         tracked;
  longint                                       tracked_accepts      [$];
  longint                                       latency_low;
  longint                                       latency_high;

  pgt_lookup dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lkp_req_valid     (lkp_req_valid),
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
      .atbl_cmd_valid    (atbl_cmd_valid),
      .atbl_cmd_op       (atbl_cmd_op),
      .atbl_cmd_set      (atbl_cmd_set),
      .atbl_cmd_way      (atbl_cmd_way),
      .atbl_cmd_entry    (atbl_cmd_entry),
      .atbl_cmd_done     (atbl_cmd_done),
      .atbl_rsp_entry    (atbl_rsp_entry),
      .atbl_rsp_hit      (atbl_rsp_hit),
      .atbl_rsp_set      (atbl_rsp_set),
      .atbl_rsp_way      (atbl_rsp_way),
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
      .evt_learn_fail    (evt_learn_fail),
      .evt_flooded       (evt_flooded),
      .evt_filtered      (evt_filtered),
      .lkp_busy          ()
  );

  // Strobe the aging interval, as the always-on tick of the switch does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count = 0;
      age_tick <= 1'b0;
    end else if (!cfg_aging_enable || cfg_age_period == 0) begin
      age_count = 0;
      age_tick <= 1'b0;
    end else if (++age_count >= cfg_age_period) begin
      age_count = 0;
      age_tick <= 1'b1;
    end else begin
      age_tick <= 1'b0;
    end
  end

  // Run the core clock at 600 MHz
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Record a failure and keep going
  function automatic void fail(string reason);
    if (error_count == 0) first_error = reason;
    if (error_count < REPORT_LIMIT) $display("[%0d] ERROR %s: %s", cycle, test_name, reason);
    error_count++;
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  // End the run with its verdict
  task automatic finish_test();
    foreach (expected[port]) begin
      if (expected[port].size() != 0)
        fail($sformatf("port %0d still waits for %0d responses", port, expected[port].size()));
    end
    if (seen_learn_fails != model_learn_fails) begin
      fail($sformatf(
           "%0d learn failures reported, model expects %0d", seen_learn_fails, model_learn_fails));
    end
    note($sformatf(
         "%0d lookups checked, %0d learns, %0d learn failures",
         lookups_checked,
         learns_accepted,
         seen_learn_fails
         ));
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, first_error);
    $finish;
  endtask

  // Compare one response with its prediction
  function automatic void check_response(int port);
    expected_t prediction;
    outcome_t  actual;
    if (expected[port].size() == 0) begin
      fail($sformatf("port %0d response without a lookup", port));
      return;
    end
    prediction = expected[port].pop_front();
    if (cycle - prediction.accepted < latency_low) latency_low = cycle - prediction.accepted;
    if (cycle - prediction.accepted > latency_high) latency_high = cycle - prediction.accepted;
    actual.mask = lkp_rsp_mask[port*8+:8];
    actual.stream_hit = lkp_rsp_stream_hit[port];
    actual.handle = actual.stream_hit ? lkp_rsp_handle[port*8+:8] : 8'h00;
    actual.flooded = evt_flooded[port];
    actual.filtered = evt_filtered[port];
    lookups_checked++;
    for (int i = 0; i < prediction.count; i++) begin
      if (actual == prediction.allowed[i]) return;
    end
    fail($sformatf(
         "port %0d lookup %012h vid %0d: mask %02h hit %0d handle %02h flood %0d filter %0d, expected mask %02h hit %0d handle %02h flood %0d filter %0d",
         port,
         prediction.mac,
         prediction.vid,
         actual.mask,
         actual.stream_hit,
         actual.handle,
         actual.flooded,
         actual.filtered,
         prediction.allowed[0].mask,
         prediction.allowed[0].stream_hit,
         prediction.allowed[0].handle,
         prediction.allowed[0].flooded,
         prediction.allowed[0].filtered
         ));
  endfunction

  // Apply an accepted request to the model
  function automatic void accept_request(int port);
    expected_t prediction;
    request_t  request = current[port];
    if (request.learn) begin
      model_learn(port, request.mac, request.vid);
      learns_accepted++;
      return;
    end
    prediction.allowed[0] = model_lookup(port, request.mac, request.vid);
    prediction.allowed[1] = model_lookup_with(port, request.mac, request.vid, 1'b1);
    prediction.count = stream_window ? 2 : 1;
    prediction.mac = request.mac;
    prediction.vid = request.vid;
    prediction.accepted = cycle;
    expected[port].push_back(prediction);
    if (tracking && request.mac == tracked.mac && request.vid == tracked.vid)
      tracked_accepts.push_back(cycle);
  endfunction

  // Drive requests, feed the model and check responses every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      lkp_req_valid <= '0;
      lkp_req_learn <= '0;
      lkp_req_mac   <= '0;
      lkp_req_vid   <= '0;
      foreach (presented[port]) begin
        presented[port] = 1'b0;
        staged[port] = 1'b0;
        request_wait[port] = 0;
      end
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
        $display("FAIL %s: %s", test_name, first_error);
        $finish;
      end

      // Apply the aging scan to the model at its nominal times
      if (model_aging && cfg_aging_enable && cfg_age_period != 0) begin
        if (++model_age_timer >= cfg_age_period) begin
          model_age_timer = 0;
          model_age_visit(model_age_set);
          model_age_set = (model_age_set + 1) % PGT_ATBL_SETS;
        end
      end else begin
        model_age_timer = 0;
      end

      // Take the accepted request
      for (int port = 0; port < PGT_PORTS; port++) begin
        if (lkp_req_valid[port] && lkp_req_ready[port]) begin
          accept_request(port);
          accepting = 1'b1;
          presented[port] = 1'b0;
          if (request_wait[port] > longest_wait) longest_wait = request_wait[port];
          request_wait[port] = 0;
          if (measuring) begin
            measure_accepted++;
            if (current[port].learn) measure_learns++;
          end
        end else if (lkp_req_valid[port]) begin
          request_wait[port]++;
        end
      end
      if (measuring) begin
        measure_cycles++;
        if ((lkp_req_valid != 0) && ((lkp_req_valid & lkp_req_ready) == 0)) measure_stall_cycles++;
      end

      // Check responses and events
      for (int port = 0; port < PGT_PORTS; port++) begin
        if (lkp_rsp_valid[port]) begin
          check_response(port);
        end else if (evt_flooded[port] || evt_filtered[port]) begin
          fail($sformatf("port %0d event without a response", port));
        end
      end
      if (evt_learn_fail) seen_learn_fails++;

      // Present the next request of every idle port
      for (int port = 0; port < PGT_PORTS; port++) begin
        if (!presented[port]) begin
          if (!staged[port] && port_queue[port].size() != 0) begin
            current[port] = port_queue[port].pop_front();
            wait_left[port] = current[port].gap;
            staged[port] = 1'b1;
          end
          if (staged[port]) begin
            if (wait_left[port] == 0) begin
              presented[port] = 1'b1;
              staged[port] = 1'b0;
            end else begin
              wait_left[port]--;
            end
          end
        end
        lkp_req_valid[port] <= presented[port];
        lkp_req_learn[port] <= current[port].learn;
        lkp_req_mac[port*48+:48] <= current[port].mac;
        lkp_req_vid[port*12+:12] <= current[port].vid;
      end
    end
  end

  // Queue a request on one port
  function automatic void push_request(int port, bit learn, key_t key, int gap = 0);
    request_t request;
    request.learn = learn;
    request.mac   = key.mac;
    request.vid   = key.vid;
    request.gap   = gap;
    port_queue[port].push_back(request);
  endfunction

  function automatic bit ports_idle();
    foreach (port_queue[port]) begin
      if (port_queue[port].size() != 0 || staged[port] || presented[port] || expected[port].size() != 0)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until every request is answered and every learn written back
  task automatic drain();
    longint waited = 0;
    while (!ports_idle()) begin
      @(posedge clk);
      if (++waited > WATCHDOG_CYCLES) begin
        fail("requests never drained");
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // Issue one address table command and wait for its done
  task automatic atbl_command(input bit [1:0] op, input bit [8:0] set, input bit [1:0] way,
                              input address_entry_t entry, output address_entry_t rsp_entry,
                              output bit rsp_hit, output bit [8:0] rsp_set,
                              output bit [1:0] rsp_way);
    atbl_cmd_valid <= 1'b1;
    atbl_cmd_op    <= op;
    atbl_cmd_set   <= set;
    atbl_cmd_way   <= way;
    atbl_cmd_entry <= entry;
    @(posedge clk);
    atbl_cmd_valid <= 1'b0;
    do @(posedge clk); while (!atbl_cmd_done);
    rsp_entry = atbl_rsp_entry;
    rsp_hit   = atbl_rsp_hit;
    rsp_set   = atbl_rsp_set;
    rsp_way   = atbl_rsp_way;
  endtask

  task automatic atbl_write(bit [8:0] set, bit [1:0] way, address_entry_t entry);
    address_entry_t rsp_entry;
    bit rsp_hit;
    bit [8:0] rsp_set;
    bit [1:0] rsp_way;
    model_table[set][way] = entry;
    atbl_command(PGT_TBL_OP_WRITE, set, way, entry, rsp_entry, rsp_hit, rsp_set, rsp_way);
  endtask

  // Read a set back and compare it with the model
  task automatic atbl_check_set(bit [8:0] set);
    address_entry_t rsp_entry;
    bit rsp_hit;
    bit [8:0] rsp_set;
    bit [1:0] rsp_way;
    for (int way = 0; way < PGT_ATBL_WAYS; way++) begin
      atbl_command(PGT_TBL_OP_READ, set, 2'(way), '0, rsp_entry, rsp_hit, rsp_set, rsp_way);
      if (rsp_set != set || rsp_way != 2'(way)) begin
        fail($sformatf(
             "read of set %0d way %0d answered for set %0d way %0d", set, way, rsp_set, rsp_way));
      end
      if (model_table[set][way][PGT_ATE_VALID] ? (rsp_entry != model_table[set][way]) : rsp_entry[PGT_ATE_VALID]) begin
        fail($sformatf(
             "set %0d way %0d reads %018h, model has %018h",
             set,
             way,
             rsp_entry,
             model_table[set][way]
             ));
      end
    end
  endtask

  // Find a key and compare with the model
  task automatic atbl_check_find(key_t key);
    address_entry_t rsp_entry;
    bit rsp_hit;
    bit [8:0] rsp_set;
    bit [1:0] rsp_way;
    int way = model_find_way(key.mac, key.vid);
    bit [8:0] set = model_hash(key.vid, key.mac);
    atbl_command(PGT_TBL_OP_FIND, 9'd0, 2'd0, make_address_entry(
                 key.mac, key.vid, 8'h00, 1'b0, 1'b0, 1'b0), rsp_entry, rsp_hit, rsp_set, rsp_way);
    if (rsp_set != set)
      fail($sformatf("find of %012h gave set %0d, model hash %0d", key.mac, rsp_set, set));
    if (rsp_hit != (way >= 0))
      fail($sformatf("find of %012h hit %0d, model way %0d", key.mac, rsp_hit, way));
    if (way >= 0 && (rsp_way != 2'(way) || rsp_entry != model_table[set][way])) begin
      fail($sformatf(
           "find of %012h gave way %0d entry %018h, model way %0d", key.mac, rsp_way, rsp_entry, way
           ));
    end
  endtask

  // Issue one stream table command and wait for its done
  task automatic stbl_command(input bit [1:0] op, input bit [6:0] set, input bit [1:0] way,
                              input stream_entry_t entry, output stream_find_t response);
    stbl_cmd_valid <= 1'b1;
    stbl_cmd_op    <= op;
    stbl_cmd_set   <= set;
    stbl_cmd_way   <= way;
    stbl_cmd_entry <= entry;
    command_cycle = cycle + 1;
    @(posedge clk);
    stbl_cmd_valid <= 1'b0;
    do @(posedge clk); while (!stbl_cmd_done);
    response.hit       = stbl_rsp_hit;
    response.set       = stbl_rsp_set;
    response.way       = stbl_rsp_way;
    response.entry     = stbl_rsp_entry;
    response.set_a     = stbl_rsp_set_a;
    response.invalid_a = stbl_rsp_invalid_a;
    response.set_b     = stbl_rsp_set_b;
    response.invalid_b = stbl_rsp_invalid_b;
  endtask

  // Write a stream entry. Lookups in flight may see either version.
  task automatic stbl_write(bit [6:0] set, bit [1:0] way, stream_entry_t entry);
    stream_find_t response;
    model_stream_next[set][way] = entry;
    foreach (expected[port, position]) begin
      if (expected[port][position].count < OUTCOMES) begin
        expected[port][position].allowed[expected[port][position].count] = model_lookup_with(
            port, expected[port][position].mac, expected[port][position].vid, 1'b1);
        expected[port][position].count++;
      end
    end
    stream_window = 1'b1;
    stbl_command(PGT_TBL_OP_WRITE, set, way, entry, response);
    stream_window = 1'b0;
    model_stream[set][way] = entry;
  endtask

  // Read one way back and compare it with the model
  task automatic stbl_check(bit [6:0] set, bit [1:0] way);
    stream_find_t response;
    stbl_command(PGT_TBL_OP_READ, set, way, '0, response);
    if (response.set != set || response.way != way) begin
      fail($sformatf(
           "stream read of set %0d way %0d answered for set %0d way %0d",
           set,
           way,
           response.set,
           response.way
           ));
    end
    if (response.entry != model_stream[set][way]) begin
      fail($sformatf(
           "stream set %0d way %0d reads %020h, model has %020h",
           set,
           way,
           response.entry,
           model_stream[set][way]
           ));
    end
  endtask

  // Find a key in the stream table and compare every field with the model
  task automatic stbl_check_find(key_t key);
    stream_find_t response;
    stream_find_t prediction = model_stream_find(key.mac, key.vid);
    stream_entry_t probe = make_stream_entry(key.mac, key.vid, 8'h00, 8'h00, 1'b0);
    stbl_command(PGT_TBL_OP_FIND, 7'd0, 2'd0, probe, response);
    if (response != prediction) begin
      fail($sformatf(
           "stream find of %012h vid %0d: hit %0d set %0d way %0d entry %020h sets %0d/%h %0d/%h, model hit %0d set %0d way %0d entry %020h sets %0d/%h %0d/%h",
           key.mac,
           key.vid,
           response.hit,
           response.set,
           response.way,
           response.entry,
           response.set_a,
           response.invalid_a,
           response.set_b,
           response.invalid_b,
           prediction.hit,
           prediction.set,
           prediction.way,
           prediction.entry,
           prediction.set_a,
           prediction.invalid_a,
           prediction.set_b,
           prediction.invalid_b
           ));
    end
  endtask

  // Place a key as software does, in the lowest free way of its first set
  // and else of its second
  task automatic stbl_place(key_t key, bit [7:0] mask, bit [7:0] handle, bit valid);
    stream_find_t  free = model_stream_find(key.mac, key.vid);
    stream_entry_t entry = make_stream_entry(key.mac, key.vid, mask, handle, valid);
    for (int way = 0; way < PGT_STBL_WAYS; way++) begin
      if (free.invalid_a[way]) begin
        stbl_write(free.set_a, 2'(way), entry);
        return;
      end
    end
    for (int way = 0; way < PGT_STBL_WAYS; way++) begin
      if (free.invalid_b[way]) begin
        stbl_write(free.set_b, 2'(way), entry);
        return;
      end
    end
    fail($sformatf(
         "no free way for stream key %012h in sets %0d and %0d", key.mac, free.set_a, free.set_b));
  endtask

  // Set the non-stream masks of all ports
  task automatic set_nonstream(bit [7:0] masks[PGT_PORTS]);
    for (int port = 0; port < PGT_PORTS; port++) begin
      model_nonstream[port] = masks[port];
      cfg_nonstream_mask[port*8+:8] <= masks[port];
    end
    @(posedge clk);
  endtask

  // Draw a unicast key whose hash lands in a given set
  function automatic key_t key_in_set(int set, bit [11:0] vid);
    key_t key;
    key.vid = vid;
    do begin
      key.mac = 48'({$urandom, $urandom});
      key.mac[40] = 1'b0;
    end while (model_hash(
        key.vid, key.mac
    ) != 9'(set));
    return key;
  endfunction

  function automatic key_t random_key(bit [11:0] vid);
    key_t key;
    key.vid = vid;
    key.mac = 48'({$urandom, $urandom});
    key.mac[40] = 1'b0;
    return key;
  endfunction

  function automatic key_t key_outside_set(int set, bit [11:0] vid);
    key_t key;
    do key = random_key(vid); while (model_hash(key.vid, key.mac) == 9'(set));
    return key;
  endfunction

  function automatic key_t make_key(bit [47:0] mac, bit [11:0] vid);
    key_t key;
    key.mac = mac;
    key.vid = vid;
    return key;
  endfunction

  // Look a key up from one port, then drain
  task automatic lookup_now(int port, key_t key);
    push_request(port, 1'b0, key);
    drain();
  endtask

  // Tests

  // Lookups and learns from all ports on keys that collide in a few sets
  task automatic test_random();
    int hot_sets[3];
    key_t pool[$];
    key_t cold[$];
    key_t choice;
    bit [7:0] masks[PGT_PORTS];
    int sets_to_check[$];
    for (int i = 0; i < 3; i++) begin
      hot_sets[i] = $urandom_range(PGT_ATBL_SETS - 1);
      for (int k = 0; k < 6; k++) pool.push_back(key_in_set(hot_sets[i], 12'(1 + (k % 2))));
      sets_to_check.push_back(hot_sets[i]);
    end
    for (int k = 0; k < 12; k++) begin
      cold.push_back(random_key(12'd1));
      pool.push_back(cold[k]);
      sets_to_check.push_back(int'(model_hash(cold[k].vid, cold[k].mac)));
    end
    pool.push_back(make_key(48'hFFFF_FFFF_FFFF, 12'd1));
    pool.push_back(make_key(48'h0100_5E00_0001, 12'd1));
    for (int port = 0; port < PGT_PORTS; port++) masks[port] = 8'($urandom) | 8'h0F;
    set_nonstream(masks);
    stbl_write(model_set_a(pool[0].vid, pool[0].mac), 2'd3, make_stream_entry(
               pool[0].mac, pool[0].vid, 8'hC0, 8'h21, 1'b1));
    stbl_write(model_set_b(pool[7].vid, pool[7].mac), 2'd0, make_stream_entry(
               pool[7].mac, pool[7].vid, 8'h18, 8'h22, 1'b1));
    stbl_write(model_set_a(pool[7].vid, pool[7].mac), 2'd1, make_stream_entry(
               pool[7].mac, pool[7].vid, 8'h03, 8'h23, 1'b1));
    stbl_write(model_set_a(pool[13].vid, pool[13].mac), 2'd2, make_stream_entry(
               pool[13].mac, pool[13].vid, 8'h01, 8'h24, 1'b0));
    note($sformatf(
         "hot sets %0d %0d %0d, %0d keys", hot_sets[0], hot_sets[1], hot_sets[2], pool.size()));

    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < 2500; n++) begin
        choice = pool[$urandom_range(pool.size()-1)];
        push_request(port, 1'($urandom_range(1)), choice, ($urandom_range(3) == 0) ? $urandom_range(
                     6) : 0);
      end
    end
    drain();
    note("traffic done, reading back the touched sets");
    foreach (sets_to_check[i]) atbl_check_set(9'(sets_to_check[i]));
    foreach (pool[i]) atbl_check_find(pool[i]);
    foreach (pool[i]) stbl_check_find(pool[i]);
  endtask

  // One key learned from two ports in consecutive cycles
  task automatic test_move();
    key_t key;
    int   way;
    for (int round = 0; round < 40; round++) begin
      int first = $urandom_range(PGT_PORTS - 1);
      int second = (first + 1 + $urandom_range(PGT_PORTS - 2)) % PGT_PORTS;
      int reader = (second + 1) % PGT_PORTS;
      key = random_key(12'(round));
      push_request(first, 1'b1, key);
      push_request(second, 1'b1, key);
      push_request(reader, 1'b0, key);
      push_request(first, 1'b0, key);
      push_request(second, 1'b0, key);
      drain();
      way = model_find_way(key.mac, key.vid);
      atbl_check_set(model_hash(key.vid, key.mac));
      atbl_check_find(key);
      if (round % 10 == 9) note($sformatf("%0d moves checked", round + 1));
    end
  endtask

  // Two keys of one set learned in consecutive cycles
  task automatic test_same_set();
    key_t first_key;
    key_t second_key;
    key_t third_key;
    for (int round = 0; round < 20; round++) begin
      int set = $urandom_range(PGT_ATBL_SETS - 1);
      first_key  = key_in_set(set, 12'd7);
      second_key = key_in_set(set, 12'd7);
      third_key  = key_in_set(set, 12'd8);
      push_request(2, 1'b1, first_key);
      push_request(5, 1'b1, second_key);
      push_request(6, 1'b1, third_key);
      push_request(0, 1'b0, first_key);
      push_request(1, 1'b0, second_key);
      push_request(3, 1'b0, third_key);
      drain();
      atbl_check_set(9'(set));
    end
    note("20 sets filled by back-to-back learns");
  endtask

  // A fifth key for a full set fails and is counted
  task automatic test_full_set();
    key_t keys[5];
    int set = 123;
    for (int i = 0; i < 5; i++) keys[i] = key_in_set(set, 12'd3);
    for (int i = 0; i < 5; i++) push_request(i, 1'b1, keys[i]);
    drain();
    note($sformatf("five learns into set %0d, model failures %0d", set, model_learn_fails));
    if (model_learn_fails != 1) fail("model does not see the set as full");
    atbl_check_set(9'(set));
    for (int i = 0; i < 5; i++) push_request(7, 1'b0, keys[i]);
    drain();
    push_request(6, 1'b1, keys[4]);
    push_request(6, 1'b1, keys[0]);
    drain();
    atbl_check_set(9'(set));
  endtask

  // Two scans: the refreshed entry survives, the idle one dies, the static one stays
  task automatic test_aging();
    localparam int PERIOD = 64;
    key_t refreshed = key_in_set(100, 12'd1);
    key_t idle = key_in_set(300, 12'd1);
    key_t fixed = key_in_set(200, 12'd1);
    key_t late = key_in_set(400, 12'd1);
    push_request(1, 1'b1, refreshed);
    push_request(2, 1'b1, idle);
    drain();
    atbl_write(200, 2'd1, make_address_entry(fixed.mac, fixed.vid, 8'h40, 1'b1, 1'b1, 1'b0));
    model_aging = 1'b1;
    cfg_age_period   <= 24'(PERIOD);
    cfg_aging_enable <= 1'b1;
    note($sformatf("aging every %0d cycles", PERIOD));

    // Refresh half a scan away from the set's own visit
    wait (model_age_set == 100 + 256);
    push_request(1, 1'b1, refreshed);
    push_request(3, 1'b1, late);
    drain();
    note("first scan passed the entries, refreshed one of them");
    atbl_check_set(100);
    atbl_check_set(300);
    atbl_check_set(200);

    wait (model_age_set == 50);
    wait (model_age_set == 50 + 256);
    note("second scan done");
    atbl_check_set(100);
    atbl_check_set(300);
    atbl_check_set(200);
    atbl_check_set(400);
    lookup_now(5, refreshed);
    lookup_now(5, idle);
    lookup_now(5, fixed);
    atbl_check_find(refreshed);
    atbl_check_find(idle);

    // Stop the scan and make sure nothing more changes
    cfg_aging_enable <= 1'b0;
    model_aging = 1'b0;
    repeat (3 * PERIOD * PGT_ATBL_SETS / 4) @(posedge clk);
    note("aging off for three quarters of a scan");
    atbl_check_set(100);
    atbl_check_set(400);
    atbl_check_set(200);
  endtask

  // Idle entries at both ends of the table age out in scan order
  task automatic test_aging_order();
    localparam int PERIOD = 32;
    localparam int LOW_SET = 4;
    localparam int HIGH_SET = 508;
    key_t low = key_in_set(LOW_SET, 12'd5);
    key_t high = key_in_set(HIGH_SET, 12'd5);

    // Load one idle entry into each set
    atbl_write(LOW_SET, 2'd2, make_address_entry(low.mac, low.vid, 8'h02, 1'b1, 1'b0, 1'b0));
    atbl_write(HIGH_SET, 2'd1, make_address_entry(high.mac, high.vid, 8'h10, 1'b1, 1'b0, 1'b0));
    atbl_check_set(LOW_SET);
    atbl_check_set(HIGH_SET);

    // Start the scan from set 0
    model_aging = 1'b1;
    cfg_age_period   <= 24'(PERIOD);
    cfg_aging_enable <= 1'b1;
    note($sformatf("aging every %0d cycles from set %0d", PERIOD, model_age_set));

    // Check after the scan passed the low set but long before the high one
    wait (model_age_set == LOW_SET + 4);
    note($sformatf(
         "scan at set %0d, set %0d visited, set %0d not yet", model_age_set, LOW_SET, HIGH_SET));
    if (model_table[LOW_SET][2][PGT_ATE_VALID]) fail("model kept the idle low entry");
    if (!model_table[HIGH_SET][1][PGT_ATE_VALID]) fail("model dropped the high entry early");
    atbl_check_set(LOW_SET);
    atbl_check_set(HIGH_SET);
    lookup_now(0, low);
    lookup_now(0, high);

    // Reload the low set and follow the scan through the wrap
    atbl_write(LOW_SET, 2'd2, make_address_entry(low.mac, low.vid, 8'h02, 1'b1, 1'b0, 1'b1));
    wait (model_age_set == HIGH_SET + 2);
    note($sformatf("scan passed set %0d", HIGH_SET));
    atbl_check_set(LOW_SET);
    atbl_check_set(HIGH_SET);
    wait (model_age_set == 0);
    wait (model_age_set == LOW_SET + 4);
    note("scan wrapped and passed the low set again");
    atbl_check_set(LOW_SET);
    atbl_check_set(HIGH_SET);
    lookup_now(1, low);
    lookup_now(1, high);

    cfg_aging_enable <= 1'b0;
    model_aging = 1'b0;
  endtask

  // Software commands on other sets while ports learn and look up
  task automatic test_apb_traffic();
    int hot_set = 17;
    key_t pool[$];
    key_t stored[$];
    int stored_sets[$];
    for (int k = 0; k < 6; k++) pool.push_back(key_in_set(hot_set, 12'd2));
    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < 600; n++)
      push_request(port, 1'($urandom_range(1)), pool[$urandom_range(pool.size()-1)], $urandom_range(
                   1));
    end
    for (int n = 0; n < 24; n++) begin
      int   set = 32 + n * 19;
      int   way = n % 4;
      key_t key = key_in_set(set, 12'(n));
      atbl_write(9'(set), 2'(way), make_address_entry(
                 key.mac, key.vid, 8'(1 << (n % 8)), 1'b1, n[0], 1'b1));
      stored.push_back(key);
      stored_sets.push_back(set);
      atbl_check_set(9'(set));
      atbl_check_find(key);
      atbl_check_find(key_outside_set(hot_set, 12'(n)));
    end
    note($sformatf(
         "24 writes, reads and finds done with %0d requests still queued", port_queue[0].size()));
    drain();
    atbl_check_set(9'(hot_set));
    foreach (stored[i]) begin
      push_request(i % 8, 1'b0, stored[i]);
    end
    drain();
  endtask

  // Draw a key whose two candidate sets differ
  function automatic key_t split_key(bit [11:0] vid);
    key_t key = random_key(vid);
    while (model_set_a(key.vid, key.mac) == model_set_b(key.vid, key.mac)) key = random_key(vid);
    return key;
  endfunction

  // Draw a key that has a given set as one of its candidates
  function automatic key_t key_for_stream_set(bit [6:0] set, bit [11:0] vid);
    key_t key = random_key(vid);
    while (model_set_a(key.vid, key.mac) != set && model_set_b(key.vid, key.mac) != set)
      key = random_key(vid);
    return key;
  endfunction

  // Stream entries override the address table, the first set's ways first
  task automatic test_stream();
    key_t key = split_key(12'd9);
    key_t other = split_key(12'd9);
    key_t same;
    key_t filler;
    bit [6:0] set_a = model_set_a(key.vid, key.mac);
    bit [6:0] set_b = model_set_b(key.vid, key.mac);
    bit [6:0] other_set = model_set_a(other.vid, other.mac);
    bit [6:0] same_set;
    bit [7:0] masks[PGT_PORTS];
    foreach (masks[port]) masks[port] = 8'h0F;
    set_nonstream(masks);
    push_request(2, 1'b1, key);
    drain();
    note($sformatf("key %012h vid %0d has sets %0d and %0d", key.mac, key.vid, set_a, set_b));
    stbl_check_find(key);

    // Several ways hold the key
    stbl_write(set_b, 2'd0, make_stream_entry(key.mac, key.vid, 8'h30, 8'h5A, 1'b1));
    lookup_now(1, key);
    stbl_check_find(key);
    stbl_write(set_a, 2'd2, make_stream_entry(key.mac, key.vid, 8'h0F, 8'h11, 1'b1));
    stbl_write(set_a, 2'd0, make_stream_entry(key.mac, 12'd10, 8'hFF, 8'h01, 1'b1));
    stbl_write(set_a, 2'd1, make_stream_entry(key.mac, key.vid, 8'hAA, 8'h02, 1'b0));
    lookup_now(1, key);
    lookup_now(2, key);
    stbl_check(set_a, 2'd2);
    stbl_check(set_b, 2'd0);
    stbl_check(set_a, 2'd1);
    stbl_check_find(key);
    note("way 2 of the first set wins over way 0 of the second");
    stbl_write(set_a, 2'd2, make_stream_entry(key.mac, key.vid, 8'h0F, 8'h11, 1'b0));
    lookup_now(1, key);
    stbl_check_find(key);
    stbl_write(set_b, 2'd0, '0);
    lookup_now(1, key);
    stbl_check_find(key);
    note("address table answers once both are invalid");

    // Both candidate sets of one key are the same set
    same = random_key(12'd9);
    while (model_set_a(same.vid, same.mac) != model_set_b(same.vid, same.mac))
      same = random_key(12'd9);
    same_set = model_set_a(same.vid, same.mac);
    stbl_write(same_set, 2'd3, make_stream_entry(same.mac, same.vid, 8'h42, 8'h33, 1'b1));
    stbl_write(same_set, 2'd1, make_stream_entry(same.mac, same.vid, 8'h24, 8'h34, 1'b1));
    lookup_now(4, same);
    stbl_check_find(same);
    note($sformatf("key with both sets %0d answered by its lower way", same_set));

    // Fill the key's sets and report their invalid ways
    for (int way = 0; way < PGT_STBL_WAYS; way++) begin
      if (way != 1) begin
        filler = key_for_stream_set(set_a, 12'd11);
        stbl_write(set_a, 2'(way), make_stream_entry(filler.mac, filler.vid, 8'h01, 8'(way), 1'b1));
      end
      if (way >= 2) begin
        filler = key_for_stream_set(set_b, 12'd11);
        stbl_write(set_b, 2'(way), make_stream_entry(filler.mac, filler.vid, 8'h02, 8'(way), 1'b1));
      end
    end
    stbl_check_find(key);
    stbl_place(key, 8'h66, 8'h77, 1'b1);
    stbl_check_find(key);
    lookup_now(0, key);
    note("find gave the invalid ways of both sets, and the key went to the free one");

    // Rewrite an entry while lookups stream in from every port
    stbl_write(other_set, 2'd1, make_stream_entry(other.mac, other.vid, 8'h81, 8'h40, 1'b1));
    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < 200; n++) push_request(port, 1'b0, other);
    end
    for (int n = 0; n < 60; n++) begin
      repeat ($urandom_range(8)) @(posedge clk);
      stbl_write(other_set, 2'd1, make_stream_entry(
                 other.mac, other.vid, 8'($urandom), 8'($urandom), $urandom_range(3) != 0));
      if (n % 10 == 0) stbl_check_find(other);
    end
    drain();
    note("60 rewrites under traffic, every lookup saw one whole entry");
    stbl_check(other_set, 2'd1);
  endtask

  // Move keys between their two sets, with lookups of the key starting in
  // every free cycle around the move
  task automatic test_stream_move();
    localparam int ROUNDS = 64;
    localparam int WINDOW_BEFORE = 12;
    localparam int WINDOW_AFTER = 32;
    int write_offsets[int];
    int clear_offsets[int];
    key_t key;
    key_t noise[$];
    bit [6:0] from_set;
    bit [6:0] to_set;
    bit [1:0] from_way;
    bit [1:0] to_way;
    stream_entry_t entry;
    longint write_cycle;
    longint clear_cycle;
    string missing;
    for (int k = 0; k < 16; k++) noise.push_back(random_key(12'd3));
    for (int round = 0; round < ROUNDS; round++) begin
      key = split_key(12'(100 + round));
      entry = make_stream_entry(key.mac, key.vid, 8'($urandom) | 8'h01, 8'(round), 1'b1);
      from_set = round[0] ? model_set_b(key.vid, key.mac) : model_set_a(key.vid, key.mac);
      to_set = round[0] ? model_set_a(key.vid, key.mac) : model_set_b(key.vid, key.mac);
      from_way = 2'(round);
      to_way = 2'(round >> 2);
      stbl_write(from_set, from_way, entry);
      drain();

      // Look the key up back to back from two ports, and learn on the others
      tracked = key;
      tracked_accepts.delete();
      tracking = 1'b1;
      for (int n = 0; n < 30; n++) begin
        push_request(0, 1'b0, key);
        push_request(1, 1'b0, key);
      end
      for (int port = 2; port < PGT_PORTS; port++) begin
        for (int n = 0; n < 8; n++)
        push_request(port, 1'b1, noise[$urandom_range(noise.size() - 1)], $urandom_range(24));
      end
      repeat (WINDOW_BEFORE + round % 8) @(posedge clk);

      // Write the new way, then clear the old one
      stbl_write(to_set, to_way, entry);
      write_cycle = command_cycle;
      stbl_write(from_set, from_way, '0);
      clear_cycle = command_cycle;
      drain();
      tracking = 1'b0;
      foreach (tracked_accepts[i]) begin
        write_offsets[int'(tracked_accepts[i] - write_cycle)]++;
        clear_offsets[int'(tracked_accepts[i] - clear_cycle)]++;
      end
      stbl_check_find(key);
      if (round % 8 == 7) note($sformatf("%0d moves under lookups", round + 1));
    end

    // Report the cycles around the move in which no lookup of the key started
    missing = "";
    for (int offset = -WINDOW_BEFORE; offset <= WINDOW_AFTER; offset++) begin
      if (!write_offsets.exists(offset)) begin
        missing = {missing, $sformatf(" %0d", offset)};
        if (offset < 0) fail($sformatf("no lookup started %0d cycles before the move", -offset));
      end
    end
    note($sformatf(
         "lookups started from %0d to %0d cycles around the new-way write, none at%s",
         -WINDOW_BEFORE,
         WINDOW_AFTER,
         missing
         ));
    missing = "";
    for (int offset = -WINDOW_BEFORE; offset <= WINDOW_AFTER; offset++) begin
      if (!clear_offsets.exists(offset)) begin
        missing = {missing, $sformatf(" %0d", offset)};
        if (offset > 4) fail($sformatf("no lookup started %0d cycles after the clear", offset));
      end
    end
    note($sformatf("around the old-way clear, none at%s", missing));
  endtask

  // Broadcast, multicast and unknown unicast are flooded
  task automatic test_flood();
    key_t broadcast = make_key(48'hFFFF_FFFF_FFFF, 12'd1);
    key_t multicast = make_key(48'h0100_5E01_0203, 12'd1);
    key_t known_group = make_key(48'h0100_5E7F_0001, 12'd1);
    key_t unknown = random_key(12'd1);
    bit [7:0] masks[PGT_PORTS];
    foreach (masks[port]) masks[port] = 8'hFF;
    set_nonstream(masks);
    for (int port = 0; port < PGT_PORTS; port++) push_request(port, 1'b0, broadcast);
    for (int port = 0; port < PGT_PORTS; port++) push_request(port, 1'b0, multicast);
    for (int port = 0; port < PGT_PORTS; port++) push_request(port, 1'b0, unknown);
    drain();
    note("broadcast, multicast and unknown unicast flooded from every port");
    atbl_write(model_hash(known_group.vid, known_group.mac), 2'd0, make_address_entry(
               known_group.mac, known_group.vid, 8'h04, 1'b1, 1'b1, 1'b0));
    for (int port = 0; port < PGT_PORTS; port++) push_request(port, 1'b0, known_group);
    push_request(3, 1'b1, broadcast);
    push_request(4, 1'b1, multicast);
    drain();
    atbl_check_find(broadcast);
    atbl_check_find(multicast);
    lookup_now(0, broadcast);
    note("group entry forwarded, group source addresses not learned");
  endtask

  // A unicast hit on the ingress port is filtered
  task automatic test_filter();
    key_t station = random_key(12'd4);
    key_t shared = random_key(12'd4);
    bit [7:0] masks[PGT_PORTS];
    foreach (masks[port]) masks[port] = 8'hFF;
    set_nonstream(masks);
    push_request(3, 1'b1, station);
    drain();
    for (int port = 0; port < PGT_PORTS; port++) push_request(port, 1'b0, station);
    drain();
    atbl_write(model_hash(shared.vid, shared.mac), 2'd2, make_address_entry(
               shared.mac, shared.vid, 8'h28, 1'b1, 1'b1, 1'b0));
    for (int port = 0; port < PGT_PORTS; port++) push_request(port, 1'b0, shared);
    drain();
    push_request(5, 1'b1, station);
    push_request(5, 1'b0, station);
    push_request(3, 1'b0, station);
    drain();
    note("filtered on the learned port only, moved entry filtered on its new port");
  endtask

  // Non-stream frames are limited by the ingress port's mask
  task automatic test_nonstream();
    key_t station = random_key(12'd6);
    key_t talker = random_key(12'd6);
    key_t unknown = random_key(12'd6);
    bit [7:0] masks[PGT_PORTS];
    foreach (masks[port]) masks[port] = (port == 1) ? 8'hFC : 8'hFD;
    set_nonstream(masks);
    push_request(0, 1'b1, station);
    drain();
    stbl_place(talker, 8'h03, 8'h17, 1'b1);
    for (int port = 0; port < PGT_PORTS; port++) begin
      push_request(port, 1'b0, station);
      push_request(port, 1'b0, talker);
      push_request(port, 1'b0, unknown);
    end
    drain();
    foreach (masks[port]) masks[port] = 8'($urandom);
    set_nonstream(masks);
    for (int port = 0; port < PGT_PORTS; port++) begin
      push_request(port, 1'b0, station);
      push_request(port, 1'b0, talker);
      push_request(port, 1'b0, unknown);
    end
    drain();
    note("zone masks and random masks applied to non-stream frames only");
  endtask

  // Measure the request rate at saturation and at the line-rate load
  task automatic test_throughput();
    localparam int WINDOW = 10000;
    localparam int FRAME_CYCLES = 15;
    key_t keys[$];
    real lookup_rate;
    real frame_rate;
    int owed_peak = 0;
    int writes;
    bit [7:0] masks[PGT_PORTS];
    foreach (masks[port]) masks[port] = 8'hFF;
    set_nonstream(masks);
    for (int k = 0; k < 64; k++) keys.push_back(random_key(12'd1));

    // Lookups only, every port requesting every cycle. The stream table
    // limits this to one lookup every other cycle.
    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < WINDOW / PGT_PORTS + 200; n++)
      push_request(port, 1'b0, keys[$urandom_range(63)]);
    end
    wait (accepting);
    repeat (50) @(posedge clk);
    measuring = 1'b1;
    repeat (WINDOW) @(posedge clk);
    measuring   = 1'b0;
    lookup_rate = CLOCK_MHZ * measure_accepted / measure_cycles;
    note($sformatf(
         "lookups: %0d accepted in %0d cycles, %0d stalled cycles, %.1f Mpps at 600 MHz",
         measure_accepted,
         measure_cycles,
         measure_stall_cycles,
         lookup_rate
         ));
    if (lookup_rate < 38.7) fail($sformatf("lookup rate %.1f Mpps below 38.7", lookup_rate));
    drain();

    // A lookup and a learn per frame, every port requesting every cycle
    measure_accepted = 0;
    measure_cycles = 0;
    measure_learns = 0;
    measure_stall_cycles = 0;
    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < WINDOW / PGT_PORTS; n++) begin
        push_request(port, 1'b0, keys[$urandom_range(63)]);
        push_request(port, 1'b1, keys[$urandom_range(63)]);
      end
    end
    repeat (50) @(posedge clk);
    measuring = 1'b1;
    repeat (WINDOW) @(posedge clk);
    measuring  = 1'b0;
    frame_rate = CLOCK_MHZ * measure_learns / measure_cycles;
    note($sformatf(
         "lookup and learn: %0d requests (%0d learns) in %0d cycles, %.1f Mpps of frames",
         measure_accepted,
         measure_learns,
         measure_cycles,
         frame_rate
         ));
    if (frame_rate < 38.7) fail($sformatf("frame rate %.1f Mpps below 38.7", frame_rate));
    drain();

    // Line rate of all ports with aging every 16 cycles, looking up keys that
    // are never learned because the model does not follow the scan here
    cfg_age_period   <= 24'd16;
    cfg_aging_enable <= 1'b1;
    longest_wait = 0;
    measure_accepted = 0;
    measure_cycles = 0;
    measure_learns = 0;
    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < WINDOW / (FRAME_CYCLES * PGT_PORTS); n++) begin
        int gap = (n == 0) ? port * FRAME_CYCLES : FRAME_CYCLES * PGT_PORTS - 2;
        push_request(port, 1'b0, random_key(12'd2), gap);
        push_request(port, 1'b1, keys[$urandom_range(63)]);
      end
    end
    measuring = 1'b1;
    while (!ports_idle()) begin
      @(posedge clk);
      if (int'(dut.u_table.age_owed) > owed_peak) owed_peak = int'(dut.u_table.age_owed);
    end
    measuring  = 1'b0;
    frame_rate = CLOCK_MHZ * measure_learns / measure_cycles;
    note($sformatf(
         "line rate: %0d frames in %0d cycles (%.1f Mpps), longest request wait %0d cycles, aging backlog peak %0d",
         measure_learns,
         measure_cycles,
         frame_rate,
         longest_wait,
         owed_peak
         ));
    if (longest_wait > 4) fail($sformatf("a request waited %0d cycles at line rate", longest_wait));
    if (owed_peak > 1) fail($sformatf("aging fell %0d visits behind at line rate", owed_peak));
    drain();

    // Line rate again with a stream table write every few cycles
    longest_wait = 0;
    measure_accepted = 0;
    measure_cycles = 0;
    measure_learns = 0;
    for (int port = 0; port < PGT_PORTS; port++) begin
      for (int n = 0; n < WINDOW / (FRAME_CYCLES * PGT_PORTS); n++) begin
        int gap = (n == 0) ? port * FRAME_CYCLES : FRAME_CYCLES * PGT_PORTS - 2;
        push_request(port, 1'b0, keys[$urandom_range(63)], gap);
        push_request(port, 1'b1, keys[$urandom_range(63)]);
      end
    end
    measuring = 1'b1;
    writes = 0;
    while (!ports_idle()) begin
      key_t stream_key = keys[$urandom_range(63)];
      bit [6:0] set_a = model_set_a(stream_key.vid, stream_key.mac);
      bit [6:0] set_b = model_set_b(stream_key.vid, stream_key.mac);
      bit [6:0] stream_set = $urandom_range(1) ? set_b : set_a;
      stbl_write(stream_set, 2'($urandom), make_stream_entry(
                 stream_key.mac, stream_key.vid, 8'($urandom), 8'($urandom), 1'($urandom)));
      writes++;
    end
    measuring  = 1'b0;
    frame_rate = CLOCK_MHZ * measure_learns / measure_cycles;
    note($sformatf(
         "responses %0d to %0d cycles after acceptance in all phases", latency_low, latency_high));
    note($sformatf(
         "line rate with %0d stream writes: %0d frames in %0d cycles (%.1f Mpps), longest request wait %0d cycles",
         writes,
         measure_learns,
         measure_cycles,
         frame_rate,
         longest_wait
         ));
    if (frame_rate < 38.7) fail($sformatf("frame rate %.1f Mpps below 38.7 with stream writes", frame_rate));
    if (longest_wait > 4) fail($sformatf("a request waited %0d cycles with stream writes", longest_wait));
    cfg_aging_enable <= 1'b0;
    drain();
  endtask

  // Sequencer

  initial begin
    bit [7:0] masks[PGT_PORTS];
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("[0] %s: seed %0d", test_name, seed);

    rst_n = 1'b0;
    cycle = 0;
    error_count = 0;
    seen_learn_fails = 0;
    lookups_checked = 0;
    learns_accepted = 0;
    stream_window = 1'b0;
    measuring = 1'b0;
    accepting = 1'b0;
    measure_cycles = 0;
    measure_accepted = 0;
    measure_learns = 0;
    measure_stall_cycles = 0;
    longest_wait = 0;
    latency_low = WATCHDOG_CYCLES;
    latency_high = 0;
    model_aging = 1'b0;
    model_age_timer = 0;
    model_reset();
    cfg_aging_enable = 1'b0;
    cfg_age_period = 24'h010000;
    atbl_cmd_valid = 1'b0;
    atbl_cmd_op = '0;
    atbl_cmd_set = '0;
    atbl_cmd_way = '0;
    atbl_cmd_entry = '0;
    stbl_cmd_valid = 1'b0;
    stbl_cmd_op = '0;
    stbl_cmd_set = '0;
    stbl_cmd_way = '0;
    tracking = 1'b0;
    stbl_cmd_entry = '0;
    foreach (masks[port]) masks[port] = 8'hFF;
    foreach (masks[port]) model_nonstream[port] = masks[port];
    cfg_nonstream_mask = '1;

    // Release reset on a clock edge
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    note("reset released");

    case (test_name)
      "random": test_random();
      "move": test_move();
      "same_set": test_same_set();
      "full_set": test_full_set();
      "aging": test_aging();
      "aging_order": test_aging_order();
      "apb_traffic": test_apb_traffic();
      "stream": test_stream();
      "stream_move": test_stream_move();
      "flood": test_flood();
      "filter": test_filter();
      "nonstream": test_nonstream();
      "throughput": test_throughput();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    finish_test();
  end

endmodule
