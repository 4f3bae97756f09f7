// Buffer free walker

module pgt_buf_free (
    clk,
    rst_n,
    buf_push_valid,
    buf_push_first,
    buf_push_cells,
    buf_room,
    buf_link_read_enable,
    buf_link_read_address,
    buf_link_read_data,
    buf_free_valid,
    buf_free_cell
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire buf_push_valid;
  input wire [PGT_CELL_WIDTH-1:0] buf_push_first;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_push_cells;
  output wire buf_room;

  output wire buf_link_read_enable;
  output wire [PGT_CELL_WIDTH-1:0] buf_link_read_address;
  input wire [PGT_CELL_WIDTH-1:0] buf_link_read_data;

  output reg buf_free_valid;
  output reg [PGT_CELL_WIDTH-1:0] buf_free_cell;

  localparam integer DEPTH = 16;
  localparam integer INDEX_WIDTH = 4;
  localparam integer ENTRY_WIDTH = PGT_CELL_WIDTH + PGT_CELL_COUNT_WIDTH;

  // Leave space for one push from every stage that may still be on its way
  localparam integer ROOM_LIMIT = DEPTH - 6;

  reg  [   DEPTH*ENTRY_WIDTH-1:0] buf_entries;
  reg  [         INDEX_WIDTH-1:0] buf_write_index;
  reg  [         INDEX_WIDTH-1:0] buf_read_index;
  reg  [           INDEX_WIDTH:0] buf_count;
  reg                             buf_walk_valid;
  reg                             buf_walk_linked;
  reg  [      PGT_CELL_WIDTH-1:0] buf_walk_cell;
  reg  [PGT_CELL_COUNT_WIDTH-1:0] buf_walk_left;

  wire [         ENTRY_WIDTH-1:0] buf_head;
  wire [      PGT_CELL_WIDTH-1:0] buf_current;
  wire                            buf_walk_more;
  wire                            buf_pop;

  // Queue frames to free
  assign buf_head = buf_entries[buf_read_index*ENTRY_WIDTH+:ENTRY_WIDTH];
  assign buf_room = (buf_count <= ROOM_LIMIT[INDEX_WIDTH:0]);
  assign buf_pop = (buf_count != {(INDEX_WIDTH + 1) {1'b0}}) && (!buf_walk_valid || !buf_walk_more);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_write_index <= {INDEX_WIDTH{1'b0}};
      buf_read_index  <= {INDEX_WIDTH{1'b0}};
      buf_count       <= {(INDEX_WIDTH + 1) {1'b0}};
    end else begin
      if (buf_push_valid) begin
        buf_write_index <= buf_write_index + 1'b1;
      end
      if (buf_pop) begin
        buf_read_index <= buf_read_index + 1'b1;
      end
      buf_count <= buf_count + {{INDEX_WIDTH{1'b0}}, buf_push_valid} -
          {{INDEX_WIDTH{1'b0}}, buf_pop};
    end
  end

  always @(posedge clk) begin
    if (buf_push_valid) begin
      buf_entries[buf_write_index*ENTRY_WIDTH+:ENTRY_WIDTH] <= {buf_push_cells, buf_push_first};
    end
  end

  // Follow the chain one cell per cycle
  assign buf_current           = buf_walk_linked ? buf_link_read_data : buf_walk_cell;
  assign buf_walk_more         = (buf_walk_left != {{(PGT_CELL_COUNT_WIDTH - 1) {1'b0}}, 1'b1});
  assign buf_link_read_enable  = buf_walk_valid && buf_walk_more;
  assign buf_link_read_address = buf_current;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_walk_valid  <= 1'b0;
      buf_walk_linked <= 1'b0;
      buf_walk_cell   <= {PGT_CELL_WIDTH{1'b0}};
      buf_walk_left   <= {PGT_CELL_COUNT_WIDTH{1'b0}};
    end else if (buf_walk_valid && buf_walk_more) begin
      buf_walk_linked <= 1'b1;
      buf_walk_cell   <= buf_current;
      buf_walk_left   <= buf_walk_left - 1'b1;
    end else begin
      buf_walk_valid  <= buf_pop;
      buf_walk_linked <= 1'b0;
      buf_walk_cell   <= buf_head[PGT_CELL_WIDTH-1:0];
      buf_walk_left   <= buf_head[ENTRY_WIDTH-1-:PGT_CELL_COUNT_WIDTH];
    end
  end

  // Return each cell to its bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_free_valid <= 1'b0;
      buf_free_cell  <= {PGT_CELL_WIDTH{1'b0}};
    end else begin
      buf_free_valid <= buf_walk_valid;
      buf_free_cell  <= buf_current;
    end
  end

endmodule
