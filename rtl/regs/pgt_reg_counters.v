// Per-port event counters

module pgt_reg_counters (
    clk,
    rst_n,
    evt_port,
    evt_rx_length,
    read_request,
    read_port,
    read_index,
    read_value
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_PORTS*PGT_CNT_PER_PORT-1:0] evt_port;
  input wire [PGT_PORTS*PGT_LENGTH_WIDTH-1:0] evt_rx_length;
  input wire read_request;
  input wire [PGT_PORT_WIDTH-1:0] read_port;
  input wire [PGT_CNT_INDEX_WIDTH-1:0] read_index;
  output wire [PGT_CNT_WIDTH-1:0] read_value;

  localparam integer COUNTERS = PGT_PORTS * PGT_CNT_PER_PORT;
  localparam integer INDEX_WIDTH = 7;
  localparam [INDEX_WIDTH-1:0] LAST_COUNTER = COUNTERS[INDEX_WIDTH-1:0] - 1'b1;
  localparam integer COUNT_WIDTH = 32;
  localparam integer EVENT_LOW_WIDTH = 10;
  localparam integer OCTET_LOW_WIDTH = 16;
  localparam integer LOW_WIDTH = OCTET_LOW_WIDTH;
  localparam integer HIGH_WIDTH = COUNT_WIDTH - EVENT_LOW_WIDTH;
  localparam integer WORD_WIDTH = 2 * HIGH_WIDTH;
  localparam integer RAM_DEPTH = 256;
  localparam integer RAM_ADDR_WIDTH = 8;

  // Low parts, carries and written flags in flops
  wire [COUNTERS*LOW_WIDTH-1:0] low_flat;
  wire [         COUNTERS-1:0] carry;
  wire [         COUNTERS-1:0] written;
  wire [         COUNTERS-1:0] carry_clear;
  wire [         COUNTERS-1:0] carry_out;

  // Carry sweep
  reg  [      INDEX_WIDTH-1:0] sweep_index;
  wire                         sweep_read;
  reg                          sweep_valid_s1;
  reg  [      INDEX_WIDTH-1:0] sweep_index_s1;
  reg                          sweep_valid_s2;
  reg  [      INDEX_WIDTH-1:0] sweep_index_s2;
  reg  [       WORD_WIDTH-1:0] word_s2;
  wire [       HIGH_WIDTH-1:0] high_next_s2;
  wire [       WORD_WIDTH-1:0] word_next_s2;

  // Counter RAM, one word {high + 1, high} per counter
  wire                         ram_read;
  wire [   RAM_ADDR_WIDTH-1:0] ram_read_address;
  wire [       WORD_WIDTH-1:0] ram_read_data;

  // Software read
  wire [      INDEX_WIDTH-1:0] read_counter;
  wire                         read_collision;
  reg                          read_carry_q;
  reg                          read_written_q;
  reg                          read_octets_q;
  reg  [        LOW_WIDTH-1:0] read_low_q;
  reg                          read_bypass_q;
  reg  [       WORD_WIDTH-1:0] read_bypass_word_q;
  wire [       WORD_WIDTH-1:0] read_word;
  wire [       HIGH_WIDTH-1:0] read_high;

  genvar counter;

  // Count events in the low part and note each carry out of it
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_count
      localparam integer PORT = counter / PGT_CNT_PER_PORT;
      localparam integer INDEX = counter % PGT_CNT_PER_PORT;
      localparam integer WIDTH = (INDEX == PGT_CNT_RX_OCTETS) ? OCTET_LOW_WIDTH : EVENT_LOW_WIDTH;

      wire             hit;
      wire [WIDTH-1:0] step;
      wire [  WIDTH:0] sum;
      reg  [WIDTH-1:0] low_q;
      reg              carry_q;
      reg              written_q;

      if (INDEX == PGT_CNT_RX_OCTETS) begin : g_octets
        assign hit  = evt_port[PORT*PGT_CNT_PER_PORT+PGT_CNT_RX_FRAMES];
        assign step = {{(WIDTH - PGT_LENGTH_WIDTH) {1'b0}},
                       evt_rx_length[PORT*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH]};
      end else begin : g_events
        assign hit  = evt_port[counter];
        assign step = {{(WIDTH - 1) {1'b0}}, 1'b1};
      end

      assign sum = {1'b0, low_q} + {1'b0, step};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q     <= {WIDTH{1'b0}};
          carry_q   <= 1'b0;
          written_q <= 1'b0;
        end else begin
          if (hit) begin
            low_q <= sum[WIDTH-1:0];
          end
          carry_q   <= (carry_q && !carry_clear[counter]) || carry_out[counter];
          written_q <= written_q || carry_clear[counter];
        end
      end

      assign low_flat[counter*LOW_WIDTH+:LOW_WIDTH] = {{(LOW_WIDTH - WIDTH) {1'b0}}, low_q};
      assign carry_out[counter] = hit && sum[WIDTH];
      assign carry[counter] = carry_q;
      assign written[counter] = written_q;
      assign carry_clear[counter] = sweep_valid_s2 && (sweep_index_s2 == counter);
    end
  endgenerate

  // Visit one counter per free read cycle and add its carry to the high part.
  // A sweep takes at most 240 cycles, and a low part carries at most once in
  // 1,024 cycles, so a carry is never pending twice.
  assign sweep_read = !read_request && carry[sweep_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index    <= {INDEX_WIDTH{1'b0}};
      sweep_valid_s1 <= 1'b0;
      sweep_index_s1 <= {INDEX_WIDTH{1'b0}};
      sweep_valid_s2 <= 1'b0;
      sweep_index_s2 <= {INDEX_WIDTH{1'b0}};
    end else begin
      if (!read_request) begin
        sweep_index <= (sweep_index == LAST_COUNTER) ? {INDEX_WIDTH{1'b0}} : sweep_index + 1'b1;
      end
      sweep_valid_s1 <= sweep_read;
      sweep_index_s1 <= sweep_index;
      sweep_valid_s2 <= sweep_valid_s1;
      sweep_index_s2 <= sweep_index_s1;
    end
  end

  always @(posedge clk) begin
    if (sweep_valid_s1) begin
      word_s2 <= ram_read_data;
    end
  end

  // Take a never-written word as high part 0
  assign high_next_s2 = written[sweep_index_s2] ? word_s2[HIGH_WIDTH+:HIGH_WIDTH] :
      {{(HIGH_WIDTH - 1) {1'b0}}, 1'b1};
  assign word_next_s2 = {high_next_s2 + 1'b1, high_next_s2};

  // Share the read port, software first
  assign read_counter = {read_port, 4'd0} - {4'd0, read_port} + {3'd0, read_index};
  assign read_collision = sweep_valid_s2 && (sweep_index_s2 == read_counter);
  assign ram_read = (read_request && !read_collision) || sweep_read;
  assign ram_read_address = {1'b0, read_request ? read_counter : sweep_index};

  pgt_ram_1r1w #(
      .WIDTH     (WORD_WIDTH),
      .DEPTH     (RAM_DEPTH),
      .ADDR_WIDTH(RAM_ADDR_WIDTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (sweep_valid_s2),
      .write_address({1'b0, sweep_index_s2}),
      .write_data   (word_next_s2),
      .read_enable  (ram_read),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  // Sample the flop part of a read with the RAM read. A read of the word
  // being written skips the RAM and takes the word before the write, which
  // matches the carry flag sampled in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_carry_q   <= 1'b0;
      read_written_q <= 1'b0;
      read_octets_q  <= 1'b0;
      read_low_q     <= {LOW_WIDTH{1'b0}};
      read_bypass_q  <= 1'b0;
    end else if (read_request) begin
      read_carry_q   <= carry[read_counter];
      read_written_q <= written[read_counter];
      read_octets_q  <= ({28'd0, read_index} == PGT_CNT_RX_OCTETS);
      read_low_q     <= low_flat[read_counter*LOW_WIDTH+:LOW_WIDTH];
      read_bypass_q  <= read_collision;
    end
  end

  always @(posedge clk) begin
    if (read_request) begin
      read_bypass_word_q <= word_s2;
    end
  end

  // Join the high and low parts in the access phase
  assign read_word = read_bypass_q ? read_bypass_word_q : ram_read_data;
  assign read_high = !read_written_q ? {{(HIGH_WIDTH - 1) {1'b0}}, read_carry_q} :
      (read_carry_q ? read_word[HIGH_WIDTH+:HIGH_WIDTH] : read_word[0+:HIGH_WIDTH]);
  assign read_value = read_octets_q ?
      {read_high[COUNT_WIDTH-OCTET_LOW_WIDTH-1:0], read_low_q} :
      {read_high, read_low_q[EVENT_LOW_WIDTH-1:0]};

endmodule
