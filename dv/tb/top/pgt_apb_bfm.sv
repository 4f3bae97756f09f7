// APB4 master

`timescale 1ns / 1fs

module pgt_apb_bfm (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int errors = 0;
  int timeout = 2000;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  class pgt_apb_request;
    bit write;
    logic [15:0] address;
    logic [31:0] value;
    logic [3:0] strobe;
    logic [31:0] result;
    bit slave_error;
    bit done;
    bit chained;
  endclass

  pgt_apb_request requests[$];

  // Queue one transfer for the bus process and wait for it
  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] value,
                          input logic [3:0] strobe, output logic [31:0] result,
                          output bit slave_error);
    pgt_apb_request request = new;
    request.write = write;
    request.address = address;
    request.value = value;
    request.strobe = strobe;
    request.done = 0;
    requests.push_back(request);
    while (!request.done) @(posedge clk);
    result = request.result;
    slave_error = request.slave_error;
  endtask

  // Bus process, setup then access phase. A chained request takes the cycle after the access
  // phase before it as its setup phase, with no idle cycle between.
  initial begin
    pgt_apb_request request = null;
    forever begin
      int waited;
      if (request == null) begin
        @(posedge clk);
        if (requests.size() == 0) continue;
        request = requests.pop_front();
      end
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= request.write;
      paddr <= request.address;
      pwdata <= request.write ? request.value : 32'($urandom);
      pstrb <= request.write ? request.strobe : 4'h0;
      pprot <= 3'b000;
      @(posedge clk);
      penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (pready !== 1'b1 && waited < timeout);
      if (pready !== 1'b1) begin
        $display("ERROR apb: no pready within %0d cycles at 0x%04x", timeout, request.address);
        errors++;
      end
      request.result = prdata;
      request.slave_error = pslverr;
      if (!request.write && ^prdata === 1'bx) begin
        $display("ERROR apb: read of 0x%04x returned unknown bits %h", request.address, prdata);
        errors++;
      end
      request.done = 1;
      if (requests.size() != 0 && requests[0].chained) begin
        request = requests.pop_front();
        continue;
      end
      psel <= 1'b0;
      penable <= 1'b0;
      pwdata <= 32'($urandom);
      request = null;
    end
  end

  // A write and a read of another or the same address, the read's setup phase in the first
  // cycle after the write's access phase
  task automatic write_then_read(input logic [15:0] write_address, input logic [31:0] value,
                                 input logic [15:0] read_address, output logic [31:0] result);
    pgt_apb_request first = new;
    pgt_apb_request second = new;
    first.write = 1;
    first.address = write_address;
    first.value = value;
    first.strobe = 4'hF;
    second.write = 0;
    second.address = read_address;
    second.value = 32'd0;
    second.strobe = 4'h0;
    second.chained = 1;
    requests.push_back(first);
    requests.push_back(second);
    while (!second.done) @(posedge clk);
    result = second.result;
    if (first.slave_error !== 1'b0 || second.slave_error !== 1'b0) begin
      $display("ERROR apb: write 0x%04x then read 0x%04x, pslverr %b and %b", write_address,
               read_address, first.slave_error, second.slave_error);
      errors++;
    end
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] value,
                       input bit expect_error = 0, input logic [3:0] strobe = 4'hF);

    logic [31:0] unused;
    bit slave_error;
    transfer(1, address, value, strobe, unused, slave_error);
    if (slave_error !== expect_error) begin
      $display("ERROR apb: write 0x%04x pslverr %b, expected %b", address, slave_error,
               expect_error);
      errors++;
    end
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] value,
                      input bit expect_error = 0);

    bit slave_error;
    transfer(0, address, 32'd0, 4'h0, value, slave_error);
    if (slave_error !== expect_error) begin
      $display("ERROR apb: read 0x%04x pslverr %b, expected %b", address, slave_error,
               expect_error);
      errors++;
    end
  endtask

  // Read and compare under a mask
  task automatic check(input logic [15:0] address, input logic [31:0] expected,
                       input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] value;
    read(address, value);
    if ((value & mask) !== (expected & mask)) begin
      $display("ERROR apb: %s at 0x%04x read 0x%08x, expected 0x%08x (mask 0x%08x)", what,
               address, value, expected, mask);
      errors++;
    end
  endtask

endmodule
