// ASAP7 fakeram7_256x256 model

module fakeram7_256x256 (
    output reg [255:0] rd_out,
    input      [  7:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] memory[0:255];

  // Write the whole word
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Read one cycle late. The output goes to X after a write or an idle cycle,
  // because the macro leaves it undefined then and the wrapper must not use it.
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
