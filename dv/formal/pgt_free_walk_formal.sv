// Free walker ownership harness

module pgt_free_walk_formal #(
    parameter integer USED_WIDTH = 4
) (
    input wire                  add_offer,
    input wire [USED_WIDTH-1:0] add_cell,
    input wire                  push_offer,
    input wire                  link_offer,
    input wire [USED_WIDTH-1:0] link_offer_address,
    input wire [USED_WIDTH-1:0] link_offer_data,
    input wire [           9:0] idle_data,
    input wire                  clk
);

  `include "pgt_defs.vh"

  // Build chains from the lowest cells of the buffer, each at most as long
  // as a frame or the cells in use
  localparam integer USED = 1 << USED_WIDTH;
  localparam integer LONGEST = (USED < PGT_FRAME_CELLS_MAX) ? USED : PGT_FRAME_CELLS_MAX;

  reg                           rst_n = 1'b0;
  reg     [USED*USED_WIDTH-1:0] links;
  reg     [           USED-1:0] released = {USED{1'b0}};
  reg     [ PGT_CELL_WIDTH-1:0] link_read_data;
  reg     [                1:0] waiting = 2'd0;
  reg     [           USED-1:0] building = {USED{1'b0}};
  reg     [     USED_WIDTH-1:0] build_head;
  reg     [     USED_WIDTH-1:0] build_tail;
  reg     [                3:0] build_length = 4'd0;
  reg     [         USED*4-1:0] position;
  wire                          push_valid;
  wire                          room;
  wire                          link_read_enable;
  wire    [ PGT_CELL_WIDTH-1:0] link_read_address;
  wire                          free_valid;
  wire    [ PGT_CELL_WIDTH-1:0] free_cell;
  integer                       index;
  integer                       cell_index;
  integer                       slot_index;
  integer                       other_index;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  pgt_buf_free u_free (
      .clk                  (clk),
      .rst_n                (rst_n),
      .buf_push_valid       (push_valid),
      .buf_push_first       ({{(10 - USED_WIDTH) {1'b0}}, build_head}),
      .buf_push_cells       (build_length),
      .buf_room             (room),
      .buf_link_read_enable (link_read_enable),
      .buf_link_read_address(link_read_address),
      .buf_link_read_data   (link_read_data),
      .buf_free_valid       (free_valid),
      .buf_free_cell        (free_cell)
  );

  // Build a frame a cell at a time from free cells, as the receive path
  // does, linking each new cell behind the last
  wire cell_free = !released[add_cell] && !building[add_cell];
  wire add_valid = rst_n && add_offer && !push_offer && cell_free && (build_length < LONGEST);

  // Release the frame to the walker once it holds a cell, while the walker
  // has room
  assign push_valid = rst_n && push_offer && room && (build_length != 4'd0);

  always @(posedge clk) begin
    if (push_valid) begin
      build_length <= 4'd0;
    end else if (add_valid) begin
      if (build_length == 4'd0) build_head <= add_cell;
      build_tail <= add_cell;
      build_length <= build_length + 4'd1;
      position[add_cell*4+:4] <= build_length;
    end
  end

  // Write the links of free cells freely, and link each new cell behind the last
  wire link_write = link_offer && !released[link_offer_address] && !building[link_offer_address];

  always @(posedge clk) begin
    if (add_valid && (build_length != 4'd0)) links[build_tail*USED_WIDTH+:USED_WIDTH] <= add_cell;
    else if (link_write) links[link_offer_address*USED_WIDTH+:USED_WIDTH] <= link_offer_data;
  end

  // Read the links a cycle late, and return free data without a read
  always @(posedge clk) begin
    if (link_read_enable && (link_read_address < USED))
      link_read_data <= {
        {(PGT_CELL_WIDTH - USED_WIDTH) {1'b0}},
        links[link_read_address[USED_WIDTH-1:0]*USED_WIDTH+:USED_WIDTH]
      };
    else link_read_data <= idle_data;
  end

  // Track released cells until the walker frees them
  wire freed_released = (free_cell < USED) && released[free_cell[USED_WIDTH-1:0]];

  always @(posedge clk) begin
    for (index = 0; index < USED; index = index + 1) begin
      if (push_valid && building[index]) released[index] <= 1'b1;
      else if (free_valid && (free_cell == index)) released[index] <= 1'b0;
      if (push_valid) building[index] <= 1'b0;
      else if (add_valid && (add_cell == index)) building[index] <= 1'b1;
    end
  end

  // Count cycles with a released cell and no free
  always @(posedge clk) begin
    if (!rst_n || free_valid || (released == {USED{1'b0}})) waiting <= 2'd0;
    else if (waiting != 2'd3) waiting <= waiting + 2'd1;
  end

  wire walker_idle = (u_free.buf_count == 5'd0) && !u_free.buf_walk_valid && !free_valid;

  // Free only released cells, keep freeing while any is released, and leave
  // none released once the walker is idle
  wire owned_free = !free_valid || freed_released;
  wire progress = (waiting < 2'd2) || free_valid || (released == {USED{1'b0}});
  wire all_freed = !walker_idle || (released == {USED{1'b0}});

  // Give every released cell the queue slot of its frame and its rank, and
  // move a frame's cells to the walk when the walker takes it. These tie the
  // released cells to the walker for the induction, and are proved with the
  // properties above.
  localparam integer ENTRY_WIDTH = PGT_CELL_WIDTH + PGT_CELL_COUNT_WIDTH;
  localparam [4:0] WALK = 5'd16;

  reg [USED*5-1:0] owner;
  reg [USED*4-1:0] rank;

  always @(posedge clk) begin
    for (index = 0; index < USED; index = index + 1) begin
      if (push_valid && building[index]) begin
        owner[index*5+:5] <= {1'b0, u_free.buf_write_index};
        rank[index*4+:4]  <= build_length - position[index*4+:4];
      end else if (u_free.buf_pop && (owner[index*5+:5] == {1'b0, u_free.buf_read_index})) begin
        owner[index*5+:5] <= WALK;
      end
    end
  end

  // Check each cell that is released and not being freed: its frame is in
  // the queue or being walked, its rank lies within the frame, and the next
  // cell of the chain belongs to the same frame one rank lower
  reg [USED-1:0] kept;
  reg [USED-1:0] cell_sane;
  reg [USED_WIDTH-1:0] next;
  reg [4:0] cell_owner;
  reg [3:0] cell_offset;
  reg [3:0] slot_offset;
  reg [3:0] owner_length;
  reg [3:0] cell_rank;

  always @(*) begin
    for (cell_index = 0; cell_index < USED; cell_index = cell_index + 1) begin
      kept[cell_index] = released[cell_index] && !(free_valid && (free_cell == cell_index));
    end
    for (cell_index = 0; cell_index < USED; cell_index = cell_index + 1) begin
      cell_owner = owner[cell_index*5+:5];
      cell_rank = rank[cell_index*4+:4];
      cell_offset = cell_owner[3:0] - u_free.buf_read_index;
      owner_length = (cell_owner == WALK) ? u_free.buf_walk_left :
          u_free.buf_entries[cell_owner[3:0]*ENTRY_WIDTH+PGT_CELL_WIDTH+:PGT_CELL_COUNT_WIDTH];
      next = links[cell_index*USED_WIDTH+:USED_WIDTH];
      cell_sane[cell_index] = !kept[cell_index] ||
          (((cell_owner == WALK) ? u_free.buf_walk_valid :
            (!cell_owner[4] && ({1'b0, cell_offset} < u_free.buf_count))) &&
           (cell_rank != 4'd0) && (cell_rank <= owner_length) &&
           ((cell_rank == 4'd1) ||
            (kept[next] && (owner[next*5+:5] == cell_owner) &&
             (rank[next*4+:4] == cell_rank - 4'd1))));
    end
  end

  // Give no two cells of one frame the same rank, so a frame holds no cell
  // off its chain
  reg ranks_distinct;

  always @(*) begin
    ranks_distinct = 1'b1;
    for (cell_index = 0; cell_index < USED; cell_index = cell_index + 1) begin
      for (other_index = cell_index + 1; other_index < USED; other_index = other_index + 1) begin
        if (kept[cell_index] && kept[other_index] &&
            (owner[cell_index*5+:5] == owner[other_index*5+:5]) &&
            (rank[cell_index*4+:4] == rank[other_index*4+:4]))
          ranks_distinct = 1'b0;
      end
    end
  end

  // Check each frame in the queue and the one being walked
  reg [15:0] slot_sane;
  reg [ENTRY_WIDTH-1:0] entry;
  reg [PGT_CELL_WIDTH-1:0] head;
  reg [3:0] length;

  always @(*) begin
    for (slot_index = 0; slot_index < 16; slot_index = slot_index + 1) begin
      slot_offset = slot_index[3:0] - u_free.buf_read_index;
      entry = u_free.buf_entries[slot_index*ENTRY_WIDTH+:ENTRY_WIDTH];
      head = entry[PGT_CELL_WIDTH-1:0];
      length = entry[ENTRY_WIDTH-1-:PGT_CELL_COUNT_WIDTH];
      slot_sane[slot_index] = ({1'b0, slot_offset} >= u_free.buf_count) ||
          ((head < USED) && kept[head[USED_WIDTH-1:0]] &&
           (owner[head[USED_WIDTH-1:0]*5+:5] == {1'b0, slot_index[3:0]}) &&
           (rank[head[USED_WIDTH-1:0]*4+:4] == length));
    end
  end

  wire [PGT_CELL_WIDTH-1:0] current = u_free.buf_current;
  wire walk_sane = !u_free.buf_walk_valid ||
      ((current < USED) && kept[current[USED_WIDTH-1:0]] &&
       (owner[current[USED_WIDTH-1:0]*5+:5] == WALK) &&
       (rank[current[USED_WIDTH-1:0]*4+:4] == u_free.buf_walk_left));

  // Check the frame being built: its cells sit at positions 0 to its
  // length less one, each linked to the next, from its head to its tail
  reg [USED-1:0] build_sane;
  reg [3:0] build_position;
  reg [USED_WIDTH-1:0] build_next;

  always @(*) begin
    for (cell_index = 0; cell_index < USED; cell_index = cell_index + 1) begin
      build_position = position[cell_index*4+:4];
      build_next = links[cell_index*USED_WIDTH+:USED_WIDTH];
      build_sane[cell_index] = !building[cell_index] ||
          (!released[cell_index] && (build_position < build_length) &&
           ((build_position + 4'd1 == build_length) ?
                (build_tail == cell_index) :
                (building[build_next] && (position[build_next*4+:4] == build_position + 4'd1))) &&
           ((build_position != 4'd0) || (build_head == cell_index)));
    end
  end

  reg positions_distinct;

  always @(*) begin
    positions_distinct = 1'b1;
    for (cell_index = 0; cell_index < USED; cell_index = cell_index + 1) begin
      for (other_index = cell_index + 1; other_index < USED; other_index = other_index + 1) begin
        if (building[cell_index] && building[other_index] &&
            (position[cell_index*4+:4] == position[other_index*4+:4]))
          positions_distinct = 1'b0;
      end
    end
  end

  wire frame_built = (&build_sane) && positions_distinct && (build_length <= LONGEST) &&
      ((build_length == 4'd0) ? (building == {USED{1'b0}}) :
                                (building[build_head] && (position[build_head*4+:4] == 4'd0)));

  wire [3:0] queue_span = u_free.buf_write_index - u_free.buf_read_index;
  wire queue_matches = (&cell_sane) && ranks_distinct && (&slot_sane) && walk_sane && frame_built &&
      (u_free.buf_count <= 5'd16) && (queue_span == u_free.buf_count[3:0]);
  wire link_matches = !(u_free.buf_walk_valid && u_free.buf_walk_linked) ||
      ((u_free.buf_walk_cell < USED) &&
       (link_read_data == {{(PGT_CELL_WIDTH - USED_WIDTH) {1'b0}},
                           links[u_free.buf_walk_cell[USED_WIDTH-1:0]*USED_WIDTH+:USED_WIDTH]}));
  wire waiting_bound = u_free.buf_walk_valid || free_valid || (waiting == 2'd0);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (owned_free);
      assert (progress);
      assert (all_freed);
    end
    assert (queue_matches);
    assert (link_matches);
    assert (waiting_bound);
  end

  always @(posedge clk) begin
    cover (rst_n && free_valid && u_free.buf_walk_linked && (u_free.buf_count != 5'd0));
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) owned_free);
  assert property (@(posedge clk) disable iff (!rst_n) progress);
  assert property (@(posedge clk) disable iff (!rst_n) all_freed);
  assert property (@(posedge clk) disable iff (!rst_n) queue_matches);
  assert property (@(posedge clk) disable iff (!rst_n) link_matches);
  assert property (@(posedge clk) disable iff (!rst_n) waiting_bound);
`endif

endmodule
