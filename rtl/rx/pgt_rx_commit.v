// Receive bridge lookup and commit

module pgt_rx_commit (
    clk,
    rst_n,
    cfg_learn_enable,
    look_valid,
    look_free,
    look_mac,
    look_vid,
    end_valid,
    end_free,
    end_first_cell,
    end_last_cell,
    end_cells,
    end_length,
    end_status,
    end_ns,
    end_vid,
    end_pcp,
    end_vlan,
    end_rtag,
    end_seq,
    end_source,
    end_has_lookup,
    end_has_write,
    end_spare,
    write_done,
    alc_req,
    alc_first,
    alc_prev,
    lkp_req_valid,
    lkp_req_ready,
    lkp_req_learn,
    lkp_req_mac,
    lkp_req_vid,
    lkp_rsp_valid,
    lkp_rsp_mask,
    lkp_rsp_stream_hit,
    lkp_rsp_handle,
    cmt_valid,
    cmt_ready,
    cmt_data,
    evt_port,
    evt_rx_length
);

  parameter integer PORT = 0;
  parameter integer PEND_INDEX_WIDTH = 2;

  `include "pgt_defs.vh"

  localparam [PGT_PORT_WIDTH-1:0] PORT_ID = PORT[PGT_PORT_WIDTH-1:0];
  localparam integer PEND_DEPTH = 1 << PEND_INDEX_WIDTH;
  localparam [PEND_INDEX_WIDTH:0] PEND_FULL = PEND_DEPTH[PEND_INDEX_WIDTH:0];
  localparam integer RSP_INDEX_WIDTH = 2;
  localparam integer CREDIT_WIDTH = 3;
  localparam [CREDIT_WIDTH-1:0] CREDITS = PGT_LKP_OUTSTANDING[CREDIT_WIDTH-1:0];
  localparam integer RSP_WIDTH = PGT_PORTS + 1 + PGT_STREAM_WIDTH;

  // Pending frame record layout
  localparam integer REC_FIRST_LSB = 0;
  localparam integer REC_LAST_LSB = REC_FIRST_LSB + PGT_CELL_WIDTH;
  localparam integer REC_CELLS_LSB = REC_LAST_LSB + PGT_CELL_WIDTH;
  localparam integer REC_LEN_LSB = REC_CELLS_LSB + PGT_CELL_COUNT_WIDTH;
  localparam integer REC_STATUS_LSB = REC_LEN_LSB + PGT_LENGTH_WIDTH;
  localparam integer REC_NS_LSB = REC_STATUS_LSB + PGT_STATUS_WIDTH;
  localparam integer REC_VID_LSB = REC_NS_LSB + PGT_NS_WIDTH;
  localparam integer REC_PCP_LSB = REC_VID_LSB + PGT_VID_WIDTH;
  localparam integer REC_VLAN = REC_PCP_LSB + PGT_PCP_WIDTH;
  localparam integer REC_RTAG = REC_VLAN + 1;
  localparam integer REC_SEQ_LSB = REC_RTAG + 1;
  localparam integer REC_SOURCE_LSB = REC_SEQ_LSB + PGT_SEQ_WIDTH;
  localparam integer REC_HAS_LOOKUP = REC_SOURCE_LSB + PGT_MAC_WIDTH;
  localparam integer REC_HAS_WRITE = REC_HAS_LOOKUP + 1;
  localparam integer REC_SPARE = REC_HAS_WRITE + 1;
  localparam integer REC_WIDTH = REC_SPARE + 1;

  input wire clk;
  input wire rst_n;
  input wire cfg_learn_enable;
  input wire look_valid;
  output wire look_free;
  input wire [PGT_MAC_WIDTH-1:0] look_mac;
  input wire [PGT_VID_WIDTH-1:0] look_vid;
  input wire end_valid;
  output wire end_free;
  input wire [PGT_CELL_WIDTH-1:0] end_first_cell;
  input wire [PGT_CELL_WIDTH-1:0] end_last_cell;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] end_cells;
  input wire [PGT_LENGTH_WIDTH-1:0] end_length;
  input wire [PGT_STATUS_WIDTH-1:0] end_status;
  input wire [PGT_NS_WIDTH-1:0] end_ns;
  input wire [PGT_VID_WIDTH-1:0] end_vid;
  input wire [PGT_PCP_WIDTH-1:0] end_pcp;
  input wire end_vlan;
  input wire end_rtag;
  input wire [PGT_SEQ_WIDTH-1:0] end_seq;
  input wire [PGT_MAC_WIDTH-1:0] end_source;
  input wire end_has_lookup;
  input wire end_has_write;
  input wire end_spare;
  input wire write_done;
  input wire alc_req;
  input wire alc_first;
  input wire [PGT_CELL_WIDTH-1:0] alc_prev;
  output reg lkp_req_valid;
  input wire lkp_req_ready;
  output reg lkp_req_learn;
  output reg [PGT_MAC_WIDTH-1:0] lkp_req_mac;
  output reg [PGT_VID_WIDTH-1:0] lkp_req_vid;
  input wire lkp_rsp_valid;
  input wire [PGT_PORTS-1:0] lkp_rsp_mask;
  input wire lkp_rsp_stream_hit;
  input wire [PGT_STREAM_WIDTH-1:0] lkp_rsp_handle;
  output reg cmt_valid;
  input wire cmt_ready;
  output reg [PGT_CMT_WIDTH-1:0] cmt_data;
  output reg [PGT_CNT_PER_PORT-1:0] evt_port;
  output reg [PGT_LENGTH_WIDTH-1:0] evt_rx_length;

  // Lookup request sources
  reg                         look_hold_valid;
  reg  [   PGT_MAC_WIDTH-1:0] look_hold_mac;
  reg  [   PGT_VID_WIDTH-1:0] look_hold_vid;
  reg                         learn_hold_valid;
  reg  [   PGT_MAC_WIDTH-1:0] learn_hold_mac;
  reg  [   PGT_VID_WIDTH-1:0] learn_hold_vid;
  reg  [    CREDIT_WIDTH-1:0] look_credit;
  wire                        lkp_load;

  // Responses in request order
  reg  [       RSP_WIDTH-1:0] rsp_fifo         [0:PGT_LKP_OUTSTANDING-1];
  reg  [ RSP_INDEX_WIDTH-1:0] rsp_write_index;
  reg  [ RSP_INDEX_WIDTH-1:0] rsp_read_index;
  reg  [    CREDIT_WIDTH-1:0] rsp_count;
  wire [       RSP_WIDTH-1:0] rsp_head;

  // Frames waiting for commit
  reg  [       REC_WIDTH-1:0] pend_fifo        [         0:PEND_DEPTH-1];
  reg  [PEND_INDEX_WIDTH-1:0] pend_write_index;
  reg  [PEND_INDEX_WIDTH-1:0] pend_read_index;
  reg  [  PEND_INDEX_WIDTH:0] pend_count;
  reg  [  PEND_INDEX_WIDTH:0] done_count;
  wire [       REC_WIDTH-1:0] end_record;
  wire [       REC_WIDTH-1:0] head;
  wire                        head_has_lookup;
  wire                        head_has_write;
  wire                        head_good;
  wire                        head_learn;
  wire                        link_hazard;
  wire                        commit_go;
  wire [   PGT_CMT_WIDTH-1:0] commit_record;
  reg                         cmt_spare;
  wire                        cmt_accept;
  wire [PGT_STATUS_WIDTH-1:0] cmt_status;

  // Take lookups from the engine while credit lasts
  //
  // A credit covers a request from the time the engine issues it until its
  // response is used by a commit, so the response FIFO never overflows and at
  // most four lookups are outstanding.
  assign look_free = ~look_hold_valid & (look_credit != {CREDIT_WIDTH{1'b0}});

  // Choose the next request, lookups ahead of learns
  assign lkp_load  = ~lkp_req_valid | lkp_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_hold_valid  <= 1'b0;
      look_hold_mac    <= {PGT_MAC_WIDTH{1'b0}};
      look_hold_vid    <= {PGT_VID_WIDTH{1'b0}};
      learn_hold_valid <= 1'b0;
      learn_hold_mac   <= {PGT_MAC_WIDTH{1'b0}};
      learn_hold_vid   <= {PGT_VID_WIDTH{1'b0}};
      lkp_req_valid    <= 1'b0;
      lkp_req_learn    <= 1'b0;
      lkp_req_mac      <= {PGT_MAC_WIDTH{1'b0}};
      lkp_req_vid      <= {PGT_VID_WIDTH{1'b0}};
    end else begin
      if (lkp_load) begin
        if (look_hold_valid) begin
          lkp_req_valid <= 1'b1;
          lkp_req_learn <= 1'b0;
          lkp_req_mac   <= look_hold_mac;
          lkp_req_vid   <= look_hold_vid;
        end else if (learn_hold_valid) begin
          lkp_req_valid <= 1'b1;
          lkp_req_learn <= 1'b1;
          lkp_req_mac   <= learn_hold_mac;
          lkp_req_vid   <= learn_hold_vid;
        end else begin
          lkp_req_valid <= 1'b0;
        end
      end

      if (look_valid) begin
        look_hold_valid <= 1'b1;
        look_hold_mac   <= look_mac;
        look_hold_vid   <= look_vid;
      end else if (lkp_load) begin
        look_hold_valid <= 1'b0;
      end

      if (commit_go && head_learn) begin
        learn_hold_valid <= 1'b1;
        learn_hold_mac   <= head[REC_SOURCE_LSB+:PGT_MAC_WIDTH];
        learn_hold_vid   <= head[REC_VID_LSB+:PGT_VID_WIDTH];
      end else if (lkp_load && !look_hold_valid) begin
        learn_hold_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_credit <= CREDITS;
    end else begin
      look_credit <= look_credit - {{(CREDIT_WIDTH - 1) {1'b0}}, look_valid} +
          {{(CREDIT_WIDTH - 1) {1'b0}}, commit_go & head_has_lookup};
    end
  end

  // Store responses
  always @(posedge clk) begin
    if (lkp_rsp_valid) begin
      rsp_fifo[rsp_write_index] <= {lkp_rsp_handle, lkp_rsp_stream_hit, lkp_rsp_mask};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_write_index <= {RSP_INDEX_WIDTH{1'b0}};
      rsp_read_index  <= {RSP_INDEX_WIDTH{1'b0}};
      rsp_count       <= {CREDIT_WIDTH{1'b0}};
    end else begin
      if (lkp_rsp_valid) begin
        rsp_write_index <= rsp_write_index + 1'b1;
      end
      if (commit_go && head_has_lookup) begin
        rsp_read_index <= rsp_read_index + 1'b1;
      end
      rsp_count <= rsp_count + {{(CREDIT_WIDTH - 1) {1'b0}}, lkp_rsp_valid} -
          {{(CREDIT_WIDTH - 1) {1'b0}}, commit_go & head_has_lookup};
    end
  end

  assign rsp_head = rsp_fifo[rsp_read_index];

  // Store frame records
  assign end_free = (pend_count != PEND_FULL);
  assign end_record = {
    end_spare,
    end_has_write,
    end_has_lookup,
    end_source,
    end_seq,
    end_rtag,
    end_vlan,
    end_pcp,
    end_vid,
    end_ns,
    end_status,
    end_length,
    end_cells,
    end_last_cell,
    end_first_cell
  };

  always @(posedge clk) begin
    if (end_valid) begin
      pend_fifo[pend_write_index] <= end_record;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_write_index <= {PEND_INDEX_WIDTH{1'b0}};
      pend_read_index  <= {PEND_INDEX_WIDTH{1'b0}};
      pend_count       <= {(PEND_INDEX_WIDTH + 1) {1'b0}};
      done_count       <= {(PEND_INDEX_WIDTH + 1) {1'b0}};
    end else begin
      if (end_valid) begin
        pend_write_index <= pend_write_index + 1'b1;
      end
      if (commit_go) begin
        pend_read_index <= pend_read_index + 1'b1;
      end
      pend_count <= pend_count + {{PEND_INDEX_WIDTH{1'b0}}, end_valid} -
          {{PEND_INDEX_WIDTH{1'b0}}, commit_go};
      done_count <= done_count + {{PEND_INDEX_WIDTH{1'b0}}, write_done} -
          {{PEND_INDEX_WIDTH{1'b0}}, commit_go & head_has_write};
    end
  end

  assign head = pend_fifo[pend_read_index];
  assign head_has_lookup = head[REC_HAS_LOOKUP];
  assign head_has_write = head[REC_HAS_WRITE];
  assign head_good = (head[REC_STATUS_LSB+:PGT_STATUS_WIDTH] == PGT_STATUS_OK);
  assign head_learn = cfg_learn_enable & head_good & ~head[REC_SOURCE_LSB+PGT_MAC_WIDTH-8];

  // Hold a commit while a cell request still names one of its cells
  //
  // The allocator writes the link of alc_prev when it grants. If the frame
  // owning alc_prev were committed first, that cell could be freed and handed
  // to another port before the link write lands in it.
  assign link_hazard = alc_req & ~alc_first &
      (head[REC_CELLS_LSB+:PGT_CELL_COUNT_WIDTH] != {PGT_CELL_COUNT_WIDTH{1'b0}}) &
      (alc_prev == head[REC_LAST_LSB+:PGT_CELL_WIDTH]);

  // Commit the oldest frame once its words and lookup are in
  assign commit_go = (pend_count != {(PEND_INDEX_WIDTH + 1) {1'b0}}) &
      (~head_has_write | (done_count != {(PEND_INDEX_WIDTH + 1) {1'b0}})) &
      (~head_has_lookup | (rsp_count != {CREDIT_WIDTH{1'b0}})) & ~link_hazard & ~cmt_valid &
      (~head_learn | ~learn_hold_valid);

  assign commit_record = {
    1'b0,
    head_has_lookup ? rsp_head[PGT_PORTS+1+:PGT_STREAM_WIDTH] : {PGT_STREAM_WIDTH{1'b0}},
    head_has_lookup & rsp_head[PGT_PORTS],
    head_has_lookup ? rsp_head[PGT_PORTS-1:0] : {PGT_PORTS{1'b0}},
    head[REC_SEQ_LSB+:PGT_SEQ_WIDTH],
    head[REC_RTAG],
    head[REC_VLAN],
    head[REC_PCP_LSB+:PGT_PCP_WIDTH],
    head[REC_VID_LSB+:PGT_VID_WIDTH],
    head[REC_NS_LSB+:PGT_NS_WIDTH],
    head[REC_STATUS_LSB+:PGT_STATUS_WIDTH],
    head[REC_LEN_LSB+:PGT_LENGTH_WIDTH],
    head[REC_CELLS_LSB+:PGT_CELL_COUNT_WIDTH],
    head[REC_FIRST_LSB+:PGT_CELL_WIDTH],
    PORT_ID
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid <= 1'b0;
      cmt_spare <= 1'b0;
      cmt_data  <= {PGT_CMT_WIDTH{1'b0}};
    end else if (commit_go) begin
      cmt_valid <= 1'b1;
      cmt_spare <= head[REC_SPARE];
      cmt_data  <= commit_record;
    end else if (cmt_ready) begin
      cmt_valid <= 1'b0;
    end
  end

  // Count each commit as it leaves, but for a returned spare cell
  assign cmt_accept = cmt_valid & cmt_ready & ~cmt_spare;
  assign cmt_status = cmt_data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_port      <= {PGT_CNT_PER_PORT{1'b0}};
      evt_rx_length <= {PGT_LENGTH_WIDTH{1'b0}};
    end else begin
      evt_port <= {PGT_CNT_PER_PORT{1'b0}};
      evt_port[PGT_CNT_RX_FRAMES] <= cmt_accept & (cmt_status == PGT_STATUS_OK);
      evt_port[PGT_CNT_RX_ERROR] <= cmt_accept & (cmt_status == PGT_STATUS_RX_ERROR);
      evt_port[PGT_CNT_RX_RUNT] <= cmt_accept & (cmt_status == PGT_STATUS_RUNT);
      evt_port[PGT_CNT_RX_OVERSIZE] <= cmt_accept & (cmt_status == PGT_STATUS_OVERSIZE);
      evt_port[PGT_CNT_RX_TRUNCATED] <= cmt_accept & (cmt_status == PGT_STATUS_TRUNCATED);
      evt_port[PGT_CNT_RX_NO_CELL] <= cmt_accept & (cmt_status == PGT_STATUS_NO_CELL);
      evt_rx_length                  <= (cmt_accept && cmt_status == PGT_STATUS_OK) ?
          cmt_data[PGT_CMT_LEN_LSB+:PGT_LENGTH_WIDTH] : {PGT_LENGTH_WIDTH{1'b0}};
    end
  end

endmodule
