// Table set hash

module pgt_lookup_hash (
    key,
    set
);

  `include "pgt_defs.vh"

  parameter [31:0] POLYNOMIAL = 32'h04C11DB7;
  parameter integer SET_WIDTH = PGT_ATBL_SET_WIDTH;

  localparam integer KEY_WIDTH = PGT_VID_WIDTH + PGT_MAC_WIDTH;
  localparam [31:0] CRC_SEED = 32'hFFFFFFFF;

  input wire [KEY_WIDTH-1:0] key;
  output wire [SET_WIDTH-1:0] set;

  // Shift a key through the CRC register, most significant bit first
  function automatic [31:0] key_crc;
    input [KEY_WIDTH-1:0] value;
    input [31:0] start;
    integer i;
    reg [31:0] crc;
    begin
      crc = start;
      for (i = KEY_WIDTH - 1; i >= 0; i = i - 1) begin
        crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ value[i]) ? POLYNOMIAL : 32'd0);
      end
      key_crc = crc;
    end
  endfunction

  // Collect the key bits that feed one CRC bit
  function automatic [KEY_WIDTH-1:0] crc_taps;
    input [4:0] crc_bit;
    integer i;
    reg [31:0] column;
    begin
      crc_taps = {KEY_WIDTH{1'b0}};
      for (i = 0; i < KEY_WIDTH; i = i + 1) begin
        column = key_crc({{(KEY_WIDTH - 1) {1'b0}}, 1'b1} << i, 32'd0);
        crc_taps[i] = column[crc_bit];
      end
    end
  endfunction

  localparam [31:0] ZERO_KEY_CRC = key_crc({KEY_WIDTH{1'b0}}, CRC_SEED);

  // Reduce each set bit as one XOR tree, because the CRC is linear in the key
  genvar set_bit;
  generate
    for (set_bit = 0; set_bit < SET_WIDTH; set_bit = set_bit + 1) begin : g_set_bit
      localparam [KEY_WIDTH-1:0] TAPS = crc_taps(set_bit);
      assign set[set_bit] = ZERO_KEY_CRC[set_bit] ^ (^(key & TAPS));
    end
  endgenerate

endmodule
