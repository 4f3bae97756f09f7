// Reference count pipeline ownership harness

module pgt_refcount_formal (
    input wire       clk,
    input wire       read_offer,
    input wire [3:0] read_first,
    input wire       commit_offer,
    input wire       commit_set,
    input wire [3:0] commit_first,
    input wire [2:0] commit_offer_count,
    input wire       abort_offer,
    input wire [3:0] abort_first,
    input wire       flush_offer,
    input wire [3:0] flush_first,
    input wire       room
);

  reg        rst_n = 1'b0;
  reg  [3:0] watched;
  reg  [3:0] model_count;
  reg        free_due_s1;
  reg        free_due_s2;
  wire       read_valid;
  wire       commit_valid;
  wire       abort_valid;
  wire       flush_valid;
  wire [2:0] commit_count;
  wire       commit_ready;
  wire       abort_ready;
  wire       flush_ready;
  wire       release_valid;
  wire [5:0] release_queue;
  wire [3:0] release_cells;
  wire       free_valid;
  wire [9:0] free_first;
  wire [3:0] free_cells;

  pgt_buf_refcount u_refcount (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .buf_read_release_valid (read_valid),
      .buf_read_release_queue (6'd0),
      .buf_read_release_first ({6'd0, read_first}),
      .buf_read_release_cells (4'd1),
      .buf_commit_op_valid    (commit_valid),
      .buf_commit_op_ready    (commit_ready),
      .buf_commit_op_set      (commit_set),
      .buf_commit_op_first    ({6'd0, commit_first}),
      .buf_commit_op_cells    (4'd1),
      .buf_commit_op_count    (commit_count),
      .buf_abort_release_valid(abort_valid),
      .buf_abort_release_ready(abort_ready),
      .buf_abort_release_queue(6'd0),
      .buf_abort_release_first({6'd0, abort_first}),
      .buf_abort_release_cells(4'd1),
      .buf_flush_release_valid(flush_valid),
      .buf_flush_release_ready(flush_ready),
      .buf_flush_release_queue(6'd0),
      .buf_flush_release_first({6'd0, flush_first}),
      .buf_flush_release_cells(4'd1),
      .buf_room               (room),
      .buf_release_valid      (release_valid),
      .buf_release_queue      (release_queue),
      .buf_release_cells      (release_cells),
      .buf_free_push_valid    (free_valid),
      .buf_free_push_first    (free_first),
      .buf_free_push_cells    (free_cells)
  );

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Watch one arbitrary frame: its start value is free and it never changes
  always @(posedge clk) begin
    watched <= watched;
  end

  // Set the watched frame only while free, and decrement it only while live
  wire watched_live = model_count != 4'd0;

  assign commit_count = commit_offer_count | {2'd0, commit_offer_count == 3'd0};
  assign commit_valid = rst_n && commit_offer && !((commit_first == watched) && watched_live);
  assign read_valid = rst_n && read_offer && ((read_first != watched) || watched_live);
  assign abort_valid = rst_n && abort_offer && ((abort_first != watched) || watched_live);
  assign flush_valid = rst_n && flush_offer && ((flush_first != watched) || watched_live);

  wire watched_set = commit_valid && commit_ready && commit_set && (commit_first == watched);
  wire watched_free = commit_valid && commit_ready && !commit_set && (commit_first == watched);
  wire watched_decrement = (read_valid && (read_first == watched)) ||
      (abort_valid && abort_ready && (abort_first == watched)) ||
      (flush_valid && flush_ready && (flush_first == watched));

  // Count the watched frame's live references
  always @(posedge clk) begin
    if (!rst_n) begin
      model_count <= 4'd0;
      free_due_s1 <= 1'b0;
      free_due_s2 <= 1'b0;
    end else begin
      if (watched_set) model_count <= {1'b0, commit_count};
      else if (watched_decrement) model_count <= model_count - 1'b1;
      free_due_s1 <= watched_free || (watched_decrement && (model_count == 4'd1));
      free_due_s2 <= free_due_s1;
    end
  end

  // The frame goes to the free walker exactly when its last reference ends
  wire freed_on_time = (free_valid && (free_first == {6'd0, watched})) == free_due_s2;

`ifdef FORMAL
  always @(*) begin
    if (rst_n) assert (freed_on_time);
  end

  always @(posedge clk) begin
    cover (free_due_s2 && (model_count == 4'd0) && $past(watched_decrement, 2));
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) freed_on_time);
`endif

endmodule
