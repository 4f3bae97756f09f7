// Clock gate ordering test

module pgt_clock_gate_tb;

  localparam string NAME = "pgt_clock_gate_tb";
  localparam real HALF_PERIOD = 0.8335;
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic enable_d;
  logic enable_q;
  logic test_enable;
  wire gated_clk;

  logic [15:0] free_count;
  logic [15:0] gated_sample;
  logic [15:0] gated_count;
  logic [15:0] free_sample;
  logic [15:0] gated_sample_expected;
  int gated_edges;
  int checks;
  int errors;

  always begin
    clk = 1'b0;
    #(HALF_PERIOD);
    clk = 1'b1;
    #(HALF_PERIOD);
  end

  pgt_clock_gate dut (
      .clk        (clk),
      .enable     (enable_q),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  // Drive the enable from a flop on the free clock, as the power control does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_q <= 1'b1;
    else enable_q <= enable_d;
  end

  // Count on each clock and sample the other side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count  <= '0;
      free_sample <= '0;
    end else begin
      free_count  <= free_count + 1'b1;
      free_sample <= gated_count;
    end
  end

  always_ff @(posedge gated_clk or negedge rst_n) begin
    if (!rst_n) begin
      gated_sample <= '0;
      gated_count  <= '0;
    end else begin
      gated_sample <= free_count;
      gated_count  <= gated_count + 1'b1;
    end
  end

  // A gated flop must see the free count from before the shared edge, and
  // the free flop the gated count from before it
  bit armed;
  always @(posedge clk) begin
    bit open;
    bit check;
    open = enable_q || test_enable;
    check = armed;
    armed = rst_n;
    #(HALF_PERIOD / 2);
    if (check) begin
      if (open) begin
        gated_edges++;
        if (gated_sample != free_count - 16'd1) begin
          errors++;
          if (errors < 10) begin
            $display("[%0t] error: gated flop sampled %0d, free count before the edge was %0d",
                     $realtime, gated_sample, free_count - 16'd1);
          end
        end
      end
      if (free_sample != gated_count - (open ? 16'd1 : 16'd0)) begin
        errors++;
        if (errors < 10) begin
          $display("[%0t] error: free flop sampled %0d, gated count before the edge was %0d",
                   $realtime, free_sample, gated_count - (open ? 16'd1 : 16'd0));
        end
      end
      checks++;
    end
  end

  // Count the gated edges against the enable held over each cycle
  bit enable_seen;
  int expected_edges;
  int counted_edges;
  always @(posedge clk) begin
    if (rst_n && enable_seen) expected_edges++;
    enable_seen <= enable_q || test_enable;
  end
  always @(posedge gated_clk) if (rst_n) counted_edges++;

  initial begin
    errors = 0;
    checks = 0;
    gated_edges = 0;
    expected_edges = 0;
    counted_edges = 0;
    void'($urandom(7));
    rst_n = 1'b0;
    enable_d = 1'b1;
    test_enable = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("%s: toggling the enable for %0d cycles", NAME, CYCLES);
    for (int n = 0; n < CYCLES; n++) begin
      @(posedge clk);
      enable_d <= ($urandom_range(0, 2) != 0);
      if (n == CYCLES / 2) begin
        $display("%s: %0d cycles done, %0d gated edges, test_enable now high", NAME, n,
                 gated_edges);
        test_enable <= 1'b1;
      end
      if (n == 3 * CYCLES / 4) test_enable <= 1'b0;
    end
    @(posedge clk);
    $display("%s: %0d checks, %0d gated edges, %0d errors", NAME, checks, gated_edges, errors);
    if (counted_edges != expected_edges) begin
      $display("%s: error: %0d gated edges for %0d cycles with the gate open", NAME, counted_edges,
               expected_edges);
      errors++;
    end
    if (gated_edges == 0 || gated_edges == checks) begin
      $display("%s: error: the gate never %s", NAME, gated_edges == 0 ? "opened" : "closed");
      errors++;
    end
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
