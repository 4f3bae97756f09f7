// Buffer write arbiter

module pgt_buf_write_arb (
    clk,
    rst_n,
    bwr_valid,
    bwr_ready,
    bwr_addr,
    bwr_data,
    buf_hdr_valid,
    buf_hdr_addr,
    buf_hdr_data,
    buf_hdr_done,
    buf_pick_valid,
    buf_pick_bank,
    buf_pick_wins,
    buf_read_denied,
    buf_write_valid,
    buf_write_bank,
    buf_write_address,
    buf_write_data,
    buf_hold_full,
    buf_hold_taken
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [PGT_PORTS-1:0] bwr_valid;
  output wire [PGT_PORTS-1:0] bwr_ready;
  input wire [PGT_PORTS*PGT_WORD_ADDR_WIDTH-1:0] bwr_addr;
  input wire [PGT_PORTS*PGT_WORD_WIDTH-1:0] bwr_data;

  input wire buf_hdr_valid;
  input wire [PGT_WORD_ADDR_WIDTH-1:0] buf_hdr_addr;
  input wire [PGT_WORD_WIDTH-1:0] buf_hdr_data;
  output wire buf_hdr_done;

  output wire buf_pick_valid;
  output wire [PGT_BANK_WIDTH-1:0] buf_pick_bank;
  output wire buf_pick_wins;
  input wire buf_read_denied;

  output reg buf_write_valid;
  output reg [PGT_BANK_WIDTH-1:0] buf_write_bank;
  output reg [PGT_BANK_ADDR_WIDTH-1:0] buf_write_address;
  output reg [PGT_WORD_WIDTH-1:0] buf_write_data;

  output wire [PGT_PORTS-1:0] buf_hold_full;
  output wire [PGT_PORTS-1:0] buf_hold_taken;

  reg  [                    PGT_PORTS-1:0] buf_hold_valid;
  reg  [PGT_PORTS*PGT_WORD_ADDR_WIDTH-1:0] buf_hold_addr;
  reg  [     PGT_PORTS*PGT_WORD_WIDTH-1:0] buf_hold_data;
  reg  [               PGT_PORT_WIDTH-1:0] buf_rr_next;
  reg  [                    PGT_BANKS-1:0] buf_write_turn;
  reg                                      buf_write_header;

  wire [                    PGT_PORTS-1:0] buf_rr_offer;
  wire [                    PGT_PORTS-1:0] buf_rr_upper;
  wire [                    PGT_PORTS-1:0] buf_rr_request;
  reg  [               PGT_PORT_WIDTH-1:0] buf_next_index;
  wire                                     buf_next_pick;
  reg                                      buf_data_pick;
  reg  [               PGT_PORT_WIDTH-1:0] buf_data_index;
  reg  [          PGT_WORD_ADDR_WIDTH-1:0] buf_data_addr;
  wire [               PGT_BANK_WIDTH-1:0] buf_data_bank;
  wire                                     buf_data_turn;
  wire                                     buf_data_take;
  wire                                     buf_header_take;

  genvar p;

  // Hold one word per bridge
  assign bwr_ready     = ~buf_hold_valid;
  assign buf_hold_full = buf_hold_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_hold_valid <= {PGT_PORTS{1'b0}};
    end else begin
      buf_hold_valid <= (buf_hold_valid & ~buf_hold_taken) | (bwr_valid & bwr_ready);
    end
  end

  generate
    for (p = 0; p < PGT_PORTS; p = p + 1) begin : g_hold
      always @(posedge clk) begin
        if (bwr_valid[p] && bwr_ready[p]) begin
          buf_hold_addr[p*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH] <=
              bwr_addr[p*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH];
          buf_hold_data[p*PGT_WORD_WIDTH+:PGT_WORD_WIDTH] <=
              bwr_data[p*PGT_WORD_WIDTH+:PGT_WORD_WIDTH];
        end
      end
    end
  endgenerate

  // Pick the next bridge round robin, one cycle ahead of its offer. The
  // bridge on offer now is left out, because it either goes now or stays on
  // offer, so the read side sees a bank from flops.
  assign buf_rr_offer   = buf_hold_valid &
      ~({{(PGT_PORTS - 1) {1'b0}}, buf_data_pick} << buf_data_index);
  assign buf_rr_upper   = buf_rr_offer & ({PGT_PORTS{1'b1}} << buf_rr_next);
  assign buf_rr_request = (|buf_rr_upper) ? buf_rr_upper : buf_rr_offer;
  assign buf_next_pick  = |buf_rr_offer;

  function automatic [PGT_PORT_WIDTH-1:0] lowest_port;
    input [PGT_PORTS-1:0] value;
    integer k;
    begin
      lowest_port = {PGT_PORT_WIDTH{1'b0}};
      for (k = PGT_PORTS - 1; k >= 0; k = k - 1) begin
        if (value[k]) begin
          lowest_port = k[PGT_PORT_WIDTH-1:0];
        end
      end
    end
  endfunction

  always @(*) begin
    buf_next_index = lowest_port(buf_rr_request);
  end

  // Keep the offer until it is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_data_pick  <= 1'b0;
      buf_data_index <= {PGT_PORT_WIDTH{1'b0}};
      buf_data_addr  <= {PGT_WORD_ADDR_WIDTH{1'b0}};
    end else if (!buf_data_pick || buf_data_take) begin
      buf_data_pick  <= buf_next_pick;
      buf_data_index <= buf_next_index;
      buf_data_addr  <= buf_hold_addr[buf_next_index*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH];
    end
  end

  assign buf_data_bank = buf_data_addr[PGT_WORD_ADDR_WIDTH-1-:PGT_BANK_WIDTH];
  assign buf_data_turn = buf_write_turn[buf_data_bank];

  // Offer the bank to the read side
  assign buf_pick_valid = buf_hdr_valid | buf_data_pick;
  assign buf_pick_bank = buf_hdr_valid ? buf_hdr_addr[PGT_WORD_ADDR_WIDTH-1-:PGT_BANK_WIDTH] :
      buf_data_bank;
  assign buf_pick_wins = buf_hdr_valid | buf_data_turn;

  // Write a data word only in its bank's turn. Without the turn the word
  // yields one cycle, whether or not a read takes the bank, and takes the
  // turn. This keeps the read grant out of the take, which would otherwise
  // close the longest path in the core.
  assign buf_header_take = buf_hdr_valid;
  assign buf_data_take = !buf_hdr_valid && buf_data_pick && buf_data_turn;
  assign buf_hold_taken = {{(PGT_PORTS - 1) {1'b0}}, buf_data_take} << buf_data_index;

  // Hand the next contest in a bank to the side that lost this one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rr_next    <= {PGT_PORT_WIDTH{1'b0}};
      buf_write_turn <= {PGT_BANKS{1'b0}};
    end else begin
      if ((!buf_data_pick || buf_data_take) && buf_next_pick) begin
        buf_rr_next <= buf_next_index + 1'b1;
      end
      if (!buf_hdr_valid && buf_data_pick) begin
        if (buf_data_turn && buf_read_denied) begin
          buf_write_turn[buf_data_bank] <= 1'b0;
        end else if (!buf_data_turn) begin
          buf_write_turn[buf_data_bank] <= 1'b1;
        end
      end
    end
  end

  // Register the bank write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_write_valid  <= 1'b0;
      buf_write_header <= 1'b0;
    end else begin
      buf_write_valid  <= buf_header_take | buf_data_take;
      buf_write_header <= buf_header_take;
    end
  end

  always @(posedge clk) begin
    if (buf_header_take) begin
      buf_write_bank    <= buf_hdr_addr[PGT_WORD_ADDR_WIDTH-1-:PGT_BANK_WIDTH];
      buf_write_address <= buf_hdr_addr[PGT_BANK_ADDR_WIDTH-1:0];
      buf_write_data    <= buf_hdr_data;
    end else if (buf_data_take) begin
      buf_write_bank    <= buf_data_bank;
      buf_write_address <= buf_data_addr[PGT_BANK_ADDR_WIDTH-1:0];
      buf_write_data    <= buf_hold_data[buf_data_index*PGT_WORD_WIDTH+:PGT_WORD_WIDTH];
    end
  end

  assign buf_hdr_done = buf_write_valid & buf_write_header;

endmodule
