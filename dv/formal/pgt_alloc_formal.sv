// Buffer cell ownership harness

module pgt_alloc_formal (
    input wire [ 7:0] request,
    input wire [ 7:0] first,
    input wire        free_offer,
    input wire [ 5:0] free_offer_cell,
    input wire [10:0] bank_low,
    input wire [10:0] bank_high,
    input wire [ 7:0] bank_wake_lead,
    input wire [ 7:0] bank_holdoff,
    input wire        clk
);

  `include "pgt_defs.vh"

  reg                          rst_n = 1'b0;
  reg     [PGT_CELL_WIDTH-1:0] watched;
  reg                          watched_owned = 1'b0;
  wire    [               7:0] ack;
  wire    [               7:0] ok;
  wire    [              79:0] answer_cell;
  wire                         link_valid;
  wire    [               9:0] link_address;
  wire    [               9:0] link_data;
  wire    [               7:0] bank_sleep;
  wire    [               7:0] bank_usable;
  wire                         bank_busy;
  wire    [              10:0] free_cells;
  wire                         free_valid;
  wire    [               9:0] free_cell;
  integer                      port;

  pgt_buf_alloc u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alc_req               (request),
      .alc_first             (first),
      .alc_prev              (80'd0),
      .alc_ack               (ack),
      .alc_ok                (ok),
      .alc_cell              (answer_cell),
      .buf_free_valid        (free_valid),
      .buf_free_cell         (free_cell),
      .buf_link_write_valid  (link_valid),
      .buf_link_write_address(link_address),
      .buf_link_write_data   (link_data),
      .cfg_bank_low          (bank_low),
      .cfg_bank_high         (bank_high),
      .cfg_bank_wake_lead    (bank_wake_lead),
      .cfg_bank_holdoff      (bank_holdoff),
      .bank_sleep            (bank_sleep),
      .bank_usable           (bank_usable),
      .bank_busy             (bank_busy),
      .free_cells            (free_cells)
  );

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Watch one arbitrary cell: its start value is free and it never changes
  always @(posedge clk) begin
    watched <= watched;
  end

  // Find a grant of the watched cell in the answers
  reg watched_granted;
  reg granted_twice;

  always @(*) begin
    watched_granted = 1'b0;
    granted_twice   = 1'b0;
    for (port = 0; port < PGT_PORTS; port = port + 1) begin
      if (ack[port] && ok[port] &&
          (answer_cell[port*PGT_CELL_WIDTH+:PGT_CELL_WIDTH] == watched)) begin
        granted_twice   = watched_granted;
        watched_granted = 1'b1;
      end
    end
  end

  // Return only cells that are owned, the watched one while it is
  assign free_valid = rst_n && free_offer &&
      ((free_offer_cell != watched) || (watched_owned && !watched_granted));
  assign free_cell = {4'd0, free_offer_cell};

  reg watched_returned = 1'b0;

  always @(posedge clk) begin
    if (free_valid && (free_offer_cell == watched)) watched_returned <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      watched_owned <= 1'b0;
    end else if (watched_granted) begin
      watched_owned <= 1'b1;
    end else if (free_valid && (free_offer_cell == watched)) begin
      watched_owned <= 1'b0;
    end
  end

  // Never hand out the watched cell while it is owned, nor to two ports
  wire exclusive = !(watched_granted && (watched_owned || granted_twice));

  // Find the watched cell in its bank's free map and found register
  wire [PGT_BANKS-1:0] bank_free_bit;
  wire [PGT_BANKS-1:0] bank_found;
  wire [PGT_BANK_WIDTH-1:0] watched_bank = watched[PGT_CELL_WIDTH-1-:PGT_BANK_WIDTH];
  wire [PGT_BANK_CELL_WIDTH-1:0] watched_index = watched[PGT_BANK_CELL_WIDTH-1:0];
  genvar bank;

  for (bank = 0; bank < PGT_BANKS; bank = bank + 1) begin : g_watch
    assign bank_free_bit[bank] = u_alloc.g_bank[bank].buf_free_map[watched_index];
    assign bank_found[bank] = u_alloc.g_bank[bank].buf_ready &&
        (u_alloc.g_bank[bank].buf_ready_index == watched_index);
  end

  wire watched_free = bank_free_bit[watched_bank];
  wire watched_found = bank_found[watched_bank];

  // Keep a found, answered or owned cell out of the free map
  wire found_taken = !watched_found || !watched_free;
  wire held_taken = !(watched_owned || watched_granted) || (!watched_free && !watched_found);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (exclusive);
      assert (found_taken);
      assert (held_taken);
    end
  end

  always @(posedge clk) begin
    cover (watched_granted && watched_returned);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) exclusive);
  assert property (@(posedge clk) disable iff (!rst_n) found_taken);
  assert property (@(posedge clk) disable iff (!rst_n) held_taken);
`endif

endmodule
