// Buffer descriptor pool

module pgt_buf_desc_pool (
    clk,
    rst_n,
    buf_slot_valid,
    buf_slot,
    buf_take,
    buf_give_valid,
    buf_give_slot
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  output wire buf_slot_valid;
  output wire [PGT_DESC_WIDTH-1:0] buf_slot;
  input wire buf_take;

  input wire buf_give_valid;
  input wire [PGT_DESC_WIDTH-1:0] buf_give_slot;

  reg  [  PGT_DESC_WIDTH:0] buf_fresh;
  reg  [PGT_DESC_WIDTH-1:0] buf_write_pointer;
  reg  [PGT_DESC_WIDTH-1:0] buf_read_pointer;
  reg  [  PGT_DESC_WIDTH:0] buf_stored;
  reg                       buf_pending;
  reg                       buf_spare_valid;
  reg  [PGT_DESC_WIDTH-1:0] buf_spare;
  wire [PGT_DESC_WIDTH-1:0] buf_returned;
  wire                      buf_fresh_left;
  wire                      buf_spare_next;
  wire                      buf_use_fresh;
  wire                      buf_fetch;

  // Offer a returned slot as it arrives, else the spare
  assign buf_slot_valid = buf_pending || buf_spare_valid;
  assign buf_slot = buf_pending ? buf_returned : buf_spare;

  // Refill the spare from the never used slots, then from the returned ones
  assign buf_fresh_left = !buf_fresh[PGT_DESC_WIDTH];
  assign buf_spare_next = buf_pending ? !buf_take : (buf_spare_valid && !buf_take);
  assign buf_use_fresh  = !buf_spare_next && (buf_stored == {(PGT_DESC_WIDTH + 1) {1'b0}}) &&
      buf_fresh_left;
  assign buf_fetch = !buf_spare_next && (buf_stored != {(PGT_DESC_WIDTH + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_fresh         <= {(PGT_DESC_WIDTH + 1) {1'b0}};
      buf_write_pointer <= {PGT_DESC_WIDTH{1'b0}};
      buf_read_pointer  <= {PGT_DESC_WIDTH{1'b0}};
      buf_stored        <= {(PGT_DESC_WIDTH + 1) {1'b0}};
      buf_pending       <= 1'b0;
      buf_spare_valid   <= 1'b0;
      buf_spare         <= {PGT_DESC_WIDTH{1'b0}};
    end else begin
      buf_pending <= buf_fetch;
      if (buf_give_valid) begin
        buf_write_pointer <= buf_write_pointer + 1'b1;
      end
      if (buf_fetch) begin
        buf_read_pointer <= buf_read_pointer + 1'b1;
      end
      buf_stored <= buf_stored + {{PGT_DESC_WIDTH{1'b0}}, buf_give_valid} -
          {{PGT_DESC_WIDTH{1'b0}}, buf_fetch};
      if (buf_use_fresh) begin
        buf_fresh       <= buf_fresh + 1'b1;
        buf_spare_valid <= 1'b1;
        buf_spare       <= buf_fresh[PGT_DESC_WIDTH-1:0];
      end else if (buf_pending) begin
        buf_spare_valid <= !buf_take;
        buf_spare       <= buf_returned;
      end else begin
        buf_spare_valid <= buf_spare_valid && !buf_take;
      end
    end
  end

  // Keep the returned slots in a ring
  pgt_ram_1r1w #(
      .WIDTH     (PGT_DESC_WIDTH),
      .DEPTH     (PGT_DESCRIPTORS),
      .ADDR_WIDTH(PGT_DESC_WIDTH)
  ) u_ring (
      .clk          (clk),
      .write_enable (buf_give_valid),
      .write_address(buf_write_pointer),
      .write_data   (buf_give_slot),
      .read_enable  (buf_fetch),
      .read_address (buf_read_pointer),
      .read_data    (buf_returned)
  );

endmodule
