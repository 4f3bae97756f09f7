// Buffer cell allocator

module pgt_buf_alloc (
    clk,
    rst_n,
    alc_req,
    alc_first,
    alc_prev,
    alc_ack,
    alc_ok,
    alc_cell,
    buf_free_valid,
    buf_free_cell,
    buf_link_write_valid,
    buf_link_write_address,
    buf_link_write_data,
    cfg_bank_low,
    cfg_bank_high,
    cfg_bank_wake_lead,
    cfg_bank_holdoff,
    bank_sleep,
    bank_usable,
    bank_busy,
    free_cells
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [PGT_PORTS-1:0] alc_req;
  input wire [PGT_PORTS-1:0] alc_first;
  input wire [PGT_PORTS*PGT_CELL_WIDTH-1:0] alc_prev;
  output reg [PGT_PORTS-1:0] alc_ack;
  output reg [PGT_PORTS-1:0] alc_ok;
  output reg [PGT_PORTS*PGT_CELL_WIDTH-1:0] alc_cell;

  input wire buf_free_valid;
  input wire [PGT_CELL_WIDTH-1:0] buf_free_cell;

  output reg buf_link_write_valid;
  output reg [PGT_CELL_WIDTH-1:0] buf_link_write_address;
  output reg [PGT_CELL_WIDTH-1:0] buf_link_write_data;

  input wire [PGT_FREE_CELLS_WIDTH-1:0] cfg_bank_low;
  input wire [PGT_FREE_CELLS_WIDTH-1:0] cfg_bank_high;
  input wire [PGT_BANK_TIMER_WIDTH-1:0] cfg_bank_wake_lead;
  input wire [PGT_BANK_TIMER_WIDTH-1:0] cfg_bank_holdoff;

  output reg [PGT_BANKS-1:0] bank_sleep;
  output reg [PGT_BANKS-1:0] bank_usable;
  output wire bank_busy;
  output reg [PGT_FREE_CELLS_WIDTH-1:0] free_cells;

  localparam integer GROUP_BITS = 8;
  localparam integer GROUPS = PGT_CELLS_PER_BANK / GROUP_BITS;
  localparam integer GROUP_WIDTH = 4;
  localparam integer LOW_WIDTH = 3;
  localparam integer COUNT_WIDTH = PGT_BANK_CELL_WIDTH + 1;
  localparam integer TIMER_WIDTH = 8;
  localparam [COUNT_WIDTH-1:0] BANK_FULL = PGT_CELLS_PER_BANK[COUNT_WIDTH-1:0];
  localparam [PGT_CELL_WIDTH:0] BANK_CELLS = PGT_CELLS_PER_BANK[PGT_CELL_WIDTH:0];
  localparam [PGT_CELL_WIDTH+1:0] BANK_CELLS_WIDE = PGT_CELLS_PER_BANK[PGT_CELL_WIDTH+1:0];

  wire [                    PGT_BANKS-1:0] buf_found_valid;
  wire [PGT_BANKS*PGT_BANK_CELL_WIDTH-1:0] buf_found_index;
  wire [                    PGT_PORTS-1:0] buf_eligible;
  wire [                    PGT_PORTS-1:0] buf_rr_upper;
  wire [                    PGT_PORTS-1:0] buf_rr_request;
  reg  [               PGT_PORT_WIDTH-1:0] buf_rr_next;
  reg  [               PGT_PORT_WIDTH-1:0] buf_grant_port;
  reg  [               PGT_BANK_WIDTH-1:0] buf_grant_bank;
  wire                                     buf_any_found;
  wire                                     buf_grant_valid;
  wire                                     buf_grant_ok;
  wire [               PGT_CELL_WIDTH-1:0] buf_grant_cell;
  wire [                    PGT_BANKS-1:0] buf_bank_has_cell;
  wire [                    PGT_BANKS-1:0] buf_sleep_ready;
  wire [                    PGT_BANKS-1:0] buf_bank_timing;
  wire [                    PGT_BANKS-1:0] buf_wake_bit;
  wire [                    PGT_BANKS-1:0] buf_sleep_bit;
  reg  [               PGT_BANK_WIDTH-1:0] buf_wake_bank;
  reg  [               PGT_BANK_WIDTH-1:0] buf_sleep_bank;
  reg  [                 PGT_CELL_WIDTH:0] buf_awake_cells;
  reg  [               PGT_CELL_WIDTH+1:0] buf_awake_high;
  wire                                     buf_wake_go;
  wire                                     buf_sleep_go;
  wire                                     buf_cell_coming;
  genvar b;

  function automatic [GROUP_WIDTH-1:0] lowest_group;
    input [GROUPS-1:0] value;
    integer k;
    begin
      lowest_group = {GROUP_WIDTH{1'b0}};
      for (k = GROUPS - 1; k >= 0; k = k - 1) begin
        if (value[k]) begin
          lowest_group = k[GROUP_WIDTH-1:0];
        end
      end
    end
  endfunction

  function automatic [LOW_WIDTH-1:0] lowest_bit;
    input [GROUP_BITS-1:0] value;
    integer k;
    begin
      lowest_bit = {LOW_WIDTH{1'b0}};
      for (k = GROUP_BITS - 1; k >= 0; k = k - 1) begin
        if (value[k]) begin
          lowest_bit = k[LOW_WIDTH-1:0];
        end
      end
    end
  endfunction

  function automatic [LOW_WIDTH-1:0] highest_bit;
    input [GROUP_BITS-1:0] value;
    integer k;
    begin
      highest_bit = {LOW_WIDTH{1'b0}};
      for (k = 0; k < GROUP_BITS; k = k + 1) begin
        if (value[k]) begin
          highest_bit = k[LOW_WIDTH-1:0];
        end
      end
    end
  endfunction

  // Keep one free cell found per bank
  generate
    for (b = 0; b < PGT_BANKS; b = b + 1) begin : g_bank
      reg  [ PGT_CELLS_PER_BANK-1:0] buf_free_map;
      reg                            buf_ready;
      reg  [PGT_BANK_CELL_WIDTH-1:0] buf_ready_index;
      wire [             GROUPS-1:0] buf_group_any;
      wire [        GROUP_WIDTH-1:0] buf_group;
      wire [         GROUP_BITS-1:0] buf_group_bits;
      wire [PGT_BANK_CELL_WIDTH-1:0] buf_next_index;
      wire                           buf_pop;
      wire                           buf_load;
      wire                           buf_returned;
      wire [ PGT_CELLS_PER_BANK-1:0] buf_claim_bit;
      wire [ PGT_CELLS_PER_BANK-1:0] buf_return_bit;
      reg  [        COUNT_WIDTH-1:0] buf_bank_free;
      reg  [        TIMER_WIDTH-1:0] buf_idle_count;
      reg  [        TIMER_WIDTH-1:0] buf_wake_count;
      wire                           buf_idle_now;
      genvar g;

      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        assign buf_group_any[g] = |buf_free_map[g*GROUP_BITS+:GROUP_BITS];
      end

      // Find the lowest free cell in two levels
      assign buf_group = lowest_group(buf_group_any);
      assign buf_group_bits = buf_free_map[buf_group*GROUP_BITS+:GROUP_BITS];
      assign buf_next_index = {buf_group, lowest_bit(buf_group_bits)};

      // Claim the found cell and take back a freed one
      assign buf_pop = buf_grant_ok && (buf_grant_bank == b);
      assign buf_load = (!buf_ready || buf_pop) && (|buf_group_any);
      assign buf_returned = buf_free_valid &&
          (buf_free_cell[PGT_CELL_WIDTH-1-:PGT_BANK_WIDTH] == b);
      assign buf_claim_bit = {{(PGT_CELLS_PER_BANK - 1) {1'b0}}, buf_load} << buf_next_index;
      assign buf_return_bit = {{(PGT_CELLS_PER_BANK - 1) {1'b0}}, buf_returned} <<
          buf_free_cell[PGT_BANK_CELL_WIDTH-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_free_map    <= {PGT_CELLS_PER_BANK{1'b1}};
          buf_ready       <= 1'b0;
          buf_ready_index <= {PGT_BANK_CELL_WIDTH{1'b0}};
        end else begin
          buf_free_map <= (buf_free_map & ~buf_claim_bit) | buf_return_bit;
          if (buf_load) begin
            buf_ready       <= 1'b1;
            buf_ready_index <= buf_next_index;
          end else if (buf_pop) begin
            buf_ready <= 1'b0;
          end
        end
      end

      assign buf_found_valid[b] = buf_ready;

      // Count the free cells of the bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_bank_free <= BANK_FULL;
        end else if (buf_pop != buf_returned) begin
          buf_bank_free <= buf_pop ? buf_bank_free - 1'b1 : buf_bank_free + 1'b1;
        end
      end

      assign buf_bank_has_cell[b] = (buf_bank_free != {COUNT_WIDTH{1'b0}});

      // Time the sleep hold-off, restarted by any allocation from the bank
      assign buf_idle_now = !bank_sleep[b] && bank_usable[b] && (buf_bank_free == BANK_FULL) &&
          !buf_pop && ({1'b0, buf_awake_cells} >= buf_awake_high);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_idle_count <= {TIMER_WIDTH{1'b0}};
        end else if (!buf_idle_now) begin
          buf_idle_count <= {TIMER_WIDTH{1'b0}};
        end else if (buf_idle_count != {TIMER_WIDTH{1'b1}}) begin
          buf_idle_count <= buf_idle_count + 1'b1;
        end
      end

      assign buf_sleep_ready[b] = buf_idle_now && (buf_idle_count >= cfg_bank_holdoff);
      assign buf_bank_timing[b] = buf_idle_now || (!bank_sleep[b] && !bank_usable[b]);

      // Sleep, wake, and count the wake lead down to usable
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_sleep[b]  <= 1'b0;
          bank_usable[b] <= 1'b1;
          buf_wake_count <= {TIMER_WIDTH{1'b0}};
        end else if (buf_wake_bit[b]) begin
          bank_sleep[b]  <= 1'b0;
          bank_usable[b] <= (cfg_bank_wake_lead == {TIMER_WIDTH{1'b0}});
          buf_wake_count <= cfg_bank_wake_lead;
        end else if (buf_sleep_bit[b]) begin
          bank_sleep[b]  <= 1'b1;
          bank_usable[b] <= 1'b0;
        end else if (!bank_sleep[b] && !bank_usable[b]) begin
          bank_usable[b] <= (buf_wake_count <= {{(TIMER_WIDTH - 1) {1'b0}}, 1'b1});
          buf_wake_count <= buf_wake_count - 1'b1;
        end
      end

      assign buf_found_index[b*PGT_BANK_CELL_WIDTH+:PGT_BANK_CELL_WIDTH] = buf_ready_index;
    end
  endgenerate

  // Wake the lowest sleeping bank below the low mark
  always @(*) begin
    buf_wake_bank = lowest_bit(bank_sleep);
  end

  assign buf_wake_go = (|bank_sleep) && (buf_awake_cells < cfg_bank_low);
  assign buf_wake_bit = {{(PGT_BANKS - 1) {1'b0}}, buf_wake_go} << buf_wake_bank;

  // Put the highest ready bank to sleep, never in a cycle that wakes one
  always @(*) begin
    buf_sleep_bank = highest_bit(buf_sleep_ready);
  end

  assign buf_sleep_go = (|buf_sleep_ready) && !buf_wake_go;
  assign buf_sleep_bit = {{(PGT_BANKS - 1) {1'b0}}, buf_sleep_go} << buf_sleep_bank;

  // Keep the clock while a hold-off or a wake lead is counted
  assign bank_busy = |buf_bank_timing;

  // Serve the lowest usable bank with a cell
  always @(*) begin
    buf_grant_bank = lowest_bit(buf_found_valid & bank_usable);
  end

  assign buf_any_found = |(buf_found_valid & bank_usable);
  assign buf_cell_coming = (|(buf_bank_has_cell & ~bank_sleep)) || buf_wake_go;
  assign buf_grant_cell = {
    buf_grant_bank, buf_found_index[buf_grant_bank*PGT_BANK_CELL_WIDTH+:PGT_BANK_CELL_WIDTH]
  };

  // Pick a request round robin
  assign buf_eligible = alc_req & ~alc_ack;
  assign buf_rr_upper = buf_eligible & ({PGT_PORTS{1'b1}} << buf_rr_next);
  assign buf_rr_request = (|buf_rr_upper) ? buf_rr_upper : buf_eligible;

  always @(*) begin
    buf_grant_port = lowest_bit(buf_rr_request);
  end

  // Refuse a request only when no usable or waking bank has a free cell and
  // none is being woken. A request also waits while a bank finds its next
  // cell, for a cycle after reset or after it gave up its found cell.
  assign buf_grant_valid = (|buf_eligible) && (buf_any_found || !buf_cell_coming);
  assign buf_grant_ok    = buf_grant_valid && buf_any_found;

  // Answer and link the new cell
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rr_next          <= {PGT_PORT_WIDTH{1'b0}};
      alc_ack              <= {PGT_PORTS{1'b0}};
      alc_ok               <= {PGT_PORTS{1'b0}};
      alc_cell             <= {PGT_PORTS * PGT_CELL_WIDTH{1'b0}};
      buf_link_write_valid <= 1'b0;
      free_cells           <= PGT_CELLS[PGT_CELL_WIDTH:0];
      buf_awake_cells      <= PGT_CELLS[PGT_CELL_WIDTH:0];
      buf_awake_high       <= BANK_CELLS_WIDE;
    end else begin
      alc_ack              <= {{(PGT_PORTS - 1) {1'b0}}, buf_grant_valid} << buf_grant_port;
      buf_link_write_valid <= buf_grant_ok && !alc_first[buf_grant_port];
      if (buf_grant_valid) begin
        buf_rr_next <= buf_grant_port + 1'b1;
        alc_ok[buf_grant_port] <= buf_grant_ok;
        alc_cell[buf_grant_port*PGT_CELL_WIDTH+:PGT_CELL_WIDTH] <= buf_grant_cell;
      end
      free_cells <= free_cells - {{PGT_CELL_WIDTH{1'b0}}, buf_grant_ok} +
          {{PGT_CELL_WIDTH{1'b0}}, buf_free_valid};

      // Count a woken bank in full at once. Freed cells always return to an
      // awake bank.
      buf_awake_high <= {1'b0, cfg_bank_high} + BANK_CELLS_WIDE;
      if (buf_wake_go) begin
        buf_awake_cells <= buf_awake_cells + BANK_CELLS - {{PGT_CELL_WIDTH{1'b0}}, buf_grant_ok} +
            {{PGT_CELL_WIDTH{1'b0}}, buf_free_valid};
      end else if (buf_sleep_go) begin
        buf_awake_cells <= buf_awake_cells - BANK_CELLS - {{PGT_CELL_WIDTH{1'b0}}, buf_grant_ok} +
            {{PGT_CELL_WIDTH{1'b0}}, buf_free_valid};
      end else begin
        buf_awake_cells <= buf_awake_cells - {{PGT_CELL_WIDTH{1'b0}}, buf_grant_ok} +
            {{PGT_CELL_WIDTH{1'b0}}, buf_free_valid};
      end
    end
  end

  always @(posedge clk) begin
    if (buf_grant_ok) begin
      buf_link_write_address <= alc_prev[buf_grant_port*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
      buf_link_write_data    <= buf_grant_cell;
    end
  end

endmodule
