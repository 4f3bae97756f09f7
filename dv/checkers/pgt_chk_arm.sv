// Checker arming from reset

module pgt_chk_arm (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen
);

  bit seen = 1'b0;
  bit released = 1'b0;

  // Note reset as a level at any clock edge, so a bench that starts in reset
  // arms its checkers without a falling edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end else if (seen) begin
      released <= 1'b1;
    end
  end

  assign reset_seen = seen;

  // Fail a test whose checker never ran
  final begin
    if (!released) begin
      $display("FAIL %m: checker never armed, reset was not seen low and then released");
    end
  end

endmodule
