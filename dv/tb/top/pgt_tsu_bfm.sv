// Time-sync unit model

`timescale 1ns / 1fs

module pgt_tsu_bfm (
    input  logic        clk,
    output logic [79:0] ptp_time,
    output logic        ptp_step
);

  localparam longint BILLION = 64'd1_000_000_000;

  // Time kept in femtoseconds within the second
  longint unsigned seconds = 64'd1000;
  longint unsigned femto = 0;
  longint unsigned period_fs = 64'd1_666_667;
  bit step_pending = 0;
  longint unsigned step_seconds;
  longint unsigned step_ns;
  longint unsigned cycle = 0;
  longint unsigned step_cycle = 0;
  longint step_offset = 0;
  longint step_total;
  bit step_timed = 0;

  function automatic longint unsigned now_ns();
    return seconds * BILLION + femto / 1_000_000;
  endfunction

  // Request a step to an absolute time
  task automatic step_to(longint unsigned new_seconds, longint unsigned new_ns);
    step_seconds = new_seconds;
    step_ns = new_ns;
    step_pending = 1;
    @(posedge clk);
    while (step_pending) @(posedge clk);
  endtask

  // Request a step by a signed offset in ns
  task automatic step_by(longint offset_ns);
    longint total = longint'(now_ns()) + offset_ns;
    step_to(longint'(total) / BILLION, longint'(total) % BILLION);
  endtask

  // Core cycle in which ptp_time first shows a time at or after at_ns, with no step between
  function automatic longint unsigned cycle_of(longint unsigned at_ns);
    longint unsigned now = now_ns();
    if (at_ns <= now) return cycle + 1;
    return cycle + ((at_ns - now) * 1_000_000 + period_fs - 1) / period_fs;
  endfunction

  // Step by a signed offset so that the new value appears in a chosen core cycle
  task automatic step_on_cycle(longint unsigned when, longint offset_ns);
    step_cycle = when;
    step_offset = offset_ns;
    step_timed = 1;
    while (step_timed) @(posedge clk);
  endtask

  initial begin
    ptp_time = {48'(seconds), 32'(femto / 1_000_000)};
    ptp_step = 1'b0;
  end

  // The value computed at the edge that ends cycle N appears in cycle N + 1
  always @(posedge clk) begin
    cycle <= cycle + 1;
    pgt_tb_pkg::core_cycle <= cycle + 1;
    if (step_timed && cycle + 1 == step_cycle) begin
      step_total = longint'(seconds * BILLION + (femto + period_fs) / 1_000_000) + step_offset;
      step_seconds = step_total / BILLION;
      step_ns = step_total % BILLION;
      step_pending = 1;
      step_timed = 0;
    end
    if (step_pending) begin
      seconds = step_seconds;
      femto = step_ns * 1_000_000;
      step_pending = 0;
      ptp_step <= 1'b1;
    end else begin
      femto += period_fs;
      if (femto >= BILLION * 1_000_000) begin
        femto -= BILLION * 1_000_000;
        seconds++;
      end
      ptp_step <= 1'b0;
    end
    ptp_time <= {48'(seconds), 32'(femto / 1_000_000)};
  end

endmodule
