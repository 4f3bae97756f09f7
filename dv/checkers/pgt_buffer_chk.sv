// Buffer manager checker

module pgt_buffer_chk (
    input logic clk,
    input logic rst_n,

    input logic [ 7:0] alc_req,
    input logic [ 7:0] alc_first,
    input logic [79:0] alc_prev,
    input logic [ 7:0] alc_ack,
    input logic [ 7:0] alc_ok,
    input logic [79:0] alc_cell,

    input logic [7:0] bwr_valid,
    input logic [7:0] bwr_ready,
    input logic [103:0] bwr_addr,
    input logic [1023:0] bwr_data,

    input logic         cmt_valid,
    input logic         cmt_ready,
    input logic [161:0] cmt_data,

    input logic [ 7:0] egr_start_valid,
    input logic [ 7:0] egr_start_ready,
    input logic [23:0] egr_start_class,
    input logic [ 7:0] egr_start_path,
    input logic [15:0] ctx_busy,
    input logic [ 7:0] cfg_port_enable,
    input logic [ 7:0] buf_port_enable,
    input logic [ 7:0] buf_abort,

    input logic [ 7:0] txw_valid,
    input logic        txw_path,
    input logic [15:0] txw_credit,
    input logic [ 7:0] txb_abort,

    input logic [10:0] free_cells,

    input logic       buf_bank_write_valid,
    input logic [2:0] buf_bank_write_bank,
    input logic [9:0] buf_bank_write_address,
    input logic       buf_bank_read_valid,
    input logic [2:0] buf_bank_read_bank,

    input logic        buf_hdr_valid,
    input logic [12:0] buf_hdr_addr,
    input logic        buf_hdr_done,
    input logic        buf_enq_valid,
    input logic        buf_enq_ready,
    input logic [ 9:0] buf_enq_first,

    input logic       buf_reserve_valid,
    input logic [7:0] buf_reserve_mask,

    input logic       buf_read_release_valid,
    input logic [9:0] buf_read_release_first,
    input logic       buf_commit_op_valid,
    input logic       buf_commit_op_ready,
    input logic       buf_commit_op_set,
    input logic [9:0] buf_commit_op_first,
    input logic [2:0] buf_commit_op_count,
    input logic       buf_abort_release_valid,
    input logic       buf_abort_release_ready,
    input logic [9:0] buf_abort_release_first,
    input logic       buf_flush_release_valid,
    input logic       buf_flush_release_ready,
    input logic [9:0] buf_flush_release_first,
    input logic       buf_free_push_valid,
    input logic [9:0] buf_free_push_first,
    input logic [3:0] buf_free_push_cells,
    input logic       buf_cell_free_valid,
    input logic [9:0] buf_cell_free
);

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  `include "pgt_defs.vh"

  // A frame's count reaches zero in the decision cycle, and the walker gets
  // the frame two cycles later.
  localparam int PUSH_DELAY = 2;

  typedef enum logic [1:0] {
    CELL_FREE,
    CELL_BUILD,
    CELL_OWNED,
    CELL_DEAD
  } cell_state_t;

  typedef struct {
    int first;
    int cells;
    longint due;
  } death_t;

  cell_state_t state[PGT_CELLS];
  int link[PGT_CELLS];
  int owner[PGT_CELLS];
  int frame_cells[PGT_CELLS];
  int count[PGT_CELLS];
  bit live[PGT_CELLS];
  death_t deaths[$];
  longint cycle;
  int free_total;
  int errors;
  string last_error;
  int credit[PGT_CONTEXTS];
  int unwritten[PGT_BUF_WORDS];
  bit header_written[PGT_CELLS];
  int header_cell;

  function automatic void fail(string message);
    errors++;
    last_error = message;
    $display("%0t buffer checker: %s", $time, message);
  endfunction

  // Count of shadow cells that are free
  function automatic int shadow_free();
    return free_total;
  endfunction

  function automatic void kill(int first);
    int c;
    c = first;
    live[first] = 1'b0;
    for (int k = 0; k < frame_cells[first]; k++) begin
      if (state[c] != CELL_OWNED || owner[c] != first) begin
        fail($sformatf("cell %0d of dead frame %0d is not owned by it", c, first));
      end
      state[c] = CELL_DEAD;
      c = link[c];
    end
    deaths.push_back('{first, frame_cells[first], cycle + PUSH_DELAY});
  endfunction

  function automatic void decrement(int first, string source);
    if (!live[first] || count[first] == 0) begin
      fail($sformatf("%s decrement of frame %0d without a live reference", source, first));
      return;
    end
    count[first]--;
    if (count[first] == 0) begin
      kill(first);
    end
  endfunction

  // Shadow ownership of every cell
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < PGT_CELLS; c++) begin
        state[c] = CELL_FREE;
        live[c]  = 1'b0;
        count[c] = 0;
      end
      deaths.delete();
      for (int w = 0; w < PGT_BUF_WORDS; w++) unwritten[w] = 0;
      header_cell = -1;
      free_total = PGT_CELLS;
      cycle = 0;
    end else begin
      cycle++;

      // Cells handed out
      for (int p = 0; p < PGT_PORTS; p++) begin
        if (alc_ack[p] && alc_ok[p]) begin
          int c;
          c = alc_cell[p*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
          if (state[c] != CELL_FREE) begin
            fail($sformatf("cell %0d allocated while not free", c));
          end
          state[c] = CELL_BUILD;
          free_total--;
          if (!alc_first[p]) begin
            link[alc_prev[p*PGT_CELL_WIDTH+:PGT_CELL_WIDTH]] = c;
          end
        end
      end

      // Free count seen at the port, which counts this cycle's grants already
      if (free_cells != free_total) begin
        fail($sformatf("free_cells %0d, shadow %0d", free_cells, free_total));
      end

      // Words accepted from the bridges and not yet in their bank
      for (int p = 0; p < PGT_PORTS; p++) begin
        if (bwr_valid[p] && bwr_ready[p]) begin
          unwritten[bwr_addr[p*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH]]++;
        end
      end
      if (buf_bank_write_valid) begin
        int address;
        address = {buf_bank_write_bank, buf_bank_write_address};
        if (unwritten[address] > 0) unwritten[address]--;
      end
      if (buf_hdr_done) begin
        if (header_cell >= 0) header_written[header_cell] = 1'b1;
        header_cell = -1;
      end
      if (buf_hdr_valid) begin
        header_cell = buf_hdr_addr[PGT_WORD_ADDR_WIDTH-1-:PGT_CELL_WIDTH];
      end

      // A replica is queued only once its frame is wholly in the banks
      if (buf_enq_valid && buf_enq_ready) begin
        int c;
        c = buf_enq_first;
        if (!header_written[buf_enq_first]) begin
          fail($sformatf("frame %0d queued before its header word was written", buf_enq_first));
        end
        for (int k = 0; k < frame_cells[buf_enq_first]; k++) begin
          for (int w = 0; w < PGT_CELL_WORDS; w++) begin
            if (unwritten[c*PGT_CELL_WORDS+w] != 0) begin
              fail($sformatf(
                   "frame %0d queued before its word %0d was written",
                   buf_enq_first,
                   c * PGT_CELL_WORDS + w
                   ));
            end
          end
          c = link[c];
        end
      end

      // Commit hands the chain to the frame
      if (cmt_valid && cmt_ready) begin
        int first;
        int cells;
        int c;
        first = cmt_data[PGT_CMT_FIRST_LSB+:PGT_CELL_WIDTH];
        cells = cmt_data[PGT_CMT_CELLS_LSB+:PGT_CELL_COUNT_WIDTH];
        c = first;
        for (int k = 0; k < cells; k++) begin
          if (state[c] != CELL_BUILD) begin
            fail($sformatf("commit of frame %0d names cell %0d that is not being built", first, c));
          end
          state[c] = CELL_OWNED;
          owner[c] = first;
          c = link[c];
        end
        if (cells != 0) begin
          header_written[first] = 1'b0;
          frame_cells[first] = cells;
          live[first] = 1'b1;
          count[first] = 0;
        end
      end

      // Reference count operations, in the order the pipeline takes them
      if (buf_read_release_valid) begin
        decrement(buf_read_release_first, "read");
      end else if (buf_commit_op_valid && buf_commit_op_ready) begin
        if (!live[buf_commit_op_first] || count[buf_commit_op_first] != 0) begin
          fail($sformatf("commit operation on frame %0d that is not waiting", buf_commit_op_first));
        end else if (buf_commit_op_set) begin
          count[buf_commit_op_first] = buf_commit_op_count;
          if (buf_commit_op_count == 0) begin
            fail($sformatf("frame %0d set to zero references", buf_commit_op_first));
          end
        end else begin
          kill(buf_commit_op_first);
        end
      end else if (buf_abort_release_valid && buf_abort_release_ready) begin
        decrement(buf_abort_release_first, "abort");
      end else if (buf_flush_release_valid && buf_flush_release_ready) begin
        decrement(buf_flush_release_first, "flush");
      end

      // Dead frames reach the walker in order and on time
      if (buf_free_push_valid) begin
        if (deaths.size() == 0) begin
          fail($sformatf("frame %0d freed while it has live references", buf_free_push_first));
        end else if (deaths[0].first != buf_free_push_first ||
            deaths[0].cells != buf_free_push_cells) begin
          fail($sformatf(
               "walker got frame %0d, expected frame %0d", buf_free_push_first, deaths[0].first));
          void'(deaths.pop_front());
        end else begin
          void'(deaths.pop_front());
        end
      end
      if (deaths.size() != 0 && cycle > deaths[0].due) begin
        fail($sformatf("frame %0d reached zero references but was not freed", deaths[0].first));
        void'(deaths.pop_front());
      end

      // Cells come back one at a time
      if (buf_cell_free_valid) begin
        if (state[buf_cell_free] != CELL_DEAD) begin
          fail($sformatf("cell %0d freed while not dead", buf_cell_free));
        end
        state[buf_cell_free] = CELL_FREE;
        free_total++;
      end
    end
  end

  // Credit seen by each transmit path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PGT_CONTEXTS; i++) credit[i] <= PGT_TXF_CREDITS;
    end else begin
      for (int i = 0; i < PGT_CONTEXTS; i++) begin
        if (txb_abort[i/PGT_PATHS]) begin
          credit[i] <= PGT_TXF_CREDITS;
        end else begin
          credit[i] <= credit[i] + int'(txw_credit[i]) -
              int'(txw_valid[i/PGT_PATHS] && (txw_path == i[0]));
        end
      end
    end
  end

  // Handshake rules
  for (genvar p = 0; p < PGT_PORTS; p++) begin : g_port

    a_alc_held :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        alc_req[p] && !alc_ack[p] |=> alc_req[p] && $stable(
        alc_first[p]
    ) && $stable(
        alc_prev[p*PGT_CELL_WIDTH+:PGT_CELL_WIDTH]
    ))
    else fail($sformatf("port %0d dropped or changed an allocation request", p));

    a_alc_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) alc_ack[p] |-> alc_req[p])
    else fail($sformatf("port %0d acknowledged without a request", p));

    a_bwr_held :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        bwr_valid[p] && !bwr_ready[p] |=> bwr_valid[p] &&
        $stable(
        bwr_addr[p*PGT_WORD_ADDR_WIDTH+:PGT_WORD_ADDR_WIDTH]
    ) && $stable(
        bwr_data[p*PGT_WORD_WIDTH+:PGT_WORD_WIDTH]
    ))
    else fail($sformatf("port %0d dropped or changed a word write", p));

    // A start refused while the port is disabled or aborting may lapse
    a_start_held :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
        egr_start_valid[p] && !egr_start_ready[p] && cfg_port_enable[p] && buf_port_enable[p] &&
        !buf_abort[p] |=>
        egr_start_valid[p] &&
        $stable(
        egr_start_class[p*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH]
    ) && $stable(
        egr_start_path[p]
    ))
    else fail($sformatf("port %0d dropped or changed a start", p));

    a_silent_in_abort :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) txw_valid[p] |-> !txb_abort[p])
    else fail($sformatf("word sent to aborted port %0d", p));

    for (genvar path = 0; path < PGT_PATHS; path++) begin : g_path
      localparam int CONTEXT = p * PGT_PATHS + path;

      a_busy_after_start :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          egr_start_valid[p] && egr_start_ready[p] && (egr_start_path[p] == path) |=>
          ctx_busy[CONTEXT])
      else fail($sformatf("context %0d not busy after its start", CONTEXT));

      a_busy_rises_on_start :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          !ctx_busy[CONTEXT] ##1 ctx_busy[CONTEXT] |->
          $past(
          egr_start_valid[p] && egr_start_ready[p] && (egr_start_path[p] == path)
      ))
      else fail($sformatf("context %0d busy without a start", CONTEXT));

      a_word_has_credit :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
          txw_valid[p] && (txw_path == path) |-> credit[CONTEXT] > 0)
      else fail($sformatf("context %0d sent a word without credit", CONTEXT));
    end
  end

  a_cmt_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      cmt_valid && !cmt_ready |=> cmt_valid && $stable(
      cmt_data
  ))
  else fail("commit dropped or changed before it was taken");

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $onehot0(txw_valid))
  else fail("words sent to two ports in one cycle");

  a_bank_shared :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      buf_bank_write_valid && buf_bank_read_valid |-> buf_bank_write_bank != buf_bank_read_bank)
  else fail("read and write of one bank in one cycle");

  // The queues apply a reservation a cycle late, which is safe only while
  // reservations are at least two cycles apart
  a_reserve_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      buf_reserve_valid && (buf_reserve_mask != 0) |=>
      !(buf_reserve_valid && (buf_reserve_mask != 0)))
  else fail("reservations in consecutive cycles");

  a_push_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      buf_free_push_valid |-> buf_free_push_cells != 0)
  else fail("walker given a frame without cells");

  c_bank_contest :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) buf_bank_write_valid && buf_bank_read_valid);

  c_burst_decrement :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      buf_read_release_valid ##1 buf_read_release_valid && $stable(
      buf_read_release_first
  ));

endmodule

bind pgt_buffer pgt_buffer_chk u_buffer_chk (.*);
