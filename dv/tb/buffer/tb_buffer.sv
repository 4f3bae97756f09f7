// Buffer manager unit testbench

module tb_buffer;

  `include "pgt_defs.vh"

  localparam real HALF_PERIOD = 0.8335;
  localparam longint WATCHDOG_CYCLES = 600_000;
  localparam int THRESHOLD_MAX = 2047;

  typedef struct {
    int id;
    int ingress;
    int length;
    int cells;
    bit [7:0] mask;
    bit [2:0] traffic_class;
    bit [2:0] status;
    bit rtag;
    bit vlan;
    bit stream_hit;
    bit seq_valid;
    bit [15:0] seq;
    bit [7:0] handle;
    bit [11:0] vid;
    bit [79:0] ts;
    int first;
  } frame_t;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  always begin
    clk = 1'b0;
    #(HALF_PERIOD);
    clk = 1'b1;
    #(HALF_PERIOD);
  end

  // Buses at the buffer
  logic [7:0] alc_req;
  logic [7:0] alc_first;
  logic [79:0] alc_prev;
  wire [7:0] alc_ack;
  wire [7:0] alc_ok;
  wire [79:0] alc_cell;
  logic [7:0] bwr_valid;
  wire [7:0] bwr_ready;
  logic [103:0] bwr_addr;
  logic [1023:0] bwr_data;
  logic cmt_valid;
  wire cmt_ready;
  logic [161:0] cmt_data;
  wire [63:0] q_nonempty;
  wire [64*11-1:0] q_head_len;
  wire [63:0] q_head_rtag;
  wire [63:0] q_head_seq_valid;
  logic [7:0] egr_start_valid;
  wire [7:0] egr_start_ready;
  logic [23:0] egr_start_class;
  logic [7:0] egr_start_path;
  wire [15:0] ctx_busy;
  wire [7:0] txw_valid;
  wire txw_path;
  wire txw_first;
  wire txw_last;
  wire [127:0] txw_data;
  logic [15:0] txw_credit;
  logic [7:0] txb_abort;
  logic [7:0] cfg_port_enable;
  logic [64*11-1:0] cfg_queue_threshold;
  logic [10:0] cfg_bank_low;
  logic [10:0] cfg_bank_high;
  logic [7:0] cfg_bank_wake_lead;
  logic [7:0] cfg_bank_holdoff;
  wire [7:0] bank_sleep;
  wire [7:0] bank_usable;
  wire [10:0] free_cells;
  wire [11:0] free_desc;
  wire [7:0] evt_drop_queue;
  wire [7:0] evt_drop_desc;
  wire [7:0] evt_drop_no_port;
  wire [15:0] evt_tx_frame;

  // Per-port drivers, packed onto the buses
  logic port_alc_req[PGT_PORTS];
  logic port_alc_first[PGT_PORTS];
  logic [9:0] port_alc_prev[PGT_PORTS];
  logic port_bwr_valid[PGT_PORTS];
  logic [12:0] port_bwr_addr[PGT_PORTS];
  logic [127:0] port_bwr_data[PGT_PORTS];
  logic port_start_valid[PGT_PORTS];
  logic [2:0] port_start_class[PGT_PORTS];
  logic port_start_path[PGT_PORTS];

  always_comb begin
    for (int p = 0; p < PGT_PORTS; p++) begin
      alc_req[p] = port_alc_req[p];
      alc_first[p] = port_alc_first[p];
      alc_prev[p*10+:10] = port_alc_prev[p];
      bwr_valid[p] = port_bwr_valid[p];
      bwr_addr[p*13+:13] = port_bwr_addr[p];
      bwr_data[p*128+:128] = port_bwr_data[p];
      egr_start_valid[p] = port_start_valid[p];
      egr_start_class[p*3+:3] = port_start_class[p];
      egr_start_path[p] = port_start_path[p];
    end
  end

  pgt_buffer dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .alc_req            (alc_req),
      .alc_first          (alc_first),
      .alc_prev           (alc_prev),
      .alc_ack            (alc_ack),
      .alc_ok             (alc_ok),
      .alc_cell           (alc_cell),
      .bwr_valid          (bwr_valid),
      .bwr_ready          (bwr_ready),
      .bwr_addr           (bwr_addr),
      .bwr_data           (bwr_data),
      .cmt_valid          (cmt_valid),
      .cmt_ready          (cmt_ready),
      .cmt_data           (cmt_data),
      .q_nonempty         (q_nonempty),
      .q_head_len         (q_head_len),
      .q_head_rtag        (q_head_rtag),
      .q_head_seq_valid   (q_head_seq_valid),
      .egr_start_valid    (egr_start_valid),
      .egr_start_ready    (egr_start_ready),
      .egr_start_class    (egr_start_class),
      .egr_start_path     (egr_start_path),
      .ctx_busy           (ctx_busy),
      .txw_valid          (txw_valid),
      .txw_path           (txw_path),
      .txw_first          (txw_first),
      .txw_last           (txw_last),
      .txw_data           (txw_data),
      .txw_credit         (txw_credit),
      .txb_abort          (txb_abort),
      .cfg_port_enable    (cfg_port_enable),
      .cfg_queue_threshold(cfg_queue_threshold),
      .cfg_bank_low       (cfg_bank_low),
      .cfg_bank_high      (cfg_bank_high),
      .cfg_bank_wake_lead (cfg_bank_wake_lead),
      .cfg_bank_holdoff   (cfg_bank_holdoff),
      .bank_sleep         (bank_sleep),
      .bank_usable        (bank_usable),
      .free_cells         (free_cells),
      .free_desc          (free_desc),
      .evt_drop_queue     (evt_drop_queue),
      .evt_drop_desc      (evt_drop_desc),
      .evt_drop_no_port   (evt_drop_no_port),
      .evt_tx_frame       (evt_tx_frame)
  );

  // ------------------------------------------------------------------------
  // Test state

  string test_name;
  int failures;
  string first_failure;
  int next_id;

  frame_t write_queue[PGT_PORTS][$];
  bit writer_busy[PGT_PORTS];
  frame_t commit_queue[$];
  longint last_commit_cycle;

  int epoch;
  int refused;
  bit starter_on[PGT_PORTS];
  int drain_gap[PGT_PORTS];

  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    $display("[%0d] error: %s", cycle, reason);
  endfunction

  // ------------------------------------------------------------------------
  // Reference model
  //
  // A replica is dropped when its queue would pass the threshold, and passing
  // replicas take descriptors in port order while any are left. A frame left
  // without a replica counts as having no port only when its reduced mask was
  // empty. Every queue delivers in commit order. A kept replica counts in its
  // queue's cells from its commit until its last word is read, which the model
  // takes as the cycle the last word reaches the sink.

  frame_t expected[PGT_PORTS][PGT_CLASSES][$];
  int model_cells[PGT_QUEUES];
  int model_free_desc;
  int model_drop_queue[PGT_PORTS];
  int model_drop_desc[PGT_PORTS];
  int model_drop_no_port[PGT_PORTS];
  int seen_drop_queue[PGT_PORTS];
  int seen_drop_desc[PGT_PORTS];
  int seen_drop_no_port[PGT_PORTS];
  int seen_tx_frame[PGT_CONTEXTS];
  int started[PGT_CONTEXTS][$];
  int delivered[PGT_PORTS];
  int lost[PGT_PORTS];
  int kept_replicas;

  function automatic int path_of(int traffic_class);
    return (traffic_class >= 4) ? PGT_PATH_EXPRESS : PGT_PATH_PREEMPT;
  endfunction

  function automatic int frame_words(int length);
    return 1 + (length + 15) / 16;
  endfunction

  function automatic int frame_cells(int length);
    return (frame_words(length) + 7) / 8;
  endfunction

  function automatic logic [127:0] data_word(int id, int word);
    return {
      id[31:0], word[31:0], id[31:0] * 32'd7919 + word[31:0] * 32'd104729, 32'hC0DE_0000 ^ id
    };
  endfunction

  function automatic logic [127:0] header_word(frame_t f);
    logic [127:0] h;
    h = '0;
    h[PGT_HDR_TS_LSB+:32] = f.ts[31:0];
    h[PGT_HDR_LEN_LSB+:11] = f.length[10:0];
    h[PGT_HDR_SEQ_LSB+:16] = f.seq;
    h[PGT_HDR_SEQ_VALID] = f.seq_valid;
    h[PGT_HDR_RTAG] = f.rtag;
    h[PGT_HDR_VLAN] = f.vlan;
    h[PGT_HDR_STREAM_HIT] = f.stream_hit;
    h[PGT_HDR_HANDLE_LSB+:8] = f.handle;
    h[PGT_HDR_PORT_LSB+:3] = f.ingress[2:0];
    h[PGT_HDR_CLASS_LSB+:3] = f.traffic_class;
    return h;
  endfunction

  function automatic logic [161:0] commit_record(frame_t f);
    logic [161:0] r;
    r = '0;
    r[PGT_CMT_PORT_LSB+:3] = f.ingress[2:0];
    r[PGT_CMT_FIRST_LSB+:10] = f.first[9:0];
    r[PGT_CMT_CELLS_LSB+:4] = f.cells[3:0];
    r[PGT_CMT_LEN_LSB+:11] = f.length[10:0];
    r[PGT_CMT_STATUS_LSB+:3] = f.status;
    r[PGT_CMT_NS_LSB+:32] = f.ts[31:0];
    r[PGT_CMT_VID_LSB+:12] = f.vid;
    r[PGT_CMT_CLASS_LSB+:3] = f.traffic_class;
    r[PGT_CMT_VLAN] = f.vlan;
    r[PGT_CMT_RTAG] = f.rtag;
    r[PGT_CMT_SEQ_LSB+:16] = f.seq;
    r[PGT_CMT_MASK_LSB+:8] = f.mask;
    r[PGT_CMT_STREAM_HIT] = f.stream_hit;
    r[PGT_CMT_HANDLE_LSB+:8] = f.handle;
    r[PGT_CMT_SEQ_VALID] = f.seq_valid;
    return r;
  endfunction

  function automatic void model_commit(frame_t f);
    bit [7:0] reduced;
    bit [7:0] passing;
    int queue;
    if (f.status != PGT_STATUS_OK || f.cells == 0) return;
    reduced = f.mask & ~(8'd1 << f.ingress) & cfg_port_enable & ~txb_abort;
    if (reduced == 0) begin
      model_drop_no_port[f.ingress]++;
      return;
    end
    passing = 0;
    for (int p = 0; p < PGT_PORTS; p++) begin
      if (reduced[p]) begin
        queue = p * PGT_CLASSES + f.traffic_class;
        if (model_cells[queue] + f.cells > int'(cfg_queue_threshold[queue*11+:11])) begin
          model_drop_queue[p]++;
        end else begin
          passing[p] = 1'b1;
        end
      end
    end
    for (int p = 0; p < PGT_PORTS; p++) begin
      if (passing[p]) begin
        if (model_free_desc > 0) begin
          model_free_desc--;
          queue = p * PGT_CLASSES + f.traffic_class;
          model_cells[queue] += f.cells;
          expected[p][f.traffic_class].push_back(f);
          kept_replicas++;
        end else begin
          model_drop_desc[p]++;
        end
      end
    end
  endfunction

  function automatic void model_remove(int port, int traffic_class, bit delivered_frame);
    frame_t f;
    f = expected[port][traffic_class].pop_front();
    model_cells[port*PGT_CLASSES+traffic_class] -= f.cells;
    if (delivered_frame) delivered[port]++;
    else lost[port]++;
  endfunction

  // Check a frame read out against the head of its queue
  function automatic void model_check(int port, int path, logic [127:0] words[$]);
    frame_t f;
    int traffic_class;
    int context_index;
    context_index = port * PGT_PATHS + path;
    traffic_class = words[0][PGT_HDR_CLASS_LSB+:3];
    if (started[context_index].size() == 0) begin
      fail($sformatf("port %0d path %0d sent a frame that was never started", port, path));
      return;
    end
    if (started[context_index][0] != traffic_class) begin
      fail($sformatf(
           "port %0d path %0d sent class %0d, started class %0d",
           port,
           path,
           traffic_class,
           started[context_index][0]
           ));
    end
    void'(started[context_index].pop_front());
    if (expected[port][traffic_class].size() == 0) begin
      fail($sformatf(
           "port %0d class %0d sent a frame the model does not expect", port, traffic_class));
      return;
    end
    f = expected[port][traffic_class][0];
    if (words[0] !== header_word(f)) begin
      fail($sformatf(
           "port %0d class %0d header %h, expected frame %0d header %h",
           port,
           traffic_class,
           words[0],
           f.id,
           header_word(
               f
           )
           ));
    end else if (words.size() != frame_words(f.length)) begin
      fail($sformatf(
           "port %0d frame %0d has %0d words, expected %0d",
           port,
           f.id,
           words.size(),
           frame_words(
               f.length
           )
           ));
    end else begin
      for (int w = 1; w < words.size(); w++) begin
        if (words[w] !== data_word(f.id, w)) begin
          fail($sformatf("port %0d frame %0d word %0d is %h", port, f.id, w, words[w]));
          break;
        end
      end
    end
    model_remove(port, traffic_class, 1'b1);
  endfunction

  // ------------------------------------------------------------------------
  // Writers: allocate, write words, queue the commit

  task automatic send_frame(int p, frame_t f);
    int words;
    int cells;
    int prev;
    int cell_index;
    int got;
    int start_epoch;
    start_epoch = epoch;
    words = frame_words(f.length);
    cells = frame_cells(f.length);
    got = 0;
    prev = 0;
    if (f.status != PGT_STATUS_NO_CELL) begin
      for (int k = 0; k < cells; k++) begin
        port_alc_req[p]   <= 1'b1;
        port_alc_first[p] <= (k == 0);
        port_alc_prev[p]  <= prev[9:0];
        do @(posedge clk); while (!alc_ack[p] && epoch == start_epoch);
        port_alc_req[p] <= 1'b0;
        if (epoch != start_epoch) return;
        if (!alc_ok[p]) break;
        cell_index = alc_cell[p*10+:10];
        if (k == 0) f.first = cell_index;
        prev = cell_index;
        got++;
        for (int w = (k == 0) ? 1 : 8 * k; w < words && w < 8 * k + 8; w++) begin
          if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(posedge clk);
          port_bwr_valid[p] <= 1'b1;
          port_bwr_addr[p]  <= {cell_index[9:0], w[2:0]};
          port_bwr_data[p]  <= data_word(f.id, w);
          do @(posedge clk); while (!bwr_ready[p] && epoch == start_epoch);
          port_bwr_valid[p] <= 1'b0;
          if (epoch != start_epoch) return;
        end
      end
    end
    f.cells = got;
    if (f.status == PGT_STATUS_OK && got < cells) begin
      f.status = (got == 0) ? PGT_STATUS_NO_CELL : PGT_STATUS_TRUNCATED;
      refused++;
    end
    commit_queue.push_back(f);
  endtask

  task automatic writer(int p);
    frame_t f;
    forever begin
      @(posedge clk);
      if (rst_n && write_queue[p].size() != 0) begin
        writer_busy[p] = 1'b1;
        f = write_queue[p].pop_front();
        send_frame(p, f);
        writer_busy[p] = 1'b0;
      end
    end
  endtask

  // Commit arbiter stand-in, in the order the writers finish
  task automatic commit_driver();
    bit taken;
    forever begin
      @(posedge clk);
      taken = 1'b0;
      if (!rst_n) continue;
      if (cmt_valid && cmt_ready) begin
        model_commit(commit_queue.pop_front());
        last_commit_cycle = cycle;
        taken = 1'b1;
      end
      if (!cmt_valid || taken) begin
        if (commit_queue.size() != 0) begin
          cmt_valid <= 1'b1;
          cmt_data  <= commit_record(commit_queue[0]);
        end else begin
          cmt_valid <= 1'b0;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------------
  // Egress starters: highest non-empty class of a free path

  task automatic starter(int p);
    int chosen_class;
    int chosen_path;
    int turn;
    turn = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || !starter_on[p] || txb_abort[p] || !cfg_port_enable[p]) continue;
      chosen_class = -1;
      chosen_path  = 0;
      for (int k = 0; k < PGT_PATHS && chosen_class < 0; k++) begin
        int path;
        path = (turn + k) % PGT_PATHS;
        if (ctx_busy[p*PGT_PATHS+path]) continue;
        for (int c = PGT_CLASSES - 1; c >= 0; c--) begin
          if (path_of(c) == path && q_nonempty[p*PGT_CLASSES+c]) begin
            chosen_class = c;
            chosen_path  = path;
            break;
          end
        end
      end
      if (chosen_class < 0) continue;
      turn = 1 - chosen_path;
      port_start_valid[p] <= 1'b1;
      port_start_class[p] <= chosen_class[2:0];
      port_start_path[p]  <= chosen_path[0];
      begin
        int start_epoch;
        start_epoch = epoch;
        do @(posedge clk); while (!egr_start_ready[p] && epoch == start_epoch);
        port_start_valid[p] <= 1'b0;
        if (epoch != start_epoch) continue;
      end
      started[p*PGT_PATHS+chosen_path].push_back(chosen_class);
      model_free_desc++;
    end
  endtask

  // ------------------------------------------------------------------------
  // Transmit sink with a credit-returning FIFO per path

  logic [127:0] sink_words[PGT_CONTEXTS][$];
  bit sink_in_frame[PGT_CONTEXTS];
  int sink_level[PGT_CONTEXTS];
  int sink_timer[PGT_CONTEXTS];
  bit sink_hold[PGT_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      txw_credit <= '0;
      for (int i = 0; i < PGT_CONTEXTS; i++) begin
        sink_level[i] = 0;
        sink_timer[i] = 0;
        sink_in_frame[i] = 1'b0;
        sink_words[i].delete();
      end
    end else begin
      logic [15:0] pulse;
      pulse = '0;

      // Drain one word and return its credit
      for (int i = 0; i < PGT_CONTEXTS; i++) begin
        if (sink_timer[i] > 0) begin
          sink_timer[i]--;
        end else if (sink_level[i] > 0 && !txb_abort[i/PGT_PATHS] && !sink_hold[i/PGT_PATHS]) begin
          sink_level[i]--;
          pulse[i] = 1'b1;
          sink_timer[i] = drain_gap[i/PGT_PATHS] +
              ((drain_gap[i/PGT_PATHS] > 0) ? $urandom_range(0, 2) : 0);
        end
      end
      txw_credit <= pulse;

      // Collect the words of each frame
      for (int p = 0; p < PGT_PORTS; p++) begin
        if (txw_valid[p]) begin
          int i;
          i = p * PGT_PATHS + txw_path;
          sink_level[i]++;
          if (sink_level[i] > PGT_TXF_CREDITS) begin
            fail($sformatf("transmit FIFO of port %0d path %0d overflowed", p, txw_path));
          end
          if (txw_first) begin
            if (sink_in_frame[i]) fail($sformatf("port %0d header inside a frame", p));
            sink_in_frame[i] = 1'b1;
            sink_words[i].delete();
          end else if (!sink_in_frame[i]) begin
            fail($sformatf("port %0d data word outside a frame", p));
          end
          sink_words[i].push_back(txw_data);
          if (txw_last && sink_in_frame[i]) begin
            model_check(p, txw_path, sink_words[i]);
            sink_in_frame[i] = 1'b0;
          end
        end
      end

      // An abort loses the frames in progress on both paths
      for (int p = 0; p < PGT_PORTS; p++) begin
        if (txb_abort[p]) begin
          for (int path = 0; path < PGT_PATHS; path++) begin
            int i;
            i = p * PGT_PATHS + path;
            sink_in_frame[i] = 1'b0;
            sink_level[i] = 0;
            sink_timer[i] = 0;
            while (started[i].size() != 0) begin
              model_remove(p, started[i].pop_front(), 1'b0);
            end
          end
        end
      end
    end
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int p = 0; p < PGT_PORTS; p++) begin
        seen_drop_queue[p] += int'(evt_drop_queue[p]);
        seen_drop_desc[p] += int'(evt_drop_desc[p]);
        seen_drop_no_port[p] += int'(evt_drop_no_port[p]);
      end
      for (int i = 0; i < PGT_CONTEXTS; i++) seen_tx_frame[i] += int'(evt_tx_frame[i]);
    end
  end

  // ------------------------------------------------------------------------
  // Monitors for the conditions some tests must create

  bit trace;
  int release_run;
  int release_run_max;
  logic [9:0] release_last;
  int free_run;
  int free_run_max;
  int free_cells_min;
  int meet_count;
  int meet_queue;
  int read_won;
  int write_won;
  int header_won;
  int commit_waits;
  int disabled_for[PGT_PORTS];

  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (rst_n) begin
      // Print read grants on request
      if (trace && dut.buf_grant_valid) begin
        $display("[%0d] grant context %0d", cycle, dut.u_read.buf_grant_index);
      end

      // Measure runs of decrements of one count
      if (dut.buf_read_release_valid) begin
        if (release_run > 0 && dut.buf_read_release_first == release_last) release_run++;
        else release_run = 1;
        release_last = dut.buf_read_release_first;
        if (release_run > release_run_max) release_run_max = release_run;
      end else begin
        release_run = 0;
      end

      // Track the lowest free cell count
      if (free_cells < free_cells_min) free_cells_min = free_cells;

      // Measure runs of freed cells
      if (dut.buf_cell_free_valid) begin
        free_run++;
        if (free_run > free_run_max) free_run_max = free_run;
      end else begin
        free_run = 0;
      end

      // Count enqueue and dequeue meeting on the watched queue
      if (dut.buf_enq_valid && dut.buf_enq_ready && dut.buf_enq_queue == meet_queue[5:0] &&
          dut.buf_deq_valid[meet_queue/PGT_CLASSES] &&
          dut.buf_deq_class[(meet_queue/PGT_CLASSES)*3+:3] == meet_queue[2:0]) begin
        meet_count++;
      end

      // A port disabled long before no longer gets replicas
      for (int p = 0; p < PGT_PORTS; p++) begin
        disabled_for[p] = cfg_port_enable[p] ? 0 : disabled_for[p] + 1;
      end
      if (dut.buf_enq_valid && dut.buf_enq_ready && disabled_for[dut.buf_enq_queue[5:3]] > 64) begin
        fail($sformatf(
             "replica queued to port %0d, disabled for %0d cycles",
             dut.buf_enq_queue[5:3],
             disabled_for[dut.buf_enq_queue[5:3]]
             ));
      end

      // Count contested banks and commits held back by a bridge word
      if (dut.buf_pick_valid && dut.buf_grant_valid &&
          dut.buf_pick_bank == dut.buf_grant_bank) begin
        read_won++;
      end
      if (dut.buf_pick_valid && dut.buf_grant_denied && !dut.buf_hdr_valid) write_won++;
      if (dut.buf_hdr_valid && dut.buf_grant_denied) header_won++;
      if (dut.u_commit.buf_valid_s1 && dut.u_commit.buf_wait_s1) commit_waits++;
    end
  end

  // ------------------------------------------------------------------------
  // Bank sleep model
  //
  // The rules of buffer bank sleep, checked as the cells are granted. A bank
  // is usable exactly the wake lead after its sleep output falls. While
  // bank_track is set no cell is freed, so the granted count of each bank is
  // its allocated count, and then every grant comes from the lowest usable
  // bank with a free cell, a request is refused only with every cell taken,
  // and a bank is woken, lowest first, only below the low mark.

  localparam int BANK_RESET_LOW = 64;
  localparam int BANK_RESET_HIGH = 192;
  localparam int BANK_RESET_LEAD = 16;
  localparam int BANK_RESET_HOLDOFF = 64;

  bit bank_track;
  bit bank_full_seen;
  int bank_taken[PGT_BANKS];
  longint bank_fell_at[PGT_BANKS];
  longint bank_rose_at[PGT_BANKS];
  int sleep_log[$];
  logic [7:0] sleep_seen;
  logic [7:0] usable_seen;
  int model_awake_free;
  int bank_waits;

  function automatic int awake_free_model(logic [7:0] asleep);
    int total;
    total = 0;
    for (int b = 0; b < PGT_BANKS; b++) begin
      if (!asleep[b]) total += PGT_CELLS_PER_BANK - bank_taken[b];
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sleep_seen <= '0;
      usable_seen <= '1;
    end else begin
      // Check the wake lead and log sleep entries
      for (int b = 0; b < PGT_BANKS; b++) begin
        if (bank_sleep[b] && bank_usable[b]) fail($sformatf("bank %0d usable while asleep", b));
        if (sleep_seen[b] && !bank_sleep[b]) begin
          bank_fell_at[b] = cycle;
          if (bank_track) begin
            if (model_awake_free >= int'(cfg_bank_low)) begin
              fail($sformatf("bank %0d woken with %0d free cells awake, low mark %0d", b,
                             model_awake_free, cfg_bank_low));
            end
            for (int a = 0; a < b; a++) begin
              if (sleep_seen[a]) fail($sformatf("bank %0d woken before bank %0d", b, a));
            end
          end
          $display("[%0d] %s: bank %0d wakes", cycle, test_name, b);
        end
        if (!sleep_seen[b] && bank_sleep[b]) begin
          sleep_log.push_back(b);
          bank_rose_at[b] = cycle;
          if (bank_track && bank_taken[b] != 0) begin
            fail($sformatf("bank %0d sleeps holding %0d cells", b, bank_taken[b]));
          end
        end
        if (!usable_seen[b] && bank_usable[b] && cycle - bank_fell_at[b] != cfg_bank_wake_lead) begin
          fail($sformatf("bank %0d usable %0d cycles after waking, wake lead %0d", b,
                         cycle - bank_fell_at[b], cfg_bank_wake_lead));
        end
      end

      // Check each answer against the banks as they were at the grant
      for (int p = 0; p < PGT_PORTS; p++) begin
        if (alc_ack[p] && alc_ok[p]) begin
          int bank;
          bank = int'(alc_cell[p*10+7+:3]);
          if (bank_track) begin
            if (!usable_seen[bank]) fail($sformatf("cell granted from bank %0d, not usable", bank));
            for (int a = 0; a < bank; a++) begin
              if (usable_seen[a] && bank_taken[a] < PGT_CELLS_PER_BANK) begin
                fail($sformatf("cell granted from bank %0d while bank %0d has %0d free", bank, a,
                               PGT_CELLS_PER_BANK - bank_taken[a]));
              end
            end
          end
          bank_taken[bank]++;
        end else if (alc_ack[p] && bank_track) begin
          for (int b = 0; b < PGT_BANKS; b++) begin
            if (bank_taken[b] < PGT_CELLS_PER_BANK) begin
              fail($sformatf("cell refused to port %0d while bank %0d has %0d free", p, b,
                             PGT_CELLS_PER_BANK - bank_taken[b]));
            end
          end

          // Stop here, because the refused frame will return its cells
          bank_full_seen = 1'b1;
          bank_track = 1'b0;
        end
      end

      // Count requests held back while every usable bank is full
      if (bank_track && (alc_req & ~alc_ack) != 0) begin
        bit usable_free;
        usable_free = 1'b0;
        for (int b = 0; b < PGT_BANKS; b++) begin
          if (bank_usable[b] && bank_taken[b] < PGT_CELLS_PER_BANK) usable_free = 1'b1;
        end
        if (!usable_free) bank_waits++;
      end

      model_awake_free = awake_free_model(bank_sleep);
      sleep_seen <= bank_sleep;
      usable_seen <= bank_usable;
    end
  end

  // ------------------------------------------------------------------------
  // Helpers for the tests

  function automatic frame_t make_frame(int ingress, int length, bit [7:0] mask, int traffic_class);
    frame_t f;
    f.id = next_id++;
    f.ingress = ingress;
    f.length = length;
    f.cells = frame_cells(length);
    f.mask = mask;
    f.traffic_class = traffic_class[2:0];
    f.status = PGT_STATUS_OK;
    f.rtag = $urandom_range(0, 1);
    f.vlan = $urandom_range(0, 1);
    f.stream_hit = $urandom_range(0, 1);
    f.seq_valid = $urandom_range(0, 1);
    f.seq = $urandom();
    f.handle = $urandom();
    f.vid = $urandom();
    f.ts = {$urandom(), $urandom(), $urandom()};
    f.first = 0;
    return f;
  endfunction

  function automatic int random_length();
    case ($urandom_range(
        0, 5
    ))
      0: return PGT_FRAME_MIN;
      1: return 64;
      2: return PGT_FRAME_MAX;
      3: return $urandom_range(PGT_FRAME_MIN, 256);
      default: return $urandom_range(PGT_FRAME_MIN, PGT_FRAME_MAX);
    endcase
  endfunction

  function automatic bit [7:0] random_mask(int ingress, int most);
    bit [7:0] mask;
    int want;
    want = $urandom_range(1, most);
    mask = 0;
    while ($countones(
        mask
    ) < want) begin
      int p;
      p = $urandom_range(0, PGT_PORTS - 1);
      if (p != ingress) mask[p] = 1'b1;
    end
    return mask;
  endfunction

  task automatic queue_frame(frame_t f);
    write_queue[f.ingress].push_back(f);
  endtask

  // Keep the writers fed without building long backlogs
  task automatic pace(int limit);
    int waiting;
    forever begin
      waiting = commit_queue.size();
      for (int p = 0; p < PGT_PORTS; p++) waiting += write_queue[p].size();
      if (waiting < limit) break;
      @(posedge clk);
    end
  endtask

  function automatic bit writers_idle();
    for (int p = 0; p < PGT_PORTS; p++) begin
      if (write_queue[p].size() != 0 || writer_busy[p]) return 1'b0;
    end
    return commit_queue.size() == 0 && !cmt_valid;
  endfunction

  // Wait until every commit has passed the buffer's commit steps
  task automatic settle_commits();
    while (!writers_idle()) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  function automatic int outstanding();
    int total;
    total = 0;
    for (int p = 0; p < PGT_PORTS; p++) begin
      for (int c = 0; c < PGT_CLASSES; c++) total += expected[p][c].size();
    end
    return total;
  endfunction

  task automatic set_starters(bit on);
    for (int p = 0; p < PGT_PORTS; p++) starter_on[p] = on;
  endtask

  // Drain everything and check that the buffer is back to empty
  task automatic drain_and_audit();
    longint start;
    $display("[%0d] %s: draining %0d frames", cycle, test_name, outstanding());
    settle_commits();
    set_starters(1'b1);
    for (int p = 0; p < PGT_PORTS; p++) if (drain_gap[p] > 4) drain_gap[p] = 4;
    start = cycle;
    while (outstanding() != 0 && cycle - start < 200_000) @(posedge clk);
    if (outstanding() != 0) fail($sformatf("%0d frames never came out", outstanding()));
    repeat (200) @(posedge clk);
    $display("[%0d] %s: audit", cycle, test_name);
    if (free_cells != PGT_CELLS) fail($sformatf("free_cells is %0d after the drain", free_cells));
    if (free_desc != PGT_DESCRIPTORS)
      fail($sformatf("free_desc is %0d after the drain", free_desc));
    if (dut.u_buffer_chk.shadow_free() != PGT_CELLS) begin
      fail($sformatf("checker holds %0d free cells", dut.u_buffer_chk.shadow_free()));
    end
    if (q_nonempty != 0) fail($sformatf("queues not empty: %h", q_nonempty));
    if (ctx_busy != 0) fail($sformatf("contexts still busy: %h", ctx_busy));
    if (dut.u_buffer_chk.errors != 0) begin
      fail($sformatf(
           "checker reported %0d errors, last: %s",
           dut.u_buffer_chk.errors,
           dut.u_buffer_chk.last_error
           ));
    end
    for (int p = 0; p < PGT_PORTS; p++) begin
      if (seen_drop_queue[p] != model_drop_queue[p]) begin
        fail($sformatf(
             "port %0d queue drops %0d, model %0d", p, seen_drop_queue[p], model_drop_queue[p]));
      end
      if (seen_drop_desc[p] != model_drop_desc[p]) begin
        fail($sformatf(
             "port %0d descriptor drops %0d, model %0d", p, seen_drop_desc[p], model_drop_desc[p]));
      end
      if (seen_drop_no_port[p] != model_drop_no_port[p]) begin
        fail($sformatf(
             "port %0d no-port drops %0d, model %0d", p, seen_drop_no_port[p], model_drop_no_port[p]
             ));
      end
      if (seen_tx_frame[2*p] + seen_tx_frame[2*p+1] != delivered[p]) begin
        fail($sformatf(
             "port %0d frame events %0d, frames checked %0d",
             p,
             seen_tx_frame[2*p] + seen_tx_frame[2*p+1],
             delivered[p]
             ));
      end
    end
    $display("[%0d] %s: commits waited %0d cycles for a held word", cycle, test_name, commit_waits);
    for (int p = 0; p < PGT_PORTS; p++) begin
      $display("[%0d] %s: port %0d delivered %0d frames, lost %0d", cycle, test_name, p,
               delivered[p], lost[p]);
    end
  endtask

  // ------------------------------------------------------------------------
  // Tests

  task automatic test_replicate();
    int replicated;
    replicated = 0;
    for (int p = 0; p < PGT_PORTS; p++) drain_gap[p] = $urandom_range(0, 6);
    set_starters(1'b1);
    for (int n = 0; n < 400; n++) begin
      frame_t f;
      int ingress;
      ingress = $urandom_range(0, PGT_PORTS - 1);
      f = make_frame(ingress, random_length(), random_mask(ingress, 4), $urandom_range(0, 7));
      if ($countones(f.mask) > 1) replicated++;
      pace(16);
      queue_frame(f);
      if (n % 100 == 99) $display("[%0d] %s: %0d frames queued", cycle, test_name, n + 1);
    end
    drain_and_audit();
    if (replicated == 0) fail("no frame was replicated");
  endtask

  task automatic test_order();
    drain_gap[5] = 2;
    set_starters(1'b1);
    for (int n = 0; n < 300; n++) begin
      int ingress;
      ingress = $urandom_range(0, 4);
      pace(12);
      queue_frame(make_frame(ingress, random_length(), 8'h20, 3));
      if (n % 100 == 99) $display("[%0d] %s: %0d frames queued", cycle, test_name, n + 1);
    end
    drain_and_audit();
    $display("[%0d] %s: %0d frames cut short for want of a cell", cycle, test_name, refused);
    if (delivered[5] != 300 - refused) begin
      fail($sformatf("port 5 delivered %0d of %0d", delivered[5], 300 - refused));
    end
  endtask

  task automatic test_burst7();
    int runs;
    runs = 0;
    for (int p = 0; p < PGT_PORTS; p++) drain_gap[p] = 0;

    // One broadcast per round, so no new frame start cuts into the last words
    for (int round = 0; round < 16; round++) begin
      int ingress;
      ingress = round % PGT_PORTS;
      set_starters(1'b0);
      queue_frame(make_frame(ingress, 64, ~(8'd1 << ingress), 7));
      settle_commits();
      release_run_max = 0;
      set_starters(1'b1);
      while (outstanding() != 0) @(posedge clk);
      repeat (20) @(posedge clk);
      $display("[%0d] %s: round %0d from port %0d, longest run of decrements of one count %0d",
               cycle, test_name, round, ingress, release_run_max);
      if (release_run_max >= 7) runs++;
    end
    drain_and_audit();
    if (runs == 0) fail("no round decremented one count seven cycles in a row");
  endtask

  task automatic test_enq_deq();
    // Drain slowly, so the queue holds frames whenever one is taken
    meet_queue   = 2 * PGT_CLASSES + 1;
    drain_gap[2] = 5;
    set_starters(1'b1);
    for (int n = 0; n < 300; n++) begin
      int ingress;
      do ingress = $urandom_range(0, 5); while (ingress == 2);
      pace(10);
      queue_frame(make_frame(ingress, PGT_FRAME_MIN, 8'h04, 1));
    end
    drain_and_audit();
    $display("[%0d] %s: enqueue and dequeue met on one queue %0d times", cycle, test_name,
             meet_count);
    if (meet_count == 0) fail("enqueue and dequeue never met on one queue");
  endtask

  task automatic test_threshold();
    cfg_queue_threshold[(3*PGT_CLASSES+2)*11+:11] = 11'd6;
    set_starters(1'b1);
    starter_on[3] = 1'b0;
    for (int n = 0; n < 6; n++) queue_frame(make_frame(0, 200, 8'h18, 2));
    settle_commits();
    $display("[%0d] %s: queue drops at port 3 %0d, model %0d", cycle, test_name,
             seen_drop_queue[3], model_drop_queue[3]);
    if (model_drop_queue[3] != 3) fail("model did not drop three replicas at port 3");
    if (expected[4][2].size() + delivered[4] != 6) fail("twins at port 4 are missing");
    drain_and_audit();
    if (delivered[4] != 6 || delivered[3] != 3) begin
      fail($sformatf("delivered %0d at port 3 and %0d at port 4", delivered[3], delivered[4]));
    end
  endtask

  task automatic test_desc_exhaust();
    set_starters(1'b0);
    for (int n = 0; n < 300; n++) begin
      pace(8);
      queue_frame(make_frame(0, PGT_FRAME_MIN, 8'hFE, 5));
    end
    settle_commits();
    $display("[%0d] %s: free_desc %0d, model %0d", cycle, test_name, free_desc, model_free_desc);
    if (free_desc != 0 || model_free_desc != 0) fail("descriptors were not exhausted");
    drain_and_audit();
  endtask

  task automatic test_free_walker();
    set_starters(1'b1);
    for (int n = 0; n < 60; n++) begin
      frame_t f;
      int ingress;
      ingress = $urandom_range(0, PGT_PORTS - 1);
      case (n % 3)
        0: f = make_frame(ingress, PGT_FRAME_MAX, 8'd1 << ingress, 0);
        1: begin
          f = make_frame(ingress, PGT_FRAME_MAX, random_mask(ingress, 3), 0);
          f.status = PGT_STATUS_RX_ERROR;
        end
        default: f = make_frame(ingress, random_length(), random_mask(ingress, 3), 6);
      endcase
      pace(12);
      queue_frame(f);
    end
    drain_and_audit();
    $display("[%0d] %s: longest run of freed cells %0d", cycle, test_name, free_run_max);
    if (free_run_max < PGT_FRAME_CELLS_MAX) begin
      fail($sformatf("longest run of freed cells %0d, wanted %0d", free_run_max, PGT_FRAME_CELLS_MAX
           ));
    end
  endtask

  task automatic test_bank_conflict();
    for (int p = 0; p < PGT_PORTS; p++) drain_gap[p] = 0;
    set_starters(1'b1);
    for (int n = 0; n < 320; n++) begin
      int ingress;
      ingress = n % PGT_PORTS;
      pace(24);
      queue_frame(
          make_frame(
          ingress, $urandom_range(800, PGT_FRAME_MAX), random_mask(ingress, 3), $urandom_range(0, 7)
          ));
      if (n % 80 == 79) $display("[%0d] %s: %0d frames queued", cycle, test_name, n + 1);
    end
    drain_and_audit();
    $display("[%0d] %s: contested banks won by reads %0d, by writes %0d, by headers %0d", cycle,
             test_name, read_won, write_won, header_won);
    if (read_won == 0 || write_won == 0) fail("reads and writes did not both win a contested bank");
  endtask

  // Broadcasts of three cells with every sink stalled, so the descriptors run
  // out while each path still holds the one frame it started. Commits without
  // cells are mixed in and must neither free nor queue anything.
  task automatic test_desc_count();
    int offered;
    int empty_commits;
    int seen_total;
    offered = 0;
    empty_commits = 0;
    for (int p = 0; p < PGT_PORTS; p++) sink_hold[p] = 1'b1;
    set_starters(1'b1);

    // Flood from port 0
    for (int n = 0; n < 300; n++) begin
      pace(8);
      queue_frame(make_frame(0, 260, 8'hFF, 5));
      offered++;
      if (n % 25 == 12) begin
        frame_t f;
        f = make_frame(0, 260, 8'hFF, 5);
        f.status = (n % 50 == 12) ? PGT_STATUS_NO_CELL : PGT_STATUS_TRUNCATED;
        f.cells = 0;
        commit_queue.push_back(f);
        empty_commits++;
      end
      if (n % 100 == 99) begin
        $display("[%0d] %s: %0d frames queued, free_desc %0d, free_cells %0d", cycle, test_name,
                 n + 1, free_desc, free_cells);
      end
    end
    settle_commits();

    // Check the counts with the sinks still stalled
    seen_total = 0;
    for (int p = 0; p < PGT_PORTS; p++) seen_total += seen_drop_desc[p];
    $display("[%0d] %s: %0d frames and %0d empty commits, free_desc %0d, model %0d", cycle,
             test_name, offered, empty_commits, free_desc, model_free_desc);
    $display("[%0d] %s: %0d descriptor drops, lowest free_cells %0d, %0d refused cells", cycle,
             test_name, seen_total, free_cells_min, refused);
    if (free_desc != model_free_desc) fail("free_desc differs from the model after the flood");
    if (seen_total == 0) fail("no replica was dropped for want of a descriptor");
    if (refused != 0) fail("cells ran out during the flood");
    for (int p = 1; p < PGT_PORTS; p++) begin
      if (seen_drop_desc[p] != model_drop_desc[p]) begin
        fail($sformatf(
             "port %0d descriptor drops %0d after the flood, model %0d",
             p,
             seen_drop_desc[p],
             model_drop_desc[p]
             ));
      end
    end

    // Release the sinks and account for every replica
    for (int p = 0; p < PGT_PORTS; p++) sink_hold[p] = 1'b0;
    drain_and_audit();
    for (int p = 1; p < PGT_PORTS; p++) begin
      $display("[%0d] %s: port %0d sent %0d and dropped %0d of %0d", cycle, test_name, p,
               delivered[p], seen_drop_desc[p], offered);
      if (delivered[p] + seen_drop_desc[p] != offered) begin
        fail($sformatf(
             "port %0d sent %0d and dropped %0d, offered %0d",
             p,
             delivered[p],
             seen_drop_desc[p],
             offered
             ));
      end
    end
  endtask

  // Short frames from one bridge while seven others keep the write port busy,
  // so their last words sit in the write arbiter when the commit arrives
  task automatic test_held_word();
    for (int p = 0; p < PGT_PORTS; p++) drain_gap[p] = 0;
    set_starters(1'b1);
    fork
      for (int n = 0; n < 200; n++) begin
        pace(40);
        queue_frame(make_frame(0, 64, 8'h02, 7));
      end
      for (int n = 0; n < 140; n++) begin
        int ingress;
        ingress = 1 + n % (PGT_PORTS - 1);
        pace(40);
        queue_frame(make_frame(
                    ingress, PGT_FRAME_MAX, random_mask(ingress, 2) & 8'hFC, $urandom_range(0, 3)));
      end
    join
    drain_and_audit();
    if (commit_waits == 0) fail("no commit waited for a held word");
  endtask

  task automatic test_bad_status();
    bit [2:0] statuses[7] = '{
        PGT_STATUS_OK,
        PGT_STATUS_RX_ERROR,
        PGT_STATUS_RUNT,
        PGT_STATUS_OVERSIZE,
        PGT_STATUS_TRUNCATED,
        PGT_STATUS_NO_CELL,
        PGT_STATUS_FRER_DISCARD
    };
    set_starters(1'b1);
    for (int n = 0; n < 140; n++) begin
      frame_t f;
      int ingress;
      ingress = $urandom_range(0, PGT_PORTS - 1);
      f = make_frame(ingress, random_length(), random_mask(ingress, 4), $urandom_range(0, 7));
      f.status = statuses[n%7];
      pace(12);
      queue_frame(f);
    end
    drain_and_audit();
  endtask

  task automatic test_abort();
    int aborts;
    drain_gap[1] = 10;
    set_starters(1'b1);
    aborts = 0;
    fork
      begin
        for (int n = 0; n < 60; n++) begin
          int ingress;
          do ingress = $urandom_range(0, 3); while (ingress == 1);
          pace(6);
          queue_frame(make_frame(
                      ingress, $urandom_range(900, PGT_FRAME_MAX), 8'h02, $urandom_range(0, 7)));
        end
      end
      begin
        for (int k = 0; k < 3; k++) begin
          repeat (1500) @(posedge clk);
          while (!(sink_in_frame[2] || sink_in_frame[3])) @(posedge clk);
          $display("[%0d] %s: abort port 1 in mid-frame", cycle, test_name);
          txb_abort[1] <= 1'b1;
          repeat (25) @(posedge clk);
          txb_abort[1] <= 1'b0;
          aborts++;
        end
      end
    join
    drain_and_audit();
    if (lost[1] == 0) fail("no frame was cut by the abort");
    if (delivered[1] == 0) fail("nothing delivered after the aborts");
  endtask

  task automatic test_flush();
    int earlier;
    int quiet;
    set_starters(1'b1);
    starter_on[6] = 1'b0;
    for (int n = 0; n < 40; n++) begin
      pace(8);
      queue_frame(make_frame($urandom_range(0, 3), random_length(), 8'h60, $urandom_range(0, 7)));
    end
    settle_commits();
    $display("[%0d] %s: disabling port 6 with %0d frames queued", cycle, test_name, outstanding());
    cfg_port_enable[6] <= 1'b0;
    for (int c = 0; c < PGT_CLASSES; c++) begin
      while (expected[6][c].size() != 0) begin
        model_remove(6, c, 1'b0);
        model_free_desc++;
      end
    end
    earlier = delivered[6];

    // A head is refetched for two cycles after each flush, so wait for a quiet spell
    quiet   = 0;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = (q_nonempty[6*PGT_CLASSES+:PGT_CLASSES] == 0) ? quiet + 1 : 0;
    end
    $display("[%0d] %s: port 6 flushed, %0d frames lost", cycle, test_name, lost[6]);
    if (lost[6] == 0) fail("nothing was flushed");

    // Commit frames that still name the disabled port
    for (int n = 0; n < 10; n++) queue_frame(make_frame(1, random_length(), 8'h60, 5));
    settle_commits();
    if (q_nonempty[6*PGT_CLASSES+:PGT_CLASSES] != 0) fail("a disabled port was given a replica");
    cfg_port_enable[6] <= 1'b1;
    starter_on[6] = 1'b1;
    repeat (5) @(posedge clk);
    for (int n = 0; n < 10; n++) queue_frame(make_frame(2, random_length(), 8'h40, 4));
    drain_and_audit();
    if (delivered[6] != earlier + 10) fail("port 6 did not deliver after it came back");
  endtask

  task automatic test_reset();
    set_starters(1'b1);
    for (int p = 0; p < PGT_PORTS; p++) drain_gap[p] = $urandom_range(0, 4);
    for (int n = 0; n < 120; n++) begin
      int ingress;
      ingress = $urandom_range(0, PGT_PORTS - 1);
      queue_frame(make_frame(ingress, random_length(), random_mask(ingress, 4), $urandom_range(0, 7)
                  ));
    end
    repeat (2000) @(posedge clk);
    $display("[%0d] %s: core reset with %0d frames in the model", cycle, test_name, outstanding());

    // Ask for a cell in the first cycle out of reset
    reset_all(1'b1);
    do @(posedge clk); while (!alc_ack[3]);
    port_alc_req[3] <= 1'b0;
    $display("[%0d] %s: first allocation after reset, ok %0d cell %0d", cycle, test_name,
             alc_ok[3], alc_cell[3*10+:10]);
    if (!alc_ok[3]) fail("allocation right after reset was refused");
    begin
      frame_t f;
      f = make_frame(3, 64, 8'h01, 0);
      f.first = alc_cell[3*10+:10];
      f.cells = 1;
      f.status = PGT_STATUS_RX_ERROR;
      commit_queue.push_back(f);
    end
    set_starters(1'b1);
    for (int n = 0; n < 100; n++) begin
      int ingress;
      ingress = $urandom_range(0, PGT_PORTS - 1);
      pace(12);
      queue_frame(make_frame(ingress, random_length(), random_mask(ingress, 4), $urandom_range(0, 7)
                  ));
    end
    drain_and_audit();
  endtask

  // ------------------------------------------------------------------------
  // Bank sleep tests

  // Check that the idle buffer keeps the marks with banks 0 and 1, the rest
  // going to sleep highest first once the hold-off has passed
  task automatic check_idle_banks(longint since);
    if (bank_sleep != 8'hFC || bank_usable != 8'h03) begin
      fail($sformatf("idle banks: sleep %h usable %h, expected fc and 03", bank_sleep, bank_usable));
    end
    for (int k = 1; k < sleep_log.size(); k++) begin
      if (sleep_log[k] > sleep_log[k-1]) begin
        fail($sformatf("bank %0d slept after bank %0d", sleep_log[k], sleep_log[k-1]));
      end
    end
    for (int b = 2; b < PGT_BANKS; b++) begin
      if (bank_rose_at[b] - since < cfg_bank_holdoff) begin
        fail($sformatf("bank %0d slept %0d cycles after going idle, hold-off %0d", b,
                       bank_rose_at[b] - since, cfg_bank_holdoff));
      end
    end
  endtask

  task automatic test_bank_idle();
    longint start;
    start = cycle;
    bank_track = 1'b1;
    repeat (4) @(posedge clk);
    if (bank_sleep != 0) fail($sformatf("banks %h asleep before the hold-off", bank_sleep));
    repeat (200) @(posedge clk);
    $display("[%0d] %s: sleep %h usable %h, slept in order %p", cycle, test_name, bank_sleep,
             bank_usable, sleep_log);
    check_idle_banks(start);
    if (sleep_log.size() != 6) fail($sformatf("%0d banks went to sleep, expected 6", sleep_log.size()));
    if (free_cells != PGT_CELLS) fail($sformatf("free_cells %0d", free_cells));
  endtask

  // Fill the whole buffer with frames held in their queues, then drain it
  task automatic test_bank_fill();
    int offered;
    int cells;
    repeat (200) @(posedge clk);
    bank_track = 1'b1;
    offered = 0;
    cells = 0;
    while (cells < PGT_CELLS + 20 && !bank_full_seen) begin
      frame_t f;
      int ingress;
      ingress = $urandom_range(0, PGT_PORTS - 1);
      f = make_frame(ingress, 1518, 8'h01 << ((ingress + 1) % PGT_PORTS), $urandom_range(0, 7));
      cells += frame_cells(f.length);
      pace(8);
      queue_frame(f);
      offered++;
    end
    settle_commits();
    $display("[%0d] %s: %0d frames offered, %0d refused, sleep %h usable %h, %0d cycles waited",
             cycle, test_name, offered, refused, bank_sleep, bank_usable, bank_waits);
    if (!bank_full_seen || refused == 0) fail("no request was refused with the buffer full");
    if (bank_waits == 0) fail("no request waited for a waking bank");
    bank_track = 1'b0;
    drain_and_audit();
    sleep_log.delete();
    repeat (200) @(posedge clk);
    $display("[%0d] %s: after the drain sleep %h usable %h", cycle, test_name, bank_sleep,
             bank_usable);
    if ($countones(bank_sleep) != 6 || bank_usable != ~bank_sleep) begin
      fail($sformatf("drained banks: sleep %h usable %h, expected two banks awake", bank_sleep,
                     bank_usable));
    end
  endtask

  // Restart a hold-off by an allocation, let every bank sleep, then wake one
  // for a waiting request
  task automatic test_bank_holdoff();
    longint granted_at;
    frame_t f;
    cfg_bank_low <= 11'd0;
    cfg_bank_high <= 11'd0;
    cfg_bank_holdoff <= 8'd200;
    cfg_bank_wake_lead <= 8'd40;
    repeat (100) @(posedge clk);

    // Take one cell from bank 0 and give it back through a bad frame
    port_alc_req[2]   <= 1'b1;
    port_alc_first[2] <= 1'b1;
    do @(posedge clk); while (!alc_ack[2]);
    port_alc_req[2] <= 1'b0;
    granted_at = cycle;
    if (!alc_ok[2]) begin
      fail("first request refused with every bank awake");
      return;
    end
    f = make_frame(2, 64, 8'h08, 0);
    f.first = alc_cell[2*10+:10];
    f.cells = 1;
    f.status = PGT_STATUS_RX_ERROR;
    commit_queue.push_back(f);
    $display("[%0d] %s: cell %0d taken and returned", cycle, test_name, f.first);
    repeat (600) @(posedge clk);
    $display("[%0d] %s: sleep %h, slept in order %p", cycle, test_name, bank_sleep, sleep_log);
    if (bank_sleep != 8'hFF) fail($sformatf("banks %h asleep with both marks at 0", bank_sleep));
    if (bank_rose_at[0] < granted_at + 200) begin
      fail($sformatf("bank 0 slept %0d cycles after its allocation, hold-off 200",
                     bank_rose_at[0] - granted_at));
    end
    for (int b = 1; b < PGT_BANKS; b++) begin
      if (bank_rose_at[b] > bank_rose_at[0]) fail($sformatf("bank %0d slept after bank 0", b));
    end

    // No bank is usable or waking, so a request fails at once
    bank_track = 1'b1;
    port_alc_req[4]   <= 1'b1;
    port_alc_first[4] <= 1'b1;
    do @(posedge clk); while (!alc_ack[4]);
    port_alc_req[4] <= 1'b0;
    if (alc_ok[4]) fail("cell granted with every bank asleep");
    bank_track = 1'b0;

    // Raise the low mark, so bank 0 wakes and the request waits for it
    cfg_bank_low <= 11'd64;
    cfg_bank_high <= 11'd64;
    @(posedge clk);
    port_alc_req[4]   <= 1'b1;
    port_alc_first[4] <= 1'b1;
    do @(posedge clk); while (!alc_ack[4]);
    port_alc_req[4] <= 1'b0;
    $display("[%0d] %s: request answered ok %0d cell %0d, %0d cycles after bank 0 woke", cycle,
             test_name, alc_ok[4], alc_cell[4*10+:10], cycle - bank_fell_at[0]);
    if (!alc_ok[4]) fail("request refused while bank 0 was waking");
    else if (alc_cell[4*10+7+:3] != 3'd0) fail("cell not taken from bank 0");
    if (cycle - bank_fell_at[0] <= 40) fail("cell granted within the wake lead");
    if (bank_sleep != 8'hFE) fail($sformatf("banks %h asleep, expected fe", bank_sleep));
    f = make_frame(4, 64, 8'h08, 0);
    f.first = alc_cell[4*10+:10];
    f.cells = 1;
    f.status = PGT_STATUS_RX_ERROR;
    commit_queue.push_back(f);
    settle_commits();
    repeat (100) @(posedge clk);
    if (free_cells != PGT_CELLS) fail($sformatf("free_cells %0d at the end", free_cells));
  endtask

  // ------------------------------------------------------------------------
  // Run one test from reset

  task automatic reset_all(bit request_at_release = 1'b0);
    epoch++;
    rst_n <= 1'b0;
    cmt_valid <= 1'b0;
    cmt_data <= '0;
    txb_abort <= '0;
    cfg_port_enable <= '1;
    cfg_queue_threshold <= {PGT_QUEUES{11'(THRESHOLD_MAX)}};
    cfg_bank_low <= 11'(BANK_RESET_LOW);
    cfg_bank_high <= 11'(BANK_RESET_HIGH);
    cfg_bank_wake_lead <= 8'(BANK_RESET_LEAD);
    cfg_bank_holdoff <= 8'(BANK_RESET_HOLDOFF);
    bank_track = 1'b0;
    bank_full_seen = 1'b0;
    bank_waits = 0;
    sleep_log.delete();
    for (int b = 0; b < PGT_BANKS; b++) begin
      bank_taken[b] = 0;
      bank_fell_at[b] = 0;
      bank_rose_at[b] = 0;
    end
    for (int p = 0; p < PGT_PORTS; p++) begin
      port_alc_req[p] <= 1'b0;
      port_alc_first[p] <= 1'b0;
      port_alc_prev[p] <= '0;
      port_bwr_valid[p] <= 1'b0;
      port_bwr_addr[p] <= '0;
      port_bwr_data[p] <= '0;
      port_start_valid[p] <= 1'b0;
      port_start_class[p] <= '0;
      port_start_path[p] <= 1'b0;
      starter_on[p] = 1'b0;
      drain_gap[p]  = 0;
      sink_hold[p]  = 1'b0;
      write_queue[p].delete();
      writer_busy[p] = 1'b0;
      model_drop_queue[p] = 0;
      model_drop_desc[p] = 0;
      model_drop_no_port[p] = 0;
      seen_drop_queue[p] = 0;
      seen_drop_desc[p] = 0;
      seen_drop_no_port[p] = 0;
      delivered[p] = 0;
      lost[p] = 0;
      for (int c = 0; c < PGT_CLASSES; c++) expected[p][c].delete();
    end
    for (int i = 0; i < PGT_CONTEXTS; i++) begin
      started[i].delete();
      seen_tx_frame[i] = 0;
    end
    for (int q = 0; q < PGT_QUEUES; q++) model_cells[q] = 0;
    model_free_desc = PGT_DESCRIPTORS;
    commit_queue.delete();
    kept_replicas = 0;
    refused = 0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    if (request_at_release) begin
      port_alc_req[3]   <= 1'b1;
      port_alc_first[3] <= 1'b1;
    end else begin
      @(posedge clk);
    end
  endtask

  task automatic run_test(string name);
    test_name = name;
    $display("[%0d] %s: start", cycle, name);
    case (name)
      "replicate": test_replicate();
      "order": test_order();
      "burst7": test_burst7();
      "enq_deq": test_enq_deq();
      "threshold": test_threshold();
      "desc_exhaust": test_desc_exhaust();
      "free_walker": test_free_walker();
      "bank_conflict": test_bank_conflict();
      "bad_status": test_bad_status();
      "abort": test_abort();
      "flush": test_flush();
      "reset": test_reset();
      "held_word": test_held_word();
      "desc_count": test_desc_count();
      "bank_idle": test_bank_idle();
      "bank_fill": test_bank_fill();
      "bank_holdoff": test_bank_holdoff();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Stop a test that hangs
  initial begin
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycle);
        $finish;
      end
    end
  end

  initial begin
    string name;
    int seed;
    cycle = 0;
    failures = 0;
    next_id = 1;
    release_run = 0;
    release_run_max = 0;
    free_run = 0;
    free_run_max = 0;
    free_cells_min = PGT_CELLS;
    meet_count = 0;
    meet_queue = 0;
    read_won = 0;
    write_won = 0;
    header_won = 0;
    commit_waits = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "replicate";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (name[k]) seed = seed * 31 + int'(name[k]);
    void'($urandom(seed));
    test_name = name;
    for (int p = 0; p < PGT_PORTS; p++) begin
      automatic int port = p;
      fork
        writer(port);
        starter(port);
      join_none
    end
    fork
      commit_driver();
    join_none
    reset_all();
    run_test(name);
    if (failures == 0) $display("PASS %s", name);
    else $display("FAIL %s: %s", name, first_failure);
    $finish;
  end

endmodule
