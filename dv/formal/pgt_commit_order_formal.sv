// Commit arbiter order harness

module pgt_commit_order_formal (
    input wire       clk,
    input wire [7:0] offer_valid,
    input wire       out_ready
);

  localparam integer PORTS = 8;
  localparam integer RECORD_WIDTH = 114;
  localparam integer SEQ_WIDTH = 4;

  reg                           rst_n = 1'b0;
  reg  [             PORTS-1:0] pending = {PORTS{1'b0}};
  wire [             PORTS-1:0] in_valid;
  wire [             PORTS-1:0] in_ready;
  wire                          out_valid;
  wire [      RECORD_WIDTH-1:0] out_data;
  reg  [PORTS*RECORD_WIDTH-1:0] in_data;
  reg  [         SEQ_WIDTH-1:0] sent_seq    [0:PORTS-1];
  reg  [         SEQ_WIDTH-1:0] taken_seq   [0:PORTS-1];
  reg  [         SEQ_WIDTH-1:0] waiting;
  reg                           none_lost;
  integer                       port;

  pgt_commit_arb u_commit_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Keep an offer up until it is taken
  assign in_valid = rst_n ? (offer_valid | pending) : {PORTS{1'b0}};

  always @(posedge clk) begin
    pending <= in_valid & ~in_ready;
  end

  // Offer each port its own numbered records
  always @(*) begin
    in_data = {PORTS * RECORD_WIDTH{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      in_data[port*RECORD_WIDTH+:3] = port[2:0];
      in_data[port*RECORD_WIDTH+3+:SEQ_WIDTH] = sent_seq[port];
    end
  end

  // Count records offered and taken per port
  wire [2:0] out_port = out_data[2:0];
  wire [SEQ_WIDTH-1:0] out_seq = out_data[3+:SEQ_WIDTH];

  always @(posedge clk) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      if (!rst_n) sent_seq[port] <= {SEQ_WIDTH{1'b0}};
      else if (in_valid[port] && in_ready[port]) sent_seq[port] <= sent_seq[port] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (port = 0; port < PORTS; port = port + 1) taken_seq[port] <= {SEQ_WIDTH{1'b0}};
    end else if (out_valid && out_ready) begin
      taken_seq[out_port] <= taken_seq[out_port] + 1'b1;
    end
  end

  // Records leave once each, in order per port
  wire in_order = !(out_valid && out_ready) || (out_seq == taken_seq[out_port]);

  // Nothing waits inside except the output register
  always @(*) begin
    none_lost = 1'b1;
    for (port = 0; port < PORTS; port = port + 1) begin
      waiting = sent_seq[port] - taken_seq[port];
      if (waiting > {{(SEQ_WIDTH - 1) {1'b0}}, out_valid && (out_port == port[2:0])}) begin
        none_lost = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (in_order);
      assert (none_lost);
    end
  end

  always @(posedge clk) begin
    cover (taken_seq[3] == 4'd3 && taken_seq[5] == 4'd2);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) in_order);
  assert property (@(posedge clk) disable iff (!rst_n) none_lost);
`endif

endmodule
