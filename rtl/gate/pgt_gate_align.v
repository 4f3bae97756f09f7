// Time step realignment

module pgt_gate_align (
    clk,
    rst_n,
    ptp_step,
    now,
    enable,
    active,
    armed,
    committing,
    lpi,
    op_lpi_lead,
    op_bank,
    arm_base,
    admin_cycle,
    admin_k,
    op_cycle,
    op_k,
    cycle_start,
    bank_last,
    modulo_want,
    modulo_taken,
    modulo_done,
    modulo_past,
    modulo_residue,
    align_now,
    align_base,
    align_cycle,
    align_k,
    reader_read,
    read,
    read_want,
    read_address,
    read_offset,
    read_hold,
    read_carry_kept,
    read_carry_keeps,
    freeze,
    load,
    load_pseudo,
    load_bank,
    load_index,
    load_start,
    load_hold,
    load_carry_kept,
    load_carry_keeps,
    load_cycle_start,
    swap_pulse
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  localparam integer IW = PGT_GCL_INDEX_WIDTH;
  localparam integer PW = PGT_PORT_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire ptp_step;
  input wire [PGT_TIME_WIDTH-1:0] now;

  // Port state
  input wire [PGT_PORTS-1:0] enable;
  input wire [PGT_PORTS-1:0] active;
  input wire [PGT_PORTS-1:0] armed;
  input wire [PGT_PORTS-1:0] committing;
  input wire [PGT_PORTS-1:0] lpi;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] op_lpi_lead;
  input wire [PGT_PORTS-1:0] op_bank;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] arm_base;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] admin_cycle;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] admin_k;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] op_cycle;
  input wire [PGT_PORTS*PGT_NS_WIDTH-1:0] op_k;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] cycle_start;
  input wire [PGT_PORTS*2*IW-1:0] bank_last;

  // Shared modulo unit
  output wire modulo_want;
  input wire modulo_taken;
  input wire modulo_done;
  input wire modulo_past;
  input wire [PGT_NS_WIDTH-1:0] modulo_residue;
  output reg [PGT_TIME_WIDTH-1:0] align_now;
  output reg [PGT_TIME_WIDTH-1:0] align_base;
  output reg [PGT_NS_WIDTH-1:0] align_cycle;
  output reg [PGT_NS_WIDTH-1:0] align_k;

  // Entry offsets, read between the reader's reads
  input wire reader_read;
  output wire read;
  output wire read_want;
  output wire [GSC_RAM_ADDR_WIDTH-1:0] read_address;
  input wire [PGT_NS_WIDTH-1:0] read_offset;
  input wire read_hold;
  input wire read_carry_kept;
  input wire read_carry_keeps;

  // Engine restart
  output reg [PGT_PORTS-1:0] freeze;
  output reg [PGT_PORTS-1:0] load;
  output reg load_pseudo;
  output reg load_bank;
  output reg [IW-1:0] load_index;
  output reg [PGT_TIME_WIDTH-1:0] load_start;
  output reg load_hold;
  output reg load_carry_kept;
  output reg load_carry_keeps;
  output reg [PGT_TIME_WIDTH-1:0] load_cycle_start;
  output reg [PGT_PORTS-1:0] swap_pulse;

  localparam [3:0] ALIGN_IDLE = 4'd0;
  localparam [3:0] ALIGN_SCAN = 4'd1;
  localparam [3:0] ALIGN_COMPARE = 4'd2;
  localparam [3:0] ALIGN_CHOOSE = 4'd3;
  localparam [3:0] ALIGN_MODULO = 4'd4;
  localparam [3:0] ALIGN_WAIT = 4'd5;
  localparam [3:0] ALIGN_SEARCH = 4'd6;
  localparam [3:0] ALIGN_READ = 4'd7;
  localparam [3:0] ALIGN_ENTRY = 4'd8;
  localparam [3:0] ALIGN_START = 4'd9;
  localparam [3:0] ALIGN_TIMES = 4'd10;
  localparam [3:0] ALIGN_LOAD = 4'd11;
  localparam [3:0] ALIGN_FETCH = 4'd12;

  localparam [GSC_TIME_WIDTH-1:0] COMMIT_LEAD_NS = 34'd8000;

  integer port_index;

  // Realignment state
  wire [                79:0] port_base;
  reg  [                 3:0] align_state;
  reg  [        PGT_PORTS-1:0] align_todo;
  reg  [              PW-1:0] align_port;
  reg                         align_swap;
  reg                         align_bank;
  reg  [                31:0] align_position;
  reg  [              IW-1:0] align_low;
  reg  [              IW-1:0] align_high;
  reg  [              IW-1:0] align_mid;

  // Span of the search, one bit wider than an index so that a full list of 64 does not wrap.
  // Its bit 0 is dropped by the halving.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                IW:0] align_span = {1'b0, align_high} - {1'b0, align_low} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         align_final;
  reg  [                31:0] align_offset;
  reg                         align_hold;
  reg                         align_carry_kept;
  reg                         align_carry_keeps;
  reg  [                 2:0] align_results;
  reg                         align_add_valid;
  reg  [                79:0] align_add_time;
  reg  [                33:0] align_add_delta;
  reg                         align_add_tag;
  wire                        align_sum_valid;
  wire [                79:0] align_sum;
  wire                        align_sum_tag;
  reg                         step_delay;
  reg  [                79:0] step_time;
  reg  [        PGT_PORTS-1:0] step_lpi;
  reg  [                 1:0] gap_wait;
  reg  [  GSC_TIME_WIDTH-1:0] align_lead;
  wire [  GSC_TIME_WIDTH-1:0] base_gap;

  // Realignment after a time step, one port after another from port 0
  reg  [              PW-1:0] align_next_port;
  reg                         align_any;
  wire [        PGT_PORTS-1:0] align_ready = align_todo & ~committing;

  // A disable clears freeze until the next step, so a port enabled again before its turn is
  // neither chosen nor loaded
  wire [        PGT_PORTS-1:0] frozen = freeze & enable;

  // A port whose commit is still running waits for it, and the ports after it go ahead
  always @(*) begin
    align_next_port = {PW{1'b0}};
    align_any = 1'b0;
    for (port_index = PGT_PORTS - 1; port_index >= 0; port_index = port_index - 1) begin
      if (align_ready[port_index]) begin
        align_next_port = port_index[PW-1:0];
        align_any = 1'b1;
      end
    end
  end

  assign modulo_want = (align_state == ALIGN_MODULO);
  assign read = (align_state == ALIGN_READ) && !reader_read;
  assign read_want = (align_state == ALIGN_READ);
  assign read_address = {align_port, align_bank, align_mid};
  assign port_base = arm_base[align_port*80+:80];

  // Time from just after the step to the base time of an armed swap
  pgt_gate_time_diff u_base_gap (
      .clk       (clk),
      .minuend   (port_base),
      .subtrahend(step_time),
      .difference(base_gap)
  );

  pgt_gate_time_add #(
      .TAG_WIDTH(1)
  ) u_align_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (align_add_valid),
      .in_time  (align_add_time),
      .in_delta (align_add_delta),
      .in_tag   (align_add_tag),
      .out_valid(align_sum_valid),
      .out_time (align_sum),
      .out_tag  (align_sum_tag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_state <= ALIGN_IDLE;
      align_todo <= {PGT_PORTS{1'b0}};
      freeze <= {PGT_PORTS{1'b0}};
      load <= {PGT_PORTS{1'b0}};
      swap_pulse <= {PGT_PORTS{1'b0}};
      align_port <= {PW{1'b0}};
      align_swap <= 1'b0;
      align_now <= 80'd0;
      align_base <= 80'd0;
      align_cycle <= 32'd0;
      align_k <= 32'd0;
      align_bank <= 1'b0;
      align_position <= 32'd0;
      align_low <= {IW{1'b0}};
      align_high <= {IW{1'b0}};
      align_mid <= {IW{1'b0}};
      align_final <= 1'b0;
      align_offset <= 32'd0;
      align_hold <= 1'b0;
      align_carry_kept <= 1'b0;
      align_carry_keeps <= 1'b0;
      align_results <= 3'd0;
      align_add_valid <= 1'b0;
      align_add_time <= 80'd0;
      align_add_delta <= 34'd0;
      align_add_tag <= 1'b0;
      step_delay <= 1'b0;
      step_time <= 80'd0;
      step_lpi <= {PGT_PORTS{1'b0}};
      gap_wait <= 2'd0;
      align_lead <= COMMIT_LEAD_NS;
      load_pseudo <= 1'b0;
      load_bank <= 1'b0;
      load_index <= {IW{1'b0}};
      load_start <= 80'd0;
      load_hold <= 1'b0;
      load_carry_kept <= 1'b0;
      load_carry_keeps <= 1'b0;
      load_cycle_start <= 80'd0;
    end else begin
      load <= {PGT_PORTS{1'b0}};
      swap_pulse <= {PGT_PORTS{1'b0}};
      align_add_valid <= 1'b0;
      freeze <= freeze & enable;
      align_todo <= align_todo & enable;

      // Time just after the step
      step_delay <= ptp_step;
      if (step_delay) begin
        step_time <= now;
      end

      if (ptp_step) begin
        // Start over from port 0 on every step
        align_todo <= enable & (active | armed | committing);
        freeze <= enable & (active | armed | committing);
        step_lpi <= lpi;
        align_state <= ALIGN_SCAN;
      end else begin
        case (align_state)
          ALIGN_SCAN: begin
            if (align_any) begin
              align_port <= align_next_port;
              align_now <= now;
              align_lead <= step_lpi[align_next_port] ? op_lpi_lead[align_next_port*34+:34] :
                  COMMIT_LEAD_NS;
              gap_wait <= 2'd2;
              align_state <= ALIGN_COMPARE;
            end else if (align_todo == {PGT_PORTS{1'b0}}) begin
              align_state <= ALIGN_IDLE;
            end
          end

          // Wait for the gap to the base time of an armed swap
          ALIGN_COMPARE: begin
            gap_wait <= gap_wait - 2'd1;
            if (gap_wait == 2'd0) begin
              align_state <= ALIGN_CHOOSE;
            end
          end

          ALIGN_CHOOSE: begin
            if (!frozen[align_port]) begin
              align_todo[align_port] <= 1'b0;
              align_state <= ALIGN_SCAN;
            end else if (armed[align_port] && $signed(base_gap) < $signed(align_lead)) begin
              align_swap <= 1'b1;
              align_bank <= ~op_bank[align_port];
              align_base <= port_base;
              align_cycle <= admin_cycle[align_port*32+:32];
              align_k <= admin_k[align_port*32+:32];
              align_state <= ALIGN_MODULO;
            end else if (active[align_port]) begin
              align_swap <= 1'b0;
              align_bank <= op_bank[align_port];
              align_base <= cycle_start[align_port*80+:80];
              align_cycle <= op_cycle[align_port*32+:32];
              align_k <= op_k[align_port*32+:32];
              align_state <= ALIGN_MODULO;
            end else begin
              // No list yet: restart the open entry before the base time
              align_swap <= 1'b0;
              load_pseudo <= 1'b1;
              load_bank <= op_bank[align_port];
              load_index <= {IW{1'b0}};
              load_start <= align_now;
              load_hold <= 1'b0;
              load_carry_kept <= 1'b0;
              load_carry_keeps <= 1'b0;
              load_cycle_start <= align_now;
              align_state <= ALIGN_LOAD;
            end
          end

          ALIGN_MODULO: begin
            if (modulo_taken) begin
              align_state <= ALIGN_WAIT;
            end
          end

          ALIGN_WAIT: begin
            if (modulo_done) begin
              align_position <= (modulo_past || modulo_residue == 32'd0) ? modulo_residue :
                  align_cycle - modulo_residue;
              align_low <= {IW{1'b0}};
              align_high <= bank_last[({29'd0, align_port}*2+{31'd0, align_bank})*IW+:IW];
              align_state <= ALIGN_SEARCH;
            end
          end

          // Bisect the entry start offsets for the position
          ALIGN_SEARCH: begin
            align_final <= (align_low == align_high);
            align_mid <= (align_low == align_high) ? align_low : align_low + align_span[IW:1];
            align_state <= ALIGN_READ;
          end

          // The list returns the offset two cycles after the read
          ALIGN_READ: begin
            if (read) begin
              align_state <= ALIGN_FETCH;
            end
          end

          ALIGN_FETCH: begin
            align_state <= ALIGN_ENTRY;
          end

          ALIGN_ENTRY: begin
            if (align_final) begin
              align_offset <= read_offset;
              align_hold <= read_hold;
              align_carry_kept <= read_carry_kept;
              align_carry_keeps <= read_carry_keeps;
              align_state <= ALIGN_START;
            end else begin
              if (read_offset <= align_position) begin
                align_low <= align_mid;
              end else begin
                align_high <= align_mid - 1'b1;
              end
              align_state <= ALIGN_SEARCH;
            end
          end

          // Entry start and cycle start from the position
          ALIGN_START: begin
            align_add_valid <= 1'b1;
            align_add_time <= align_now;
            align_add_delta <= {2'd0, align_offset} - {2'd0, align_position};
            align_add_tag <= 1'b0;
            align_state <= ALIGN_TIMES;
            align_results <= 3'd0;
          end

          ALIGN_TIMES: begin
            if (align_results == 3'd0) begin
              align_add_valid <= 1'b1;
              align_add_time <= align_now;
              align_add_delta <= 34'd0 - {2'd0, align_position};
              align_add_tag <= 1'b1;
              align_results <= 3'd1;
            end
            if (align_sum_valid) begin
              if (align_sum_tag) begin
                load_cycle_start <= align_sum;
                align_state <= ALIGN_LOAD;
              end else begin
                load_start <= align_sum;
              end
            end
            load_pseudo <= 1'b0;
            load_bank <= align_bank;
            load_index <= align_low;
            load_hold <= align_hold;
            load_carry_kept <= align_carry_kept;
            load_carry_keeps <= align_carry_keeps;
          end

          ALIGN_LOAD: begin
            load[align_port] <= frozen[align_port];
            freeze[align_port] <= 1'b0;
            align_todo[align_port] <= 1'b0;
            swap_pulse[align_port] <= align_swap && frozen[align_port];
            align_state <= ALIGN_SCAN;
          end

          default: ;
        endcase
      end
    end
  end

endmodule
