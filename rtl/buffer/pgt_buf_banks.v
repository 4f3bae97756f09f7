// Buffer data banks

module pgt_buf_banks (
    clk,
    rst_n,
    buf_write_valid,
    buf_write_bank,
    buf_write_address,
    buf_write_data,
    buf_read_valid,
    buf_read_bank,
    buf_read_address,
    bank_sleep,
    buf_read_data
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire buf_write_valid;
  input wire [PGT_BANK_WIDTH-1:0] buf_write_bank;
  input wire [PGT_BANK_ADDR_WIDTH-1:0] buf_write_address;
  input wire [PGT_WORD_WIDTH-1:0] buf_write_data;

  input wire buf_read_valid;
  input wire [PGT_BANK_WIDTH-1:0] buf_read_bank;
  input wire [PGT_BANK_ADDR_WIDTH-1:0] buf_read_address;

  input wire [PGT_BANKS-1:0] bank_sleep;

  output wire [PGT_WORD_WIDTH-1:0] buf_read_data;

  wire [PGT_BANKS*PGT_WORD_WIDTH-1:0] buf_bank_data;
  reg  [          PGT_BANK_WIDTH-1:0] buf_read_bank_q;
  genvar b;

  generate
    for (b = 0; b < PGT_BANKS; b = b + 1) begin : g_bank
      wire buf_bank_write;
      wire buf_bank_read;

      assign buf_bank_write = buf_write_valid && (buf_write_bank == b);
      assign buf_bank_read  = buf_read_valid && (buf_read_bank == b);

      // The read engine takes a word only in the cycle after its read, so the
      // banks keep no copy of it
      pgt_ram_sp #(
          .WIDTH     (PGT_WORD_WIDTH),
          .DEPTH     (PGT_BANK_WORDS),
          .ADDR_WIDTH(PGT_BANK_ADDR_WIDTH),
          .HOLD      (0)
      ) u_ram (
          .clk       (clk),
          .enable    (buf_bank_write | buf_bank_read),
          .write     (buf_bank_write),
          .address   (buf_bank_write ? buf_write_address : buf_read_address),
          .write_data(buf_write_data),
          .read_data (buf_bank_data[b*PGT_WORD_WIDTH+:PGT_WORD_WIDTH]),
          .sleep     (bank_sleep[b])
      );
    end
  endgenerate

  // Select the bank read last cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_read_bank_q <= {PGT_BANK_WIDTH{1'b0}};
    end else if (buf_read_valid) begin
      buf_read_bank_q <= buf_read_bank;
    end
  end

  assign buf_read_data = buf_bank_data[buf_read_bank_q*PGT_WORD_WIDTH+:PGT_WORD_WIDTH];

endmodule
