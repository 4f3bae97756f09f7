// Shared gate entry reader

module pgt_gate_reader (
    clk,
    rst_n,
    request,
    request_bank,
    request_index,
    request_start,
    request_swap,
    request_pseudo,
    request_first,
    swap_base,
    swap_threshold,
    operating_threshold,
    operating_lead,
    operating_bank,
    grant,
    read_valid,
    read_address,
    read_data,
    set_valid,
    set_port,
    set_data
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;

  // Requests from the port engines
  input wire [PGT_PORTS-1:0] request;
  input wire [PGT_PORTS-1:0] request_bank;
  input wire [PGT_PORTS*PGT_GCL_INDEX_WIDTH-1:0] request_index;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] request_start;
  input wire [PGT_PORTS-1:0] request_swap;
  input wire [PGT_PORTS-1:0] request_pseudo;
  input wire [PGT_PORTS-1:0] request_first;
  input wire [PGT_PORTS*PGT_TIME_WIDTH-1:0] swap_base;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] swap_threshold;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] operating_threshold;
  input wire [PGT_PORTS*GSC_TIME_WIDTH-1:0] operating_lead;
  input wire [PGT_PORTS-1:0] operating_bank;
  output wire [PGT_PORTS-1:0] grant;

  // Annotated entry reads
  output wire read_valid;
  output wire [GSC_RAM_ADDR_WIDTH-1:0] read_address;
  input wire [GSC_WORD_WIDTH-1:0] read_data;

  // Event set of the entry, to the engine of its port
  output reg set_valid;
  output reg [PGT_PORT_WIDTH-1:0] set_port;
  output wire [GSC_SET_WIDTH-1:0] set_data;

  localparam integer TW = GSC_TIME_WIDTH;
  localparam integer UW = PGT_UNTIL_WIDTH;
  localparam integer IW = PGT_GCL_INDEX_WIDTH;
  localparam [TW-1:0] SYNC_LEAD_XG = GSC_SYNC_XG_NS + GSC_PIPE_NS;
  localparam [TW-1:0] SYNC_LEAD_GE = GSC_SYNC_GE_NS + GSC_PIPE_NS;
  localparam [PGT_PORT_WIDTH-1:0] XG_PORTS = PGT_XG_PORTS[PGT_PORT_WIDTH-1:0];
  localparam [TW-1:0] COMMIT_LEAD_NS = 34'd8000;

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

  // A time less a fixed lead, never kept as never
  function automatic [TW-1:0] less_lead;
    input [TW-1:0] time_value;
    input [TW-1:0] lead;
    begin
      less_lead = (time_value == GSC_NEVER) ? GSC_NEVER : time_value - lead;
    end
  endfunction

  // Close time from an entry end, as a linear time
  function automatic [TW-1:0] close_time;
    input [UW-1:0] close_after;
    begin
      close_time = (&close_after) ? GSC_NEVER : {{(TW - UW) {1'b0}}, close_after};
    end
  endfunction

  reg                       slot_busy;
  wire [     PGT_PORTS-1:0] pick;
  reg  [PGT_PORT_WIDTH-1:0] pick_port;
  integer                   port_index;
  integer                   class_index;

  // Stage 0: request accepted, entry read
  reg                       valid_r1;
  reg  [PGT_PORT_WIDTH-1:0] port_r1;
  reg                       bank_r1;
  reg  [            IW-1:0] index_r1;
  reg  [              79:0] start_r1;
  reg                       swap_r1;
  reg                       pseudo_r1;
  reg                       first_cycle_r1;
  reg                       first_cycle_r2;
  reg                       first_cycle_r3;
  reg                       first_cycle_r4;
  reg  [            TW-1:0] run_first_r3;
  reg  [            TW-1:0] run_first_r4;
  reg  [            TW-1:0] first_threshold_r4;
  reg  [  PGT_PORTS*TW-1:0] run_base;

  // Stage 1: first entry of the new list read
  reg                       valid_r2;
  reg  [PGT_PORT_WIDTH-1:0] port_r2;
  reg                       bank_r2;
  reg  [            IW-1:0] index_r2;
  reg                       swap_r2;
  reg                       pseudo_r2;
  reg  [  GSC_WORD_WIDTH-1:0] word_r2;

  // Stage 2: entry in, close times from the entry start
  reg                       valid_r3;
  reg  [PGT_PORT_WIDTH-1:0] port_r3;
  reg                       bank_r3;
  reg  [            IW-1:0] index_r3;
  reg                       swap_r3;
  reg                       pseudo_r3;
  reg  [  GSC_WORD_WIDTH-1:0] word_r3;
  reg  [     8*TW-1:0] end_close_r3;

  // Stage 3: swap position and comparisons
  reg                       valid_r4;
  reg  [PGT_PORT_WIDTH-1:0] port_r4;
  reg                       bank_r4;
  reg  [            IW-1:0] index_r4;
  reg                       swap_r4;
  reg                       pseudo_r4;
  reg                       swap_here_r4;
  reg  [  GSC_WORD_WIDTH-1:0] word_r4;
  reg  [     8*TW-1:0] end_close_r4;
  reg  [     8*TW-1:0] first_close_r4;
  reg  [                7:0] close_before_r4;
  reg                       rise_before_r4;
  reg                       carry_r4;
  reg                       carry_r5;
  reg                       run_before_r4;
  reg  [            TW-1:0] base_offset_r4;
  reg  [            TW-1:0] first_rise_r4;
  reg  [            TW-1:0] first_lpi_r4;
  reg  [                7:0] first_flags_r4;
  reg                       first_rise_quiet_r4;

  // Stage 4: event times of the entry, capped by the swap
  reg                       valid_r5;
  reg  [PGT_PORT_WIDTH-1:0] port_r5;
  reg                       bank_r5;
  reg  [            IW-1:0] index_r5;
  reg                       swap_here_r5;
  reg                       pseudo_r5;
  reg  [  GSC_WORD_WIDTH-1:0] word_r5;
  reg  [     8*TW-1:0] close_r5;
  reg  [            TW-1:0] rise_r5;
  reg  [            TW-1:0] lpi_end_r5;
  reg  [            TW-1:0] length_r5;
  reg  [                7:0] first_gates_r4;
  reg  [            TW-1:0] run_to_base_r4;
  reg                       first_r4_silent_never;
  reg  [            TW-1:0] run_threshold_r4;
  reg  [            TW-1:0] old_wake_r4;
  reg  [                7:0] first_gates_r5;

  // Stage 5: leads
  reg                       valid_r6;
  reg  [PGT_PORT_WIDTH-1:0] port_r6;
  reg  [     GSC_SET_WIDTH-1:0] set_r6;
  reg                       swap_here_r6;

  reg  [              79:0] start_r2;
  reg  [              79:0] start_r3;
  reg  [              79:0] start_r4;
  reg  [              79:0] start_r5;
  reg  [              79:0] start_r6;
  reg  [     GSC_SET_WIDTH-1:0] set_q;
  wire [              79:0] entry_end;
  wire                      end_valid;
  wire                      end_tag;
  wire [            TW-1:0] base_offset_r3;
  wire [            IW-1:0] index_pick;
  wire [              79:0] start_pick;
  wire [              79:0] base_pick;

  // Time from the entry start to a rise of the new list. Only a set-and-hold entry 0 rises
  // before the base time, by its hold advance, and a later entry's advance is cut there.
  wire [TW-1:0] rise_after_base = first_rise_r4[TW-1] ? base_offset_r4 + first_rise_r4 :
      sat_add(base_offset_r4, first_rise_r4);

  // Pick a port every second cycle, one read for the entry and one for the new list
  pgt_rr_arbiter u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (!slot_busy),
      .request(request),
      .grant  (pick)
  );

  assign grant = pick;

  always @(*) begin
    pick_port = {PGT_PORT_WIDTH{1'b0}};
    for (port_index = 0; port_index < PGT_PORTS; port_index = port_index + 1) begin
      if (pick[port_index]) begin
        pick_port = port_index[PGT_PORT_WIDTH-1:0];
      end
    end
  end

  assign index_pick = request_index[pick_port*IW+:IW];
  assign start_pick = request_start[pick_port*80+:80];
  assign base_pick = swap_base[pick_port*80+:80];

  // Read the new list's entry 0 only for a swap. Its bank may be under a commit pass
  // otherwise, and the pass can write that word in this cycle. The arbiter grants whenever a
  // port requests in a free slot, so the read follows from the requests alone.
  assign read_valid = (!slot_busy && |request) || (valid_r1 && swap_r1);
  assign read_address = valid_r1 ? {port_r1, ~bank_r1, {IW{1'b0}}} :
      {pick_port, request_bank[pick_port], index_pick};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= 1'b0;
      valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
      valid_r3 <= 1'b0;
      valid_r4 <= 1'b0;
      valid_r5 <= 1'b0;
      valid_r6 <= 1'b0;
      set_valid <= 1'b0;
      run_base <= {PGT_PORTS * TW{1'b0}};
    end else begin
      // Keep the old list's silent run up to the base time for the first cycle after the swap
      if (valid_r4 && swap_here_r4) begin
        run_base[port_r4*TW+:TW] <= (~|word_r4[GSC_WORD_GATES_LSB+:8]) ? run_to_base_r4 :
            {TW{1'b0}};
      end
      slot_busy <= |pick;
      valid_r1 <= |pick;
      valid_r2 <= valid_r1;
      valid_r3 <= valid_r2;
      valid_r4 <= valid_r3;
      valid_r5 <= valid_r4;
      valid_r6 <= valid_r5;
      set_valid <= valid_r6;
    end
  end

  // The list returns each word two cycles after its read, and the reader takes it without a
  // register: the entry in stage 2 and the first entry of the new list in stage 3. An open
  // pseudo entry stands in while no list runs.
  wire [  GSC_WORD_WIDTH-1:0] first_r3 = read_data;

  always @(*) begin
    word_r2 = read_data;
    if (pseudo_r2) begin
      word_r2 = {GSC_WORD_WIDTH{1'b0}};
      word_r2[GSC_WORD_GATES_LSB+:8] = 8'hFF;
      word_r2[GSC_WORD_EFFECTIVE_LSB+:32] = 32'hFFFFFFFF;
      word_r2[GSC_WORD_HOLD_RISE_LSB+:TW] = GSC_NEVER;
      word_r2[GSC_WORD_LPI_END_LSB+:TW] = GSC_NEVER;
      word_r2[GSC_WORD_CLOSE_LSB+:8*UW] = {8 * UW{1'b1}};
    end
  end

  // Base time less entry start, ready in stage 3
  pgt_gate_time_diff u_base_offset (
      .clk       (clk),
      .minuend   (base_pick),
      .subtrahend(start_pick),
      .difference(base_offset_r3)
  );

  // Entry end from its start, ready in stage 6
  pgt_gate_time_add #(
      .TAG_WIDTH(1)
  ) u_entry_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_r2),
      .in_time  (start_r2),
      .in_delta ({2'd0, word_r2[GSC_WORD_EFFECTIVE_LSB+:32]}),
      .in_tag   (1'b0),
      .out_valid(end_valid),
      .out_time (entry_end),
      .out_tag  (end_tag)
  );

  always @(posedge clk) begin
    // Stage 0
    port_r1 <= pick_port;
    bank_r1 <= request_bank[pick_port];
    index_r1 <= index_pick;
    start_r1 <= start_pick;
    swap_r1 <= request_swap[pick_port];
    pseudo_r1 <= request_pseudo[pick_port];
    first_cycle_r1 <= request_first[pick_port];

    // Stage 1: the list registers the read address
    port_r2 <= port_r1;
    bank_r2 <= bank_r1;
    index_r2 <= index_r1;
    start_r2 <= start_r1;
    swap_r2 <= swap_r1;
    pseudo_r2 <= pseudo_r1;
    first_cycle_r2 <= first_cycle_r1;

    // Stage 2
    port_r3 <= port_r2;
    bank_r3 <= bank_r2;
    index_r3 <= index_r2;
    start_r3 <= start_r2;
    swap_r3 <= swap_r2;
    pseudo_r3 <= pseudo_r2;
    first_cycle_r3 <= first_cycle_r2;
    word_r3 <= word_r2;
    run_first_r3 <= sat_add({2'd0, word_r2[GSC_WORD_OFFSET_LSB+:32]}, word_r2[GSC_WORD_SILENT_END_LSB+:TW]);
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      end_close_r3[class_index*TW+:TW] <= sat_add({2'd0, word_r2[GSC_WORD_EFFECTIVE_LSB+:32]},
          close_time(word_r2[GSC_WORD_CLOSE_LSB+class_index*UW+:UW]));
    end

    // Stage 3
    port_r4 <= port_r3;
    bank_r4 <= bank_r3;
    index_r4 <= index_r3;
    start_r4 <= start_r3;
    swap_r4 <= swap_r3;
    pseudo_r4 <= pseudo_r3;
    first_cycle_r4 <= first_cycle_r3 && word_r3[GSC_WORD_LEADING_SILENT];
    run_first_r4 <= sat_add(run_first_r3, run_base[port_r3*TW+:TW]);
    first_threshold_r4 <= (bank_r3 == operating_bank[port_r3]) ?
        operating_threshold[port_r3*TW+:TW] : swap_threshold[port_r3*TW+:TW];
    word_r4 <= word_r3;
    end_close_r4 <= end_close_r3;
    base_offset_r4 <= base_offset_r3[TW-1] ? {TW{1'b0}} : base_offset_r3;
    swap_here_r4 <= swap_r3 && ($signed(base_offset_r3) <=
                                $signed({2'd0, word_r3[GSC_WORD_EFFECTIVE_LSB+:32]}));
    // A close at the base time itself is the new list's, because a window that ends there and
    // one that opens there in the new list are one window, and the window a closed class
    // opens at the entry end lies in the new list when the swap ends the entry
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      close_before_r4[class_index] <= $signed(end_close_r3[class_index*TW+:TW]) <
          $signed(base_offset_r3);
      first_close_r4[class_index*TW+:TW] <= first_r3[GSC_WORD_GATES_LSB+class_index] ?
          sat_add({2'd0, first_r3[GSC_WORD_EFFECTIVE_LSB+:32]},
                  close_time(first_r3[GSC_WORD_CLOSE_LSB+class_index*UW+:UW])) : {TW{1'b0}};
    end
    rise_before_r4 <= $signed(word_r3[GSC_WORD_HOLD_RISE_LSB+:TW]) <= $signed(base_offset_r3);
    carry_r4 <= $signed(word_r3[GSC_WORD_HOLD_RISE_LSB+:TW]) < $signed(base_offset_r3);
    run_before_r4 <= $signed(word_r3[GSC_WORD_SILENT_END_LSB+:TW]) <= $signed(base_offset_r3);
    first_rise_r4 <= (first_r3[GSC_WORD_HOLD_RISE_LSB+TW-1] &&
                      first_r3[GSC_WORD_OPERATION_LSB+:2] != PGT_GCL_OP_SET_HOLD) ? {TW{1'b0}} :
        first_r3[GSC_WORD_HOLD_RISE_LSB+:TW];
    first_lpi_r4 <= first_r3[GSC_WORD_LPI_END_LSB+:TW];
    first_rise_quiet_r4 <= first_r3[GSC_WORD_RISE_QUIET] | first_r3[GSC_WORD_RISE_QUIET_UNHELD];
    first_r4_silent_never <= ~|first_r3[GSC_WORD_GATES_LSB+:8] &&
        (first_r3[GSC_WORD_SILENT_END_LSB+:TW] == GSC_NEVER);
    first_gates_r4 <= first_r3[GSC_WORD_GATES_LSB+:8];
    // A run of a list that is silent throughout started before any entry that is read, so it
    // is taken as never ending before the base time, and its wake lead is the list's own, which
    // the commit lead with the wake lead carries
    run_to_base_r4 <= (word_r3[GSC_WORD_SILENT_END_LSB+:TW] == GSC_NEVER) ? GSC_NEVER :
        sat_add(word_r3[GSC_WORD_RUN_BEFORE_LSB+:TW],
                base_offset_r3[TW-1] ? {TW{1'b0}} : base_offset_r3);
    run_threshold_r4 <= (|first_r3[GSC_WORD_GATES_LSB+:8]) ? operating_threshold[port_r3*TW+:TW] :
        swap_threshold[port_r3*TW+:TW] - first_r3[GSC_WORD_SILENT_END_LSB+:TW];
    old_wake_r4 <= (word_r3[GSC_WORD_SILENT_END_LSB+:TW] == GSC_NEVER) ?
        operating_lead[port_r3*TW+:TW] - COMMIT_LEAD_NS :
        word_r3[GSC_WORD_SILENT_END_LSB+:TW] - word_r3[GSC_WORD_LPI_END_LSB+:TW];
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      first_flags_r4[class_index] <= first_r3[GSC_WORD_GATES_LSB+class_index] ?
          (first_r3[GSC_WORD_CLOSE_QUIET_LSB+class_index] | first_r3[GSC_WORD_CLOSE_QUIET_UNHELD_LSB+class_index]) :
          (first_r3[GSC_WORD_QUIET] | first_r3[GSC_WORD_QUIET_UNHELD]);
    end

    // Stage 4: closes, hold rise and run end after the base time come from the new list
    port_r5 <= port_r4;
    bank_r5 <= bank_r4;
    index_r5 <= index_r4;
    start_r5 <= start_r4;
    swap_here_r5 <= swap_here_r4;
    pseudo_r5 <= pseudo_r4;
    word_r5 <= word_r4;
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      close_r5[class_index*TW+:TW] <= (swap_r4 && !close_before_r4[class_index]) ?
          sat_add(base_offset_r4, first_close_r4[class_index*TW+:TW]) :
          end_close_r4[class_index*TW+:TW];
    end
    rise_r5 <= (swap_r4 && !rise_before_r4) ? rise_after_base :
        word_r4[GSC_WORD_HOLD_RISE_LSB+:TW];
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      word_r5[GSC_WORD_CLOSE_QUIET_LSB+class_index] <= (swap_r4 && !close_before_r4[class_index]) ?
          first_flags_r4[class_index] : word_r4[GSC_WORD_CLOSE_QUIET_LSB+class_index];
    end
    word_r5[GSC_WORD_RISE_QUIET] <= (swap_r4 && !rise_before_r4) ? first_rise_quiet_r4 :
        word_r4[GSC_WORD_RISE_QUIET];
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      word_r5[GSC_WORD_CLOSE_QUIET_UNHELD_LSB+class_index] <= (swap_r4 && !close_before_r4[class_index]) ?
          first_flags_r4[class_index] : word_r4[GSC_WORD_CLOSE_QUIET_UNHELD_LSB+class_index];
    end
    word_r5[GSC_WORD_RISE_QUIET_UNHELD] <= (swap_r4 && !rise_before_r4) ? first_rise_quiet_r4 :
        word_r4[GSC_WORD_RISE_QUIET_UNHELD];

    // A hold the old list raised before the base time is carried into the new list
    carry_r5 <= swap_here_r4 && carry_r4;

    // In the first cycle after a swap, a leading silent run has no wrapped part. An entry
    // read again for a later commit is judged with the threshold of its own list.
    if (first_cycle_r4) begin
      word_r5[GSC_WORD_ELIGIBLE] <= $signed(run_first_r4) > $signed(first_threshold_r4);
    end

    // A silent run cut or lengthened by the swap is judged again for low-power idle. A run
    // that ends at the base time keeps the old list's threshold and wake lead.
    if (swap_r4 && !run_before_r4 && ~|word_r4[GSC_WORD_GATES_LSB+:8]) begin
      word_r5[GSC_WORD_ELIGIBLE] <= (first_r4_silent_never || $signed(run_to_base_r4) >
                               $signed(run_threshold_r4));
    end
    if (!swap_r4 || run_before_r4 || ~|word_r4[GSC_WORD_SILENT_END_LSB+:TW]) begin
      lpi_end_r5 <= word_r4[GSC_WORD_LPI_END_LSB+:TW];
    end else if (|first_gates_r4) begin
      lpi_end_r5 <= base_offset_r4 - old_wake_r4;
    end else begin
      lpi_end_r5 <= (first_lpi_r4 == GSC_NEVER) ? GSC_NEVER : base_offset_r4 + first_lpi_r4;
    end
    length_r5 <= swap_here_r4 ? base_offset_r4 : {2'd0, word_r4[GSC_WORD_EFFECTIVE_LSB+:32]};
    first_gates_r5 <= first_gates_r4;

    // Stage 5: LPI lead of the port
    port_r6 <= port_r5;
    start_r6 <= start_r5;
    swap_here_r6 <= swap_here_r5;
    set_r6 <= {GSC_SET_WIDTH{1'b0}};
    set_r6[GSC_SET_LENGTH_LSB+:TW] <= length_r5;
    set_r6[GSC_SET_LPI_AT_LSB+:TW] <= less_lead(lpi_end_r5, (port_r5 < XG_PORTS) ? SYNC_LEAD_XG :
                                                SYNC_LEAD_GE);
    set_r6[GSC_SET_RISE_LSB+:TW] <= rise_r5;
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin
      set_r6[GSC_SET_CLOSE_LSB+class_index*TW+:TW] <= close_r5[class_index*TW+:TW];
    end
    set_r6[GSC_SET_GATES_LSB+:8] <= word_r5[GSC_WORD_GATES_LSB+:8];
    set_r6[GSC_SET_OPERATION_LSB+:2] <= word_r5[GSC_WORD_OPERATION_LSB+:2];
    set_r6[GSC_SET_CLOSE_QUIET_LSB+:8] <= word_r5[GSC_WORD_CLOSE_QUIET_LSB+:8];
    set_r6[GSC_SET_ELIGIBLE] <= word_r5[GSC_WORD_ELIGIBLE];
    set_r6[GSC_SET_RISE_QUIET] <= word_r5[GSC_WORD_RISE_QUIET];
    set_r6[GSC_SET_HOLD_CARRIED] <= word_r5[GSC_WORD_HOLD_CARRIED];
    set_r6[GSC_SET_SWAP] <= swap_here_r5;
    set_r6[GSC_SET_PSEUDO] <= pseudo_r5;
    set_r6[GSC_SET_BANK] <= bank_r5;
    set_r6[GSC_SET_INDEX_LSB+:IW] <= index_r5;
    set_r6[GSC_SET_NEXT_GATES_LSB+:8] <= swap_here_r5 ? first_gates_r5 :
        word_r5[GSC_WORD_NEXT_GATES_LSB+:8];
    set_r6[GSC_SET_CLOSE_QUIET_UNHELD_LSB+:8] <= word_r5[GSC_WORD_CLOSE_QUIET_UNHELD_LSB+:8];
    set_r6[GSC_SET_RISE_QUIET_UNHELD] <= word_r5[GSC_WORD_RISE_QUIET_UNHELD];
    set_r6[GSC_SET_CARRY] <= carry_r5;

    // Stage 6: the entry ends at the base time when the swap falls in it
    set_port <= port_r6;
  end

  // The armed base time holds while a set for its swap is in flight, so the end is taken
  // from it again here
  always @(posedge clk) begin
    set_q <= set_r6;
    set_q[GSC_SET_START_LSB+:80] <= start_r6;
    set_q[GSC_SET_END_LSB+:80] <= swap_here_r6 ? swap_base[port_r6*80+:80] : entry_end;
  end

  assign set_data = set_q;

  // The entry end is taken at a fixed stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_end = &{1'b0, end_valid, end_tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
