// ASAP7 fakeregfile_32x46 model

module fakeregfile_32x46 (
    output reg [45:0] rdata_out,
    input             rclk,
    input             wclk,
    input             wen_in,
    input             ren_in,
    input      [ 4:0] raddr_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in
);

  reg [45:0] memory[0:31];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one cycle late. The two clocks are unrelated, so a read of the row
  // whose write is presented at the read edge returns X.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && (waddr_in == raddr_in)) ? 46'bx : memory[raddr_in];
    end
  end

endmodule
