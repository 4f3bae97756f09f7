// Lookup reference model

typedef bit [PGT_ATE_WIDTH-1:0] address_entry_t;
typedef bit [PGT_STE_WIDTH-1:0] stream_entry_t;

// Outcome of one destination lookup
typedef struct packed {
  bit [7:0] mask;
  bit       stream_hit;
  bit [7:0] handle;
  bit       flooded;
  bit       filtered;
} outcome_t;

address_entry_t model_table[PGT_ATBL_SETS][PGT_ATBL_WAYS];
stream_entry_t model_stream[PGT_STBL_SETS][PGT_STBL_WAYS];
stream_entry_t model_stream_next[PGT_STBL_SETS][PGT_STBL_WAYS];
bit [7:0] model_nonstream[PGT_PORTS];
int model_learn_fails;
int model_age_set;

// Hash a key bit by bit through the CRC register. The pure helpers stay out
// of line, because Verilator otherwise unrolls the hash loop at every call and
// the build takes many minutes.
function automatic bit [8:0] model_hash(bit [11:0] vid, bit [47:0] mac);
  /* verilator no_inline_task */
  bit [59:0] key = {vid, mac};
  bit [31:0] crc = 32'hFFFF_FFFF;
  bit        feedback;
  for (int i = 59; i >= 0; i--) begin
    feedback = crc[31] ^ key[i];
    crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'h0);
  end
  return crc[8:0];
endfunction

// Hash a key into one of its stream table sets, with the polynomial of that set
function automatic bit [6:0] model_stream_hash(bit [11:0] vid, bit [47:0] mac,
                                               bit [31:0] polynomial);
  /* verilator no_inline_task */
  bit [59:0] key = {vid, mac};
  bit [31:0] crc = 32'hFFFF_FFFF;
  bit        feedback;
  for (int i = 59; i >= 0; i--) begin
    feedback = crc[31] ^ key[i];
    crc = {crc[30:0], 1'b0} ^ (feedback ? polynomial : 32'h0);
  end
  return crc[6:0];
endfunction

function automatic bit [6:0] model_set_a(bit [11:0] vid, bit [47:0] mac);
  return model_stream_hash(vid, mac, 32'h04C1_1DB7);
endfunction

function automatic bit [6:0] model_set_b(bit [11:0] vid, bit [47:0] mac);
  return model_stream_hash(vid, mac, 32'h1EDC_6F41);
endfunction

// Build table entries from their fields
function automatic address_entry_t make_address_entry(
    bit [47:0] mac, bit [11:0] vid, bit [7:0] mask, bit valid, bit is_static, bit age);
  /* verilator no_inline_task */
  address_entry_t entry = '0;
  entry[PGT_ATE_MAC_LSB+:48] = mac;
  entry[PGT_ATE_VID_LSB+:12] = vid;
  entry[PGT_ATE_MASK_LSB+:8] = mask;
  entry[PGT_ATE_VALID] = valid;
  entry[PGT_ATE_STATIC] = is_static;
  entry[PGT_ATE_AGE] = age;
  return entry;
endfunction

function automatic stream_entry_t make_stream_entry(bit [47:0] mac, bit [11:0] vid, bit [7:0] mask,
                                                    bit [7:0] handle, bit valid);
  /* verilator no_inline_task */
  stream_entry_t entry = '0;
  entry[PGT_STE_MAC_LSB+:48] = mac;
  entry[PGT_STE_VID_LSB+:12] = vid;
  entry[PGT_STE_MASK_LSB+:8] = mask;
  entry[PGT_STE_HANDLE_LSB+:8] = handle;
  entry[PGT_STE_VALID] = valid;
  return entry;
endfunction

function automatic bit entry_has_key(address_entry_t entry, bit [47:0] mac, bit [11:0] vid);
  /* verilator no_inline_task */
  return entry[PGT_ATE_VALID] && entry[PGT_ATE_MAC_LSB+:48] == mac && entry[PGT_ATE_VID_LSB+:12] == vid;
endfunction

// Clear everything, as a core reset does
function automatic void model_reset();
  foreach (model_table[set, way]) model_table[set][way] = '0;
  foreach (model_stream[set, way]) begin
    model_stream[set][way] = '0;
    model_stream_next[set][way] = '0;
  end
  model_learn_fails = 0;
  model_age_set = 0;
endfunction

// Find the way holding a key, or -1
function automatic int model_find_way(bit [47:0] mac, bit [11:0] vid);
  bit [8:0] set = model_hash(vid, mac);
  for (int way = 0; way < PGT_ATBL_WAYS; way++) begin
    if (entry_has_key(model_table[set][way], mac, vid)) return way;
  end
  return -1;
endfunction

// Learn a source address at commit
function automatic void model_learn(int port, bit [47:0] mac, bit [11:0] vid);
  bit [8:0] set = model_hash(vid, mac);
  int way = model_find_way(mac, vid);
  bit [7:0] port_mask = 8'(1 << port);
  if (mac[40]) return;
  if (way >= 0) begin
    if (model_table[set][way][PGT_ATE_STATIC]) return;
    model_table[set][way] = make_address_entry(mac, vid, port_mask, 1'b1, 1'b0, 1'b1);
    return;
  end
  for (int free = 0; free < PGT_ATBL_WAYS; free++) begin
    if (!model_table[set][free][PGT_ATE_VALID]) begin
      model_table[set][free] = make_address_entry(mac, vid, port_mask, 1'b1, 1'b0, 1'b1);
      return;
    end
  end
  model_learn_fails++;
endfunction

// Visit one set of the aging scan
function automatic void model_age_visit(int set);
  for (int way = 0; way < PGT_ATBL_WAYS; way++) begin
    if (model_table[set][way][PGT_ATE_VALID] && !model_table[set][way][PGT_ATE_STATIC]) begin
      if (model_table[set][way][PGT_ATE_AGE]) model_table[set][way][PGT_ATE_AGE] = 1'b0;
      else model_table[set][way][PGT_ATE_VALID] = 1'b0;
    end
  end
endfunction

// Outcome of a stream table find
typedef struct packed {
  bit            hit;
  bit [6:0]      set;
  bit [1:0]      way;
  stream_entry_t entry;
  bit [6:0]      set_a;
  bit [3:0]      invalid_a;
  bit [6:0]      set_b;
  bit [3:0]      invalid_b;
} stream_find_t;

function automatic bit stream_has_key(stream_entry_t entry, bit [47:0] mac, bit [11:0] vid);
  /* verilator no_inline_task */
  return entry[PGT_STE_VALID] && entry[PGT_STE_MAC_LSB+:48] == mac && entry[PGT_STE_VID_LSB+:12] == vid;
endfunction

// Search both candidate sets, the first set's ways before the second's
function automatic stream_find_t model_stream_find_with(bit [47:0] mac, bit [11:0] vid,
                                                        bit use_next);
  stream_find_t  found = '0;
  stream_entry_t entry;
  bit      [6:0] sets  [2];
  found.set_a = model_set_a(vid, mac);
  found.set_b = model_set_b(vid, mac);
  found.set = found.set_a;
  sets[0] = found.set_a;
  sets[1] = found.set_b;
  for (int way = 0; way < PGT_STBL_WAYS; way++) begin
    entry = use_next ? model_stream_next[sets[0]][way] : model_stream[sets[0]][way];
    found.invalid_a[way] = !entry[PGT_STE_VALID];
    entry = use_next ? model_stream_next[sets[1]][way] : model_stream[sets[1]][way];
    found.invalid_b[way] = !entry[PGT_STE_VALID];
  end
  for (int side = 0; side < 2; side++) begin
    for (int way = 0; way < PGT_STBL_WAYS; way++) begin
      entry = use_next ? model_stream_next[sets[side]][way] : model_stream[sets[side]][way];
      if (stream_has_key(entry, mac, vid)) begin
        found.hit = 1'b1;
        found.set = sets[side];
        found.way = 2'(way);
        found.entry = entry;
        return found;
      end
    end
  end
  return found;
endfunction

function automatic stream_find_t model_stream_find(bit [47:0] mac, bit [11:0] vid);
  return model_stream_find_with(mac, vid, 1'b0);
endfunction

// Look up a destination against one version of the stream table
function automatic outcome_t model_lookup_with(int port, bit [47:0] mac, bit [11:0] vid,
                                               bit use_next);
  outcome_t outcome = '0;
  bit [7:0] ingress = 8'(1 << port);
  stream_find_t stream = model_stream_find_with(mac, vid, use_next);
  int way;
  if (stream.hit) begin
    outcome.mask = stream.entry[PGT_STE_MASK_LSB+:8];
    outcome.stream_hit = 1'b1;
    outcome.handle = stream.entry[PGT_STE_HANDLE_LSB+:8];
    return outcome;
  end
  way = model_find_way(mac, vid);
  if (way < 0) begin
    outcome.flooded = 1'b1;
    outcome.mask = 8'hFF & model_nonstream[port];
    return outcome;
  end
  outcome.mask = model_table[model_hash(vid, mac)][way][PGT_ATE_MASK_LSB+:8];
  if (!mac[40] && outcome.mask == ingress) begin
    outcome.filtered = 1'b1;
    outcome.mask = 8'h00;
    return outcome;
  end
  outcome.mask &= model_nonstream[port];
  return outcome;
endfunction

function automatic outcome_t model_lookup(int port, bit [47:0] mac, bit [11:0] vid);
  return model_lookup_with(port, mac, vid, 1'b0);
endfunction
