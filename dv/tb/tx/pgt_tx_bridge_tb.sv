// Transmit bridge testbench

`timescale 1ns / 1fs

module pgt_tx_bridge_tb;

  `include "pgt_defs.vh"

  localparam string NAME = "pgt_tx_bridge_tb";
  localparam int DATA_WIDTH = PGT_GE_DATA_WIDTH;
  localparam int KEEP_WIDTH = DATA_WIDTH / 8;
  localparam int CREDITS = PGT_TXF_CREDITS_GE;
  localparam real CORE_HALF_PERIOD = 0.8333;
  localparam real PORT_HALF_PERIOD = 4.0;
  localparam longint WATCHDOG_CYCLES = 1_000_000;

  // The record FIFO holds four records and each path holds one more
  localparam int RECORD_DEPTH = 4;
  localparam int RECORDS_HELD = RECORD_DEPTH + PGT_PATHS;

  localparam int ROUNDS = 16;
  localparam int FRAMES_MIN = 8;
  localparam int FRAMES_MAX = 16;
  localparam int LENGTH_MIN = 64;
  localparam int LENGTH_MAX = 160;
  localparam int SETTLE_PORT_CYCLES = 64;

  // Core cycles that the egress slice stays clocked after tx_pending falls
  localparam int EGRESS_HOLD = 12;
  localparam int RECORD_QUIET_CYCLES = 200;

  // Follower bound and edge tolerance G, in nanoseconds
  localparam real BOUND_NS = 7.0;
  localparam real EDGE_NS = 16.0;
  localparam longint AHEAD_NS = 4096;
  localparam longint SECOND_NS = 1_000_000_000;

  // A step reaches the follower within 6 port cycles and 4 core cycles, and
  // a frame that is due at once then goes within 4 port cycles more
  localparam real STEP_LOAD_NS = 6 * 2 * PORT_HALF_PERIOD + 4 * 2 * CORE_HALF_PERIOD;
  localparam real DUE_AT_ONCE_NS = STEP_LOAD_NS + 4 * 2 * PORT_HALF_PERIOD;

  // Order rounds: express frames held for a release up to this far ahead
  localparam int RELEASE_AHEAD_MIN_NS = 200;
  localparam int RELEASE_AHEAD_MAX_NS = 3000;

  typedef struct {
    int id;
    int path;
    int length;
    int class_number;
    bit timed;
    longint release_ns;
  } frame_t;

  logic clk;
  logic rst_n;
  logic tx_clk;
  logic tx_rst_n;
  logic txw_valid;
  logic txw_path;
  logic txw_first;
  logic txw_last;
  logic [PGT_WORD_WIDTH-1:0] txw_data;
  logic txw_timed;
  logic [PGT_RELEASE_FULL_WIDTH-1:0] txw_release;
  wire [PGT_PATHS-1:0] txw_credit;
  logic egr_start_taken;
  logic egr_start_path;
  wire txb_abort;
  logic [PGT_TIME_WIDTH-1:0] ptp_time;
  logic ptp_step;
  logic port_enable;
  logic port_clk_en;
  bit tx_clk_stop;
  wire preempt_active;
  wire tx_e_valid;
  wire [DATA_WIDTH-1:0] tx_e_data;
  wire [KEEP_WIDTH-1:0] tx_e_keep;
  wire tx_e_last;
  wire tx_e_error;
  logic tx_e_ready;
  wire tx_p_valid;
  wire [DATA_WIDTH-1:0] tx_p_data;
  wire [KEEP_WIDTH-1:0] tx_p_keep;
  wire tx_p_last;
  wire tx_p_error;
  logic tx_p_ready;
  wire tx_hold;
  wire tx_lpi_req;
  wire ets_valid;
  logic ets_ready;
  wire [PGT_ETS_WIDTH-1:0] ets_data;
  wire evt_tx_underrun;
  wire tx_pending;
  wire clients_idle;
  wire [PGT_PATHS-1:0] evt_tx_frame;

  string test_name;
  longint cycles;
  int next_id;
  int ready_percent[PGT_PATHS];
  int send_percent;
  frame_t to_send[PGT_PATHS][$];
  frame_t at_client[PGT_PATHS][$];
  int word_index[PGT_PATHS];
  int credits[PGT_PATHS];
  int frames_ended;
  int stamped[$];
  frame_t by_id[int];
  logic [PGT_ETS_WIDTH-1:0] records[$];
  int client_beats[PGT_PATHS];
  bit client_open[PGT_PATHS];
  int records_checked;
  int records_dropped;
  bit check_counts;
  int pending_age;
  int counted[PGT_PATHS];
  int ended[PGT_PATHS];
  longint time_offset;
  longint step_request;
  real first_beat_at[int];
  longint first_beat_ptp[int];

  // Start order: the frames of each path started ahead of their headers, the
  // express starts taken before each preemptable start, and the port edge at
  // which each frame presented its first beat
  int start_percent;
  int started[PGT_PATHS];
  int express_starts;
  int express_before[int];
  bit behind_express[int];
  bit was_started[int];
  bit shown[PGT_PATHS];
  int express_shown;
  longint port_edges;
  longint shown_edge[int];
  int preempt_held;

  pgt_tx_bridge #(
      .PORT      (PGT_XG_PORTS),
      .DATA_WIDTH(DATA_WIDTH)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_clk        (clk),
      .slice_en         (1'b1),
      .tx_clk           (tx_clk),
      .tx_rst_n         (tx_rst_n),
      .txw_valid        (txw_valid),
      .txw_path         (txw_path),
      .txw_first        (txw_first),
      .txw_last         (txw_last),
      .txw_data         (txw_data),
      .txw_timed        (txw_timed),
      .txw_release      (txw_release),
      .txw_credit       (txw_credit),
      .egr_start_taken  (egr_start_taken),
      .egr_start_path   (egr_start_path),
      .ctx_busy         (2'b00),
      .ctx_timed        (2'b00),
      .txb_abort        (txb_abort),
      .cfg_port_enable  (port_enable),
      .cfg_backbone     (1'b0),
      .gsc_hold         (1'b0),
      .gsc_lpi          (1'b0),
      .preempt_active   (preempt_active),
      .ptp_time         (ptp_time),
      .ptp_step         (ptp_step),
      .port_clk_en      (port_clk_en),
      .tx_e_valid       (tx_e_valid),
      .tx_e_data        (tx_e_data),
      .tx_e_keep        (tx_e_keep),
      .tx_e_last        (tx_e_last),
      .tx_e_error       (tx_e_error),
      .tx_e_ready       (tx_e_ready),
      .tx_p_valid       (tx_p_valid),
      .tx_p_data        (tx_p_data),
      .tx_p_keep        (tx_p_keep),
      .tx_p_last        (tx_p_last),
      .tx_p_error       (tx_p_error),
      .tx_p_ready       (tx_p_ready),
      .tx_hold          (tx_hold),
      .tx_lpi_req       (tx_lpi_req),
      .tx_preempt_active(1'b0),
      .ets_valid        (ets_valid),
      .ets_ready        (ets_ready),
      .ets_data         (ets_data),
      .evt_tx_underrun  (evt_tx_underrun),
      .tx_pending       (tx_pending),
      .clients_idle     (clients_idle),
      .evt_tx_frame     (evt_tx_frame)
  );

  // Stop at the first failure with a non-zero exit status
  task automatic fail(input string reason);
    $display("FAIL %s: %s, at %0t", test_name, reason, $realtime);
    $stop;
  endtask

  // Run the clocks and the time of day
  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_PERIOD) clk = ~clk;
  end

  // A stopped port clock halts low
  initial begin
    tx_clk = 1'b0;
    #0.37;
    forever #(PORT_HALF_PERIOD) tx_clk = ~tx_clk & ~tx_clk_stop;
  end

  // Apply a requested step in the cycle in which ptp_step is high
  function automatic longint now_ns();
    return SECOND_NS + longint'($realtime) + time_offset;
  endfunction

  always @(posedge clk) begin
    longint total;
    cycles <= cycles + 1;
    ptp_step <= step_request != 0;
    time_offset = time_offset + step_request;
    step_request = 0;
    total = now_ns();
    ptp_time <= {PGT_SEC_WIDTH'(total / SECOND_NS), PGT_NS_WIDTH'(total % SECOND_NS)};
    if (cycles > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  function automatic longint ptp_ns();
    return longint'(ptp_time[PGT_NS_WIDTH+:PGT_SEC_WIDTH]) * SECOND_NS +
        longint'(ptp_time[PGT_NS_WIDTH-1:0]);
  endfunction

  // Send words as the read engine does, within each path's credits
  function automatic logic [PGT_WORD_WIDTH-1:0] header_word(frame_t frame);
    logic [PGT_WORD_WIDTH-1:0] word = '0;
    word[PGT_HDR_TS_LSB+:PGT_NS_WIDTH] = PGT_NS_WIDTH'(frame.id);
    word[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH] = PGT_LENGTH_WIDTH'(frame.length);
    word[PGT_HDR_CLASS_LSB+:PGT_CLASS_WIDTH] = PGT_CLASS_WIDTH'(frame.class_number);
    return word;
  endfunction

  function automatic int frame_words(frame_t frame);
    return 1 + (frame.length + PGT_WORD_BYTES - 1) / PGT_WORD_BYTES;
  endfunction

  always @(posedge clk) begin
    int path;
    int choices[$];
    int startable[$];
    choices.delete();
    startable.delete();
    egr_start_taken <= 1'b0;
    if (!rst_n || txb_abort) begin
      credits = '{CREDITS, CREDITS};
      txw_valid <= 1'b0;
    end else begin
      for (int p = 0; p < PGT_PATHS; p++) begin
        credits[p] += int'(txw_credit[p]);
        if (credits[p] > CREDITS) fail($sformatf("path %0d returned %0d credits too many", p,
                                                 credits[p] - CREDITS));
        if (to_send[p].size() != 0 && credits[p] > 0 && (word_index[p] != 0 || started[p] != 0))
          choices.push_back(p);

        // A path starts its next frame once the header of the one before has
        // gone, as the read engine holds one frame per path
        if (started[p] < to_send[p].size() && (started[p] == 0 || (started[p] == 1 && word_index[p] != 0)))
          startable.push_back(p);
      end

      // Start a frame, counting the express starts ahead of a preemptable one
      if (startable.size() != 0 && $urandom_range(99) < start_percent) begin
        int start_path;
        frame_t frame;
        start_path = startable[$urandom_range(startable.size() - 1)];
        frame = to_send[start_path][started[start_path]];
        egr_start_taken <= 1'b1;
        egr_start_path <= 1'(start_path);
        if (start_path == PGT_PATH_EXPRESS) express_starts++;
        else begin
          express_before[frame.id] = express_starts;
          behind_express[frame.id] = express_starts > express_shown;
        end
        started[start_path]++;
        was_started[frame.id] = 1'b1;
      end
      if (choices.size() != 0 && $urandom_range(99) < send_percent) begin
        path = choices[$urandom_range(choices.size() - 1)];
        txw_valid <= 1'b1;
        txw_path  <= 1'(path);
        txw_first <= word_index[path] == 0;
        txw_last  <= word_index[path] == frame_words(to_send[path][0]) - 1;
        txw_data  <= word_index[path] == 0 ? header_word(to_send[path][0]) :
            {$urandom, $urandom, $urandom, $urandom};
        txw_timed <= to_send[path][0].timed;
        txw_release <= {
          PGT_SEC_WIDTH'(to_send[path][0].release_ns / SECOND_NS),
          PGT_RELEASE_NS_WIDTH'(to_send[path][0].release_ns % SECOND_NS)
        };
        if (word_index[path] == 0) at_client[path].push_back(to_send[path][0]);
        credits[path]--;
        word_index[path]++;
        if (word_index[path] == frame_words(to_send[path][0])) begin
          void'(to_send[path].pop_front());
          word_index[path] = 0;
          started[path]--;
        end
      end else begin
        txw_valid <= 1'b0;
      end
    end
  end

  // Follow both clients, noting each first beat in order, express first
  // within one edge as the bridge orders records that load together
  always @(posedge tx_clk) begin
    logic [PGT_PATHS-1:0] valid;
    logic [PGT_PATHS-1:0] ready;
    logic [PGT_PATHS-1:0] last;
    logic [PGT_PATHS-1:0] error;
    valid = {tx_p_valid, tx_e_valid};
    ready = {tx_p_ready, tx_e_ready};
    last  = {tx_p_last, tx_e_last};
    error = {tx_p_error, tx_e_error};
    port_edges++;
    if (tx_rst_n) begin
      // Check that a preemptable frame presents its first beat only after
      // every express frame started before it has, in an earlier cycle
      if (valid[PGT_PATH_PREEMPT] && !client_open[PGT_PATH_PREEMPT] && !shown[PGT_PATH_PREEMPT] &&
          at_client[PGT_PATH_PREEMPT].size() != 0) begin
        int id;
        id = at_client[PGT_PATH_PREEMPT][0].id;
        shown[PGT_PATH_PREEMPT] = 1'b1;
        shown_edge[id] = port_edges;
        if (express_shown < express_before[id])
          fail($sformatf("frame %0d presented after %0d of the %0d express frames started before it",
                         id, express_shown, express_before[id]));
        if (behind_express[id]) preempt_held++;
      end
      if (valid[PGT_PATH_EXPRESS] && !client_open[PGT_PATH_EXPRESS] && !shown[PGT_PATH_EXPRESS] &&
          at_client[PGT_PATH_EXPRESS].size() != 0) begin
        shown[PGT_PATH_EXPRESS] = 1'b1;
        shown_edge[at_client[PGT_PATH_EXPRESS][0].id] = port_edges;
        express_shown++;
      end
      for (int p = 0; p < PGT_PATHS; p++) begin
        if (valid[p] && ready[p]) begin
          if (at_client[p].size() == 0) fail($sformatf("path %0d started a frame never read", p));
          if (!client_open[p]) begin
            stamped.push_back(at_client[p][0].id);
            first_beat_at[at_client[p][0].id] = $realtime;
            first_beat_ptp[at_client[p][0].id] = ptp_ns();
          end
          client_beats[p]++;
          client_open[p] = !last[p];
          if (last[p]) begin
            if (error[p]) fail($sformatf("frame %0d ended with the error flag", at_client[p][0].id));
            if (client_beats[p] != at_client[p][0].length)
              fail($sformatf("frame %0d of %0d bytes took %0d beats", at_client[p][0].id,
                             at_client[p][0].length, client_beats[p]));
            void'(at_client[p].pop_front());
            client_beats[p] = 0;
            shown[p] = 1'b0;
            frames_ended++;
            ended[p]++;
          end
        end
      end
    end
    tx_e_ready <= $urandom_range(99) < ready_percent[PGT_PATH_EXPRESS];
    tx_p_ready <= $urandom_range(99) < ready_percent[PGT_PATH_PREEMPT];
  end

  // Count each transmitted frame in a cycle that tx_pending keeps clocked
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PGT_PATHS; p++) begin
        if (evt_tx_frame[p]) begin
          counted[p]++;
          if (check_counts && pending_age >= EGRESS_HOLD)
            fail($sformatf("path %0d count arrived %0d cycles after tx_pending fell", p,
                           pending_age + 1));
        end
      end
      pending_age = tx_pending ? 0 : pending_age + 1;
    end
  end

  // Collect the records that the core side takes
  always @(posedge clk) begin
    if (rst_n && ets_valid && ets_ready) records.push_back(ets_data);
  end

  // Check that the records kept are the oldest, in the order of their first
  // beats, on the paths and classes of their frames
  task automatic check_records(int frames);
    int position = -1;
    int expected = frames < RECORD_DEPTH + 1 ? frames : RECORD_DEPTH + 1;
    if (records.size() < expected || records.size() > RECORDS_HELD)
      fail($sformatf("%0d records kept of %0d frames, expected %0d to %0d", records.size(), frames,
                     expected, RECORDS_HELD));
    foreach (records[i]) begin
      int id = int'(records[i][PGT_ETS_INGRESS_NS_LSB+:PGT_NS_WIDTH]);
      int found[$] = stamped.find_first_index(x) with (x == id);
      if (found.size() == 0) fail($sformatf("record %0d names frame %0d, never started", i, id));
      if (found[0] <= position)
        fail($sformatf("record %0d (frame %0d, start %0d) follows a younger record (start %0d)", i,
                       id, found[0], position));
      if (i < RECORD_DEPTH && found[0] != i)
        fail($sformatf("record %0d names the frame that started %0d, not the oldest", i, found[0]));
      if (records[i][PGT_ETS_PATH] != (by_id[id].path == PGT_PATH_PREEMPT))
        fail($sformatf("record of frame %0d shows the wrong path", id));
      if (int'(records[i][PGT_ETS_CLASS_LSB+:PGT_CLASS_WIDTH]) != by_id[id].class_number)
        fail($sformatf("record of frame %0d shows class %0d", id,
                       records[i][PGT_ETS_CLASS_LSB+:PGT_CLASS_WIDTH]));
      position = found[0];
    end
    records_checked += records.size();
    records_dropped += frames - records.size();
  endtask

  // Send one round of frames, with no record read until the end if asked
  task automatic run_round(int round, bit hold_records);
    int frames = $urandom_range(FRAMES_MAX, FRAMES_MIN);
    int quiet = 0;
    int path_count[PGT_PATHS] = '{0, 0};
    ready_percent[PGT_PATH_EXPRESS] = $urandom_range(100, 20);
    ready_percent[PGT_PATH_PREEMPT] = $urandom_range(100, 20);
    send_percent = $urandom_range(100, 30);
    start_percent = $urandom_range(100, 30);
    stamped.delete();
    records.delete();
    frames_ended = 0;

    // Queue the frames, with both paths in use
    for (int i = 0; i < frames; i++) begin
      frame_t frame;
      frame.id = next_id++;
      frame.path = (i < 2) ? i : $urandom_range(1);
      frame.length = $urandom_range(LENGTH_MAX, LENGTH_MIN);
      frame.class_number = $urandom_range(7);
      by_id[frame.id] = frame;
      path_count[frame.path]++;
      to_send[frame.path].push_back(frame);
    end
    $display("[%0t] round %0d: %0d express and %0d preemptable frames, ready %0d%% and %0d%%",
             $realtime, round, path_count[PGT_PATH_EXPRESS], path_count[PGT_PATH_PREEMPT],
             ready_percent[PGT_PATH_EXPRESS], ready_percent[PGT_PATH_PREEMPT]);

    // Wait for every frame to end at its client and its count to arrive
    if (!hold_records) ets_ready <= 1'b1;
    while (frames_ended < frames) @(posedge tx_clk);
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
    if (counted[PGT_PATH_EXPRESS] != ended[PGT_PATH_EXPRESS] ||
        counted[PGT_PATH_PREEMPT] != ended[PGT_PATH_PREEMPT])
      fail($sformatf("%0d and %0d frames counted, %0d and %0d ended", counted[0], counted[1],
                     ended[0], ended[1]));
    if (!hold_records) begin
      ets_ready <= 1'b0;
      $display("[%0t] round %0d: %0d frames counted", $realtime, round, frames);
      return;
    end
    if (records.size() != 0) fail("record taken while ets_ready was low");

    // Read the records until none comes for a while
    @(posedge clk);
    ets_ready <= 1'b1;
    while (quiet < RECORD_QUIET_CYCLES) begin
      @(posedge clk);
      quiet = ets_valid ? 0 : quiet + 1;
    end
    ets_ready <= 1'b0;
    @(posedge clk);
    if (credits[PGT_PATH_EXPRESS] != CREDITS || credits[PGT_PATH_PREEMPT] != CREDITS)
      fail($sformatf("credits %0d and %0d after the round, expected %0d", credits[0], credits[1],
                     CREDITS));
    check_records(frames);
    $display("[%0t] round %0d: %0d records in order, %0d dropped", $realtime, round,
             records.size(), frames - records.size());
  endtask

  task automatic test_record_order();
    for (int round = 0; round < ROUNDS; round++) run_round(round, 1'b1);
    $display("[%0t] %0d records checked, %0d dropped at a full record FIFO", $realtime,
             records_checked, records_dropped);
  endtask

  task automatic test_frame_count();
    check_counts = 1'b1;
    for (int round = 0; round < ROUNDS; round++) run_round(round, 1'b0);
    $display("[%0t] %0d express and %0d preemptable frames counted", $realtime,
             counted[PGT_PATH_EXPRESS], counted[PGT_PATH_PREEMPT]);
  endtask

  // Hold one timed frame for its release and step the time back near it
  task automatic step_round(int path, longint step, longint lead);
    frame_t frame;
    int id = next_id++;
    longint release_ns = now_ns() + 1500;
    real release_old = real'(release_ns - SECOND_NS - time_offset);
    real release_new = release_old - real'(step);
    real step_at;
    real beat;
    longint gap_after;
    bit held;
    bit at_once;
    frame.id = id;
    frame.path = path;
    frame.length = LENGTH_MIN;
    frame.class_number = 0;
    frame.timed = 1'b1;
    frame.release_ns = release_ns;
    by_id[id] = frame;
    to_send[path].push_back(frame);

    // Step the time lead nanoseconds before the release by the old time
    #(release_old - real'(lead) - $realtime);
    @(negedge clk);
    step_request = step;
    @(posedge clk);
    step_at = $realtime;
    gap_after = longint'(release_new - step_at);
    while (!first_beat_at.exists(id)) @(posedge tx_clk);
    while (at_client[path].size() != 0) @(posedge tx_clk);
    beat = first_beat_at[id];

    // Judge the first beat by the time the follower showed when it was
    // taken. A release that lies just over the limit after the step may have
    // come under it when the follower loads the new time.
    held = beat >= release_new - EDGE_NS - BOUND_NS && beat <= release_new + EDGE_NS + BOUND_NS;
    at_once = beat <= step_at + DUE_AT_ONCE_NS;
    if (beat <= step_at + STEP_LOAD_NS) begin
      if (beat < release_old - EDGE_NS - BOUND_NS || beat > release_old + EDGE_NS + BOUND_NS)
        fail($sformatf("frame %0d went %.1f ns from its release before the step reached it", id,
                       beat - release_old));
    end else if (gap_after > 0 && gap_after <= AHEAD_NS) begin
      if (!held)
        fail($sformatf("frame %0d went %.1f ns from its release after a step of %0d ns", id,
                       beat - release_new, step));
    end else if (gap_after > AHEAD_NS && gap_after <= AHEAD_NS + longint'(STEP_LOAD_NS)) begin
      if (!held && !at_once)
        fail($sformatf("frame %0d, %0d ns ahead after the step, went %.1f ns after it", id,
                       gap_after, beat - step_at));
    end else if (!at_once) begin
      fail($sformatf("frame %0d, %0d ns ahead after the step, went %.1f ns after it", id,
                     gap_after, beat - step_at));
    end
  endtask

  task automatic test_step_release();
    longint steps[4] = '{-1500, -800, -2600, -4000};
    int rounds = 0;
    ready_percent = '{100, 100};
    send_percent = 100;
    ets_ready <= 1'b1;

    // Let the follower load its first snapshot
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
    foreach (steps[k]) begin
      for (longint lead = 420; lead >= -40; lead -= 20) begin
        step_round(rounds % PGT_PATHS, steps[k], lead);
        rounds++;
      end
      $display("[%0t] %0d frames held across a step of %0d ns", $realtime, rounds, steps[k]);
    end
  endtask

  // Step the time at each core cycle after a timer post, which may still be
  // on its way to the port side
  task automatic test_step_after_post();
    longint steps[2] = '{1000, -1000};
    int late = 0;
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
    for (int delay = 0; delay < 24; delay++) begin
      real step_at;
      real load_at;

      // Wait for a post and step delay cycles after its accept
      @(posedge clk iff dut.u_time_follower.post_accept && !dut.u_time_follower.post_step);
      repeat (delay) @(posedge clk);
      @(negedge clk);
      step_request = steps[delay % 2];
      @(posedge clk);
      step_at = $realtime;

      // Note the port edge that loads the stepped time
      @(posedge tx_clk iff dut.u_time_follower.port_time_step);
      load_at = $realtime;
      if (load_at - step_at > STEP_LOAD_NS) late++;
      $display("[%0t] step %0d core cycles after a post loaded %.1f ns after the strobe%s",
               $realtime, delay, load_at - step_at, load_at - step_at > STEP_LOAD_NS ? ", late" : "");
    end
    if (late != 0)
      fail($sformatf("%0d of 24 steps loaded later than %.1f ns after the strobe", late,
                     STEP_LOAD_NS));
  endtask

  // Stop the port clock while port_clk_en is low and check the stamps after
  // the restart
  task automatic clock_stop_round(int round);
    int stop_cycles = $urandom_range(220, 20);
    int frames = frames_ended;
    int checked = 0;
    records.delete();

    // Disable the port and stop its clock
    @(posedge clk);
    port_enable <= 1'b0;
    repeat (40) @(posedge clk);
    port_clk_en <= 1'b0;
    @(posedge clk);
    tx_clk_stop = 1'b1;
    repeat (stop_cycles) @(posedge clk);

    // Enable it again, the clock running from the rise of port_clk_en
    port_enable <= 1'b1;
    @(posedge clk);
    port_clk_en <= 1'b1;
    tx_clk_stop = 1'b0;
    repeat (18) @(posedge tx_clk);

    // Send one frame on each path
    for (int path = 0; path < PGT_PATHS; path++) begin
      frame_t frame;
      frame.id = next_id++;
      frame.path = path;
      frame.length = $urandom_range(LENGTH_MAX, LENGTH_MIN);
      frame.class_number = $urandom_range(7);
      by_id[frame.id] = frame;
      to_send[path].push_back(frame);
    end
    while (frames_ended < frames + PGT_PATHS) @(posedge tx_clk);
    repeat (RECORD_QUIET_CYCLES) @(posedge clk);

    // Compare each egress stamp with ptp_time at the first beat
    foreach (records[i]) begin
      int id = int'(records[i][PGT_ETS_INGRESS_NS_LSB+:PGT_NS_WIDTH]);
      longint stamp = longint'(records[i][PGT_ETS_TS_LSB+PGT_NS_WIDTH+:PGT_SEC_WIDTH]) *
          SECOND_NS + longint'(records[i][PGT_ETS_TS_LSB+:PGT_NS_WIDTH]);
      longint error_ns = stamp - first_beat_ptp[id];
      if (real'(error_ns) > BOUND_NS || real'(error_ns) < -BOUND_NS)
        fail($sformatf("frame %0d stamped %0d ns from ptp_time after a stop of %0d cycles", id,
                       error_ns, stop_cycles));
      checked++;
    end
    if (checked != PGT_PATHS)
      fail($sformatf("%0d records after a stop, expected %0d", checked, PGT_PATHS));
    $display("[%0t] round %0d: clock stopped for %0d core cycles, %0d stamps within %.0f ns",
             $realtime, round, stop_cycles, checked, BOUND_NS);
  endtask

  task automatic test_clock_stop();
    ready_percent = '{100, 100};
    send_percent = 100;
    ets_ready <= 1'b1;
    for (int round = 0; round < ROUNDS; round++) clock_stop_round(round);
  endtask

  // Queue one frame, held for a release that many nanoseconds ahead unless
  // that is zero
  task automatic queue_frame(int path, int length, longint ahead_ns, output frame_t frame);
    frame.id = next_id++;
    frame.path = path;
    frame.length = length;
    frame.class_number = $urandom_range(7);
    frame.timed = ahead_ns != 0;
    frame.release_ns = ahead_ns != 0 ? now_ns() + ahead_ns : 0;
    by_id[frame.id] = frame;
    to_send[path].push_back(frame);
  endtask

  // Send a round of frames on both paths in a random start order, with some
  // express frames held for a later release
  task automatic order_round(int round);
    int frames = $urandom_range(FRAMES_MAX, FRAMES_MIN);
    int held_before = preempt_held;
    int timed_count = 0;
    ready_percent[PGT_PATH_EXPRESS] = $urandom_range(100, 20);
    ready_percent[PGT_PATH_PREEMPT] = $urandom_range(100, 20);
    send_percent = $urandom_range(100, 30);
    start_percent = $urandom_range(100, 10);
    frames_ended = 0;
    for (int i = 0; i < frames; i++) begin
      frame_t frame;
      int path = $urandom_range(1);
      longint ahead = 0;
      if (path == PGT_PATH_EXPRESS && $urandom_range(2) == 0) begin
        ahead = $urandom_range(RELEASE_AHEAD_MAX_NS, RELEASE_AHEAD_MIN_NS);
        timed_count++;
      end
      queue_frame(path, $urandom_range(LENGTH_MAX, LENGTH_MIN), ahead, frame);
    end
    while (frames_ended < frames) @(posedge tx_clk);
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
    $display("[%0t] round %0d: %0d frames in start order, %0d express held for a release, %0d preemptable behind an express frame",
             $realtime, round, frames, timed_count, preempt_held - held_before);
  endtask

  // Start one frame on a path and wait until the bridge has it
  task automatic start_one(int path, longint ahead_ns, output frame_t frame);
    queue_frame(path, LENGTH_MIN, ahead_ns, frame);
    while (!was_started.exists(frame.id)) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_all_ended(int frames);
    while (frames_ended < frames) @(posedge tx_clk);
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
  endtask

  task automatic test_preempt_order();
    frame_t early;
    frame_t late;
    frame_t express[3];
    ready_percent = '{100, 100};
    send_percent = 100;
    start_percent = 100;
    ets_ready <= 1'b1;
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);

    // A preemptable frame started before a held express frame does not wait
    // for it
    frames_ended = 0;
    start_one(PGT_PATH_PREEMPT, 0, early);
    start_one(PGT_PATH_EXPRESS, 2000, late);
    wait_all_ended(2);
    if (first_beat_at[early.id] > first_beat_at[late.id] - 1500.0)
      fail($sformatf("frame %0d started first went %.1f ns before the held express frame",
                     early.id, first_beat_at[late.id] - first_beat_at[early.id]));
    $display("[%0t] preemptable frame started first went %.1f ns ahead of the held express frame",
             $realtime, first_beat_at[late.id] - first_beat_at[early.id]);

    // A preemptable frame started after held express frames follows the last
    // of them by one port cycle
    frames_ended = 0;
    start_one(PGT_PATH_EXPRESS, 1500, express[0]);
    start_one(PGT_PATH_EXPRESS, 0, express[1]);
    start_one(PGT_PATH_EXPRESS, 400, express[2]);
    start_one(PGT_PATH_PREEMPT, 0, late);
    wait_all_ended(4);
    if (shown_edge[late.id] != shown_edge[express[2].id] + 1)
      fail($sformatf("frame %0d presented %0d port cycles after the express frame started before it",
                     late.id, shown_edge[late.id] - shown_edge[express[2].id]));
    $display("[%0t] preemptable frame presented %0d port cycle after three held express frames",
             $realtime, shown_edge[late.id] - shown_edge[express[2].id]);

    // Random start orders, releases and ready levels
    for (int round = 0; round < ROUNDS; round++) order_round(round);
    if (preempt_held == 0) fail("no preemptable frame waited for an express frame");
    $display("[%0t] %0d preemptable frames waited for express frames started before them", $realtime,
             preempt_held);
  endtask

  // Cut a held express frame and the preemptable frame behind it with a
  // disable or a transmit reset, and check that the start counts restart
  // together
  task automatic order_reset_round(int round, bit tx_reset);
    frame_t express;
    frame_t preempt;
    ready_percent = '{100, 100};
    send_percent = 100;
    start_percent = 100;
    start_one(PGT_PATH_EXPRESS, 3000, express);
    start_one(PGT_PATH_PREEMPT, 0, preempt);
    repeat ($urandom_range(200, 20)) @(posedge clk);
    if (shown[PGT_PATH_PREEMPT]) fail($sformatf("frame %0d did not wait for the held express frame",
                                                preempt.id));
    if (tx_reset) begin
      @(posedge tx_clk);
      tx_rst_n <= 1'b0;
      repeat (8) @(posedge tx_clk);
      tx_rst_n <= 1'b1;
    end else begin
      @(posedge clk);
      port_enable <= 1'b0;
      repeat (40) @(posedge clk);
      port_enable <= 1'b1;
    end
    while (txb_abort !== 1'b1) @(posedge clk);

    // Forget the frames that were cut
    for (int p = 0; p < PGT_PATHS; p++) begin
      to_send[p].delete();
      at_client[p].delete();
      started[p] = 0;
      word_index[p] = 0;
      shown[p] = 1'b0;
      client_open[p] = 1'b0;
      client_beats[p] = 0;
    end
    express_shown = express_starts;
    while (txb_abort !== 1'b0) @(posedge clk);
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
    $display("[%0t] round %0d: %s cut a held express frame and the preemptable frame behind it",
             $realtime, round, tx_reset ? "transmit reset" : "disable");
    order_round(round);
  endtask

  task automatic test_order_reset();
    ets_ready <= 1'b1;
    repeat (SETTLE_PORT_CYCLES) @(posedge tx_clk);
    for (int round = 0; round < ROUNDS / 2; round++) order_reset_round(round, round % 2);
  endtask

  // Reset both domains, then run the test
  initial begin
    $timeformat(-9, 3, " ns", 0);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "record_order";
    $display("[%0t] %s: test %s", $realtime, NAME, test_name);
    cycles = 0;
    txw_valid = 1'b0;
    txw_path = 1'b0;
    txw_first = 1'b0;
    txw_last = 1'b0;
    txw_data = '0;
    txw_timed = 1'b0;
    txw_release = '0;
    egr_start_taken = 1'b0;
    egr_start_path = 1'b0;
    start_percent = 100;
    time_offset = 0;
    step_request = 0;
    ptp_step = 1'b0;
    port_enable = 1'b1;
    port_clk_en = 1'b1;
    tx_clk_stop = 1'b0;
    ets_ready = 1'b0;
    tx_e_ready = 1'b0;
    tx_p_ready = 1'b0;
    ptp_time = '0;
    rst_n = 1'b0;
    tx_rst_n = 1'b0;
    repeat (8) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    while (txb_abort !== 1'b0) @(posedge clk);
    $display("[%0t] bridge out of reset", $realtime);

    case (test_name)
      "record_order": test_record_order();
      "frame_count": test_frame_count();
      "step_release": test_step_release();
      "clock_stop": test_clock_stop();
      "step_after_post": test_step_after_post();
      "preempt_order": test_preempt_order();
      "order_reset": test_order_reset();
      default: fail("unknown test");
    endcase
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
