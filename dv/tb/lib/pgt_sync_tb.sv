// Pulse and data synchronizer unit test

module pgt_sync_tb;

  localparam string NAME = "pgt_sync_tb";
  localparam int WIDTH = 24;
  localparam int PAIRS = 3;
  localparam int STEPS = 5;
  localparam int TRANSFERS_PER_STEP = 200;
  localparam longint CYCLE_LIMIT = 400000;

  // Clock periods in ns: core to 1G port, 1G port to core, 10G port to 1G port
  localparam real SRC_PERIOD[PAIRS] = '{1.0 / 0.6, 8.0 / 1.0002, 6.4 / 0.9997};
  localparam real DST_PERIOD[PAIRS] = '{8.0 / 0.9998, 1.0 / 0.6, 8.0 / 1.0001};

  // A transfer is sampled at the destination three to four of its cycles
  // after the accept edge. The source is seen free again within three source
  // cycles of that sample. The margin covers edges that coincide.
  localparam real DELIVERY_MIN_CYCLES = 3.0;
  localparam real DELIVERY_MAX_CYCLES = 4.0;
  localparam real RETURN_CYCLES = 3.0;
  localparam real EDGE_MARGIN = 0.01;

  // The destination side leaves reset up to three of its cycles after the
  // source side, which delays the first transfer after a reset
  localparam real RELEASE_CYCLES = 3.0;

  logic src_clk;
  logic src_rst_n;
  logic dst_clk;
  logic dst_rst_n;
  logic src_pulse;
  logic src_busy;
  logic dst_pulse;
  logic src_valid;
  logic src_ready;
  logic [WIDTH-1:0] src_data;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;

  real src_half_period;
  real dst_half_period;
  int pair;
  int pulses_sent;
  int pulses_delivered;
  realtime pulse_times[$];
  realtime pulse_deliver_time;
  logic [WIDTH-1:0] words[$];
  realtime word_times[$];
  realtime word_deliver_time;
  int words_sent;
  int words_delivered;
  int pulses_dropped;
  int pulses_refused;
  int words_dropped;
  bit pulse_after_reset;
  bit word_after_reset;
  bit traffic_on;
  bit src_release_pending;
  bit dst_release_pending;
  bit first_pulse_pending;
  bit first_word_pending;
  logic [WIDTH-1:0] held_dst_data;
  longint src_cycles;

  pgt_sync_pulse u_pulse (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  pgt_sync_data #(
      .WIDTH(WIDTH)
  ) u_data (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // Stop at the first failure with a non-zero exit status
  task automatic fail(input string reason);
    $display("FAIL %s: %s", NAME, reason);
    $stop;
  endtask

  // Check the delay from accept to delivery
  task automatic check_delivery(input string what, input realtime accepted, input bit after_reset);
    realtime delay = $realtime - accepted;
    real limit = DELIVERY_MAX_CYCLES + (after_reset ? RELEASE_CYCLES : 0.0);
    if (delay > limit * DST_PERIOD[pair] + EDGE_MARGIN) fail({what, " delivered late"});
    if (delay < DELIVERY_MIN_CYCLES * DST_PERIOD[pair] - EDGE_MARGIN) begin
      fail({what, " delivered early"});
    end
  endtask

  function automatic bit return_late(input realtime delivered);
    return delivered > 0 && $realtime - delivered > RETURN_CYCLES * SRC_PERIOD[pair] + EDGE_MARGIN;
  endfunction

  function automatic real shortest_period();
    return (SRC_PERIOD[pair] < DST_PERIOD[pair]) ? SRC_PERIOD[pair] : DST_PERIOD[pair];
  endfunction

  // Run the two clocks
  initial begin
    src_clk = 1'b0;
    src_half_period = SRC_PERIOD[0] / 2.0;
    forever #(src_half_period) src_clk = ~src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #0.53;
    dst_half_period = DST_PERIOD[0] / 2.0;
    forever #(dst_half_period) dst_clk = ~dst_clk;
  end

  // Drive pulses and words on the source side
  initial begin
    bit want_pulse;
    src_pulse = 1'b0;
    src_valid = 1'b0;
    src_data  = '0;
    forever begin
      @(posedge src_clk);
      src_cycles++;
      if (src_cycles > CYCLE_LIMIT) fail("watchdog expired");

      if (src_release_pending) begin
        // Release the reset and request both transfers in the first cycle
        src_rst_n <= 1'b1;
        src_release_pending = 1'b0;
        first_pulse_pending = 1'b1;
        first_word_pending  = 1'b1;
        src_pulse <= 1'b0;
        src_valid <= 1'b1;
        src_data  <= WIDTH'($urandom);
      end else if (!src_rst_n) begin
        src_pulse <= 1'b0;
        src_valid <= 1'b0;
      end else begin
        // Record what was accepted at this edge
        if (src_pulse && !src_busy) begin
          pulses_sent++;
          pulse_times.push_back($realtime);
          first_pulse_pending = 1'b0;
        end
        if (src_valid && src_ready) begin
          words.push_back(src_data);
          words_sent++;
          word_times.push_back($realtime);
          first_word_pending = 1'b0;
        end

        // Check that the source is free again in time
        if (src_busy && pulse_times.size() == 0 && return_late(pulse_deliver_time)) begin
          fail("src_busy stayed high after the pulse was delivered");
        end
        if (!src_ready && words.size() == 0 && return_late(word_deliver_time)) begin
          fail("src_ready stayed low after the word was delivered");
        end

        // Pulse only when the last sampled busy was low and no pulse was just sent
        want_pulse = first_pulse_pending || (traffic_on && $urandom_range(3) == 0);
        src_pulse <= !src_busy && !(src_pulse && !src_busy) && want_pulse;

        // Offer a new word, sometimes changing it while waiting
        if (src_valid && src_ready) begin
          src_valid <= 1'b0;
        end
        if (!(src_valid && !src_ready) || $urandom_range(3) == 0) begin
          if (first_word_pending || (traffic_on && $urandom_range(1) == 0)) begin
            src_valid <= 1'b1;
            src_data  <= WIDTH'($urandom);
          end
        end
      end
    end
  end

  // Check pulses and words on the destination side
  initial begin
    forever begin
      @(posedge dst_clk);
      if (dst_release_pending) begin
        dst_rst_n <= 1'b1;
        dst_release_pending = 1'b0;
      end else if (dst_rst_n) begin
        if (dst_pulse) begin
          if (pulse_times.size() == 0) fail("dst_pulse without a source pulse");
          check_delivery("pulse", pulse_times.pop_front(), pulse_after_reset);
          pulse_after_reset = 1'b0;
          pulses_delivered++;
          pulse_deliver_time = $realtime;
        end
        if (dst_valid) begin
          if (words.size() == 0) fail("dst_valid without a source word");
          if (dst_data !== words[0]) begin
            fail($sformatf(
                 "word %0d arrived as %h, expected %h", words_delivered, dst_data, words[0]));
          end
          check_delivery("word", word_times.pop_front(), word_after_reset);
          word_after_reset = 1'b0;
          void'(words.pop_front());
          words_delivered++;
          word_deliver_time = $realtime;
          held_dst_data = dst_data;
          if (words_delivered % 200 == 0) begin
            $display("[%0t] pair %0d: %0d pulses and %0d words delivered", $realtime, pair,
                     pulses_delivered, words_delivered);
          end
        end else if (dst_data !== held_dst_data) begin
          fail("dst_data changed without dst_valid");
        end
      end
    end
  end

  // Drop whatever was in flight when either reset is asserted
  task automatic forget_in_flight();
    pulses_dropped += pulse_times.size();
    words_dropped += words.size();
    pulse_times.delete();
    word_times.delete();
    words.delete();
    pulse_deliver_time = 0;
    word_deliver_time = 0;
    pulse_after_reset = 1'b1;
    word_after_reset = 1'b1;
    held_dst_data = '0;
  endtask

  task automatic reset_source();
    src_rst_n = 1'b0;
    forget_in_flight();
    #0.1;
    if (src_busy !== 1'b1 || src_ready !== 1'b0) fail("source not held off in source reset");
    if (dst_pulse !== 1'b0 || dst_valid !== 1'b0 || dst_data !== '0) begin
      fail("destination not cleared by the source reset");
    end
    #(4 * DST_PERIOD[pair] + 4 * SRC_PERIOD[pair]);
    src_release_pending = 1'b1;
    while (src_release_pending) @(negedge src_clk);
  endtask

  task automatic reset_destination();
    dst_rst_n = 1'b0;
    forget_in_flight();
    #0.1;
    if (dst_pulse !== 1'b0 || dst_valid !== 1'b0 || dst_data !== '0) begin
      fail("destination not cleared by its reset");
    end
    if (src_busy !== 1'b1 || src_ready !== 1'b0) fail("source not held off in destination reset");
    #(4 * DST_PERIOD[pair] + 4 * SRC_PERIOD[pair]);
    dst_release_pending = 1'b1;
    while (dst_release_pending) @(negedge dst_clk);
  endtask

  // Assert the destination reset between the edge that raises src_pulse and the edge that
  // samples it. Busy rises at once, so that edge refuses the pulse.
  task automatic reset_destination_at_pulse();
    do begin
      @(posedge src_clk);
      #0.01;
    end while (!(src_pulse === 1'b1 && src_busy === 1'b0));
    pulses_refused++;
    reset_destination();
  endtask

  // Assert the destination reset just before a destination edge and release it
  // right after that edge. At pair 0 the pulse falls between two source edges.
  task automatic reset_destination_short();
    @(posedge dst_clk);
    #(DST_PERIOD[pair] - 0.05);
    dst_rst_n = 1'b0;
    forget_in_flight();
    dst_release_pending = 1'b1;
    while (dst_release_pending) @(negedge dst_clk);
  endtask

  task automatic reset_both(input int next_pair);
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    forget_in_flight();
    #0.1;
    pair = next_pair;
    src_half_period = SRC_PERIOD[pair] / 2.0;
    dst_half_period = DST_PERIOD[pair] / 2.0;
    #(4 * DST_PERIOD[pair] + 4 * SRC_PERIOD[pair]);
    src_release_pending = 1'b1;
    dst_release_pending = 1'b1;
    while (src_release_pending || dst_release_pending) @(negedge src_clk);
    $display("[%0t] pair %0d: source %.3f ns, destination %.3f ns", $realtime, pair,
             SRC_PERIOD[pair], DST_PERIOD[pair]);
  endtask

  task automatic run_traffic(input int transfers);
    int target = words_delivered + transfers;
    traffic_on = 1'b1;
    while (words_delivered < target) @(negedge dst_clk);
  endtask

  task automatic settle();
    traffic_on = 1'b0;
    repeat (2) begin
      while (pulse_times.size() != 0 || words.size() != 0 || src_pulse || src_valid) begin
        @(negedge src_clk);
      end
      repeat (6) @(negedge dst_clk);
      repeat (6) @(negedge src_clk);
    end
    if (src_busy || !src_ready) fail("source not free after the traffic stopped");
    if (pulse_times.size() != 0 || words.size() != 0) fail("transfers lost without a reset");
  endtask

  // Run each clock pair with resets of each side in mid-traffic
  initial begin
    int seed;
    $timeformat(-9, 3, " ns", 0);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[%0t] %s: width %0d, seed %0d", $realtime, NAME, WIDTH, seed);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    #0.2;

    for (int next = 0; next < PAIRS; next++) begin
      reset_both(next);
      if (first_pulse_pending || first_word_pending) begin
        while (first_pulse_pending || first_word_pending) @(negedge src_clk);
      end
      for (int step = 0; step < STEPS; step++) begin
        run_traffic(TRANSFERS_PER_STEP);
        while (pulse_times.size() == 0 || words.size() == 0) @(negedge src_clk);
        #($urandom_range(999, 1) * 0.001 * shortest_period());
        case (step)
          0: begin
            $display("[%0t] pair %0d: source reset in mid-traffic", $realtime, pair);
            reset_source();
          end
          1: begin
            $display("[%0t] pair %0d: destination reset in mid-traffic", $realtime, pair);
            reset_destination();
          end
          2: begin
            $display("[%0t] pair %0d: idle check", $realtime, pair);
            settle();
          end
          3: begin
            $display("[%0t] pair %0d: destination reset with a pulse raised", $realtime, pair);
            reset_destination_at_pulse();
          end
          4: begin
            $display("[%0t] pair %0d: destination reset across one edge", $realtime, pair);
            reset_destination_short();
          end
          default: ;
        endcase
      end
      settle();
    end

    $display("[%0t] pulses: %0d sent, %0d delivered, %0d dropped by resets, %0d refused in reset",
             $realtime, pulses_sent, pulses_delivered, pulses_dropped, pulses_refused);
    $display("[%0t] words: %0d sent, %0d delivered, %0d dropped by resets", $realtime, words_sent,
             words_delivered, words_dropped);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
