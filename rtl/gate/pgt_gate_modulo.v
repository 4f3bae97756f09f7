// Shared bit-serial cycle position unit

module pgt_gate_modulo (
    clk,
    rst_n,
    request,
    request_with_k,
    request_now,
    request_base,
    request_cycle,
    request_k,
    ready,
    done,
    done_past,
    done_residue,
    done_k
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire request;
  input wire request_with_k;
  input wire [PGT_TIME_WIDTH-1:0] request_now;
  input wire [PGT_TIME_WIDTH-1:0] request_base;
  input wire [PGT_NS_WIDTH-1:0] request_cycle;
  input wire [PGT_NS_WIDTH-1:0] request_k;
  output wire ready;
  output reg done;
  output reg done_past;
  output reg [PGT_NS_WIDTH-1:0] done_residue;
  output reg [PGT_NS_WIDTH-1:0] done_k;

  localparam integer RW = 36;
  localparam [29:0] SECOND_BITS = 30'd1000000000;

  localparam [3:0] MOD_IDLE = 4'd0;
  localparam [3:0] MOD_COMPARE = 4'd1;
  localparam [3:0] MOD_ORDER = 4'd2;
  localparam [3:0] MOD_SUBTRACT = 4'd3;
  localparam [3:0] MOD_SETUP = 4'd4;
  localparam [3:0] MOD_SECOND = 4'd5;
  localparam [3:0] MOD_SCALE = 4'd6;
  localparam [3:0] MOD_WAIT = 4'd7;
  localparam [3:0] MOD_COMBINE = 4'd8;
  localparam [3:0] MOD_FIX = 4'd9;
  localparam [3:0] MOD_PREP = 4'd10;

  reg  [         3:0] mod_state;
  reg                 with_k;
  reg  [        79:0] now_q;
  reg  [        79:0] base_q;
  reg  [        31:0] cycle_q;
  reg  [        31:0] k_q;
  reg  [         2:0] greater_q;
  reg  [         2:0] equal_q;
  reg                 past_q;
  reg  [        79:0] later_q;
  reg  [        79:0] earlier_q;
  reg  signed [ 32:0] ns_diff;
  wire [        29:0] ns_magnitude;
  reg  [        24:0] sec_low_diff;
  reg  [        47:0] seconds;
  reg                 ns_negative;
  reg  [        29:0] ns_abs;
  reg  [         5:0] second_count;
  reg  [         4:0] ns_count;
  reg  [         4:0] k_count;
  // A residue stays below the cycle time, so its top bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      RW-1:0] k_rem;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      RW-1:0] ns_rem;
  reg  [      RW-1:0] sec_rem;
  reg  signed [RW-1:0] k_minus_c;
  reg  signed [RW-1:0] k_minus_2c;
  reg  signed [RW-1:0] minus_c;
  reg  signed [RW-1:0] minus_2c;
  reg  signed [RW-1:0] total;

  wire [RW-1:0] cycle_wide = {4'd0, cycle_q};
  wire [RW-1:0] k_wide = {4'd0, k_q};
  wire          ns_busy = (ns_count != 5'd0);
  wire          k_busy = (k_count != 5'd0);

  // Restoring step of a residue by one dividend bit
  function automatic [RW-1:0] restore_step;
    input [RW-2:0] residue;
    input bit_in;
    input [RW-1:0] divisor;
    reg [RW-1:0] doubled;
    begin
      doubled = {residue, bit_in};
      restore_step = (doubled >= divisor) ? doubled - divisor : doubled;
    end
  endfunction

  // Highest set bit position plus one
  function automatic [5:0] bit_length;
    input [47:0] value;
    integer i;
    begin
      bit_length = 6'd0;
      for (i = 0; i < 48; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[5:0] + 6'd1;
        end
      end
    end
  endfunction

  // Horner step over the seconds: twice the residue plus one second, reduced
  wire signed [RW-1:0] doubled_sec = $signed({sec_rem[RW-2:0], 1'b0});
  wire                 sec_bit = seconds[second_count-6'd1];
  wire signed [RW-1:0] plain = doubled_sec + (sec_bit ? $signed(k_wide) : $signed({RW{1'b0}}));
  wire signed [RW-1:0] less_one = doubled_sec + (sec_bit ? k_minus_c : minus_c);
  wire signed [RW-1:0] less_two = doubled_sec + (sec_bit ? k_minus_2c : minus_2c);

  assign ready = (mod_state == MOD_IDLE);

  // Magnitude of a nanosecond difference, below one second
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] ns_negated = 33'd0 - ns_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ns_magnitude = ns_diff[32] ? ns_negated[29:0] : ns_diff[29:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_state <= MOD_IDLE;
      done <= 1'b0;
      done_past <= 1'b0;
      done_residue <= 32'd0;
      done_k <= 32'd0;
      ns_count <= 5'd0;
      k_count <= 5'd0;
      second_count <= 6'd0;
    end else begin
      done <= 1'b0;

      // Residue of the nanoseconds, and of one second when K is asked for
      if (ns_busy) begin
        ns_rem <= restore_step(ns_rem[RW-2:0], ns_abs[ns_count-5'd1], cycle_wide);
        ns_count <= ns_count - 5'd1;
      end
      if (k_busy) begin
        k_rem <= restore_step(k_rem[RW-2:0], SECOND_BITS[k_count-5'd1], cycle_wide);
        k_count <= k_count - 5'd1;
      end

      case (mod_state)
        MOD_IDLE: begin
          if (request) begin
            mod_state <= MOD_COMPARE;
            with_k <= request_with_k;
            now_q <= request_now;
            base_q <= request_base;
            cycle_q <= request_cycle;
            k_q <= request_k;
          end
        end

        // Compare the times in three parts
        MOD_COMPARE: begin
          greater_q <= {now_q[79:56] > base_q[79:56], now_q[55:32] > base_q[55:32],
                        now_q[31:0] > base_q[31:0]};
          equal_q <= {now_q[79:56] == base_q[79:56], now_q[55:32] == base_q[55:32],
                      now_q[31:0] == base_q[31:0]};
          mod_state <= MOD_ORDER;
        end

        MOD_ORDER: begin
          past_q <= greater_q[2] || (equal_q[2] && greater_q[1]) ||
              (equal_q[2] && equal_q[1] && (greater_q[0] || equal_q[0]));
          mod_state <= MOD_SUBTRACT;
        end

        // Subtract the earlier time from the later one
        MOD_SUBTRACT: begin
          later_q <= past_q ? now_q : base_q;
          earlier_q <= past_q ? base_q : now_q;
          mod_state <= MOD_SETUP;
        end

        MOD_SETUP: begin
          ns_diff <= $signed({1'b0, later_q[31:0]}) - $signed({1'b0, earlier_q[31:0]});
          sec_low_diff <= {1'b0, later_q[55:32]} - {1'b0, earlier_q[55:32]};
          mod_state <= MOD_SECOND;
          second_count <= 6'd0;
        end

        MOD_SECOND: begin
          seconds <= {later_q[79:56] - earlier_q[79:56] - {23'd0, sec_low_diff[24]},
                      sec_low_diff[23:0]};
          ns_negative <= ns_diff[32];
          ns_abs <= ns_magnitude;
          ns_rem <= {RW{1'b0}};
          ns_count <= 5'd30;
          k_rem <= {RW{1'b0}};
          k_count <= with_k ? 5'd30 : 5'd0;
          mod_state <= (cycle_q == 32'd0) ? MOD_COMBINE : MOD_WAIT;
          sec_rem <= {RW{1'b0}};
        end

        // Take K, then run the seconds from their highest set bit
        MOD_WAIT: begin
          if (!k_busy) begin
            if (with_k) begin
              k_q <= k_rem[31:0];
            end
            mod_state <= MOD_PREP;
          end
        end

        MOD_PREP: begin
          mod_state <= MOD_SCALE;
          second_count <= bit_length(seconds);
        end

        MOD_SCALE: begin
          if (second_count == 6'd1 || second_count == 6'd0) begin
            mod_state <= MOD_COMBINE;
          end
          if (second_count != 6'd0) begin
            second_count <= second_count - 6'd1;
            if (less_two >= 0) begin
              sec_rem <= less_two;
            end else if (less_one >= 0) begin
              sec_rem <= less_one;
            end else begin
              sec_rem <= plain;
            end
          end
        end

        // Add or subtract the nanosecond residue
        MOD_COMBINE: begin
          if (!ns_busy) begin
            total <= ns_negative ? $signed(sec_rem) - $signed(ns_rem) :
                $signed(sec_rem) + $signed(ns_rem);
            mod_state <= MOD_FIX;
          end
        end

        default: begin
          mod_state <= MOD_IDLE;
          done <= 1'b1;
          done_past <= past_q;
          done_k <= k_q;
          if (cycle_q == 32'd0) begin
            done_residue <= 32'd0;
          end else if (total < 0) begin
            done_residue <= total[31:0] + cycle_q;
          end else if (total >= $signed(cycle_wide)) begin
            done_residue <= total[31:0] - cycle_q;
          end else begin
            done_residue <= total[31:0];
          end
        end
      endcase

      // Constants of the Horner step
      k_minus_c <= $signed(k_wide) - $signed(cycle_wide);
      k_minus_2c <= $signed(k_wide) - $signed({cycle_wide[RW-2:0], 1'b0});
      minus_c <= -$signed(cycle_wide);
      minus_2c <= -$signed({cycle_wide[RW-2:0], 1'b0});
    end
  end

endmodule
