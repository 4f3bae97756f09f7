// Gate scheduler registers of one port

module pgt_reg_gate (
    clk,
    rst_n,
    write,
    offset,
    write_data,
    read_data,
    gate_enable,
    gate_base,
    gate_cycle,
    gate_length,
    gate_hold_advance,
    gate_wake_lead,
    gcl_write,
    gcl_index,
    gcl_entry,
    gcl_commit,
    commit_pending,
    swap_armed,
    realigning,
    status
);

  `include "pgt_defs.vh"
  `include "pgt_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire write;
  input wire [PGT_REG_GATE_OFFSET_WIDTH-1:0] offset;
  input wire [PGT_APB_DATA_WIDTH-1:0] write_data;
  output reg [PGT_APB_DATA_WIDTH-1:0] read_data;
  output reg gate_enable;
  output wire [PGT_TIME_WIDTH-1:0] gate_base;
  output reg [PGT_GATE_NS_WIDTH-1:0] gate_cycle;
  output reg [PGT_GATE_LENGTH_WIDTH-1:0] gate_length;
  output reg [PGT_GATE_NS_WIDTH-1:0] gate_hold_advance;
  output reg [PGT_GATE_NS_WIDTH-1:0] gate_wake_lead;
  output reg gcl_write;
  output reg [PGT_GCL_INDEX_WIDTH-1:0] gcl_index;
  output wire [PGT_GCL_WIDTH-1:0] gcl_entry;
  output reg gcl_commit;
  input wire commit_pending;
  input wire swap_armed;
  input wire realigning;
  input wire [PGT_GATE_STATUS_WIDTH-1:0] status;

  reg [31:0] base_ns_q;
  reg [31:0] base_sec_lo_q;
  reg [15:0] base_sec_hi_q;
  reg [ 9:0] entry_q;
  reg [31:0] interval_q;

  wire [15:0] address = {10'd0, offset};

  assign gate_base = {base_sec_hi_q, base_sec_lo_q, base_ns_q};
  assign gcl_entry = {interval_q, entry_q};

  // Write registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_enable <= 1'b0;
      base_ns_q <= 32'd0;
      base_sec_lo_q <= 32'd0;
      base_sec_hi_q <= 16'd0;
      gate_cycle <= 32'd0;
      gate_length <= 7'd0;
      gate_hold_advance <= 32'd0;
      gate_wake_lead <= 32'd0;
      gcl_index <= 6'd0;
      entry_q <= 10'd0;
      interval_q <= 32'd0;
      gcl_write <= 1'b0;
      gcl_commit <= 1'b0;
    end else begin
      gcl_commit <= write && (address == PGT_REG_GATE_CTRL) && write_data[1];

      // Advance the index after each stored entry
      if (gcl_write) begin
        gcl_index <= gcl_index + 6'd1;
      end
      gcl_write <= write && (address == PGT_REG_GATE_INTERVAL);

      if (write) begin
        case (address)
          PGT_REG_GATE_CTRL: gate_enable <= write_data[0];
          PGT_REG_GATE_BASE_NS: base_ns_q <= write_data;
          PGT_REG_GATE_BASE_SEC_LO: base_sec_lo_q <= write_data;
          PGT_REG_GATE_BASE_SEC_HI: base_sec_hi_q <= write_data[15:0];
          PGT_REG_GATE_CYCLE: gate_cycle <= write_data;
          PGT_REG_GATE_LENGTH: gate_length <= write_data[6:0];
          PGT_REG_GATE_HOLD_ADVANCE: gate_hold_advance <= write_data;
          PGT_REG_GATE_WAKE_LEAD: gate_wake_lead <= write_data;
          PGT_REG_GATE_INDEX: gcl_index <= write_data[5:0];
          PGT_REG_GATE_ENTRY: entry_q <= write_data[9:0];
          PGT_REG_GATE_INTERVAL: interval_q <= write_data;
          default: ;
        endcase
      end
    end
  end

  // Read registers
  always @(*) begin
    case (address)
      PGT_REG_GATE_CTRL:
      read_data = {28'd0, realigning, swap_armed, commit_pending | gcl_commit, gate_enable};
      PGT_REG_GATE_BASE_NS: read_data = base_ns_q;
      PGT_REG_GATE_BASE_SEC_LO: read_data = base_sec_lo_q;
      PGT_REG_GATE_BASE_SEC_HI: read_data = {16'd0, base_sec_hi_q};
      PGT_REG_GATE_CYCLE: read_data = gate_cycle;
      PGT_REG_GATE_LENGTH: read_data = {25'd0, gate_length};
      PGT_REG_GATE_HOLD_ADVANCE: read_data = gate_hold_advance;
      PGT_REG_GATE_WAKE_LEAD: read_data = gate_wake_lead;
      PGT_REG_GATE_INDEX: read_data = {26'd0, gcl_index};
      PGT_REG_GATE_ENTRY: read_data = {22'd0, entry_q};
      PGT_REG_GATE_INTERVAL: read_data = interval_q;
      PGT_REG_GATE_STATUS: read_data = {21'd0, status};
      default: read_data = 32'd0;
    endcase
  end

endmodule
