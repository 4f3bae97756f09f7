// Transmit client output

module pgt_tx_port (
    clk,
    rst_n,
    out_rst_n,
    fifo_rd_valid,
    fifo_rd_ready,
    fifo_rd_data,
    fifo_rd_used,
    desc_rd_valid,
    desc_rd_ready,
    desc_rd_data,
    order_wait,
    read_count_gray,
    port_time,
    port_time_valid,
    port_time_step,
    client_valid,
    client_data,
    client_keep,
    client_last,
    client_error,
    client_ready,
    stamp_valid,
    stamp_class,
    stamp_ns,
    underrun,
    idle
);

  parameter integer DATA_WIDTH = 8;
  parameter integer START_WORDS = 2;
  parameter integer FIFO_USED_WIDTH = 5;


  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire out_rst_n;
  input wire fifo_rd_valid;
  output wire fifo_rd_ready;
  input wire [PGT_TXF_WIDTH-1:0] fifo_rd_data;
  input wire [FIFO_USED_WIDTH-1:0] fifo_rd_used;
  input wire desc_rd_valid;
  output wire desc_rd_ready;
  input wire [PGT_TXD_WIDTH-1:0] desc_rd_data;
  input wire order_wait;
  output wire [PGT_TXF_CREDIT_WIDTH-1:0] read_count_gray;
  input wire [PGT_RELEASE_FULL_WIDTH-1:0] port_time;
  input wire port_time_valid;
  input wire port_time_step;
  output wire client_valid;
  output wire [DATA_WIDTH-1:0] client_data;
  output wire [DATA_WIDTH/8-1:0] client_keep;
  output wire client_last;
  output wire client_error;
  input wire client_ready;
  output wire stamp_valid;
  output wire [PGT_CLASS_WIDTH-1:0] stamp_class;
  output wire [PGT_NS_WIDTH-1:0] stamp_ns;
  output wire underrun;
  output wire idle;

  // Credit count
  localparam integer COUNT_WIDTH = PGT_TXF_CREDIT_WIDTH;

  // Release and port time, whole seconds above nanoseconds [29:0]
  localparam integer NS_FIELD_WIDTH = PGT_RELEASE_WIDTH - 1;
  localparam integer SEC_HALF = PGT_SEC_WIDTH / 2;

  // Release of a timed frame. The gap to the release is three port cycles
  // old when it is used, and the beat is taken at the end of the cycle, so a
  // frame goes once the gap is at most 3.5 port cycles (22 ns at 10G, 28 ns
  // at 1G). That puts its first beat on the port edge nearest the release.
  localparam integer GAP_WIDTH = 32;
  localparam integer DUE_LEAD_NS = (DATA_WIDTH == PGT_XG_DATA_WIDTH) ? 22 : 28;
  localparam [GAP_WIDTH-1:0] DUE_LEAD = DUE_LEAD_NS;
  localparam [GAP_WIDTH-1:0] ONE_SECOND = 32'd1_000_000_000;
  localparam [1:0] GAP_SETTLED = 2'd3;

  // A release more than this far ahead comes from a time step, and the
  // frame goes at once rather than hold the path
  localparam [GAP_WIDTH-1:0] AHEAD_LIMIT = 32'd4096;

  // Client beats per word
  localparam integer KEEP_WIDTH = DATA_WIDTH / 8;
  localparam integer KEEP_LOG2 = $clog2(KEEP_WIDTH);
  localparam [3:0] KEEP_TOP = KEEP_WIDTH[3:0] - 4'd1;
  localparam integer BEATS = PGT_WORD_BYTES / KEEP_WIDTH;
  localparam integer BEAT_WIDTH = $clog2(BEATS);
  localparam integer BEAT_LAST_INDEX = BEATS - 1;
  localparam [BEAT_WIDTH-1:0] BEAT_FINAL = BEAT_LAST_INDEX[BEAT_WIDTH-1:0];
  localparam [PGT_TXD_WORDS_WIDTH-1:0] START_THRESHOLD = START_WORDS[PGT_TXD_WORDS_WIDTH-1:0];

  // Head word and descriptor fields
  wire head_last = fifo_rd_data[PGT_TXF_LAST];
  wire [3:0] head_count_m1 = fifo_rd_data[PGT_TXF_COUNT_LSB+:4];
  wire [127:0] head_data = fifo_rd_data[PGT_TXF_DATA_LSB+:128];
  wire [PGT_TXD_WORDS_WIDTH-1:0] desc_words = desc_rd_data[PGT_TXD_WORDS_LSB+:PGT_TXD_WORDS_WIDTH];
  wire desc_timed = desc_rd_data[PGT_TXD_TIMED];
  wire [NS_FIELD_WIDTH-1:0] desc_release_ns = desc_rd_data[PGT_TXD_RELEASE_LSB+:NS_FIELD_WIDTH];
  wire [  PGT_SEC_WIDTH-1:0] desc_release_sec = desc_rd_data[PGT_TXD_RELEASE_LSB+NS_FIELD_WIDTH+:PGT_SEC_WIDTH];
  wire [NS_FIELD_WIDTH-1:0] port_ns = port_time[NS_FIELD_WIDTH-1:0];
  wire [PGT_SEC_WIDTH-1:0] port_sec = port_time[NS_FIELD_WIDTH+:PGT_SEC_WIDTH];

  // Release of the head frame
  reg [GAP_WIDTH-1:0] txp_gap_s1;
  reg [SEC_HALF:0] txp_sec_low_s1;
  reg [SEC_HALF-1:0] txp_sec_high_s1;
  wire sec_high_zero;
  wire sec_same;
  wire sec_next;
  wire sec_previous;
  reg [GAP_WIDTH-1:0] txp_gap_s2;
  reg txp_far_s2;
  reg txp_due_s3;
  reg [1:0] txp_gap_age;
  wire release_wait;

  // Read side
  reg txp_active;
  reg txp_drain;
  reg [BEAT_WIDTH-1:0] txp_beat;
  reg [COUNT_WIDTH-1:0] txp_read_count;
  reg [COUNT_WIDTH-1:0] txp_read_gray;
  reg [2:0] txp_class;
  reg [31:0] txp_ns;

  // Client output, with a holding register for a beat not yet taken
  reg txp_open;
  reg txp_hold_valid;
  reg [DATA_WIDTH-1:0] txp_hold_data;
  reg [KEEP_WIDTH-1:0] txp_hold_keep;
  reg txp_hold_last;
  reg txp_hold_error;
  reg txp_hold_first;
  reg txp_underrun;

  wire [PGT_TXD_WORDS_WIDTH-1:0] start_need;
  wire start_ok;
  wire offer;
  wire ending;
  wire take;
  wire run_dry;
  wire pop;
  wire [BEAT_WIDTH-1:0] beat_final;
  wire beat_is_final;
  wire beat_last;
  wire [DATA_WIDTH-1:0] beat_data;
  wire [KEEP_WIDTH-1:0] beat_keep;
  wire [3:0] last_bytes_m1;
  wire [KEEP_WIDTH-1:0] keep_mask;
  wire next_valid;
  wire [DATA_WIDTH-1:0] next_data;
  wire [KEEP_WIDTH-1:0] next_keep;
  wire next_last;
  wire next_error;

  // Measure the gap from the port time to the release of the head frame, the
  // seconds in two halves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_gap_s1      <= {GAP_WIDTH{1'b0}};
      txp_sec_low_s1  <= {(SEC_HALF + 1) {1'b0}};
      txp_sec_high_s1 <= {SEC_HALF{1'b0}};
    end else begin
      txp_gap_s1      <= {2'b00, desc_release_ns} - {2'b00, port_ns};
      txp_sec_low_s1  <= {1'b0, desc_release_sec[SEC_HALF-1:0]} - {1'b0, port_sec[SEC_HALF-1:0]};
      txp_sec_high_s1 <= desc_release_sec[SEC_HALF+:SEC_HALF] - port_sec[SEC_HALF+:SEC_HALF];
    end
  end

  // Tell whether the release lies in the same, the next or the previous
  // second. The low half holds a signed difference, so a difference of one
  // can also show as a high half of one with a low half of one less than
  // minus the low range, or the mirror of that.
  assign sec_high_zero = (txp_sec_high_s1 == {SEC_HALF{1'b0}});
  assign sec_same = sec_high_zero & (txp_sec_low_s1 == {(SEC_HALF + 1) {1'b0}});
  assign sec_next = (sec_high_zero & (txp_sec_low_s1 == {{SEC_HALF{1'b0}}, 1'b1})) |
      ((txp_sec_high_s1 == {{(SEC_HALF - 1) {1'b0}}, 1'b1}) &
       (txp_sec_low_s1 == {1'b1, {(SEC_HALF - 1) {1'b0}}, 1'b1}));
  assign sec_previous = (sec_high_zero & (txp_sec_low_s1 == {(SEC_HALF + 1) {1'b1}})) |
      ((txp_sec_high_s1 == {SEC_HALF{1'b1}}) & (txp_sec_low_s1 == {1'b0, {SEC_HALF{1'b1}}}));

  // Correct the gap across a second boundary. A release further away has
  // passed or lies far ahead after a time step, and is due either way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_gap_s2 <= {GAP_WIDTH{1'b0}};
      txp_far_s2 <= 1'b0;
    end else begin
      txp_far_s2 <= ~(sec_same | sec_next | sec_previous);
      if (sec_next) begin
        txp_gap_s2 <= txp_gap_s1 + ONE_SECOND;
      end else if (sec_previous) begin
        txp_gap_s2 <= txp_gap_s1 - ONE_SECOND;
      end else begin
        txp_gap_s2 <= txp_gap_s1;
      end
    end
  end

  // Decide whether the release is due
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_due_s3 <= 1'b0;
    end else begin
      txp_due_s3 <= txp_far_s2 | ($signed(txp_gap_s2) <= $signed(DUE_LEAD)) |
          ($signed(txp_gap_s2) > $signed(AHEAD_LIMIT));
    end
  end

  // Count the cycles since the head descriptor or the time base changed
  //
  // The count restarts in the cycle before the follower loads a stepped time
  // and while it holds no time, so that a decision taken on the old time is
  // dropped and taken again on the new one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_gap_age <= 2'd0;
    end else if (!desc_rd_valid || desc_rd_ready || port_time_step || !port_time_valid) begin
      txp_gap_age <= 2'd0;
    end else if (txp_gap_age != GAP_SETTLED) begin
      txp_gap_age <= txp_gap_age + 2'd1;
    end
  end

  // Hold a timed frame until its release. Without a loaded time follower the
  // frame goes at once.
  assign release_wait = desc_timed & port_time_valid & ~((txp_gap_age == GAP_SETTLED) & txp_due_s3);

  // Start once the whole frame, or its preload, is here and no frame it
  // must follow is still to come on the other client
  assign start_need = (desc_words < START_THRESHOLD) ? desc_words : START_THRESHOLD;
  assign start_ok = ~txp_active & ~txp_drain & ~txp_open & desc_rd_valid & fifo_rd_valid &
      ~release_wait & ~order_wait &
      ({{(PGT_TXD_WORDS_WIDTH - FIFO_USED_WIDTH) {1'b0}}, fifo_rd_used} >= start_need);

  // Cut the head word into beats
  assign beat_final = head_last ? head_count_m1[3:KEEP_LOG2] : BEAT_FINAL;
  assign beat_is_final = (txp_beat == beat_final);
  assign beat_last = head_last & beat_is_final;
  assign beat_data = head_data[txp_beat*DATA_WIDTH+:DATA_WIDTH];
  assign last_bytes_m1 = head_count_m1 & KEEP_TOP;
  assign keep_mask = {KEEP_WIDTH{1'b1}} >> (KEEP_TOP - last_bytes_m1);
  assign beat_keep = beat_last ? keep_mask : {KEEP_WIDTH{1'b1}};

  // Offer the next beat of the frame. A frame that cannot continue, because
  // the FIFO ran dry or the logic behind it went into reset, ends with an
  // extra beat that carries the error flag.
  assign offer = start_ok | (txp_active & fifo_rd_valid);
  assign ending = txp_open & ~offer;
  assign take = ~txp_hold_valid & (offer | ending);
  assign run_dry = ~txp_hold_valid & txp_active & ~fifo_rd_valid;
  assign pop = fifo_rd_valid & ((take & offer & beat_is_final) | txp_drain);

  assign next_valid = offer | ending;
  assign next_data = offer ? beat_data : {DATA_WIDTH{1'b0}};
  assign next_keep = offer ? beat_keep : {{(KEEP_WIDTH - 1) {1'b0}}, 1'b1};
  assign next_last = offer ? beat_last : 1'b1;
  assign next_error = ~offer;

  // Advance through the frame, and drop the rest of one that ran dry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_active <= 1'b0;
      txp_drain  <= 1'b0;
      txp_beat   <= {BEAT_WIDTH{1'b0}};
      txp_class  <= 3'd0;
      txp_ns     <= 32'd0;
    end else begin
      if (take && offer) begin
        txp_beat <= beat_is_final ? {BEAT_WIDTH{1'b0}} : txp_beat + 1'b1;
      end
      if (take && start_ok) begin
        txp_class <= desc_rd_data[PGT_TXD_CLASS_LSB+:3];
        txp_ns    <= desc_rd_data[PGT_TXD_NS_LSB+:32];
      end
      if (take && offer) begin
        txp_active <= ~beat_last;
      end else if (run_dry) begin
        txp_active <= 1'b0;
        txp_drain  <= 1'b1;
      end
      if (txp_drain && pop && head_last) begin
        txp_drain <= 1'b0;
      end
    end
  end

  assign fifo_rd_ready = pop;
  assign desc_rd_ready = take & start_ok;

  // Count the words read, in Gray code for the core side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_read_count <= {COUNT_WIDTH{1'b0}};
      txp_read_gray  <= {COUNT_WIDTH{1'b0}};
    end else if (pop) begin
      txp_read_count <= txp_read_count + 1'b1;
      txp_read_gray  <= (txp_read_count + 1'b1) ^ ((txp_read_count + 1'b1) >> 1);
    end
  end

  assign read_count_gray = txp_read_gray;

  // Present a new beat straight from the FIFO, so that the crossing adds no
  // port cycle, and hold it here if the client does not take it at once
  always @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      txp_open       <= 1'b0;
      txp_hold_valid <= 1'b0;
      txp_hold_data  <= {DATA_WIDTH{1'b0}};
      txp_hold_keep  <= {KEEP_WIDTH{1'b0}};
      txp_hold_last  <= 1'b0;
      txp_hold_error <= 1'b0;
      txp_hold_first <= 1'b0;
      txp_underrun   <= 1'b0;
    end else begin
      txp_underrun <= take & ending & txp_active;
      if (take) begin
        txp_open <= ~next_last;
      end
      if (take && !client_ready) begin
        txp_hold_valid <= 1'b1;
        txp_hold_data  <= next_data;
        txp_hold_keep  <= next_keep;
        txp_hold_last  <= next_last;
        txp_hold_error <= next_error;
        txp_hold_first <= start_ok;
      end else if (client_ready) begin
        txp_hold_valid <= 1'b0;
      end
    end
  end

  assign client_valid = txp_hold_valid | next_valid;
  assign client_data = txp_hold_valid ? txp_hold_data : next_data;
  assign client_keep = txp_hold_valid ? txp_hold_keep : next_keep;
  assign client_last = txp_hold_valid ? txp_hold_last : next_last;
  assign client_error = txp_hold_valid ? txp_hold_error : next_error;

  // Stamp the frame when its first beat is taken
  assign stamp_valid = client_ready & (txp_hold_valid ? txp_hold_first : start_ok);
  assign stamp_class = txp_hold_valid ? txp_class : desc_rd_data[PGT_TXD_CLASS_LSB+:3];
  assign stamp_ns = txp_hold_valid ? txp_ns : desc_rd_data[PGT_TXD_NS_LSB+:32];
  assign underrun = txp_underrun;

  // A frame held for a later release does not count as in flight, because the
  // schedule ends low-power idle ahead of its gate opening
  assign idle = ~txp_active & ~txp_drain & ~txp_hold_valid & ~txp_open &
      ~(desc_rd_valid & ~release_wait) & ~(fifo_rd_valid & ~desc_rd_valid);

endmodule
