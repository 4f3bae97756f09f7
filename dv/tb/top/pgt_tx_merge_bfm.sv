// MAC merge sublayer model

`timescale 1ns / 1fs

module pgt_tx_merge_bfm #(
    parameter integer BYTES = 8,
    parameter integer PORT = 0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 e_valid,
    input  logic [8*BYTES-1:0]   e_data,
    input  logic [  BYTES-1:0]   e_keep,
    input  logic                 e_last,
    input  logic                 e_error,
    output logic                 e_ready,
    input  logic                 p_valid,
    input  logic [8*BYTES-1:0]   p_data,
    input  logic [  BYTES-1:0]   p_keep,
    input  logic                 p_last,
    input  logic                 p_error,
    output logic                 p_ready,
    input  logic                 hold,
    input  logic                 lpi_req,
    output logic                 preempt_active
);
  import pgt_tb_pkg::*;

  localparam integer OVERHEAD = 24;
  localparam integer MIN_FRAGMENT = 60;

  int bp_percent = 0;
  bit preempt_enable = 0;
  bit stall = 0;
  bit p_stall = 0;
  int frames[2] = '{0, 0};
  int preemptions = 0;
  int discarded = 0;
  int idle_beats = 0;
  int hold_violations = 0;
  int keep_errors = 0;
  int lpi_cycles = 0;
  int lpi_starts = 0;
  int sleep_violations = 0;
  int schedule_violations = 0;
  real wake_ns = 0.0;
  bit trace = 0;

  initial trace = $test$plusargs("TRACE");

  int gap;
  int debt;
  bit e_open;
  bit p_open;
  bit p_active;
  int p_bytes;
  byte unsigned buffer[2][$];
  bit e_held = 0;
  bit p_held = 0;
  logic [8*BYTES-1:0] e_data_held;
  logic [8*BYTES-1:0] p_data_held;
  logic e_last_held;
  logic p_last_held;
  bit errored[2];

  // Registered copies seen by the ready logic
  int gap_q = 0;
  bit bp_q = 0;
  bit e_open_q = 0;
  bit p_active_q = 0;
  int p_bytes_q = 0;
  int p_fragment_q = 0;
  int p_length_q = 0;

  // Frame timing for the wire monitor
  int p_fragment = 0;
  int p_length = 0;
  real e_offered = -1.0;
  real p_offered = -1.0;
  real e_first = -1.0;
  real p_first = -1.0;
  bit p_paused = 0;
  bit preempt_seen = 0;

  // PHY: sleeps on lpi_req with both clients idle, then needs its wake time
  typedef enum {
    PHY_AWAKE,
    PHY_ASLEEP,
    PHY_WAKING
  } phy_state_t;
  phy_state_t phy_state = PHY_AWAKE;
  real phy_ready_at = 0.0;
  bit lpi_q = 0;
  bit hold_q = 0;

  // Ready rules. A cut needs 60 bytes before it and 60 after, each fragment then being at least
  // 64 bytes with its CRC; an unknown frame length forbids the cut.
  wire ok = rst_n && gap_q == 0 && !bp_q && !stall;
  wire preempt_now = p_active_q && preempt_enable && (e_valid || hold) &&
      p_fragment_q >= MIN_FRAGMENT && p_length_q - p_bytes_q >= MIN_FRAGMENT;
  assign e_ready = ok && (e_open_q || !p_active_q);
  assign p_ready = ok && !p_stall && !e_open_q &&
      (p_active_q ? !preempt_now : (!e_valid && !hold));
  // Preemption status is a level in the port clock domain
  always @(posedge clk) preempt_active <= preempt_enable;

  function automatic int count_keep(logic [BYTES-1:0] keep);
    int count = 0;
    for (int i = 0; i < BYTES; i++) if (keep[i]) count++;
    return count;
  endfunction

  function automatic bit keep_ok(logic [BYTES-1:0] keep, logic is_last);
    int count = count_keep(keep);
    if (BYTES == 1) return 1;
    if (!is_last) return keep == '1;
    return count != 0 && keep == BYTES'((1 << count) - 1);
  endfunction

  function automatic int frame_gap(int length);
    int beats = (length + BYTES - 1) / BYTES;
    int extra = length + OVERHEAD - beats * BYTES + debt;
    int idle = extra / BYTES;
    debt = extra - idle * BYTES;
    return idle;
  endfunction

  // Class and length of the expected frame that starts with the bytes taken so far
  function automatic int expected_frame(int path, output int length);
    int prefix = buffer[path].size() < MIN_FRAGMENT ? buffer[path].size() : MIN_FRAGMENT;
    length = 0;
    for (int c = 7; c >= 0; c--) begin
      foreach (pgt_model_pkg::expected[PORT][c][i]) begin
        pgt_frame candidate = pgt_model_pkg::expected[PORT][c][i];
        bit same = candidate.data.size() >= prefix;
        for (int b = 0; same && b < prefix; b++) same = candidate.data[b] == buffer[path][b];
        if (same) begin
          length = candidate.data.size();
          return c;
        end
      end
    end
    return -1;
  endfunction

  function automatic void violation(string text);
    if (text == "") return;
    schedule_violations++;
    hold_violations++;
    $display("ERROR port %0d at %0t: %s", PORT, $time, text);
  endfunction

  // Check the wire intervals of a frame against the schedule
  function automatic void check_wire(int path);
    int length;
    int klass = expected_frame(path, length);
    if (klass < 0) return;
    if (path == 0) violation(pgt_gate_model_pkg::check_express(PORT, klass, e_offered, e_first,
                                                                buffer[0].size()));
    else violation(pgt_gate_model_pkg::check_preempt(PORT, klass, p_first, buffer[1].size(),
                                                      preempt_enable));
  endfunction

  // Deliver one reassembled frame
  task automatic finish(int path);
    pgt_frame frame = new;
    if (!errored[path]) check_wire(path);
    frame.data = buffer[path];
    frame.port = PORT;
    frame.path = path;
    frame.error = errored[path];
    frame.end_ns = $time;
    buffer[path].delete();
    errored[path] = 0;
    frames[path]++;
    if (trace)
      $display("[%0t] tx port %0d path %0d: frame of %0d bytes%s", $time, PORT, path,
               frame.data.size(), frame.error ? " with the error flag" : "");
    pgt_model_pkg::calls::egress(frame);
  endtask

  task automatic take(int path, logic [8*BYTES-1:0] data, logic [BYTES-1:0] keep, logic is_last,
                      logic error);
    int count = BYTES == 1 ? 1 : count_keep(keep);
    if (!keep_ok(keep, is_last)) begin
      keep_errors++;
      $display("ERROR port %0d path %0d: keep %b on %s beat", PORT, path, keep,
               is_last ? "last" : "inner");
    end
    for (int i = 0; i < BYTES; i++) if (BYTES == 1 || keep[i]) buffer[path].push_back(data[8*i+:8]);
    if (error) errored[path] = 1;
    pgt_model_pkg::calls::client_progress(PORT, path, buffer[path].size());
    if (path == 1) begin
      if (p_bytes < MIN_FRAGMENT && p_bytes + count >= MIN_FRAGMENT && !is_last)
        void'(expected_frame(1, p_length));
      p_bytes += count;
      p_fragment += count;
    end
  endtask

  initial begin
    gap = 0;
    debt = 0;
    e_open = 0;
    p_open = 0;
    p_active = 0;
    p_bytes = 0;
  end

  always @(posedge clk) begin
    int next_gap;
    next_gap = gap > 0 ? gap - 1 : 0;

    // Drop partial frames in reset
    if (!rst_n) begin
      if (e_open || p_open) discarded++;
      if (e_open || p_open) pgt_model_pkg::calls::egress_abort(PORT, e_open, p_open);
      e_open = 0;
      p_open = 0;
      p_active = 0;
      p_bytes = 0;
      p_fragment = 0;
      p_length = 0;
      p_paused = 0;
      e_offered = -1.0;
      p_offered = -1.0;
      phy_state = PHY_AWAKE;
      buffer[0].delete();
      buffer[1].delete();
      errored[0] = 0;
      errored[1] = 0;
      debt = 0;
      next_gap = 0;
    end else begin

      // Check hold, LPI and the client rules
      if (p_valid && p_ready && hold && !p_active_q) hold_violations++;
      if (lpi_req) lpi_cycles++;
      if (lpi_req && (e_valid || p_valid)) lpi_starts++;
      if (lpi_req && !lpi_q && (e_open || p_open || e_valid || p_valid))
        violation("lpi_req rises while a client is busy");

      // PHY sleep and wake
      case (phy_state)
        PHY_AWAKE: if (lpi_q && !e_open && !p_open && !e_valid && !p_valid) phy_state = PHY_ASLEEP;
        PHY_ASLEEP: begin
          if (!lpi_req) begin
            phy_state = PHY_WAKING;
            phy_ready_at = $realtime + wake_ns;
          end
        end
        default: ;
      endcase
      if (phy_state == PHY_WAKING && $realtime >= phy_ready_at) phy_state = PHY_AWAKE;
      if ((e_valid || p_valid) && phy_state != PHY_AWAKE) begin
        sleep_violations++;
        violation("frame offered while the PHY sleeps");
      end

      // Client edges of hold and LPI, in PTP time
      if (lpi_req && !lpi_q) pgt_gate_model_pkg::lpi_seen[PORT].push_back('{
          pgt_gate_model_pkg::ptp_at($realtime), 1.0e30});
      if (!lpi_req && lpi_q && pgt_gate_model_pkg::lpi_seen[PORT].size() != 0)
        pgt_gate_model_pkg::lpi_seen[PORT][pgt_gate_model_pkg::lpi_seen[PORT].size()-1].stop =
            pgt_gate_model_pkg::ptp_at($realtime);
      if (hold && !hold_q) pgt_gate_model_pkg::hold_seen[PORT].push_back('{
          pgt_gate_model_pkg::ptp_at($realtime), 1.0e30});
      if (!hold && hold_q && pgt_gate_model_pkg::hold_seen[PORT].size() != 0)
        pgt_gate_model_pkg::hold_seen[PORT][pgt_gate_model_pkg::hold_seen[PORT].size()-1].stop =
            pgt_gate_model_pkg::ptp_at($realtime);
      if (e_valid && !e_open && e_offered < 0) begin
        e_offered = $realtime;
        pgt_gate_model_pkg::present(PORT, 0, $realtime);
      end
      if (p_valid && !p_open && p_offered < 0) begin
        p_offered = $realtime;
        pgt_gate_model_pkg::present(PORT, 1, $realtime);
      end
      if (e_open && !e_valid) begin
        idle_beats++;
        $display("ERROR port %0d: express valid low inside a frame at %0t", PORT, $time);
      end
      if (p_open && !p_valid) begin
        idle_beats++;
        $display("ERROR port %0d: preemptable valid low inside a frame at %0t", PORT, $time);
      end
      if (e_held && (!e_valid || e_data != e_data_held || e_last != e_last_held)) begin
        keep_errors++;
        $display("ERROR port %0d: express beat changed before it transferred at %0t", PORT,
                 $time);
      end
      if (p_held && (!p_valid || p_data != p_data_held || p_last != p_last_held)) begin
        keep_errors++;
        $display("ERROR port %0d: preemptable beat changed before it transferred at %0t", PORT,
                 $time);
      end
      if (e_valid && e_error && !e_last) keep_errors++;
      if (p_valid && p_error && !p_last) keep_errors++;

      // Express beat
      if (e_valid && e_ready) begin
        if (!e_open) e_first = $realtime;
        take(0, e_data, e_keep, e_last, e_error);
        if (e_last) begin
          next_gap = frame_gap(buffer[0].size());
          finish(0);
          e_open = 0;
          e_offered = -1.0;
        end else begin
          e_open = 1;
        end
      end

      // Preemptable beat
      if (p_valid && p_ready) begin
        if (!p_open) p_first = $realtime;
        if (p_paused) violation(pgt_gate_model_pkg::check_resume(PORT, $realtime));
        p_paused = 0;
        take(1, p_data, p_keep, p_last, p_error);
        if (p_last) begin
          next_gap = frame_gap(buffer[1].size());
          finish(1);
          p_open = 0;
          p_offered = -1.0;
          p_active = 0;
          p_bytes = 0;
          p_fragment = 0;
          p_length = 0;
        end else begin
          p_open = 1;
          p_active = 1;
        end
      end else if (preempt_now && gap_q == 0) begin
        if (trace)
          $display("[%0t] tx port %0d: preemptable frame paused after %0d bytes", $time, PORT,
                   p_bytes);
        p_active = 0;
        p_paused = 1;
        p_fragment = 0;
        preemptions++;
        next_gap = (OVERHEAD + BYTES - 1) / BYTES;
      end
    end

    e_held = rst_n && e_valid && !e_ready;
    e_data_held = e_data;
    e_last_held = e_last;
    p_held = rst_n && p_valid && !p_ready;
    p_data_held = p_data;
    p_last_held = p_last;

    gap = next_gap;
    gap_q <= next_gap;
    bp_q <= bp_percent > 0 && ($urandom % 100) < bp_percent;
    e_open_q <= e_open;
    p_active_q <= p_active;
    p_bytes_q <= p_bytes;
    p_fragment_q <= p_fragment;
    p_length_q <= p_length;
    lpi_q = rst_n && lpi_req;
    hold_q = rst_n && hold;
  end

endmodule
