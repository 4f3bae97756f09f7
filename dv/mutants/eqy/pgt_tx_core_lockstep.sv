// Transmit editor lockstep miter

module pgt_tx_core_lockstep (
    input         clk,
    input         rst_n,
    input         word_valid,
    input         word_first,
    input         word_last,
    input [127:0] word_data,
    input         word_timed,
    input [ 77:0] word_release,
    input         cfg_backbone,
    input [  4:0] read_count_gray
);

  wire         gold_fifo_valid;
  wire [132:0] gold_fifo_data;
  wire         gold_desc_valid;
  wire [120:0] gold_desc_data;
  wire         gold_credit;
  wire         gate_fifo_valid;
  wire [132:0] gate_fifo_data;
  wire         gate_desc_valid;
  wire [120:0] gate_desc_data;
  wire         gate_credit;

  pgt_tx_core gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (word_valid),
      .word_first     (word_first),
      .word_last      (word_last),
      .word_data      (word_data),
      .word_timed     (word_timed),
      .word_release   (word_release),
      .cfg_backbone   (cfg_backbone),
      .fifo_wr_valid  (gold_fifo_valid),
      .fifo_wr_data   (gold_fifo_data),
      .desc_wr_valid  (gold_desc_valid),
      .desc_wr_data   (gold_desc_data),
      .read_count_gray(read_count_gray),
      .credit         (gold_credit)
  );

  pgt_tx_core_gate gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (word_valid),
      .word_first     (word_first),
      .word_last      (word_last),
      .word_data      (word_data),
      .word_timed     (word_timed),
      .word_release   (word_release),
      .cfg_backbone   (cfg_backbone),
      .fifo_wr_valid  (gate_fifo_valid),
      .fifo_wr_data   (gate_fifo_data),
      .desc_wr_valid  (gate_desc_valid),
      .desc_wr_data   (gate_desc_data),
      .read_count_gray(read_count_gray),
      .credit         (gate_credit)
  );

  // Note a frame whose last word has passed and whose next header has not.
  // A word without a header since the reset belongs to no frame.
  reg open;
  reg ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open  <= 1'b0;
      ended <= 1'b0;
    end else if (word_valid && word_first) begin
      open  <= 1'b1;
      ended <= 1'b0;
    end else if (word_valid && word_last && open) begin
      open  <= 1'b0;
      ended <= 1'b1;
    end
  end

  // Compare every register but the frame flag
  wire same_frame = (gold.txc_mode == gate.txc_mode) &&
      (gold.txc_after_vlan == gate.txc_after_vlan) && (gold.txc_position == gate.txc_position) &&
      (gold.txc_rtag == gate.txc_rtag) && (gold.txc_last_m1 == gate.txc_last_m1) &&
      (gold.txc_spill == gate.txc_spill) && (gold.txc_spill_m1 == gate.txc_spill_m1) &&
      (gold.txc_held == gate.txc_held);
  wire same_flush = (gold.txc_flush == gate.txc_flush) &&
      (gold.txc_flush_strip == gate.txc_flush_strip) && (gold.txc_flush_m1 == gate.txc_flush_m1);
  wire same_credit = (gold.txc_freed_count == gate.txc_freed_count) &&
      (gold.txc_credit_pending == gate.txc_credit_pending) &&
      (gold.txc_credit == gate.txc_credit) &&
      (gold.u_read_count_sync.sync_chain == gate.u_read_count_sync.sync_chain);

  // The mutant keeps the flag set from a last word until the next header
  wire flag_relation = (gold.txc_in_frame == open) && !(open && ended) &&
      (gate.txc_in_frame == (open || ended));

  // Start in reset from any state. The read engine sends no word of a path
  // between the last word of a frame and the header of the next.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
    assume (!(word_valid && !word_first && ended));
    assert (same_frame && same_flush && same_credit);
    assert (flag_relation);
    assert (gold_fifo_valid == gate_fifo_valid);
    assert (gold_fifo_data == gate_fifo_data);
    assert (gold_desc_valid == gate_desc_valid);
    assert (gold_desc_data == gate_desc_data);
    assert (gold_credit == gate_credit);
  end

  // Show a second frame written after a first has ended
  always @* cover (ended && word_valid && word_first && gold_desc_valid);

endmodule
