// Switch reference model

package pgt_model_pkg;
  import pgt_tb_pkg::*;

  `include "pgt_defs.vh"
  `include "pgt_regs.vh"

  typedef struct {
    bit [47:0] mac;
    bit [11:0] vid;
    bit [7:0]  mask;
    bit        valid;
    bit        fixed;
    bit        age;
  } address_entry_t;

  typedef struct {
    bit [47:0] mac;
    bit [11:0] vid;
    bit [7:0]  mask;
    bit [7:0]  handle;
    bit        valid;
  } stream_entry_t;

  // Stream table shape and the polynomials of its two candidate sets
  localparam int STREAM_SETS = 128;
  localparam int STREAM_WAYS = 4;
  localparam bit [31:0] STREAM_POLY_A = 32'h04C1_1DB7;
  localparam bit [31:0] STREAM_POLY_B = 32'h1EDC_6F41;

  typedef struct {
    bit        generate_seq;
    bit        recover;
    int        history_length;
    int        timeout;
    bit [15:0] generated;
    bit        take_any;
    bit [15:0] recov_seq;
    bit [31:0] history;
    int        remaining;
    bit [31:0] base;
    int        epoch;
    bit [31:0] counts[9];
  } frer_state_t;

  // FRER counter selects
  localparam int FRER_PASSED = 0;
  localparam int FRER_DISCARDED = 1;
  localparam int FRER_OUT_OF_ORDER = 2;
  localparam int FRER_ROGUE = 3;
  localparam int FRER_LOST = 4;
  localparam int FRER_TAGGED = 5;
  localparam int FRER_UNTAGGED = 6;
  localparam int FRER_RESETS = 7;
  localparam int FRER_LATENT = 8;

  // Verdicts of one commit
  typedef enum int {
    FRER_BYPASS,
    FRER_GENERATE,
    FRER_PASS,
    FRER_DISCARD
  } frer_verdict_t;

  // Number passed by recovery, kept by frame for the delivery check
  typedef struct {
    int handle;
    int epoch;
    bit [15:0] seq;
  } frer_pass_t;

  // Stored frame shared by its replicas
  class pgt_stored;
    int cells;
    int references;
  endclass

  class pgt_replica;
    pgt_frame frame;
    pgt_stored stored;
    int queue;
    bit uncertain;
  endclass

  // Registers
  bit [1:0] strap = PGT_STRAP_PLANE_A;
  bit [31:0] ctrl;
  bit [7:0] port_enable;
  bit [7:0] port_role;
  bit [31:0] port_cfg[8];
  bit [7:0] nonstream_mask[8];
  int queue_threshold[64];
  bit [31:0] irq_status;
  bit [31:0] atbl_data[3];
  bit [31:0] stbl_data[3];
  bit [31:0] frer_cfg_reg;
  bit [31:0] frer_tick;
  bit [31:0] frer_latent;

  // Tables and state
  address_entry_t atbl[512][4];
  stream_entry_t stbl[STREAM_SETS][STREAM_WAYS];
  frer_state_t frer[256];
  bit [31:0] learn_fail;
  bit [31:0] counters[8][PGT_CNT_PER_PORT];
  bit counter_ignore[8][PGT_CNT_PER_PORT];
  bit [7:0] tx_down;

  // Buffer occupancy
  int free_cells;
  int free_desc;
  int queue_cells[64];
  pgt_replica queued[64][$];
  pgt_replica in_progress[8][2];
  int client_bytes[8][2];

  // Scoreboard
  typedef struct {
    int port;
    int path;
    int klass;
    int id;
    longint time_ns;
  } egress_record_t;

  egress_record_t egress_log[$];
  bit egress_log_enable = 0;
  int offered_replicas = 0;
  int desc_drops = 0;
  bit audit_mode = 0;
  int desc_slack = 0;
  bit [7:0] tx_uncertain = 0;
  pgt_frame expected[8][8][$];
  int errors = 0;
  int matched = 0;
  int unexpected = 0;
  int aborted_seen = 0;
  int optional_dropped = 0;
  int predicted[8][2];
  bit aborts_allowed[8];
  int log_limit = 20;
  int pcap_fd[8][2];
  int list_fd = 0;
  string pcap_name[8][2];
  int frame_serial = 0;
  bit trace = 0;

  // Recovery passes by frame and the numbers delivered per port and stream
  frer_pass_t frer_passes[int];
  int frer_delivered[string];
  int frer_repeats = 0;

  // Frames that ended with a wanted destination disabled, kept for a later enabling write
  localparam longint ENABLE_RACE_NS = 2000;

  // Read window of a frame's last word at the queue threshold. The last word can leave the
  // buffer once the rest of the frame fits in the transmit FIFO and the read and crossing
  // pipeline behind it, and the commit can trail the last receive beat by up to the 60 core
  // cycles of the commit order rule, during which the client moves on at line rate.
  localparam int TX_FIFO_WORDS_XG = 16;
  localparam int TX_FIFO_WORDS_GE = 4;
  localparam int TX_PIPELINE_WORDS = 2;
  localparam int COMMIT_SPREAD_NS = 100;

  typedef struct {
    pgt_frame frame;
    pgt_stored stored;
    int klass;
    bit generated;
    bit [15:0] seq;
    bit [7:0] missing;
    longint time_ns;
  } enable_race_t;

  enable_race_t enable_races[$];

  // Replicas queued for such a race, by egress port, with the enabling write they followed
  typedef struct {
    int id;
    int source;
    int serial;
  } race_replica_t;

  race_replica_t race_replicas[8][$];
  int enable_serial[8];

  // Frames seen at the clients, kept per port while capture is on
  bit [7:0] capture_enable = 0;
  pgt_frame captured[8][$];

  function automatic void error(string text);
    errors++;
    if (errors <= log_limit) $display("ERROR model: %s", text);
  endfunction

  // Address table set index, CRC-32 over {VID, MAC} MSB first
  function automatic bit [31:0] key_crc(bit [11:0] vid, bit [47:0] mac);
    bit [59:0] key = {vid, mac};
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int k = 59; k >= 0; k--) begin
      bit feedback = crc[31] ^ key[k];
      crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'h0);
    end
    return crc;
  endfunction

  function automatic int set_index(bit [11:0] vid, bit [47:0] mac);
    bit [31:0] crc = key_crc(vid, mac);
    return int'(crc[8:0]);
  endfunction

  // Stream table candidate sets, the same CRC steps with either polynomial
  function automatic bit [31:0] stream_crc(bit [11:0] vid, bit [47:0] mac, bit [31:0] poly);
    bit [59:0] key = {vid, mac};
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int k = 59; k >= 0; k--) begin
      bit feedback = crc[31] ^ key[k];
      crc = {crc[30:0], 1'b0} ^ (feedback ? poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic int stream_set_a(bit [11:0] vid, bit [47:0] mac);
    bit [31:0] crc = stream_crc(vid, mac, STREAM_POLY_A);
    return int'(crc[6:0]);
  endfunction

  function automatic int stream_set_b(bit [11:0] vid, bit [47:0] mac);
    bit [31:0] crc = stream_crc(vid, mac, STREAM_POLY_B);
    return int'(crc[6:0]);
  endfunction

  // Winning way of a key, lowest way of SA and then of SB, as set * 4 + way or -1
  function automatic int stream_search(bit [11:0] vid, bit [47:0] mac);
    int sets[2];
    sets[0] = stream_set_a(vid, mac);
    sets[1] = stream_set_b(vid, mac);
    foreach (sets[i])
      for (int w = 0; w < STREAM_WAYS; w++) begin
        stream_entry_t entry = stbl[sets[i]][w];
        if (entry.valid && entry.mac == mac && entry.vid == vid) return sets[i] * STREAM_WAYS + w;
      end
    return -1;
  endfunction

  function automatic stream_entry_t stream_at(int location);
    return stbl[location/STREAM_WAYS][location%STREAM_WAYS];
  endfunction

  // Invalid ways of one set, bit w for way w
  function automatic bit [3:0] stream_free_ways(int set);
    bit [3:0] free = 0;
    for (int w = 0; w < STREAM_WAYS; w++) free[w] = !stbl[set][w].valid;
    return free;
  endfunction

  // Self-check of both candidate sets against the worked example
  function automatic bit stream_selftest();
    return stream_crc(12'd1, 48'h0011_2233_4455, STREAM_POLY_A) == 32'hAAF9_36F0 &&
        stream_crc(12'd1, 48'h0011_2233_4455, STREAM_POLY_B) == 32'hB950_2E8B &&
        stream_set_a(12'd1, 48'h0011_2233_4455) == 112 && stream_set_b(12'd1, 48'h0011_2233_4455) == 11;
  endfunction

  // Reset values at core reset
  function automatic void core_reset(bit [1:0] new_strap);
    bit zone = new_strap[1];
    strap = new_strap;
    ctrl = 32'h3;
    port_enable = 0;
    port_role = zone ? 8'h03 : 8'hFF;
    irq_status = 0;
    learn_fail = 0;
    atbl_data = '{default: 0};
    stbl_data = '{default: 0};
    frer_cfg_reg = 0;
    frer_tick = 32'h0009_27C0;
    frer_latent = 32'h0010_03E8;
    frer_passes.delete();
    frer_delivered.delete();
    enable_races.delete();
    for (int p = 0; p < 8; p++) begin
      race_replicas[p].delete();
      port_cfg[p] = 32'h0100_0001;
      nonstream_mask[p] = zone ? (p == 1 ? 8'hFC : 8'hFD) : 8'hFF;
      for (int k = 0; k < PGT_CNT_PER_PORT; k++) counters[p][k] = 0;
      for (int c = 0; c < 8; c++) begin
        foreach (expected[p][c][i]) expected[p][c][i].optional = 1;
      end
      in_progress[p][0] = null;
      in_progress[p][1] = null;
      client_bytes[p] = '{0, 0};
    end
    for (int q = 0; q < 64; q++) begin
      queue_threshold[q] = 256;
      queue_cells[q] = 0;
      queued[q].delete();
    end
    for (int s = 0; s < 512; s++) for (int w = 0; w < 4; w++) atbl[s][w] = '{default: 0};
    for (int s = 0; s < STREAM_SETS; s++) for (int w = 0; w < STREAM_WAYS; w++) stbl[s][w] = '{default: 0};
    for (int i = 0; i < 256; i++) frer[i] = frer_reset_state();
    free_cells = PGT_CELLS;
    free_desc = PGT_DESCRIPTORS;
  endfunction

  function automatic bit [31:0] reset_value(bit [15:0] address);
    case (address)
      PGT_REG_ID: return {PGT_ID_MAGIC, PGT_ID_VERSION, 6'd0, strap};
      PGT_REG_CTRL: return 32'h3;
      PGT_REG_PORT_ROLE: return strap[1] ? 32'h03 : 32'hFF;
      PGT_REG_AGE_PERIOD: return 32'h0001_0000;
      PGT_REG_BANK_MARKS: return 32'h00C0_0040;
      PGT_REG_BANK_TIMING: return 32'h0040_0010;
      PGT_REG_BANK_STATUS: return 32'h0000_FF00;
      PGT_REG_FRER_TICK: return 32'h0009_27C0;
      PGT_REG_FRER_LATENT: return 32'h0010_03E8;
      PGT_REG_FREE_CELLS: return 32'h400;
      PGT_REG_FREE_DESC: return 32'h800;
      PGT_REG_MIN_SLEEP: return 32'h2710;
      default: begin
        if (address >= PGT_REG_PORT_CFG && address < PGT_REG_PORT_CFG + 32) return 32'h0100_0001;
        if (address >= PGT_REG_NONSTREAM_MASK && address < PGT_REG_NONSTREAM_MASK + 32) begin
          int p = (address - PGT_REG_NONSTREAM_MASK) / 4;
          return strap[1] ? (p == 1 ? 32'hFC : 32'hFD) : 32'hFF;
        end
        if (address >= PGT_REG_QUEUE_THRESHOLD && address < PGT_REG_QUEUE_THRESHOLD + 256)
          return 32'h100;
        return 0;
      end
    endcase
  endfunction

  // Register writes that change the model
  function automatic void reg_write(bit [15:0] address, bit [31:0] value);
    if (address == PGT_REG_CTRL) ctrl = value & 32'h3;
    else if (address == PGT_REG_PORT_ENABLE) port_reserve(value[7:0]);
    else if (address == PGT_REG_PORT_ROLE) port_role = value[7:0];
    else if (address == PGT_REG_IRQ_STATUS) irq_status &= ~(value & 32'h1F00);
    else if (address >= PGT_REG_PORT_CFG && address < PGT_REG_PORT_CFG + 32)
      port_cfg[(address-PGT_REG_PORT_CFG)/4] = value & 32'h01FF_7FFF;
    else if (address >= PGT_REG_NONSTREAM_MASK && address < PGT_REG_NONSTREAM_MASK + 32)
      nonstream_mask[(address-PGT_REG_NONSTREAM_MASK)/4] = value[7:0];
    else if (address >= PGT_REG_QUEUE_THRESHOLD && address < PGT_REG_QUEUE_THRESHOLD + 256)
      queue_threshold[(address-PGT_REG_QUEUE_THRESHOLD)/4] = int'(value[10:0]);
    else if (address >= PGT_REG_ATBL_DATA0 && address <= PGT_REG_ATBL_DATA2)
      atbl_data[(address-PGT_REG_ATBL_DATA0)/4] = value;
    else if (address >= PGT_REG_STBL_DATA0 && address <= PGT_REG_STBL_DATA2)
      stbl_data[(address-PGT_REG_STBL_DATA0)/4] = value;
    else if (address == PGT_REG_FRER_CFG) frer_cfg_reg = value & 32'hFFFF_1F03;
    else if (address == PGT_REG_FRER_TICK) frer_tick = frer_tick_stored(value);
    else if (address == PGT_REG_FRER_LATENT) frer_latent = value;
    else if (address == PGT_REG_ATBL_CMD && value[25:24] == PGT_TBL_OP_WRITE) begin
      address_entry_t entry;
      entry.mac = {atbl_data[1][15:0], atbl_data[0]};
      entry.vid = atbl_data[1][27:16];
      entry.mask = atbl_data[2][7:0];
      entry.valid = atbl_data[2][8];
      entry.fixed = atbl_data[2][9];
      entry.age = atbl_data[2][10];
      atbl[value[8:0]][value[17:16]] = entry;
    end else if (address == PGT_REG_STBL_CMD && value[25:24] == PGT_TBL_OP_WRITE) begin
      stream_entry_t entry;
      entry.mac = {stbl_data[1][15:0], stbl_data[0]};
      entry.vid = stbl_data[1][27:16];
      entry.valid = stbl_data[1][31];
      entry.mask = stbl_data[2][7:0];
      entry.handle = stbl_data[2][15:8];
      stbl[value[6:0]][value[17:16]] = entry;
    end else if (address == PGT_REG_FRER_CMD) begin
      int handle = int'(value[7:0]);
      if (value[25:24] == 2'd2) frer_configure(frer[handle], frer_cfg_reg);
      else if (value[25:24] == 2'd3) frer_reset(frer[handle]);
    end
  endfunction

  function automatic void recovery_reset(int handle);
    frer_reset(frer[handle]);
  endfunction

  // FRER state after core reset
  function automatic frer_state_t frer_reset_state();
    frer_state_t state = '{default: 0};
    state.take_any = 1;
    state.recov_seq = 16'hFFFF;
    state.history_length = 1;
    return state;
  endfunction

  function automatic bit [31:0] frer_cfg_word(frer_state_t state);
    return {16'(state.timeout), 3'd0, 5'(state.history_length - 1), 6'd0, state.recover,
            state.generate_seq};
  endfunction

  function automatic void frer_configure(inout frer_state_t state, input bit [31:0] cfg);
    if (int'(cfg[12:8]) + 1 != state.history_length) begin
      state.take_any = 1;
      state.recov_seq = 16'hFFFF;
      state.history = 0;
      state.remaining = 0;
      state.epoch++;
    end
    state.generate_seq = cfg[0];
    state.recover = cfg[1];
    state.history_length = int'(cfg[12:8]) + 1;
    state.timeout = int'(cfg[31:16]);
  endfunction

  // Recovery reset by timeout or command
  function automatic void frer_reset(inout frer_state_t state);
    state.take_any = 1;
    state.recov_seq = 16'hFFFF;
    state.history = 0;
    state.remaining = 0;
    state.epoch++;
    state.counts[FRER_RESETS]++;
  endfunction

  // Vector recovery of one tagged frame, returns 1 to pass
  function automatic bit frer_judge(inout frer_state_t state, input bit [15:0] seq);
    int d;
    int h = state.history_length;
    state.counts[FRER_TAGGED]++;
    if (state.take_any) begin
      state.take_any = 0;
      state.recov_seq = seq;
      state.history = 1;
      state.remaining = state.timeout;
      state.counts[FRER_PASSED]++;
      return 1;
    end
    d = int'(16'(seq - state.recov_seq));
    if (d >= 32768) d -= 65536;
    if (d >= h || d <= -h) begin
      state.counts[FRER_ROGUE]++;
      return 0;
    end
    if (d <= 0) begin
      if (state.history[-d]) begin
        state.counts[FRER_DISCARDED]++;
        return 0;
      end
      state.history[-d] = 1;
      state.counts[FRER_OUT_OF_ORDER]++;
      state.remaining = state.timeout;
      state.counts[FRER_PASSED]++;
      return 1;
    end
    if (d != 1) state.counts[FRER_OUT_OF_ORDER]++;
    for (int i = h - d; i <= h - 1; i++) if (!state.history[i]) state.counts[FRER_LOST]++;
    state.history = 32'(((64'(state.history) << d) | 64'd1) & ((64'd1 << h) - 64'd1));
    state.recov_seq = seq;
    state.remaining = state.timeout;
    state.counts[FRER_PASSED]++;
    return 1;
  endfunction

  // One good commit of a stream frame, with the number it carries or takes
  function automatic frer_verdict_t frer_commit(inout frer_state_t state, input bit rtag,
                                                inout bit [15:0] seq);
    if (state.generate_seq && !rtag) begin
      seq = state.generated;
      state.generated++;
      return FRER_GENERATE;
    end
    if (!state.recover) return FRER_BYPASS;
    if (!rtag) begin
      state.counts[FRER_UNTAGGED]++;
      return FRER_DISCARD;
    end
    return frer_judge(state, seq) ? FRER_PASS : FRER_DISCARD;
  endfunction

  // One scan visit, with the latent error test when this tick carries it
  function automatic bit frer_visit(inout frer_state_t state, input bit latent_test,
                                    input bit [15:0] threshold);
    bit latent = 0;
    if (state.recover && !state.take_any && state.timeout != 0) begin
      state.remaining--;
      if (state.remaining <= 0) frer_reset(state);
    end
    if (latent_test && state.recover) begin
      bit [31:0] now = state.counts[FRER_PASSED] - state.counts[FRER_DISCARDED];
      int diff = int'(now - state.base);
      if (diff > int'(threshold) || -diff > int'(threshold)) begin
        state.counts[FRER_LATENT]++;
        latent = 1;
      end
      state.base = now;
    end
    return latent;
  endfunction

  // Scan of every handle at one tick, for tests that know no commit meets it
  function automatic int frer_scan(bit latent_test);
    int events = 0;
    for (int h = 0; h < 256; h++) begin
      int resets_before = frer[h].counts[FRER_RESETS];
      if (frer_visit(frer[h], latent_test, frer_latent[31:16])) begin
        events++;
        irq_status[9] = 1;
      end
      if (trace && frer[h].counts[FRER_RESETS] != resets_before)
        $display("[%0t] model: handle %0d reset by timeout", $time, h);
    end
    return events;
  endfunction

  // Frame fields
  function automatic bit [47:0] mac_at(pgt_frame frame, int offset);
    bit [47:0] mac;
    for (int i = 0; i < 6; i++) mac = {mac[39:0], frame.data[offset+i]};
    return mac;
  endfunction

  function automatic bit [15:0] half_at(pgt_frame frame, int offset);
    return {frame.data[offset], frame.data[offset+1]};
  endfunction

  function automatic bit has_vlan(pgt_frame frame);
    return frame.data.size() >= 18 && half_at(frame, 12) == PGT_ETYPE_VLAN;
  endfunction

  function automatic int rtag_offset(pgt_frame frame);
    int offset = has_vlan(frame) ? 16 : 12;
    if (frame.data.size() >= offset + 6 && half_at(frame, offset) == PGT_ETYPE_RTAG) return offset;
    return -1;
  endfunction

  function automatic int frame_class(pgt_frame frame, int port);
    if (has_vlan(frame)) return int'(frame.data[14][7:5]);
    return int'(port_cfg[port][14:12]);
  endfunction

  function automatic bit [11:0] frame_vid(pgt_frame frame, int port);
    bit [11:0] vid;
    if (!has_vlan(frame)) return port_cfg[port][11:0];
    vid = {frame.data[14][3:0], frame.data[15]};
    return vid == 0 ? port_cfg[port][11:0] : vid;
  endfunction

  function automatic int path_of(int port, int klass);
    return int'(port_cfg[port][16+klass]);
  endfunction

  function automatic void count(int port, int index, int amount = 1);
    counters[port][index] += amount;
  endfunction

  // Learning at the end of a good frame
  function automatic void learn(int port, bit [11:0] vid, bit [47:0] mac);
    int set = set_index(vid, mac);
    int free_way = -1;
    if (!ctrl[0] || !port_cfg[port][24] || mac[40]) return;
    for (int w = 0; w < 4; w++) begin
      if (atbl[set][w].valid && atbl[set][w].mac == mac && atbl[set][w].vid == vid) begin
        if (!atbl[set][w].fixed) begin
          atbl[set][w].mask = 8'(1 << port);
          atbl[set][w].age = 1;
        end
        return;
      end
    end
    for (int w = 3; w >= 0; w--) if (!atbl[set][w].valid) free_way = w;
    if (free_way < 0) begin
      learn_fail++;
      irq_status[8] = 1;
      return;
    end
    atbl[set][free_way] = '{mac: mac, vid: vid, mask: 8'(1 << port), valid: 1, fixed: 0, age: 1};
  endfunction

  // Destination lookup, returns the mask and the stream entry found
  function automatic bit [7:0] lookup(int port, bit [11:0] vid, bit [47:0] mac, output int stream);
    int set;
    stream = stream_search(vid, mac);
    if (stream >= 0) return stream_at(stream).mask;
    set = set_index(vid, mac);
    for (int w = 0; w < 4; w++) begin
      if (atbl[set][w].valid && atbl[set][w].mac == mac && atbl[set][w].vid == vid) begin
        if (!mac[40] && atbl[set][w].mask == 8'(1 << port)) begin
          count(port, PGT_CNT_FILTERED);
          return 0;
        end
        return atbl[set][w].mask & nonstream_mask[port];
      end
    end
    count(port, PGT_CNT_FLOODED);
    return 8'hFF & nonstream_mask[port];
  endfunction


  // R-tag edit by egress role
  function automatic pgt_frame egress_copy(pgt_frame frame, int port, bit generated,
                                           bit [15:0] seq);
    pgt_frame copy = frame.copy();
    int offset = rtag_offset(frame);
    if (offset >= 0) begin
      if (!port_role[port]) for (int i = 0; i < 6; i++) copy.data.delete(offset);
    end else if (generated && port_role[port]) begin
      int at = has_vlan(frame) ? 16 : 12;
      copy.data.insert(at, seq[7:0]);
      copy.data.insert(at, seq[15:8]);
      copy.data.insert(at, 8'h00);
      copy.data.insert(at, 8'h00);
      copy.data.insert(at, 8'hC1);
      copy.data.insert(at, 8'hF1);
    end
    return copy;
  endfunction

  // Dequeue the next replica onto an idle path
  function automatic void start_next(int port, int path);
    if (in_progress[port][path] != null) return;
    for (int c = 7; c >= 0; c--) begin
      int q = port * 8 + c;
      if (path_of(port, c) == path && queued[q].size() != 0) begin
        pgt_replica replica = queued[q].pop_front();
        in_progress[port][path] = replica;
        return;
      end
    end
  endfunction

  // A frame counts in its queue until its last word has been read
  function automatic void release_replica(pgt_replica replica);
    queue_cells[replica.queue] -= replica.stored.cells;
    free_desc++;
    replica.stored.references--;
    if (replica.stored.references == 0) free_cells += replica.stored.cells;
  endfunction

  // Cells of a queue that the design may no longer count at a commit now: replicas that may have
  // been dropped, and frames at the head whose last word may have been read
  function automatic int unsure_cells(int q);
    int port = q / 8;
    int path = path_of(port, q % 8);
    int words = port < 2 ? TX_FIFO_WORDS_XG : TX_FIFO_WORDS_GE;
    int budget = (words + TX_PIPELINE_WORDS) * 16 + COMMIT_SPREAD_NS * (port < 2 ? 10 : 1) / 8;
    int total = 0;
    bit started;
    pgt_replica order[$];

    // Walk the queue in client order
    if (in_progress[port][path] != null && in_progress[port][path].queue == q)
      order.push_back(in_progress[port][path]);
    foreach (queued[q][i]) order.push_back(queued[q][i]);
    started = in_progress[port][path] == null || in_progress[port][path].queue == q;
    foreach (order[i]) begin
      int remaining = order[i].frame.data.size();
      if (order[i].uncertain) begin
        total += order[i].stored.cells;
        continue;
      end
      if (budget < 0) continue;
      if (started) remaining -= client_bytes[port][path];
      started = 0;
      if (remaining < 0) remaining = 0;
      budget -= remaining;
      if (budget >= 0) total += order[i].stored.cells;
    end
    return total;
  endfunction

  // Replicas still held that may have been dropped at their threshold
  function automatic int uncertain_pending();
    int total = 0;
    for (int q = 0; q < 64; q++) foreach (queued[q][i]) total += queued[q][i].uncertain;
    for (int p = 0; p < 8; p++)
      for (int path = 0; path < 2; path++)
        if (in_progress[p][path] != null) total += in_progress[p][path].uncertain;
    return total;
  endfunction

  // Bytes taken so far of the frame in progress at a transmit client
  function automatic void client_progress(int port, int path, int bytes);
    client_bytes[port][path] = bytes;
  endfunction

  // Take out a replica that the design dropped at its threshold
  function automatic void drop_uncertain(int q, int id);
    int port = q / 8;
    for (int path = 0; path < 2; path++)
      if (in_progress[port][path] != null && in_progress[port][path].queue == q &&
          in_progress[port][path].frame.id == id && in_progress[port][path].uncertain) begin
        release_replica(in_progress[port][path]);
        in_progress[port][path] = null;
        return;
      end
    foreach (queued[q][i])
      if (queued[q][i].frame.id == id && queued[q][i].uncertain) begin
        release_replica(queued[q][i]);
        queued[q].delete(i);
        return;
      end
  endfunction

  // A frame has ended at a receive client
  function automatic void ingress(pgt_frame frame);
    int port = frame.port;
    int length = frame.data.size();
    int klass;
    int stream = -1;
    int cells;
    bit [11:0] vid;
    bit [47:0] da;
    bit [47:0] sa;
    bit [7:0] mask;
    bit generated = 0;
    bit [15:0] seq = 0;
    int offset;
    bit uncertain;
    pgt_stored stored;

    frame.id = frame_serial++;
    if (frame.start_in_reset || !port_enable[port]) return;
    if (frame.truncated) begin
      count(port, PGT_CNT_RX_TRUNCATED);
      irq_status[12] = 1;
      return;
    end

    // Receive status
    if (frame.no_last) begin
      if (frame.sent_beats >= 1) begin
        count(port, PGT_CNT_RX_TRUNCATED);
        irq_status[12] = 1;
      end
      return;
    end
    if (length >= 14) begin
      da = mac_at(frame, 0);
      sa = mac_at(frame, 6);
      vid = frame_vid(frame, port);
      mask = lookup(port, vid, da, stream);
    end
    if (frame.rx_error || length > PGT_FRAME_MAX || length < PGT_FRAME_MIN) begin
      count(port, frame.rx_error ? PGT_CNT_RX_ERROR :
                  length > PGT_FRAME_MAX ? PGT_CNT_RX_OVERSIZE : PGT_CNT_RX_RUNT);
      irq_status[12] = 1;
      return;
    end
    cells = (length + 16 + 127) / 128;
    if (cells > free_cells) begin
      count(port, PGT_CNT_RX_NO_CELL);
      irq_status[12] = 1;
      return;
    end
    count(port, PGT_CNT_RX_FRAMES);
    count(port, PGT_CNT_RX_OCTETS, length);
    learn(port, vid, sa);
    klass = frame_class(frame, port);

    // Replication and elimination
    offset = rtag_offset(frame);
    if (offset >= 0) seq = half_at(frame, offset + 4);
    if (stream >= 0) begin
      int handle = stream_at(stream).handle;
      frer_verdict_t verdict = frer_commit(frer[handle], offset >= 0, seq);
      if (trace && verdict != FRER_BYPASS)
        $display("[%0t] model: frame %0d handle %0d number %0d %s", $time, frame.id, handle, seq,
                 verdict.name());
      if (verdict == FRER_DISCARD) return;
      generated = verdict == FRER_GENERATE;
      if (verdict == FRER_PASS)
        frer_passes[frame.id] = '{handle: handle, epoch: frer[handle].epoch, seq: seq};
    end

    // Commit to the queues
    if (trace)
      $display("[%0t] model: frame %0d from port %0d, %0d bytes, class %0d, lookup mask %02x%s",
               $time, frame.id, port, length, klass, mask, stream >= 0 ? ", stream" : "");
    mask &= ~(8'(1 << port)) & ~(tx_down & ~tx_uncertain);
    stored = new;
    stored.cells = cells;
    stored.references = 0;

    // The commit follows the last beat by a time the specification does not bound, so a port
    // enabled soon after may or may not take the frame. Keep it for enable_race_queue. Its
    // DROP_NO_PORT count stays in the model, so a test with such races ignores that counter.
    while (enable_races.size() != 0 && $time - enable_races[0].time_ns > ENABLE_RACE_NS)
      void'(enable_races.pop_front());
    if ((mask & ~port_enable) != 0)
      enable_races.push_back('{frame: frame, stored: stored, klass: klass, generated: generated,
                               seq: seq, missing: mask & ~port_enable, time_ns: $time});
    mask &= port_enable;
    if (mask == 0) begin
      count(port, PGT_CNT_DROP_NO_PORT);
      irq_status[11] = 1;
      return;
    end
    for (int p = 0; p < 8; p++) begin
      int q = p * 8 + klass;
      pgt_replica replica;
      pgt_frame copy;
      if (!mask[p]) continue;
      offered_replicas++;
      uncertain = 0;
      if (!audit_mode && queue_cells[q] + cells > queue_threshold[q]) begin
        count(p, PGT_CNT_DROP_QUEUE);
        irq_status[11] = 1;
        if (queue_cells[q] - unsure_cells(q) + cells > queue_threshold[q]) continue;

        // Keep a replica whose drop depends on the read or commit cycle as optional. It stays
        // counted as dropped until it is sent.
        uncertain = 1;
        if (trace)
          $display("[%0t] model: frame %0d may or may not pass the threshold of queue %0d", $time,
                   frame.id, q);
      end
      if (free_desc <= 0) begin
        desc_drops++;
        count(p, PGT_CNT_DROP_DESC);
        irq_status[11] = 1;
        if (free_desc <= -desc_slack) continue;
      end
      copy = egress_copy(frame, p, generated, seq);
      copy.port = p;
      copy.klass = klass;
      copy.path = path_of(p, klass);
      copy.id = frame.id;
      copy.source = port;
      copy.optional = audit_mode || tx_uncertain[p] || free_desc <= 0 || uncertain;
      expected[p][klass].push_back(copy);
      predicted[p][copy.path]++;
      replica = new;
      replica.frame = copy;
      replica.stored = stored;
      replica.queue = q;
      replica.uncertain = uncertain;
      stored.references++;
      free_desc--;
      queued[q].push_back(replica);
      queue_cells[q] += cells;
      start_next(p, copy.path);
    end
    if (stored.references != 0) free_cells -= cells;
  endfunction

  // A number passed by recovery reaches each port once between two resets of its stream
  function automatic void check_window(int port, int id);
    frer_pass_t pass;
    string key;
    if (!frer_passes.exists(id)) return;
    pass = frer_passes[id];
    key = $sformatf("%0d/%0d/%0d/%0d", port, pass.handle, pass.epoch, pass.seq);
    if (frer_delivered.exists(key)) begin
      frer_repeats++;
      error($sformatf("port %0d: number %0d of handle %0d delivered twice within its window", port,
                      pass.seq, pass.handle));
    end
    frer_delivered[key] = id;
  endfunction

  // Expected list line for the pcap check
  function automatic void list_frame(pgt_frame frame, int port, int path);
    string dst;
    string vid = "-";
    string pcp = "-";
    string seq = "-";
    int offset = rtag_offset(frame);
    bit [47:0] da = mac_at(frame, 0);
    if (list_fd == 0) return;
    dst = $sformatf("%02x:%02x:%02x:%02x:%02x:%02x", da[47:40], da[39:32], da[31:24], da[23:16],
                    da[15:8], da[7:0]);
    if (has_vlan(frame)) begin
      vid = $sformatf("%0d", {frame.data[14][3:0], frame.data[15]});
      pcp = $sformatf("%0d", frame.data[14][7:5]);
    end
    if (offset >= 0) seq = $sformatf("%0d", half_at(frame, offset + 4));
    $fwrite(list_fd, "%s %s %s %s %s\n", pcap_name[port][path], dst, vid, pcp, seq);
  endfunction

  // A frame has ended at a transmit client
  function automatic void egress(pgt_frame frame);
    int port = frame.port;
    int path = frame.path;
    int best_class = -1;
    int best_index = 0;
    pgt_replica done;

    client_bytes[port][path] = 0;

    // Frames ended with the error flag stay out of the pcap files
    if (pcap_fd[port][path] != 0 && !frame.error) pcap_write(pcap_fd[port][path], frame, $time);
    if (capture_enable[port] && !frame.error) captured[port].push_back(frame.copy());
    if (frame.error) begin
      if (aborts_allowed[port]) begin
        aborted_seen++;
        return;
      end
      error($sformatf("port %0d path %0d: frame ended with the error flag: %s", port, path,
                      frame.hex()));
    end

    // Find the frame in the queues of this path
    for (int c = 7; c >= 0; c--) begin
      if (path_of(port, c) != path) continue;
      foreach (expected[port][c][i]) begin
        if (expected[port][c][i].same(frame)) begin
          if (best_class < 0 || i < best_index) begin
            best_class = c;
            best_index = i;
          end
          break;
        end
      end
    end
    if (best_class < 0) begin
      for (int c = 0; c < 8; c++) begin
        foreach (expected[port][c][i]) begin
          if (expected[port][c][i].same(frame)) begin
            error($sformatf("port %0d: class %0d frame on path %0d, expected path %0d", port, c,
                            path, path_of(port, c)));
            return;
          end
        end
      end
      unexpected++;
      error($sformatf("port %0d path %0d: unexpected frame (%0d bytes) %s", port, path,
                      frame.data.size(), frame.hex()));
      return;
    end

    // Order holds per ingress port within a queue, and optional frames ahead were dropped
    frame.id = expected[port][best_class][best_index].id;
    for (int i = best_index - 1; i >= 0; i--) begin
      pgt_frame ahead;
      ahead = expected[port][best_class][i];
      if (ahead.source != expected[port][best_class][best_index].source) continue;
      if (ahead.optional) begin
        optional_dropped++;
        drop_uncertain(port * 8 + best_class, ahead.id);
        expected[port][best_class].delete(i);
        best_index--;
      end else begin
        error($sformatf("port %0d class %0d: frame %0d sent before frame %0d from port %0d",
                        port, best_class, frame.id, ahead.id, ahead.source));
      end
    end
    if (trace)
      $display("[%0t] model: frame %0d sent on port %0d path %0d", $time, frame.id, port, path);
    if (egress_log_enable)
      egress_log.push_back('{port: port, path: path, klass: best_class, id: frame.id,
                             time_ns: $time});
    list_frame(expected[port][best_class][best_index], port, path);
    expected[port][best_class].delete(best_index);
    check_window(port, frame.id);
    matched++;
    enable_race_sent(port, frame.id);
    count(port, path == 0 ? PGT_CNT_TX_EXPRESS : PGT_CNT_TX_PREEMPT);

    // Free the replica that was sent, or else the one the model started
    done = in_progress[port][path];
    if (done == null || done.frame.id != frame.id || done.queue != port * 8 + best_class) begin
      int q = port * 8 + best_class;
      foreach (queued[q][i])
        if (queued[q][i].frame.id == frame.id) begin
          done = queued[q][i];
          queued[q].delete(i);
          break;
        end
    end
    if (done != null) begin
      if (done.uncertain && done.frame.id == frame.id) count(port, PGT_CNT_DROP_QUEUE, -1);
      done.uncertain = 0;
      release_replica(done);
      if (done == in_progress[port][path]) in_progress[port][path] = null;
    end
    start_next(port, path);
  endfunction

  function automatic void egress_abort(int port, bit express, bit preempt);
    if (!aborts_allowed[port])
      error($sformatf("port %0d: transmit frame cut by reset without an allowance", port));
  endfunction

  // Drop every expectation that is marked optional and unsent
  function automatic int pending(bit include_optional = 0);
    int total = 0;
    for (int p = 0; p < 8; p++)
      for (int c = 0; c < 8; c++)
        foreach (expected[p][c][i]) if (include_optional || !expected[p][c][i].optional) total++;
    return total;
  endfunction

  function automatic void mark_all_optional();
    for (int p = 0; p < 8; p++)
      for (int c = 0; c < 8; c++) foreach (expected[p][c][i]) expected[p][c][i].optional = 1;
  endfunction

  function automatic void report_missing();
    int shown = 0;
    for (int p = 0; p < 8; p++) begin
      for (int c = 0; c < 8; c++) begin
        foreach (expected[p][c][i]) begin
          pgt_frame frame = expected[p][c][i];
          if (frame.optional) continue;
          list_frame(frame, p, frame.path);
          if (shown++ < 10)
            error($sformatf("port %0d class %0d path %0d: frame %0d never sent (%0d bytes) %s",
                            p, c, frame.path, frame.id, frame.data.size(), frame.hex(40)));
          else errors++;
        end
      end
    end
  endfunction

  // Forget the frames in progress at a port whose transmit side was reset
  function automatic void abort_port(int port);
    client_bytes[port] = '{0, 0};
    for (int path = 0; path < 2; path++) begin
      if (in_progress[port][path] != null) release_replica(in_progress[port][path]);
      in_progress[port][path] = null;
      start_next(port, path);
    end
  endfunction

  function automatic void expect_count(int port, int index, int amount);
    count(port, index, amount);
  endfunction

  // Frames at the head of each queue of a port may be lost with a transmit reset
  function automatic void mark_port_optional(int port);
    for (int c = 0; c < 8; c++)
      if (expected[port][c].size() != 0) expected[port][c][0].optional = 1;
  endfunction

  // Self-check of the set index against the worked example
  function automatic bit hash_selftest();
    return key_crc(12'd1, 48'h0011_2233_4455) == 32'hAAF9_36F0 &&
        set_index(12'd1, 48'h0011_2233_4455) == 240;
  endfunction

  // FRER_TICK is 0 or at least 512 core cycles
  function automatic bit [31:0] frer_tick_stored(bit [31:0] value);
    bit [31:0] tick = value & 32'h00FF_FFFF;
    return tick != 0 && tick < 512 ? 32'd512 : tick;
  endfunction

  // Optional replica for a port enabled within ENABLE_RACE_NS of the frame's last beat
  function automatic void enable_race_queue(enable_race_t race, int p);
    int q = p * 8 + race.klass;
    pgt_replica replica;
    pgt_frame copy;
    if (queue_cells[q] + race.stored.cells > queue_threshold[q] || free_desc <= 0) return;
    copy = egress_copy(race.frame, p, race.generated, race.seq);
    copy.port = p;
    copy.klass = race.klass;
    copy.path = path_of(p, race.klass);
    copy.id = race.frame.id;
    copy.source = race.frame.port;
    copy.optional = 1;
    expected[p][race.klass].push_back(copy);
    replica = new;
    replica.frame = copy;
    replica.stored = race.stored;
    replica.queue = q;
    if (race.stored.references == 0) free_cells -= race.stored.cells;
    race.stored.references++;
    free_desc--;
    queued[q].push_back(replica);
    queue_cells[q] += race.stored.cells;
    race_replicas[p].push_back('{id: copy.id, source: copy.source, serial: enable_serial[p]});
    start_next(p, copy.path);
    if (trace)
      $display("[%0t] model: frame %0d may reach port %0d, enabled %0d ns after its last beat",
               $time, race.frame.id, p, $time - race.time_ns);
  endfunction

  // Frames of one ingress port reach the commit in the order of their last beats. Once a race
  // replica is sent, it was committed after the enabling write, and so was every later frame of
  // its ingress port, so the later race replicas of that write are no longer optional.
  function automatic void enable_race_sent(int port, int id);
    int serial = -1;
    int source = -1;
    foreach (race_replicas[port][i])
      if (race_replicas[port][i].id == id) begin
        serial = race_replicas[port][i].serial;
        source = race_replicas[port][i].source;
      end
    if (serial < 0) return;
    foreach (race_replicas[port][i]) begin
      race_replica_t race = race_replicas[port][i];
      if (race.serial != serial || race.source != source || race.id <= id) continue;
      for (int c = 0; c < 8; c++)
        foreach (expected[port][c][k]) if (expected[port][c][k].id == race.id) begin
          expected[port][c][k].optional = 0;
          if (trace)
            $display("[%0t] model: frame %0d must reach port %0d, after frame %0d of its port",
                     $time, race.id, port, id);
        end
    end
  endfunction

  // Only an enabled port keeps a cell in reserve. A disabled port's queues are flushed and its
  // frame in progress is cut, so none of the frames expected there must be sent.
  function automatic void port_reserve(bit [7:0] enable);
    bit [7:0] rising = enable & ~port_enable;
    free_cells += $countones(port_enable & ~enable) - $countones(enable & ~port_enable);
    for (int p = 0; p < 8; p++) begin
      if (rising[p]) enable_serial[p]++;
      if (!port_enable[p] || enable[p]) continue;
      race_replicas[p].delete();
      for (int c = 0; c < 8; c++) begin
        foreach (expected[p][c][i]) expected[p][c][i].optional = 1;
        foreach (queued[p*8+c][i]) release_replica(queued[p*8+c][i]);
        queued[p*8+c].delete();
      end
      for (int path = 0; path < 2; path++) begin
        if (in_progress[p][path] != null) release_replica(in_progress[p][path]);
        in_progress[p][path] = null;
      end
    end
    port_enable = enable;
    foreach (enable_races[i]) begin
      if ($time - enable_races[i].time_ns > ENABLE_RACE_NS) continue;
      for (int p = 0; p < 8; p++)
        if (rising[p] && enable_races[i].missing[p]) begin
          enable_race_queue(enable_races[i], p);
          enable_races[i].missing[p] = 0;
        end
    end
  endfunction

  // Free cells of an idle switch
  function automatic int idle_free_cells();
    return PGT_CELLS - $countones(port_enable);
  endfunction

  // Take back a frame that its ingress port may also cut when a receive reset follows it. The
  // frame is counted in TRUNCATED instead, and its replicas release their cells.
  function automatic void withdraw_truncated(int id, int port, int length);
    counters[port][PGT_CNT_RX_FRAMES]--;
    counters[port][PGT_CNT_RX_OCTETS] -= length;
    count(port, PGT_CNT_RX_TRUNCATED);
    irq_status[12] = 1;
    for (int p = 0; p < 8; p++) begin
      for (int c = 0; c < 8; c++)
        for (int i = expected[p][c].size() - 1; i >= 0; i--)
          if (expected[p][c][i].id == id) expected[p][c].delete(i);
      for (int path = 0; path < 2; path++) begin
        if (in_progress[p][path] != null && in_progress[p][path].frame.id == id) begin
          release_replica(in_progress[p][path]);
          in_progress[p][path] = null;
          start_next(p, path);
        end
      end
    end
    for (int q = 0; q < 64; q++)
      for (int i = queued[q].size() - 1; i >= 0; i--)
        if (queued[q][i].frame.id == id) begin
          release_replica(queued[q][i]);
          queued[q].delete(i);
        end
  endfunction

  // Port counters read 0 after a core reset, whatever finished at a client around it
  function automatic void counters_cleared();
    for (int p = 0; p < 8; p++) for (int k = 0; k < PGT_CNT_PER_PORT; k++) counters[p][k] = 0;
  endfunction

  // A frame whose first beat arrived during a receive reset and that still runs when the reset
  // ends is counted once in TRUNCATED for its tail
  function automatic void rx_tail_cut(int port);
    if (!port_enable[port]) return;
    count(port, PGT_CNT_RX_TRUNCATED);
    irq_status[12] = 1;
    if (trace) $display("[%0t] model: port %0d frame tail after a receive reset", $time, port);
  endfunction

  // Guard band projections of one port, in 1/15 ns, stepped one core cycle at a time
  localparam longint GUARD_CYCLE = 25;

  // Largest Uc or Uh, which the selector takes as that many ns
  localparam longint GUARD_UNTIL_LIMIT = (64'd1 << PGT_UNTIL_WIDTH) - 1;

  // Kept limit of a pending preemptable frame: K(f) from now, g(f), A(f), and the A() of the
  // newest frame joined to it, down to which the preemptable projection must drain before the
  // entry is released. An entry that nothing joined drains at its own A(f).
  typedef struct {
    longint limit_left;
    longint guarded;
    longint behind;
    longint drain;
    bit joined;
  } guard_frame_t;

  class pgt_guard;
    int port;
    longint express_left = 0;
    longint preempt_left = 0;
    guard_frame_t frames[$];
    int joins = 0;
    bit held = 0;

    function new(int index);
      port = index;
    endfunction

    function pgt_guard copy();
      pgt_guard other = new(port);
      other.express_left = express_left;
      other.preempt_left = preempt_left;
      other.frames = frames;
      other.joins = joins;
      other.held = held;
      return other;
    endfunction

    function longint byte_time();
      return port < PGT_XG_PORTS ? 12 : 120;
    endfunction

    function longint edge_units();
      return 2 * (port < PGT_XG_PORTS ? 96 : 120);
    endfunction

    function longint latency();
      return 232 * GUARD_CYCLE + 3 * (port < PGT_XG_PORTS ? 96 : 120);
    endfunction

    function longint tail();
      return 123 * byte_time();
    endfunction

    // Nc, by which a cut lengthens the preemptable frame it cuts
    function longint cut_overhead();
      return 24 * byte_time();
    endfunction

    // Qg, the limits the selector keeps
    function int limit_room();
      return port < PGT_XG_PORTS ? 16 : 8;
    endfunction

    function longint wire_time(int length);
      return longint'((length > 60 ? length : 60) + 24) * byte_time();
    endfunction

    // Wire-free time of a candidate, relative to the decision cycle. With preemption an express
    // frame waits for a preemptable fragment from its own arrival, so an express frame still on
    // the wire ahead of it hides that wait.
    function longint free_time(bit express, bit preemption);
      longint later = express_left > latency() ? express_left : latency();
      if (express && preemption) begin
        longint arrival = latency() + (preempt_left < tail() ? preempt_left : tail());
        return arrival > express_left ? arrival : express_left;
      end
      return later > preempt_left ? later : preempt_left;
    endfunction

    // Wire-free time of an express candidate against the limits of the preemptable frames.
    // Without preemption the MAC may send it ahead of every preemptable frame not yet begun.
    function longint limit_free_time(bit preemption);
      if (preemption) return free_time(1, 1);
      return express_left > latency() ? express_left : latency();
    endfunction

    // Part of the frame that must end before the deadline
    function longint amount(bit express, int length, bit whole);
      if (express || whole) return wire_time(length);
      return wire_time(length) < tail() ? wire_time(length) : tail();
    endfunction

    // Wire-free time, amount and edge tolerance against a deadline in whole ns
    function longint need(bit express, int length, bit preemption, bit whole);
      return free_time(express, preemption) + amount(express, length, whole || !preemption) +
          edge_units();
    endfunction

    // Rg(f, t) of a kept entry. A joined entry counts from A(m) of its oldest frame, and goes
    // negative once that frame has drained while a frame joined to it has not.
    function longint guarded_left(int index);
      longint rest = preempt_left - frames[index].behind;
      if (frames[index].joined) return rest;
      return rest > 0 ? rest : 0;
    endfunction

    // Slack of an express candidate under the tightest kept limit, in 1/15 ns. Negative when it
    // fails that test, and 1 << 40 with no limit kept.
    function longint limit_slack(int length, bit preemption);
      longint slack = 1 << 40;
      foreach (frames[i]) begin
        longint room;
        if (preempt_left <= frames[i].drain) continue;
        room = frames[i].limit_left - (limit_free_time(preemption) + wire_time(length) +
                                       guarded_left(i) + edge_units());
        if (room < slack) slack = room;
      end
      return slack;
    endfunction

    // Kept limits that still bind
    function int pending();
      int count = 0;
      foreach (frames[i]) if (preempt_left > frames[i].drain) count++;
      return count;
    endfunction

    // Joined entries that still bind
    function int joined();
      int count = 0;
      foreach (frames[i]) if (frames[i].joined && preempt_left > frames[i].drain) count++;
      return count;
    endfunction

    function bit passes(bit express, int length, bit preemption, bit whole, longint until_ns);
      if (express && limit_slack(length, preemption) < 0) return 0;
      return need(express, length, preemption, whole) <= 15 * until_ns;
    endfunction

    // Hold as the selector sees it in the current cycle, given before the starts of the cycle.
    // When hold falls, the unsent preemptable rest follows the express frames started before the
    // fall, so Pp becomes Ex + Rp. That time is not part of any A(f).
    function void hold_level(bit hold);
      if (held && !hold && preempt_left > 0) preempt_left += express_left;
      held = hold;
    endfunction

    // A start taken in the current cycle. With hold low, an express start pushes a preemptable
    // projection that lies ahead by its wire time, and by Nc with preemption. With hold high it
    // leaves the projection alone. A preemptable start keeps its limit, min(Uc, Uh) in ns from
    // the decision, drops every kept limit that its own makes redundant, and joins the newest
    // kept entry when Qg are already kept.
    function void start(bit express, int length, bit preemption, bit whole = 0,
                        longint limit_ns = GUARD_UNTIL_LIMIT);
      longint from = free_time(express, preemption);
      if (express) begin
        if (preempt_left > 0 && !held)
          preempt_left += wire_time(length) + (preemption ? cut_overhead() : 0);
        express_left = from + wire_time(length);
      end else begin
        longint guarded = amount(0, length, whole || !preemption);
        longint behind = wire_time(length) - guarded;
        longint limit_left = 15 * limit_ns;
        preempt_left = from + wire_time(length);
        foreach (frames[i]) begin
          frames[i].behind += wire_time(length);
          frames[i].drain += wire_time(length);
        end

        // Drop the limits that the new frame dominates
        for (int i = frames.size() - 1; i >= 0; i--)
          if (limit_left + behind <= frames[i].limit_left + frames[i].behind) frames.delete(i);

        // Keep the new limit, or join the newest kept entry
        if (frames.size() < limit_room()) begin
          frames.push_back('{limit_left, guarded, behind, behind, 0});
        end else begin
          frames[frames.size() - 1].drain = behind;
          frames[frames.size() - 1].joined = 1;
          joins++;
        end
      end
    endfunction

    // The end of the current cycle. The preemptable projection stands still while hold is high.
    // An entry leaves the list once the projection has drained to its drain point, and a later
    // rise of the projection does not bring it back.
    //
    // Pass the hold of the cycle and the PTP time that the core sees pass in it (elapsed, in
    // 1/15 ns). A caller that does not give hold_level before the starts of each cycle has a
    // fall of hold applied here, one cycle late for the starts of the first cycle with hold low.
    // The projections are PTP times and ptp_time moves in whole nanoseconds, so stepping a fixed
    // 5/3 ns a cycle drifts by up to 1 ns from the decision times of the Guard bands section.
    function void advance(bit hold, bit preemption, longint elapsed = GUARD_CYCLE);
      hold_level(hold);
      if (!hold) preempt_left = preempt_left > elapsed ? preempt_left - elapsed : 0;
      express_left = express_left > elapsed ? express_left - elapsed : 0;
      foreach (frames[i]) frames[i].limit_left -= elapsed;
      for (int i = frames.size() - 1; i >= 0; i--)
        if (preempt_left <= frames[i].drain) frames.delete(i);
    endfunction
  endclass

  // Entry points of the testbench. Verilator inlines a package function at every call, which
  // made the testbench gigabytes of C++, while it compiles a class method once.
  class calls;
    static function void abort_port(int port);
      pgt_model_pkg::abort_port(port);
    endfunction

    static function void core_reset(bit [1:0] new_strap);
      pgt_model_pkg::core_reset(new_strap);
    endfunction

    static function void counters_cleared();
      pgt_model_pkg::counters_cleared();
    endfunction

    static function void client_progress(int port, int path, int bytes);
      pgt_model_pkg::client_progress(port, path, bytes);
    endfunction

    static function int uncertain_pending();
      return pgt_model_pkg::uncertain_pending();
    endfunction

    static function void egress(pgt_frame frame);
      pgt_model_pkg::egress(frame);
    endfunction

    static function void egress_abort(int port, bit express, bit preempt);
      pgt_model_pkg::egress_abort(port, express, preempt);
    endfunction

    static function int frer_scan(bit latent_test);
      return pgt_model_pkg::frer_scan(latent_test);
    endfunction

    static function bit [31:0] frer_tick_stored(bit [31:0] value);
      return pgt_model_pkg::frer_tick_stored(value);
    endfunction

    static function bit hash_selftest();
      return pgt_model_pkg::hash_selftest();
    endfunction

    static function int idle_free_cells();
      return pgt_model_pkg::idle_free_cells();
    endfunction

    static function void ingress(pgt_frame frame);
      pgt_model_pkg::ingress(frame);
    endfunction

    static function void mark_all_optional();
      pgt_model_pkg::mark_all_optional();
    endfunction

    static function void mark_port_optional(int port);
      pgt_model_pkg::mark_port_optional(port);
    endfunction

    static function int path_of(int port, int klass);
      return pgt_model_pkg::path_of(port, klass);
    endfunction

    static function int pending(bit include_optional = 0);
      return pgt_model_pkg::pending(include_optional);
    endfunction

    static function void reg_write(bit [15:0] address, bit [31:0] value);
      pgt_model_pkg::reg_write(address, value);
    endfunction

    static function void report_missing();
      pgt_model_pkg::report_missing();
    endfunction

    static function bit [31:0] reset_value(bit [15:0] address);
      return pgt_model_pkg::reset_value(address);
    endfunction

    static function int rtag_offset(pgt_frame frame);
      return pgt_model_pkg::rtag_offset(frame);
    endfunction

    static function void rx_tail_cut(int port);
      pgt_model_pkg::rx_tail_cut(port);
    endfunction

    static function int set_index(bit [11:0] vid, bit [47:0] mac);
      return pgt_model_pkg::set_index(vid, mac);
    endfunction

    static function stream_entry_t stream_at(int location);
      return pgt_model_pkg::stream_at(location);
    endfunction

    static function bit [3:0] stream_free_ways(int set);
      return pgt_model_pkg::stream_free_ways(set);
    endfunction

    static function int stream_search(bit [11:0] vid, bit [47:0] mac);
      return pgt_model_pkg::stream_search(vid, mac);
    endfunction

    static function bit stream_selftest();
      return pgt_model_pkg::stream_selftest();
    endfunction

    static function int stream_set_a(bit [11:0] vid, bit [47:0] mac);
      return pgt_model_pkg::stream_set_a(vid, mac);
    endfunction

    static function int stream_set_b(bit [11:0] vid, bit [47:0] mac);
      return pgt_model_pkg::stream_set_b(vid, mac);
    endfunction

    static function void withdraw_truncated(int id, int port, int length);
      pgt_model_pkg::withdraw_truncated(id, port, length);
    endfunction
  endclass

endpackage
