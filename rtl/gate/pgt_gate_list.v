// Gate list RAMs and annotation pass

module pgt_gate_list (
    clk,
    rst_n,
    write_valid,
    write_address,
    write_entry,
    pass_start,
    pass_port,
    pass_bank,
    pass_length,
    pass_cycle,
    pass_hold_advance,
    pass_wake_lead,
    pass_min_sleep,
    pass_busy,
    pass_done,
    pass_last,
    read_valid,
    read_address,
    read_data
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;

  // Admin entry writes
  input wire write_valid;
  input wire [GSC_RAM_ADDR_WIDTH-1:0] write_address;
  input wire [PGT_GCL_WIDTH-1:0] write_entry;

  // Annotation pass of one port's admin bank
  input wire pass_start;
  input wire [PGT_PORT_WIDTH-1:0] pass_port;
  input wire pass_bank;
  input wire [GSC_LENGTH_WIDTH-1:0] pass_length;
  input wire [PGT_NS_WIDTH-1:0] pass_cycle;
  input wire [PGT_NS_WIDTH-1:0] pass_hold_advance;
  input wire [PGT_NS_WIDTH-1:0] pass_wake_lead;
  input wire [GSC_MIN_SLEEP_WIDTH-1:0] pass_min_sleep;
  output wire pass_busy;
  output reg pass_done;
  output reg [PGT_GCL_INDEX_WIDTH-1:0] pass_last;

  // Annotated entry reads, ahead of the pass, with the word two cycles after the read
  input wire read_valid;
  input wire [GSC_RAM_ADDR_WIDTH-1:0] read_address;
  output wire [GSC_WORD_WIDTH-1:0] read_data;

  localparam integer TW = GSC_TIME_WIDTH;
  localparam integer UW = PGT_UNTIL_WIDTH;
  localparam integer IW = PGT_GCL_INDEX_WIDTH;

  localparam integer ANN_SLICE_WIDTH = 64;
  localparam integer ANN_SLICES = (GSC_WORD_WIDTH + ANN_SLICE_WIDTH - 1) / ANN_SLICE_WIDTH;

  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_FORWARD = 3'd1;
  localparam [2:0] PASS_DRAIN = 3'd2;
  localparam [2:0] PASS_BACKWARD = 3'd3;
  localparam [2:0] PASS_END = 3'd4;

  // Saturating sum of two times that are not negative
  function automatic [TW-1:0] sat_add;
    input [TW-1:0] a;
    input [TW-1:0] b;
    reg [TW:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      if (a == GSC_NEVER || b == GSC_NEVER || sum[TW] || sum[TW-1]) begin
        sat_add = GSC_NEVER;
      end else begin
        sat_add = sum[TW-1:0];
      end
    end
  endfunction

  // Saturating sum at the width of a close time
  function automatic [UW-1:0] sat_until;
    input [31:0] a;
    input [UW-1:0] b;
    reg [32:0] sum;
    begin
      sum = {1'b0, a} + {9'd0, b};
      if ((&b) || (|sum[32:UW])) begin
        sat_until = {UW{1'b1}};
      end else begin
        sat_until = sum[UW-1:0];
      end
    end
  endfunction

  reg  [                   2:0] pass_state;
  reg  [        PGT_PORT_WIDTH-1:0] port_q;
  reg                           bank_q;
  reg  [                   6:0] length_q;
  reg  [                  31:0] cycle_q;
  reg  [                TW-1:0] hold_advance_q;
  reg  [                TW-1:0] wake_lead_q;
  reg  [                TW-1:0] threshold_q;
  reg  [                IW-1:0] issue_index;
  reg                           issue_round;
  reg                           issue_done;
  reg  [                   7:0] in_flight;

  wire [      PGT_GCL_WIDTH-1:0] raw_data;
  wire                          raw_read;
  wire                          ann_read;
  wire [GSC_RAM_ADDR_WIDTH-1:0] ann_read_address;
  wire                          ann_write;
  wire [GSC_RAM_ADDR_WIDTH-1:0] ann_write_address;
  reg  [      GSC_WORD_WIDTH-1:0] ann_write_data;

  // Forward stages
  reg                           valid_f1;
  reg  [                IW-1:0] index_f1;
  reg  [                TW-1:0] offset_sum;
  reg                           valid_f2;
  reg  [                IW-1:0] index_f2;
  reg  [                  31:0] offset_f2;
  reg  [                TW-1:0] next_offset_f2;
  reg  [                  31:0] interval_f2;
  reg  [                   7:0] gates_f2;
  reg  [                   1:0] op_f2;
  reg                           finished;
  reg                           valid_f3;
  reg                           last_f3;
  reg  [                IW-1:0] index_f3;
  reg  [                  31:0] offset_f3;
  reg  [                  31:0] eff_f3;
  reg  [                   7:0] gates_f3;
  reg  [                   1:0] op_f3;
  reg                           prev_silent;
  reg  [                TW-1:0] prev_run;
  reg  [                  31:0] prev_eff;
  reg                           hold_state;
  reg                           lead_silent_state;
  reg                           lead_noop_state;
  reg                           lead_carry_state;
  reg                           first_silent;
  reg  [                   7:0] always_open;
  reg                           valid_f4;
  reg                           last_f4;
  reg  [                IW-1:0] index_f4;
  reg  [                TW-1:0] run_f4;
  reg  [                  31:0] eff_f4;
  reg                           silent_f4;
  reg                           hold_f4;
  reg                           lead_silent_f4;
  reg  [      GSC_WORD_WIDTH-1:0] word_f4;
  reg  [                TW-1:0] run_wrap;
  reg                           hold_wrap;
  reg                           carry_wrap;
  reg                           all_silent;
  reg  [                IW-1:0] last_index;

  // Backward stages
  reg                           valid_b0;
  reg                           valid_b1;
  reg                           valid_b2;
  reg                           valid_b3;
  reg                           valid_b4;
  reg                           valid_b5;
  reg  [      GSC_WORD_WIDTH-1:0] word_b2;
  reg  [      GSC_WORD_WIDTH-1:0] word_b3;
  reg  [      GSC_WORD_WIDTH-1:0] word_b4;
  reg  [      GSC_WORD_WIDTH-1:0] word_b5;
  reg  [                IW-1:0] index_b0;
  reg  [                IW-1:0] index_b1;
  reg  [                IW-1:0] index_b2;
  reg  [                IW-1:0] index_b3;
  reg  [                IW-1:0] index_b4;
  reg  [                IW-1:0] index_b5;
  reg  [                TW-1:0] silent_end_next;
  reg  [                TW-1:0] hold_next;
  reg  [                TW-1:0] silent_next;
  reg  [             8*UW-1:0] close_next;
  reg  [                   7:0] gates_next;
  reg  [                  31:0] eff_next;
  reg  [                TW-1:0] silent_end_b2;
  reg  [                TW-1:0] hold_entry_b2;
  reg  [                TW-1:0] silent_start_b2;
  reg  [                TW-1:0] run_before_b2;
  reg                           carried_b2;
  reg  [                TW-1:0] run_b3;
  reg  [                TW-1:0] hold_rise_b3;
  reg  [                TW-1:0] silent_start_b3;
  reg                           carried_b3;
  reg                           eligible_b4;
  reg  [                TW-1:0] rise_b4;
  reg                           carried_b4;
  reg                           eligible_b5;
  reg                           held_b5;
  reg                           rises_b5;
  reg                           quiet_next;
  reg                           rise_quiet_next;
  reg  [                   7:0] close_quiet_next;
  reg  [                   7:0] gates_next_b5;
  reg  [                   7:0] close_quiet_b5;
  reg                           lead_noop_b5;
  reg                           held_unheld_b5;
  reg                           rises_unheld_b5;
  reg                           quiet_unheld_next;
  reg                           rise_quiet_unheld_next;
  reg  [                   7:0] close_quiet_unheld_next;
  reg  [                   7:0] close_quiet_unheld_b5;
  wire                          quiet_b5;
  wire                          rise_quiet_b5;
  wire                          quiet_unheld_b5;
  wire                          rise_quiet_unheld_b5;

  wire [                   7:0] gates_b1 = read_data[GSC_WORD_GATES_LSB+:8];
  wire [                   1:0] op_b1 = read_data[GSC_WORD_OPERATION_LSB+:2];
  wire [                  31:0] eff_b1 = read_data[GSC_WORD_EFFECTIVE_LSB+:32];
  wire                          silent_b1 = ~|gates_b1;
  wire [                   7:0] gates_f1 = raw_data[PGT_GCL_GATES_LSB+:8];
  wire [                   1:0] op_f1 = raw_data[PGT_GCL_OP_LSB+:2];
  wire [                  31:0] interval_f1 = raw_data[PGT_GCL_INTERVAL_LSB+:32];
  wire [                TW-1:0] offset_next_f1 = sat_add(offset_sum, {2'd0, interval_f1});
  wire [                   6:0] last_allowed = (length_q == 7'd0) ? 7'd1 : length_q;
  wire                          backward_issue = (pass_state == PASS_BACKWARD) && !issue_done &&
      !read_valid;
  wire [                TW-1:0] silent_end_b1 = !silent_b1 ? {TW{1'b0}} :
      (all_silent ? GSC_NEVER : sat_add({2'd0, eff_b1}, silent_end_next));
  wire [                TW-1:0] hold_entry_b1 = (op_b1 == PGT_GCL_OP_SET_HOLD) ? {TW{1'b0}} :
      sat_add({2'd0, eff_b1}, hold_next);
  wire [                TW-1:0] silent_start_b1 = silent_b1 ? {TW{1'b0}} :
      sat_add({2'd0, eff_b1}, silent_next);
  reg  [             8*UW-1:0] close_b1;
  integer                       class_index;

  // Time from the entry end to each class's close
  always @(*) begin
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      if (always_open[class_index]) begin
        close_b1[class_index*UW+:UW] = {UW{1'b1}};
      end else if (gates_next[class_index]) begin
        close_b1[class_index*UW+:UW] = sat_until(eff_next, close_next[class_index*UW+:UW]);
      end else begin
        close_b1[class_index*UW+:UW] = {UW{1'b0}};
      end
    end
  end

  assign pass_busy = (pass_state != PASS_IDLE);

  // Admin entries as written
  pgt_ram_1r1w #(
      .WIDTH     (PGT_GCL_WIDTH),
      .DEPTH     (GSC_RAM_DEPTH),
      .ADDR_WIDTH(GSC_RAM_ADDR_WIDTH)
  ) u_raw_ram (
      .clk          (clk),
      .write_enable (write_valid),
      .write_address(write_address),
      .write_data   (write_entry),
      .read_enable  (raw_read),
      .read_address ({port_q, bank_q, issue_index}),
      .read_data    (raw_data)
  );

  // Annotated entries, read by the engines ahead of the pass
  assign raw_read = (pass_state == PASS_FORWARD) && !issue_done;
  assign ann_read = read_valid || backward_issue;
  assign ann_read_address = read_valid ? read_address : {port_q, bank_q, issue_index};

  // Split the annotated RAM into slices of one macro column, each with its own copy of the
  // address registers
  genvar slice;
  generate
    for (slice = 0; slice < ANN_SLICES; slice = slice + 1) begin : g_annotated
      localparam integer LSB = slice * ANN_SLICE_WIDTH;
      localparam integer WIDTH = (GSC_WORD_WIDTH - LSB < ANN_SLICE_WIDTH) ? GSC_WORD_WIDTH - LSB :
          ANN_SLICE_WIDTH;

      pgt_gate_list_ram #(
          .WIDTH     (WIDTH),
          .DEPTH     (GSC_RAM_DEPTH),
          .ADDR_WIDTH(GSC_RAM_ADDR_WIDTH)
      ) u_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_valid  (ann_write),
          .write_address(ann_write_address),
          .write_data   (ann_write_data[LSB+:WIDTH]),
          .read_valid   (ann_read),
          .read_address (ann_read_address),
          .read_data    (read_data[LSB+:WIDTH])
      );
    end
  endgenerate

  // Pass control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_state <= PASS_IDLE;
      port_q <= {PGT_PORT_WIDTH{1'b0}};
      bank_q <= 1'b0;
      length_q <= 7'd0;
      cycle_q <= 32'd0;
      hold_advance_q <= {TW{1'b0}};
      wake_lead_q <= {TW{1'b0}};
      threshold_q <= {TW{1'b0}};
      issue_index <= {IW{1'b0}};
      issue_round <= 1'b0;
      issue_done <= 1'b0;
      in_flight <= 8'd0;
      pass_done <= 1'b0;
      pass_last <= {IW{1'b0}};
    end else begin
      pass_done <= 1'b0;
      case (pass_state)
        PASS_IDLE: begin
          if (pass_start) begin
            pass_state <= PASS_FORWARD;
            port_q <= pass_port;
            bank_q <= pass_bank;
            length_q <= pass_length;
            cycle_q <= pass_cycle;
            hold_advance_q <= {2'd0, pass_hold_advance};
            wake_lead_q <= {2'd0, pass_wake_lead};
            threshold_q <= {2'd0, pass_wake_lead} + {10'd0, pass_min_sleep};
            issue_index <= {IW{1'b0}};
            issue_done <= 1'b0;
          end
        end

        // Read every admin entry once, in order
        PASS_FORWARD: begin
          if (!issue_done) begin
            if ({1'b0, issue_index} == last_allowed - 7'd1) begin
              issue_done <= 1'b1;
            end else begin
              issue_index <= issue_index + 1'b1;
            end
          end
          if (valid_f4 && last_f4) begin
            pass_state <= PASS_DRAIN;
            issue_round <= 1'b0;
            in_flight <= 8'd0;
          end
        end

        // Let the writes of a round land before its entries are read again
        PASS_DRAIN: begin
          pass_state <= PASS_BACKWARD;
          issue_index <= last_index;
          issue_done <= 1'b0;
        end

        // Walk back from the last entry reached, twice around
        PASS_BACKWARD: begin
          if (backward_issue) begin
            if (issue_index == {IW{1'b0}}) begin
              issue_done <= 1'b1;
            end else begin
              issue_index <= issue_index - 1'b1;
            end
          end
          in_flight <= in_flight + {7'd0, backward_issue} - {7'd0, ann_write};
          if (issue_done && (in_flight == {7'd0, ann_write})) begin
            if (issue_round) begin
              pass_state <= PASS_END;
            end else begin
              issue_round <= 1'b1;
              issue_index <= last_index;
              issue_done <= 1'b0;
            end
          end
        end

        default: begin
          pass_state <= PASS_IDLE;
          pass_done <= 1'b1;
          pass_last <= last_index;
        end
      endcase
    end
  end

  // Forward stage 1: running start offset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1 <= 1'b0;
      valid_f2 <= 1'b0;
      valid_f3 <= 1'b0;
      valid_f4 <= 1'b0;
      finished <= 1'b0;
    end else begin
      valid_f1 <= raw_read;
      valid_f2 <= valid_f1;
      valid_f3 <= valid_f2 && !finished;
      valid_f4 <= valid_f3;
      if (pass_start && pass_state == PASS_IDLE) begin
        finished <= 1'b0;
      end else if (valid_f2 && !finished &&
                   (({1'b0, index_f2} == last_allowed - 7'd1) ||
                    (next_offset_f2 >= {2'd0, cycle_q}))) begin
        finished <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    index_f1 <= issue_index;

    if (pass_start && pass_state == PASS_IDLE) begin
      offset_sum <= {TW{1'b0}};
    end else if (valid_f1) begin
      offset_sum <= offset_next_f1;
    end
    index_f2 <= index_f1;
    offset_f2 <= offset_sum[31:0];
    next_offset_f2 <= offset_next_f1;
    interval_f2 <= interval_f1;
    gates_f2 <= gates_f1;
    op_f2 <= op_f1;

    // Forward stage 2: the last entry reached runs to the cycle end
    index_f3 <= index_f2;
    offset_f3 <= offset_f2;
    gates_f3 <= gates_f2;
    op_f3 <= op_f2;
    last_f3 <= ({1'b0, index_f2} == last_allowed - 7'd1) || (next_offset_f2 >= {2'd0, cycle_q});
    if (({1'b0, index_f2} == last_allowed - 7'd1) || (next_offset_f2 >= {2'd0, cycle_q})) begin
      eff_f3 <= cycle_q - offset_f2;
    end else begin
      eff_f3 <= interval_f2;
    end
  end

  // A hold carried in by a swap survives the entries from entry 0 up to this one when none
  // of them holds, releases or ends a silent run
  wire carry_kept_f3 = lead_carry_state && (op_f3 != PGT_GCL_OP_SET_HOLD) &&
      (op_f3 != PGT_GCL_OP_SET_RELEASE) && !(prev_silent && |gates_f3);

  // Forward stage 3: silent run so far, carried hold, leading runs
  always @(posedge clk) begin
    if (pass_start && pass_state == PASS_IDLE) begin
      prev_silent <= 1'b0;
      prev_run <= {TW{1'b0}};
      prev_eff <= 32'd0;
      hold_state <= 1'b0;
      lead_silent_state <= 1'b1;
      lead_noop_state <= 1'b1;
      lead_carry_state <= 1'b1;
      always_open <= 8'hFF;
    end else if (valid_f3) begin
      prev_silent <= ~|gates_f3;
      prev_run <= prev_silent ? sat_add(prev_run, {2'd0, prev_eff}) : {TW{1'b0}};
      prev_eff <= eff_f3;
      if (op_f3 == PGT_GCL_OP_SET_HOLD) begin
        hold_state <= 1'b1;
      end else if (op_f3 == PGT_GCL_OP_SET_RELEASE) begin
        hold_state <= 1'b0;
      end
      lead_silent_state <= lead_silent_state & ~|gates_f3;
      lead_noop_state <= lead_noop_state & (op_f3 != PGT_GCL_OP_SET_HOLD) &
          (op_f3 != PGT_GCL_OP_SET_RELEASE);
      lead_carry_state <= carry_kept_f3;
      always_open <= always_open & gates_f3;
      if (index_f3 == {IW{1'b0}}) begin
        first_silent <= ~|gates_f3;
      end
    end

    last_f4 <= last_f3;
    index_f4 <= index_f3;
    eff_f4 <= eff_f3;
    silent_f4 <= ~|gates_f3;
    run_f4 <= prev_silent ? sat_add(prev_run, {2'd0, prev_eff}) : {TW{1'b0}};
    hold_f4 <= (op_f3 == PGT_GCL_OP_SET_HOLD) ||
        ((op_f3 != PGT_GCL_OP_SET_RELEASE) && hold_state);
    lead_silent_f4 <= lead_silent_state & ~|gates_f3;
    word_f4 <= {GSC_WORD_WIDTH{1'b0}};
    word_f4[GSC_WORD_GATES_LSB+:8] <= gates_f3;
    word_f4[GSC_WORD_OPERATION_LSB+:2] <= op_f3;
    word_f4[GSC_WORD_EFFECTIVE_LSB+:32] <= eff_f3;
    word_f4[GSC_WORD_OFFSET_LSB+:32] <= offset_f3;
    word_f4[GSC_WORD_LEADING_SILENT] <= lead_silent_state & ~|gates_f3;
    word_f4[GSC_WORD_LEADING_NO_HOLD] <= lead_noop_state & (op_f3 != PGT_GCL_OP_SET_HOLD) &
        (op_f3 != PGT_GCL_OP_SET_RELEASE);
    word_f4[GSC_WORD_CARRY_KEPT] <= carry_kept_f3;

    // Keep the state at the list end for the wrap
    if (valid_f4 && last_f4) begin
      run_wrap <= silent_f4 ? sat_add(run_f4, {2'd0, eff_f4}) : {TW{1'b0}};
      hold_wrap <= hold_f4;
      carry_wrap <= word_f4[GSC_WORD_CARRY_KEPT] && !(silent_f4 && !first_silent);
      all_silent <= lead_silent_f4;
      last_index <= index_f4;
    end
  end

  // Backward stage 1: silent run end, next hold and silent starts, closes. The entry read
  // lands in this stage, two cycles after its issue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b0 <= 1'b0;
      valid_b1 <= 1'b0;
      valid_b2 <= 1'b0;
      valid_b3 <= 1'b0;
      valid_b4 <= 1'b0;
      valid_b5 <= 1'b0;
    end else begin
      valid_b0 <= backward_issue;
      valid_b1 <= valid_b0;
      valid_b2 <= valid_b1;
      valid_b3 <= valid_b2;
      valid_b4 <= valid_b3;
      valid_b5 <= valid_b4;
    end
  end

  always @(posedge clk) begin
    index_b0 <= issue_index;
    index_b1 <= index_b0;

    if (pass_state == PASS_DRAIN && !issue_round) begin
      silent_end_next <= {TW{1'b0}};
      hold_next <= GSC_NEVER;
      silent_next <= GSC_NEVER;
      close_next <= {8 * UW{1'b0}};
      gates_next <= 8'd0;
      eff_next <= 32'd0;
    end else if (valid_b1) begin
      silent_end_next <= silent_end_b1;
      hold_next <= hold_entry_b1;
      silent_next <= silent_start_b1;
      close_next <= close_b1;
      gates_next <= gates_b1;
      eff_next <= eff_b1;
    end

    word_b2 <= read_data;
    word_b2[GSC_WORD_CLOSE_LSB+:8*UW] <= close_b1;
    word_b2[GSC_WORD_SILENT_END_LSB+:TW] <= silent_end_b1;
    word_b2[GSC_WORD_NEXT_GATES_LSB+:8] <= gates_next;
    index_b2 <= index_b1;
    silent_end_b2 <= silent_end_b1;
    hold_entry_b2 <= hold_entry_b1;
    silent_start_b2 <= silent_start_b1;
    // Add the wrapped run in the first round only, because the second reads it back
    run_before_b2 <= (read_data[GSC_WORD_LEADING_SILENT] && !issue_round) ?
        sat_add(read_data[GSC_WORD_RUN_BEFORE_LSB+:TW], run_wrap) : read_data[GSC_WORD_RUN_BEFORE_LSB+:TW];
    carried_b2 <= read_data[GSC_WORD_LEADING_NO_HOLD] ? hold_wrap : read_data[GSC_WORD_HOLD_CARRIED];

    // Backward stage 2: run length, hold rise ahead of its entry
    word_b3 <= word_b2;
    word_b3[GSC_WORD_RUN_BEFORE_LSB+:TW] <= run_before_b2;
    word_b3[GSC_WORD_HOLD_CARRIED] <= carried_b2;
    word_b3[GSC_WORD_CARRY_KEEPS] <= carry_wrap;
    word_b3[GSC_WORD_LPI_END_LSB+:TW] <= (silent_end_b2 == GSC_NEVER) ? GSC_NEVER :
        silent_end_b2 - wake_lead_q;
    index_b3 <= index_b2;
    run_b3 <= sat_add(run_before_b2, silent_end_b2);
    hold_rise_b3 <= (hold_entry_b2 == GSC_NEVER) ? GSC_NEVER : hold_entry_b2 - hold_advance_q;
    silent_start_b3 <= silent_start_b2;
    carried_b3 <= carried_b2;

    // Backward stage 3: eligible for low-power idle, first hold rise
    word_b4 <= word_b3;
    index_b4 <= index_b3;
    eligible_b4 <= ~|word_b3[GSC_WORD_GATES_LSB+:8] && ($signed(run_b3) > $signed(threshold_q));
    rise_b4 <= ($signed(hold_rise_b3) < $signed(silent_start_b3)) ? hold_rise_b3 : silent_start_b3;
    carried_b4 <= carried_b3;

    // Backward stage 4: hold at the entry start, hold rising in the entry
    word_b5 <= word_b4;
    word_b5[GSC_WORD_HOLD_RISE_LSB+:TW] <= rise_b4;
    word_b5[GSC_WORD_ELIGIBLE] <= eligible_b4;
    index_b5 <= index_b4;
    eligible_b5 <= eligible_b4;
    held_b5 <= ~|word_b4[GSC_WORD_GATES_LSB+:8] || carried_b4 || ($signed(rise_b4) <= 0);
    rises_b5 <= ~|word_b4[GSC_WORD_GATES_LSB+:8] || carried_b4 ||
        ($signed(rise_b4) < $signed({2'd0, word_b4[GSC_WORD_EFFECTIVE_LSB+:32]}));

    // Leading entries as they run in the first cycle after a swap, with no hold carried in
    lead_noop_b5 <= word_b4[GSC_WORD_LEADING_NO_HOLD];
    held_unheld_b5 <= ~|word_b4[GSC_WORD_GATES_LSB+:8] || ($signed(rise_b4) <= 0);
    rises_unheld_b5 <= ~|word_b4[GSC_WORD_GATES_LSB+:8] ||
        ($signed(rise_b4) < $signed({2'd0, word_b4[GSC_WORD_EFFECTIVE_LSB+:32]}));
  end

  // Backward stage 5: closes flagged for the whole-frame rule
  assign quiet_b5 = eligible_b5 || (held_b5 && quiet_next);
  assign rise_quiet_b5 = rises_b5 ? (eligible_b5 || quiet_next) : rise_quiet_next;

  // Only the leading entries differ without a carried hold, and their chain ends at the
  // first hold or release entry, so later entries copy the flags as they run every cycle.
  assign quiet_unheld_b5 = lead_noop_b5 ?
      (eligible_b5 || (held_unheld_b5 && quiet_unheld_next)) : quiet_b5;
  assign rise_quiet_unheld_b5 = !lead_noop_b5 ? rise_quiet_b5 :
      rises_unheld_b5 ? (eligible_b5 || quiet_unheld_next) : rise_quiet_unheld_next;

  always @(posedge clk) begin
    if (pass_state == PASS_DRAIN && !issue_round) begin
      quiet_next <= 1'b0;
      rise_quiet_next <= 1'b0;
      close_quiet_next <= 8'd0;
      gates_next_b5 <= 8'd0;
      quiet_unheld_next <= 1'b0;
      rise_quiet_unheld_next <= 1'b0;
      close_quiet_unheld_next <= 8'd0;
    end else if (valid_b5) begin
      quiet_next <= quiet_b5;
      rise_quiet_next <= rise_quiet_b5;
      close_quiet_next <= close_quiet_b5;
      gates_next_b5 <= word_b5[GSC_WORD_GATES_LSB+:8];
      quiet_unheld_next <= quiet_unheld_b5;
      rise_quiet_unheld_next <= rise_quiet_unheld_b5;
      close_quiet_unheld_next <= close_quiet_unheld_b5;
    end
  end

  always @(*) begin
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      close_quiet_b5[class_index] = gates_next_b5[class_index] ?
          close_quiet_next[class_index] : quiet_next;
      close_quiet_unheld_b5[class_index] = !lead_noop_b5 ? close_quiet_b5[class_index] :
          gates_next_b5[class_index] ? close_quiet_unheld_next[class_index] : quiet_unheld_next;
    end
  end

  // Backward stage 6: write the annotated entry
  assign ann_write = valid_f4 || valid_b5;
  assign ann_write_address = {port_q, bank_q, valid_f4 ? index_f4 : index_b5};

  always @(*) begin
    if (valid_f4) begin
      ann_write_data = word_f4;
      ann_write_data[GSC_WORD_RUN_BEFORE_LSB+:TW] = run_f4;
      ann_write_data[GSC_WORD_HOLD_CARRIED] = hold_f4;
    end else begin
      ann_write_data = word_b5;
      ann_write_data[GSC_WORD_CLOSE_QUIET_LSB+:8] = close_quiet_b5;
      ann_write_data[GSC_WORD_RISE_QUIET] = rise_quiet_b5;
      ann_write_data[GSC_WORD_QUIET] = quiet_b5;
      ann_write_data[GSC_WORD_CLOSE_QUIET_UNHELD_LSB+:8] = close_quiet_unheld_b5;
      ann_write_data[GSC_WORD_RISE_QUIET_UNHELD] = rise_quiet_unheld_b5;
      ann_write_data[GSC_WORD_QUIET_UNHELD] = quiet_unheld_b5;
    end
  end

endmodule
