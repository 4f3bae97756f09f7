// Receive bridge checker

module pgt_rx_bridge_chk #(
    parameter integer PORT = 0,
    parameter integer DATA_WIDTH = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_clk,
    input logic         rx_rst_n,
    input logic         port_rst_n,
    input logic         close_lost,
    input logic         entry_queued,
    input logic         frame_start,
    input logic         rx_reset_active,
    input logic         lkp_req_valid,
    input logic         lkp_req_ready,
    input logic         lkp_req_learn,
    input logic [ 47:0] lkp_req_mac,
    input logic [ 11:0] lkp_req_vid,
    input logic         lkp_rsp_valid,
    input logic         alc_req,
    input logic         alc_first,
    input logic [  9:0] alc_prev,
    input logic         alc_ack,
    input logic         alc_ok,
    input logic [  9:0] alc_cell,
    input logic         bwr_valid,
    input logic         bwr_ready,
    input logic [ 12:0] bwr_addr,
    input logic [127:0] bwr_data,
    input logic         cmt_valid,
    input logic         cmt_ready,
    input logic [161:0] cmt_data,
    input logic [ 14:0] evt_port,
    input logic         enable_core,
    input logic         spare_valid
);

  `include "pgt_defs.vh"

  // A bank wake of up to 255 cycles can delay the grant that is returned
  localparam int SPARE_RETURN_CYCLES = 512;

  localparam logic [PGT_CNT_PER_PORT-1:0] EVT_DRIVEN = (1 << PGT_CNT_RX_FRAMES) |
      (1 << PGT_CNT_RX_ERROR) | (1 << PGT_CNT_RX_RUNT) | (1 << PGT_CNT_RX_OVERSIZE) |
      (1 << PGT_CNT_RX_TRUNCATED) | (1 << PGT_CNT_RX_NO_CELL);

  logic                            cmt_fire;
  logic                            bwr_fire;
  logic                            grant;
  logic [      PGT_CELL_WIDTH-1:0] cmt_first;
  logic [PGT_CELL_COUNT_WIDTH-1:0] cmt_cells;
  logic [      PGT_CELL_WIDTH-1:0] bwr_cell;
  logic [                     2:0] outstanding;
  logic [           PGT_CELLS-1:0] word0_written;
  logic [           PGT_CELLS-1:0] committed;
  logic [      PGT_CELL_WIDTH-1:0] link          [PGT_CELLS];
  logic [      PGT_CELL_WIDTH-1:0] last_cell;

  assign cmt_fire  = cmt_valid & cmt_ready;
  assign bwr_fire  = bwr_valid & bwr_ready;
  assign grant     = alc_req & alc_ack & alc_ok;
  assign cmt_first = cmt_data[PGT_CMT_FIRST_LSB+:PGT_CELL_WIDTH];
  assign cmt_cells = cmt_data[PGT_CMT_CELLS_LSB+:PGT_CELL_COUNT_WIDTH];
  assign bwr_cell  = bwr_addr[PGT_WORD_ADDR_WIDTH-1:PGT_CELL_WORD_WIDTH];

  // Count lookups in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 3'(lkp_req_valid & lkp_req_ready & ~lkp_req_learn) -
          3'(lkp_rsp_valid);
    end
  end

  // Track word 0 writes, links and committed cells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word0_written <= '0;
      committed     <= '0;
      last_cell     <= '0;
    end else begin
      if (bwr_fire) begin
        last_cell <= bwr_cell;
      end
      if (bwr_fire && bwr_addr[PGT_CELL_WORD_WIDTH-1:0] == '0) begin
        word0_written[bwr_cell] <= 1'b1;
      end
      if (grant) begin
        word0_written[alc_cell] <= 1'b0;
        committed[alc_cell]     <= 1'b0;
        if (!alc_first) begin
          link[alc_prev] <= alc_cell;
        end
      end
      if (cmt_fire) begin
        automatic logic [PGT_CELL_WIDTH-1:0] walk_cell = cmt_first;
        for (int i = 0; i < PGT_FRAME_CELLS_MAX; i++) begin
          if (i < int'(cmt_cells)) begin
            committed[walk_cell] <= 1'b1;
            walk_cell = link[walk_cell];
          end
        end
      end
    end
  end

  // Hold payloads until accepted
  // Flops start random, so no property holds before the first reset
  logic port_rst_n_seen;
  logic rst_n_seen;
  pgt_chk_arm u_arm_port (
      .clk       (rx_clk),
      .rst_n     (port_rst_n),
      .reset_seen(port_rst_n_seen)
  );
  pgt_chk_arm u_arm_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  // A reset that starts low gives no edge, so its flops are cleared only at
  // the first clock. Judge the port side in reset from the second clock on.
  bit rx_edge_seen = 1'b0;
  always @(posedge rx_clk) rx_edge_seen <= 1'b1;

  lkp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      lkp_req_valid && !lkp_req_ready |=> lkp_req_valid &&
      $stable(
      {lkp_req_learn, lkp_req_mac, lkp_req_vid}
  ));

  bwr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      bwr_valid && !bwr_ready |=> bwr_valid && $stable(
      {bwr_addr, bwr_data}
  ));

  cmt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      cmt_valid && !cmt_ready |=> cmt_valid && $stable(
      cmt_data
  ));

  // Hold a cell request until acknowledged
  alc_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) alc_req && !alc_ack |=> alc_req && $stable(
      {alc_first, alc_prev}
  ));

  alc_release :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) alc_req && alc_ack |=> !alc_req);

  alc_ack_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) alc_ack |-> alc_req);

  // Keep word 0 of a first cell for the header
  first_cell_word0 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      cmt_fire && cmt_cells != '0 |-> !word0_written[cmt_first]);

  // Continue a frame only in the cell linked to its previous one
  continuation_linked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      bwr_fire && bwr_addr[PGT_CELL_WORD_WIDTH-1:0] == '0 |-> link[last_cell] == bwr_cell);

  // Commit a frame only after its last write
  no_write_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) bwr_fire |-> !committed[bwr_cell]);

  // Limit lookups in flight
  lookups_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) outstanding <= 3'(PGT_LKP_OUTSTANDING));

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) lkp_rsp_valid |-> outstanding != '0);

  // Stay quiet in reset, from the second edge on
  core_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !(lkp_req_valid || bwr_valid || cmt_valid || alc_req));

  // Find a slot for every closing entry
  closing_entry_kept :
  assert property (@(posedge rx_clk) disable iff (!port_rst_n || !port_rst_n_seen) !close_lost);

  // Queue nothing in a port reset. Entries queued before it may still be
  // written, so the FIFO write itself is not judged.
  port_reset_quiet :
  assert property (@(posedge rx_clk) disable iff (!rx_edge_seen)
      !port_rst_n && $past(!port_rst_n) |-> !entry_queued);

  no_start_in_port_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) rx_reset_active |-> !frame_start);

  // Hold no spare cell while the port is disabled, once a frame in progress
  // and the cell request have had time to end
  int disabled_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_cycles <= 0;
    end else if (enable_core) begin
      disabled_cycles <= 0;
    end else if (disabled_cycles < SPARE_RETURN_CYCLES) begin
      disabled_cycles <= disabled_cycles + 1;
    end
  end

  spare_returned :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      disabled_cycles == SPARE_RETURN_CYCLES |-> !spare_valid && !alc_req);

  // Pulse one event per commit
  events_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(
      evt_port
  ) && (evt_port & ~EVT_DRIVEN) == '0);

endmodule

bind pgt_rx_bridge pgt_rx_bridge_chk #(
    .PORT      (PORT),
    .DATA_WIDTH(DATA_WIDTH)
) u_rx_bridge_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_clk         (rx_clk),
    .rx_rst_n       (rx_rst_n),
    .port_rst_n     (port_rst_n),
    .close_lost     (u_port.close_lost),
    .entry_queued   (u_port.new_count != 2'd0),
    .frame_start    (u_core.start_go),
    .rx_reset_active(rx_reset_active),
    .lkp_req_valid  (lkp_req_valid),
    .lkp_req_ready  (lkp_req_ready),
    .lkp_req_learn  (lkp_req_learn),
    .lkp_req_mac    (lkp_req_mac),
    .lkp_req_vid    (lkp_req_vid),
    .lkp_rsp_valid  (lkp_rsp_valid),
    .alc_req        (alc_req),
    .alc_first      (alc_first),
    .alc_prev       (alc_prev),
    .alc_ack        (alc_ack),
    .alc_ok         (alc_ok),
    .alc_cell       (alc_cell),
    .bwr_valid      (bwr_valid),
    .bwr_ready      (bwr_ready),
    .bwr_addr       (bwr_addr),
    .bwr_data       (bwr_data),
    .cmt_valid      (cmt_valid),
    .cmt_ready      (cmt_ready),
    .cmt_data       (cmt_data),
    .evt_port       (evt_port),
    .enable_core    (enable_core),
    .spare_valid    (u_core.spare_valid)
);
