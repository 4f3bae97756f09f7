// FRER word RAM with forwarding

module pgt_frer_forward_ram (
    clk,
    rst_n,
    read_kind,
    read_handle,
    middle_handle,
    last_handle,
    write_kind,
    write_handle,
    write_word,
    last_word
);

  parameter integer WIDTH = 32;

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_FRER_KIND_WIDTH-1:0] read_kind;
  input wire [PGT_STREAM_WIDTH-1:0] read_handle;
  input wire [PGT_STREAM_WIDTH-1:0] middle_handle;
  input wire [PGT_STREAM_WIDTH-1:0] last_handle;
  input wire [PGT_FRER_KIND_WIDTH-1:0] write_kind;
  input wire [PGT_STREAM_WIDTH-1:0] write_handle;
  input wire [WIDTH-1:0] write_word;
  output wire [WIDTH-1:0] last_word;

  wire                        read_request;
  wire                        read_enable;
  wire                        write_enable;
  wire [           WIDTH-1:0] ram_word;
  wire                        middle_newer;
  wire                        middle_older;
  wire [           WIDTH-1:0] middle_word;
  reg  [           WIDTH-1:0] last_operand;
  reg                         kept_valid;
  reg  [PGT_STREAM_WIDTH-1:0] kept_handle;
  reg  [           WIDTH-1:0] kept_word;

  // Operations that carry a word
  function automatic uses_word;
    input [PGT_FRER_KIND_WIDTH-1:0] kind;
    begin
      uses_word = (kind != PGT_FRER_KIND_IDLE) && (kind != PGT_FRER_KIND_BYPASS);
    end
  endfunction

  assign read_request = uses_word(read_kind) && (read_kind != PGT_FRER_KIND_CLEAR);
  assign write_enable = uses_word(write_kind);

  // Skip a read of the word written in the same cycle
  //
  // The RAM returns no defined data for it, so the word is taken from the
  // written copy one cycle later instead.
  assign read_enable = read_request && !(write_enable && (write_handle == read_handle));

  // The word is taken only in the cycle after its read, or replaced by a
  // forwarded one, so the RAM keeps no copy of it
  pgt_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (PGT_STREAMS),
      .ADDR_WIDTH(PGT_STREAM_WIDTH),
      .HOLD      (0)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_handle),
      .write_data   (write_word),
      .read_enable  (read_enable),
      .read_address (read_handle),
      .read_data    (ram_word)
  );

  // Take the newest word, two or three operations ahead
  assign middle_newer = write_enable && (write_handle == middle_handle);
  assign middle_older = kept_valid && (kept_handle == middle_handle);
  assign middle_word = middle_newer ? write_word : middle_older ? kept_word : ram_word;

  always @(posedge clk) begin
    last_operand <= middle_word;
  end

  // Take the word of the operation one ahead
  assign last_word = (write_enable && (write_handle == last_handle)) ? write_word : last_operand;

  // Keep the written word for one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid <= 1'b0;
    end else begin
      kept_valid <= write_enable;
    end
  end

  always @(posedge clk) begin
    kept_handle <= write_handle;
    kept_word   <= write_word;
  end

endmodule
