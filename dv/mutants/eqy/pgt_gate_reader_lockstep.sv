// Gate entry reader lockstep miter

module pgt_gate_reader_lockstep (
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
    read_data
);

  `include "pgt_defs.vh"
  `include "pgt_gate.vh"

  input wire clk;
  input wire rst_n;
  input wire [7:0] request;
  input wire [7:0] request_bank;
  input wire [47:0] request_index;
  input wire [639:0] request_start;
  input wire [7:0] request_swap;
  input wire [7:0] request_pseudo;
  input wire [7:0] request_first;
  input wire [639:0] swap_base;
  input wire [271:0] swap_threshold;
  input wire [271:0] operating_threshold;
  input wire [271:0] operating_lead;
  input wire [7:0] operating_bank;
  input wire [GSC_WORD_WIDTH-1:0] read_data;

  localparam integer LATENCY = 7;

  // Close flags of a set, the only bits the mutant can change
  localparam [GSC_SET_WIDTH-1:0] FLAGS = ({{(GSC_SET_WIDTH - 8) {1'b0}}, 8'hFF} <<
                                          GSC_SET_CLOSE_QUIET_LSB) |
      ({{(GSC_SET_WIDTH - 8) {1'b0}}, 8'hFF} << GSC_SET_CLOSE_QUIET_UNHELD_LSB);

  localparam [GSC_WORD_WIDTH-1:0] WORD_FLAGS = ({{(GSC_WORD_WIDTH - 8) {1'b0}}, 8'hFF} <<
                                                GSC_WORD_CLOSE_QUIET_LSB) |
      ({{(GSC_WORD_WIDTH - 8) {1'b0}}, 8'hFF} << GSC_WORD_CLOSE_QUIET_UNHELD_LSB);

  wire [7:0] gold_grant;
  wire [7:0] gate_grant;
  wire gold_read_valid;
  wire gate_read_valid;
  wire [GSC_RAM_ADDR_WIDTH-1:0] gold_read_address;
  wire [GSC_RAM_ADDR_WIDTH-1:0] gate_read_address;
  wire gold_set_valid;
  wire gate_set_valid;
  wire [2:0] gold_set_port;
  wire [2:0] gate_set_port;
  wire [GSC_SET_WIDTH-1:0] gold_set_data;
  wire [GSC_SET_WIDTH-1:0] gate_set_data;

  pgt_gate_reader gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .request            (request),
      .request_bank       (request_bank),
      .request_index      (request_index),
      .request_start      (request_start),
      .request_swap       (request_swap),
      .request_pseudo     (request_pseudo),
      .request_first      (request_first),
      .swap_base          (swap_base),
      .swap_threshold     (swap_threshold),
      .operating_threshold(operating_threshold),
      .operating_lead     (operating_lead),
      .operating_bank     (operating_bank),
      .grant              (gold_grant),
      .read_valid         (gold_read_valid),
      .read_address       (gold_read_address),
      .read_data          (read_data),
      .set_valid          (gold_set_valid),
      .set_port           (gold_set_port),
      .set_data           (gold_set_data)
  );

  pgt_gate_reader_gate gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .request            (request),
      .request_bank       (request_bank),
      .request_index      (request_index),
      .request_start      (request_start),
      .request_swap       (request_swap),
      .request_pseudo     (request_pseudo),
      .request_first      (request_first),
      .swap_base          (swap_base),
      .swap_threshold     (swap_threshold),
      .operating_threshold(operating_threshold),
      .operating_lead     (operating_lead),
      .operating_bank     (operating_bank),
      .grant              (gate_grant),
      .read_valid         (gate_read_valid),
      .read_address       (gate_read_address),
      .read_data          (read_data),
      .set_valid          (gate_set_valid),
      .set_port           (gate_set_port),
      .set_data           (gate_set_data)
  );

  // Port and swap flag of the granted request
  reg [2:0] grant_port;
  integer port_index;
  integer stage;

  always @* begin
    grant_port = 3'd0;
    for (port_index = 0; port_index < 8; port_index = port_index + 1) begin
      if (gold_grant[port_index]) grant_port = port_index[2:0];
    end
  end

  // Delay each grant by the reader latency
  reg [LATENCY-1:0] granted;
  reg [LATENCY-1:0] granted_swap;
  reg [LATENCY-1:0] granted_pseudo;
  reg [LATENCY-1:0] granted_bank;
  reg [3*LATENCY-1:0] granted_port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted <= {LATENCY{1'b0}};
    end else begin
      granted <= {granted[LATENCY-2:0], |gold_grant};
    end
  end

  always @(posedge clk) begin
    granted_swap <= {granted_swap[LATENCY-2:0], |(gold_grant & request_swap)};
    granted_pseudo <= {granted_pseudo[LATENCY-2:0], |(gold_grant & request_pseudo)};
    granted_bank <= {granted_bank[LATENCY-2:0], |(gold_grant & request_bank)};
    granted_port <= {granted_port[3*LATENCY-4:0], grant_port};
  end

  wire answer_swap = granted_swap[LATENCY-1];
  wire [2:0] answer_port = granted_port[3*LATENCY-3+:3];

  // Swap flag of the request behind the close flags of the last stages
  reg swap_r5;
  reg swap_r6;
  reg swap_q;

  always @(posedge clk) begin
    swap_r5 <= gold.swap_r4;
    swap_r6 <= swap_r5;
    swap_q <= swap_r6;
  end

  // Start in reset from any register values, and count the cycles that fill each stage
  reg started = 1'b0;
  reg [3:0] age = 4'd0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (age != 4'd8) age <= age + 4'd1;
  end

  always @* begin
    if (!started) assume (!rst_n);
    if (started) begin
      assert (age <= 4'd8 && age != 4'd0);
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        if (granted[stage]) assert (age > stage);
      end

      // Same state once filled, but the close flags of a swap request
      assert (gold.slot_busy == gate.slot_busy);
      assert (gold.run_base == gate.run_base);
      assert (gold.u_arbiter.upper_ports == gate.u_arbiter.upper_ports);
      assert (gold.valid_r1 == gate.valid_r1);
      assert (gold.valid_r2 == gate.valid_r2);
      assert (gold.valid_r3 == gate.valid_r3);
      assert (gold.valid_r4 == gate.valid_r4);
      assert (gold.valid_r5 == gate.valid_r5);
      assert (gold.valid_r6 == gate.valid_r6);
      assert (gold.set_valid == gate.set_valid);
      if (age >= 4'd1) assert (gold.port_r1 == gate.port_r1);
      if (age >= 4'd2) assert (gold.port_r2 == gate.port_r2);
      if (age >= 4'd3) assert (gold.port_r3 == gate.port_r3);
      if (age >= 4'd4) assert (gold.port_r4 == gate.port_r4);
      if (age >= 4'd5) assert (gold.port_r5 == gate.port_r5);
      if (age >= 4'd6) assert (gold.port_r6 == gate.port_r6);
      if (age >= 4'd7) assert (gold.set_port == gate.set_port);
      if (age >= 4'd1) assert (gold.bank_r1 == gate.bank_r1);
      if (age >= 4'd2) assert (gold.bank_r2 == gate.bank_r2);
      if (age >= 4'd3) assert (gold.bank_r3 == gate.bank_r3);
      if (age >= 4'd4) assert (gold.bank_r4 == gate.bank_r4);
      if (age >= 4'd5) assert (gold.bank_r5 == gate.bank_r5);
      if (age >= 4'd1) assert (gold.index_r1 == gate.index_r1);
      if (age >= 4'd2) assert (gold.index_r2 == gate.index_r2);
      if (age >= 4'd3) assert (gold.index_r3 == gate.index_r3);
      if (age >= 4'd4) assert (gold.index_r4 == gate.index_r4);
      if (age >= 4'd5) assert (gold.index_r5 == gate.index_r5);
      if (age >= 4'd1) assert (gold.start_r1 == gate.start_r1);
      if (age >= 4'd2) assert (gold.start_r2 == gate.start_r2);
      if (age >= 4'd3) assert (gold.start_r3 == gate.start_r3);
      if (age >= 4'd4) assert (gold.start_r4 == gate.start_r4);
      if (age >= 4'd5) assert (gold.start_r5 == gate.start_r5);
      if (age >= 4'd6) assert (gold.start_r6 == gate.start_r6);
      if (age >= 4'd1) assert (gold.base_r1 == gate.base_r1);
      if (age >= 4'd2) assert (gold.base_r2 == gate.base_r2);
      if (age >= 4'd3) assert (gold.base_r3 == gate.base_r3);
      if (age >= 4'd4) assert (gold.base_r4 == gate.base_r4);
      if (age >= 4'd5) assert (gold.base_r5 == gate.base_r5);
      if (age >= 4'd6) assert (gold.base_r6 == gate.base_r6);
      if (age >= 4'd1) assert (gold.swap_r1 == gate.swap_r1);
      if (age >= 4'd2) assert (gold.swap_r2 == gate.swap_r2);
      if (age >= 4'd3) assert (gold.swap_r3 == gate.swap_r3);
      if (age >= 4'd4) assert (gold.swap_r4 == gate.swap_r4);
      if (age >= 4'd1) assert (gold.pseudo_r1 == gate.pseudo_r1);
      if (age >= 4'd2) assert (gold.pseudo_r2 == gate.pseudo_r2);
      if (age >= 4'd3) assert (gold.pseudo_r3 == gate.pseudo_r3);
      if (age >= 4'd4) assert (gold.pseudo_r4 == gate.pseudo_r4);
      if (age >= 4'd5) assert (gold.pseudo_r5 == gate.pseudo_r5);
      if (age >= 4'd1) assert (gold.first_cycle_r1 == gate.first_cycle_r1);
      if (age >= 4'd2) assert (gold.first_cycle_r2 == gate.first_cycle_r2);
      if (age >= 4'd3) assert (gold.first_cycle_r3 == gate.first_cycle_r3);
      if (age >= 4'd4) assert (gold.first_cycle_r4 == gate.first_cycle_r4);
      if (age >= 4'd2) assert (gold.word_r2 == gate.word_r2);
      if (age >= 4'd3) assert (gold.word_r3 == gate.word_r3);
      if (age >= 4'd4) assert (gold.word_r4 == gate.word_r4);
      if (age >= 4'd3) assert (gold.first_r3 == gate.first_r3);
      if (age >= 4'd3) assert (gold.end_close_r3 == gate.end_close_r3);
      if (age >= 4'd4) assert (gold.end_close_r4 == gate.end_close_r4);
      if (age >= 4'd3) assert (gold.run_first_r3 == gate.run_first_r3);
      if (age >= 4'd4) assert (gold.run_first_r4 == gate.run_first_r4);
      if (age >= 4'd4) assert (gold.first_threshold_r4 == gate.first_threshold_r4);
      if (age >= 4'd4) assert (gold.swap_here_r4 == gate.swap_here_r4);
      if (age >= 4'd5) assert (gold.swap_here_r5 == gate.swap_here_r5);
      if (age >= 4'd6) assert (gold.swap_here_r6 == gate.swap_here_r6);
      if (age >= 4'd4) assert (gold.close_before_r4 == gate.close_before_r4);
      if (age >= 4'd4) assert (gold.rise_before_r4 == gate.rise_before_r4);
      if (age >= 4'd4) assert (gold.carry_r4 == gate.carry_r4);
      if (age >= 4'd5) assert (gold.carry_r5 == gate.carry_r5);
      if (age >= 4'd4) assert (gold.run_before_r4 == gate.run_before_r4);
      if (age >= 4'd4) assert (gold.base_offset_r4 == gate.base_offset_r4);
      if (age >= 4'd4) assert (gold.first_rise_r4 == gate.first_rise_r4);
      if (age >= 4'd4) assert (gold.first_close_r4 == gate.first_close_r4);
      if (age >= 4'd4) assert (gold.first_lpi_r4 == gate.first_lpi_r4);
      if (age >= 4'd4) assert (gold.first_rise_quiet_r4 == gate.first_rise_quiet_r4);
      if (age >= 4'd4) assert (gold.first_r4_silent_never == gate.first_r4_silent_never);
      if (age >= 4'd4) assert (gold.first_gates_r4 == gate.first_gates_r4);
      if (age >= 4'd5) assert (gold.first_gates_r5 == gate.first_gates_r5);
      if (age >= 4'd4) assert (gold.run_to_base_r4 == gate.run_to_base_r4);
      if (age >= 4'd4) assert (gold.run_threshold_r4 == gate.run_threshold_r4);
      if (age >= 4'd4) assert (gold.old_wake_r4 == gate.old_wake_r4);
      if (age >= 4'd5) assert (gold.close_r5 == gate.close_r5);
      if (age >= 4'd5) assert (gold.rise_r5 == gate.rise_r5);
      if (age >= 4'd5) assert (gold.lpi_end_r5 == gate.lpi_end_r5);
      if (age >= 4'd5) assert (gold.length_r5 == gate.length_r5);
      if (age >= 4'd1) assert (gold.u_base_offset.high_s1 == gate.u_base_offset.high_s1);
      if (age >= 4'd1) assert (gold.u_base_offset.low_s1 == gate.u_base_offset.low_s1);
      if (age >= 4'd1) assert (gold.u_base_offset.ns_s1 == gate.u_base_offset.ns_s1);
      if (age >= 4'd2) assert (gold.u_base_offset.negative_s2 == gate.u_base_offset.negative_s2);
      if (age >= 4'd2) assert (gold.u_base_offset.large_s2 == gate.u_base_offset.large_s2);
      if (age >= 4'd2) assert (gold.u_base_offset.raw_s2 == gate.u_base_offset.raw_s2);
      if (age >= 4'd3) assert (gold.u_base_offset.difference == gate.u_base_offset.difference);
      assert (gold.u_entry_end.valid_s1 == gate.u_entry_end.valid_s1);
      if (age >= 4'd3) assert (gold.u_entry_end.sec_s1 == gate.u_entry_end.sec_s1);
      if (age >= 4'd3) assert (gold.u_entry_end.sum_s1 == gate.u_entry_end.sum_s1);
      if (age >= 4'd3) assert (gold.u_entry_end.tag_s1 == gate.u_entry_end.tag_s1);
      assert (gold.u_entry_end.valid_s2 == gate.u_entry_end.valid_s2);
      if (age >= 4'd4) assert (gold.u_entry_end.sec_s2 == gate.u_entry_end.sec_s2);
      if (age >= 4'd4) assert (gold.u_entry_end.sum_s2 == gate.u_entry_end.sum_s2);
      if (age >= 4'd4) assert (gold.u_entry_end.carry_s2 == gate.u_entry_end.carry_s2);
      if (age >= 4'd4) assert (gold.u_entry_end.tag_s2 == gate.u_entry_end.tag_s2);
      assert (gold.u_entry_end.valid_s3 == gate.u_entry_end.valid_s3);
      if (age >= 4'd5) assert (gold.u_entry_end.sec_high_s3 == gate.u_entry_end.sec_high_s3);
      if (age >= 4'd5) assert (gold.u_entry_end.sec_low_s3 == gate.u_entry_end.sec_low_s3);
      if (age >= 4'd5) assert (gold.u_entry_end.sec_carry_s3 == gate.u_entry_end.sec_carry_s3);
      if (age >= 4'd5) assert (gold.u_entry_end.ns_s3 == gate.u_entry_end.ns_s3);
      if (age >= 4'd5) assert (gold.u_entry_end.tag_s3 == gate.u_entry_end.tag_s3);
      if (age >= 4'd6) assert (gold.u_entry_end.sec_high_s4 == gate.u_entry_end.sec_high_s4);
      if (age >= 4'd6) assert (gold.u_entry_end.sec_low_s4 == gate.u_entry_end.sec_low_s4);
      if (age >= 4'd6) assert (gold.u_entry_end.ns_s4 == gate.u_entry_end.ns_s4);
      assert (gold.u_entry_end.out_valid == gate.u_entry_end.out_valid);
      if (age >= 4'd6) assert (gold.u_entry_end.out_tag == gate.u_entry_end.out_tag);
      if (age >= 4'd5) begin
        assert ((gold.word_r5 & ~WORD_FLAGS) == (gate.word_r5 & ~WORD_FLAGS));
        assert (swap_r5 || gold.word_r5 == gate.word_r5);
      end
      if (age >= 4'd6) begin
        assert ((gold.set_r6 & ~FLAGS) == (gate.set_r6 & ~FLAGS));
        assert (swap_r6 || gold.set_r6 == gate.set_r6);
      end
      if (age >= 4'd7) begin
        assert ((gold.set_q & ~FLAGS) == (gate.set_q & ~FLAGS));
        assert (swap_q || gold.set_q == gate.set_q);
      end

      // Every grant comes out as a set of its port after the latency, with its swap flag
      assert (gold.valid_r1 == granted[0] && gold.valid_r2 == granted[1]);
      assert (gold.valid_r3 == granted[2] && gold.valid_r4 == granted[3]);
      assert (gold.valid_r5 == granted[4] && gold.valid_r6 == granted[5]);
      assert (gold_set_valid == granted[6]);
      if (granted[0]) assert (gold.swap_r1 == granted_swap[0] && gold.port_r1 == granted_port[2:0]);
      if (granted[1]) assert (gold.swap_r2 == granted_swap[1] && gold.port_r2 == granted_port[5:3]);
      if (granted[2]) assert (gold.swap_r3 == granted_swap[2] && gold.port_r3 == granted_port[8:6]);
      if (granted[3]) assert (gold.swap_r4 == granted_swap[3] && gold.port_r4 == granted_port[11:9]);
      if (granted[4]) assert (swap_r5 == granted_swap[4] && gold.port_r5 == granted_port[14:12]);
      if (granted[5]) assert (swap_r6 == granted_swap[5] && gold.port_r6 == granted_port[17:15]);
      if (granted[0]) assert (gold.pseudo_r1 == granted_pseudo[0] && gold.bank_r1 == granted_bank[0]);
      if (granted[1]) assert (gold.pseudo_r2 == granted_pseudo[1] && gold.bank_r2 == granted_bank[1]);
      if (granted[2]) assert (gold.pseudo_r3 == granted_pseudo[2] && gold.bank_r3 == granted_bank[2]);
      if (granted[3]) assert (gold.pseudo_r4 == granted_pseudo[3] && gold.bank_r4 == granted_bank[3]);
      if (granted[4]) assert (gold.pseudo_r5 == granted_pseudo[4] && gold.bank_r5 == granted_bank[4]);
      if (granted[5]) begin
        assert (gold.set_r6[GSC_SET_PSEUDO] == granted_pseudo[5]);
        assert (gold.set_r6[GSC_SET_BANK] == granted_bank[5]);
      end
      if (granted[6]) assert (swap_q == granted_swap[6] && gold_set_port == answer_port);
      if (age >= 4'd4) assert (!gold.swap_here_r4 || gold.swap_r4);
      if (age >= 4'd5) assert (!gold.swap_here_r5 || swap_r5);
      if (age >= 4'd6) assert (!gold.swap_here_r6 || swap_r6);
      if (age >= 4'd7) assert (!gold.set_q[GSC_SET_SWAP] || swap_q);
    end
    assert (gold_grant == gate_grant);
    assert ((gold_grant & (gold_grant - 8'd1)) == 8'd0 && (gold_grant & ~request) == 8'd0);
    assert (gold_read_valid == gate_read_valid);
    assert (gold_read_address == gate_read_address);
    if (started && gold_set_valid) begin
      if (age >= 4'd7) assert (gold.set_port == gate.set_port);
      assert ((gold_set_data & ~FLAGS) == (gate_set_data & ~FLAGS));
      assert (answer_swap || gold_set_data == gate_set_data);
      assert (answer_swap || !gold_set_data[GSC_SET_SWAP]);
      assert (gold_set_data[GSC_SET_PSEUDO] == granted_pseudo[LATENCY-1]);
      assert (gold_set_data[GSC_SET_BANK] == granted_bank[LATENCY-1]);
    end
  end

  // Show a set of a swap request whose close flags differ
  always @* cover (started && gold_set_valid && gold_set_data != gate_set_data);

endmodule
