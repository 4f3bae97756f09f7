// MAC receive client model

`timescale 1ns / 1fs

module pgt_rx_bfm #(
    parameter integer BYTES = 8,
    parameter integer PORT = 0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 valid,
    output logic [8*BYTES-1:0]   data,
    output logic [  BYTES-1:0]   keep,
    output logic                 last,
    output logic                 error
);
  import pgt_tb_pkg::*;

  localparam integer OVERHEAD = 24;

  pgt_frame pending[$];
  int sent = 0;
  int aborted = 0;
  bit busy = 0;
  bit ignore_reset = 0;
  bit idle_noise = 1;
  bit line_rate = 1;
  int debt = 0;
  int idle_left = 0;
  bit trace = 0;

  initial trace = $test$plusargs("TRACE");

  // Repeat a set of frames until a time, numbering them in bytes 14 and 15
  pgt_frame templates[$];
  longint stream_until = 0;
  int stream_turn = 0;

  task automatic stream(pgt_frame list[$], longint until_ns);
    templates = list;
    stream_turn = 0;
    stream_until = until_ns;
  endtask

  // Queue one frame
  task automatic send(pgt_frame frame);
    frame.port = PORT;
    pending.push_back(frame);
  endtask

  task automatic wait_idle();

    while (pending.size() != 0 || busy) @(posedge clk);
  endtask

  function automatic void drive_idle();
    valid <= 1'b0;
    last  <= 1'b0;
    error <= 1'b0;
    keep  <= '0;
    if (idle_noise) begin
      for (int i = 0; i < BYTES; i++) data[8*i+:8] <= 8'($urandom);
    end else begin
      data <= '0;
    end
  endfunction

  initial begin
    valid = 1'b0;
    last  = 1'b0;
    error = 1'b0;
    keep  = '0;
    data  = '0;
    forever begin
      pgt_frame frame;
      pgt_frame copy;
      int length;
      int beats;
      int extra;
      bit cut;

      // Wait for a frame and the gap
      @(posedge clk);
      if (pending.size() == 0 && templates.size() != 0 && $time < stream_until) begin
        copy = templates[stream_turn%templates.size()].copy();
        copy.data[14] = 8'(stream_turn >> 8);
        copy.data[15] = 8'(stream_turn);
        copy.gap = 0;
        stream_turn++;
        pending.push_back(copy);
      end
      if (idle_left > 0) begin
        idle_left--;
        drive_idle();
        continue;
      end
      if (pending.size() == 0 || (!rst_n && !ignore_reset)) begin
        drive_idle();
        continue;
      end
      frame = pending[0];
      if (frame.gap > 0) begin
        frame.gap--;
        drive_idle();
        continue;
      end
      void'(pending.pop_front());
      busy = 1;

      // Drive the beats
      length = frame.data.size();
      beats = (length + BYTES - 1) / BYTES;
      frame.start_ns = $time;
      frame.start_in_reset = !rst_n && !ignore_reset;
      frame.sent_beats = 0;
      cut = 0;
      for (int beat = 0; beat < beats; beat++) begin
        if (beat != 0) @(posedge clk);
        if (!rst_n && !ignore_reset) begin
          cut = 1;
          break;
        end
        if (beat == 1) frame.start_in_reset = !rst_n;
        frame.sent_beats++;
        valid <= 1'b1;
        last <= (beat == beats - 1) && !frame.no_last;
        error <= (beat == beats - 1) && frame.rx_error;
        for (int i = 0; i < BYTES; i++) begin
          int index;
          index = beat * BYTES + i;
          data[8*i+:8] <= index < length ? frame.data[index] : 8'($urandom);
          keep[i] <= index < length;
        end
      end
      frame.end_ns = $time;
      if (cut) begin
        drive_idle();
        aborted++;
        frame.no_last = 1;
      end
      sent++;
      busy = 0;
      if (trace)
        $display("[%0t] rx port %0d: frame of %0d bytes sent%s", $time, PORT, length,
                 cut ? ", cut by reset" : "");
      pgt_model_pkg::calls::ingress(frame);

      // Hold the average at line rate
      extra = length + OVERHEAD - beats * BYTES + debt;
      idle_left = extra / BYTES;
      debt = extra - idle_left * BYTES;

      // Leave only the gap of the next frame when asked for the fastest legal input
      if (!line_rate) begin
        idle_left = 0;
        debt = 0;
      end
    end
  end

endmodule
