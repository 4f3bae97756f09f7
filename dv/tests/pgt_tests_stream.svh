// Top-level tests: stream table

localparam int STREAM_POLL_LIMIT = 1000;
localparam int STREAM_MAX_MOVES = 4;
localparam int STREAM_MAX_SETS = 64;

typedef pgt_model_pkg::stream_entry_t stream_entry_t;

// Result of a find command
typedef struct {
  bit hit;
  int set;
  int way;
  stream_entry_t entry;
  int set_a;
  bit [3:0] free_a;
  int set_b;
  bit [3:0] free_b;
} stream_found_t;

int stream_writes = 0;
int stream_moves = 0;
int stream_no_room = 0;
bit stream_checked = 0;

function automatic bit [31:0] stream_command_word(bit [1:0] operation, int set, int way);
  return {6'd0, operation, 6'd0, 2'(way), 9'd0, 7'(set)};
endfunction

function automatic string stream_key_text(bit [11:0] vid, bit [47:0] mac);
  return $sformatf("VID %0d DA %012x (SA %0d, SB %0d)", vid, mac,
                   pgt_model_pkg::calls::stream_set_a(vid, mac),
                   pgt_model_pkg::calls::stream_set_b(vid, mac));
endfunction

function automatic string stream_entry_text(stream_entry_t entry);
  if (!entry.valid && entry.mac == 0 && entry.vid == 0 && entry.mask == 0 && entry.handle == 0)
    return "empty";
  return $sformatf("valid %0d VID %0d DA %012x mask %02x handle %0d", entry.valid, entry.vid,
                   entry.mac, entry.mask, entry.handle);
endfunction

function automatic bit stream_same(stream_entry_t a, stream_entry_t b);
  return a.valid == b.valid && a.mac == b.mac && a.vid == b.vid && a.mask == b.mask &&
      a.handle == b.handle;
endfunction

function automatic int stream_free_count(bit [3:0] free);
  return $countones(free);
endfunction

function automatic int stream_lowest_way(bit [3:0] free);
  for (int w = 0; w < 4; w++) if (free[w]) return w;
  return -1;
endfunction

// Poll STBL_CMD until its command completes
task automatic stream_wait(string what, output logic [31:0] value);
  for (int i = 0; i < STREAM_POLL_LIMIT; i++) begin
    reg_read(PGT_REG_STBL_CMD, value);
    if (!value[31]) return;
  end
  fail($sformatf("stream table %s stays busy", what));
endtask

// Data registers from an entry and back
task automatic stream_load(stream_entry_t entry);
  reg_write(PGT_REG_STBL_DATA0, entry.mac[31:0]);
  reg_write(PGT_REG_STBL_DATA1, {entry.valid, 3'd0, entry.vid, entry.mac[47:32]});
  reg_write(PGT_REG_STBL_DATA2, {16'd0, entry.handle, entry.mask});
endtask

task automatic stream_unload(output stream_entry_t entry);
  logic [31:0] data[3];
  for (int i = 0; i < 3; i++) reg_read(PGT_REG_STBL_DATA0 + 16'(4 * i), data[i]);
  entry.mac = {data[1][15:0], data[0]};
  entry.vid = data[1][27:16];
  entry.valid = data[1][31];
  entry.mask = data[2][7:0];
  entry.handle = data[2][15:8];
  if (data[1][30:28] !== 0 || data[2][31:16] !== 0)
    fail($sformatf("stream data registers read %08x %08x with reserved bits set", data[1],
                   data[2]));
endtask

// Check the model's self-test once per run
function automatic void stream_selfcheck();
  if (stream_checked) return;
  stream_checked = 1;
  if (!pgt_model_pkg::calls::stream_selftest())
    fail("model stream sets do not match the worked example");
endfunction

// Find a key, and compare the answer with the model's table
task automatic stream_find(bit [11:0] vid, bit [47:0] mac, output stream_found_t found);
  logic [31:0] value;
  logic [31:0] sets;
  int location;
  int set_a = pgt_model_pkg::calls::stream_set_a(vid, mac);
  int set_b = pgt_model_pkg::calls::stream_set_b(vid, mac);
  stream_entry_t expected = '{default: 0};
  stream_selfcheck();
  reg_write(PGT_REG_STBL_DATA0, mac[31:0]);
  reg_write(PGT_REG_STBL_DATA1, {4'd0, vid, mac[47:32]});
  reg_write(PGT_REG_STBL_CMD, stream_command_word(PGT_TBL_OP_FIND, 0, 0));
  stream_wait("find", value);
  found.hit = value[30];
  found.set = int'(value[6:0]);
  found.way = int'(value[17:16]);
  stream_unload(found.entry);
  reg_read(PGT_REG_STBL_FIND, sets);
  found.set_a = int'(sets[6:0]);
  found.free_a = sets[11:8];
  found.set_b = int'(sets[22:16]);
  found.free_b = sets[27:24];

  // Expected answer from the model
  location = pgt_model_pkg::calls::stream_search(vid, mac);
  if (location >= 0) expected = pgt_model_pkg::calls::stream_at(location);
  if (value[25:24] !== PGT_TBL_OP_FIND || value[29:26] !== 0 || value[23:18] !== 0 ||
      value[15:7] !== 0)
    fail($sformatf("STBL_CMD reads %08x after a find of %s", value, stream_key_text(vid, mac)));
  if (found.hit !== (location >= 0) || (location >= 0 &&
      (found.set != location / 4 || found.way != location % 4)) ||
      (location < 0 && (found.set != set_a || found.way != 0)))
    fail($sformatf("find of %s: hit %0d set %0d way %0d, model hit %0d set %0d way %0d",
                   stream_key_text(vid, mac), found.hit, found.set, found.way, location >= 0,
                   location >= 0 ? location / 4 : set_a, location >= 0 ? location % 4 : 0));
  if (!stream_same(found.entry, expected))
    fail($sformatf("find of %s loads %s, model %s", stream_key_text(vid, mac),
                   stream_entry_text(found.entry), stream_entry_text(expected)));
  if (found.set_a != set_a || found.set_b != set_b || sets[15:12] !== 0 || sets[31:28] !== 0 ||
      sets[7] !== 0 || sets[23] !== 0)
    fail($sformatf("STBL_FIND reads %08x for %s", sets, stream_key_text(vid, mac)));
  if (found.free_a != pgt_model_pkg::calls::stream_free_ways(set_a) ||
      found.free_b != pgt_model_pkg::calls::stream_free_ways(set_b))
    fail($sformatf("STBL_FIND free ways %x and %x for %s, model %x and %x", found.free_a,
                   found.free_b, stream_key_text(vid, mac),
                   pgt_model_pkg::calls::stream_free_ways(set_a),
                   pgt_model_pkg::calls::stream_free_ways(set_b)));
endtask

// Read one way, checked against the model
task automatic stream_read(int set, int way, output stream_entry_t entry);
  logic [31:0] value;
  stream_entry_t expected = pgt_model_pkg::stbl[set][way];
  reg_write(PGT_REG_STBL_CMD, stream_command_word(PGT_TBL_OP_READ, set, way));
  stream_wait("read", value);
  stream_unload(entry);
  if ((value & 32'h8303_007F) !== stream_command_word(PGT_TBL_OP_READ, set, way))
    fail($sformatf("STBL_CMD reads %08x after a read of set %0d way %0d", value, set, way));
  if (!stream_same(entry, expected))
    fail($sformatf("set %0d way %0d reads %s, model %s", set, way, stream_entry_text(entry),
                   stream_entry_text(expected)));
endtask

// Write one way and wait for it
task automatic stream_store(int set, int way, stream_entry_t entry);
  logic [31:0] value;
  stream_load(entry);
  reg_write(PGT_REG_STBL_CMD, stream_command_word(PGT_TBL_OP_WRITE, set, way));
  stream_writes++;
  stream_wait("write", value);
endtask

task automatic stream_clear(int set, int way);
  stream_store(set, way, '{default: 0});
endtask

// Move one entry, new way first and then the old one cleared
task automatic stream_relocate(int from_set, int from_way, int to_set, int to_way,
                               stream_entry_t entry);
  stream_store(to_set, to_way, entry);
  stream_clear(from_set, from_way);
  stream_moves++;
endtask

// Bucketed cuckoo placement by a breadth-first search over full sets. Nothing is written
// until a path to a free way has been found, so a failed search leaves the table as it was.
task automatic stream_cuckoo(stream_entry_t entry, int set_a, int set_b, output bit placed);
  int node_set[$];
  int node_parent[$];
  int node_way[$];
  int node_depth[$];
  bit visited[int];
  stream_entry_t slots[int];
  placed = 0;
  node_set.push_back(set_a);
  node_parent.push_back(-1);
  node_way.push_back(0);
  node_depth.push_back(0);
  visited[set_a] = 1;
  if (set_b != set_a) begin
    node_set.push_back(set_b);
    node_parent.push_back(-1);
    node_way.push_back(0);
    node_depth.push_back(0);
    visited[set_b] = 1;
  end

  for (int n = 0; n < node_set.size() && n < STREAM_MAX_SETS; n++) begin
    int set = node_set[n];
    for (int w = 0; w < 4; w++) begin
      stream_entry_t resident;
      stream_read(set, w, resident);
      slots[set*4+w] = resident;
    end

    // Try every resident's other set
    for (int w = 0; w < 4; w++) begin
      stream_entry_t resident = slots[set*4+w];
      stream_found_t other;
      int target;
      bit [3:0] free;
      if (!resident.valid) begin
        fail($sformatf("set %0d way %0d is free during a cuckoo search", set, w));
        continue;
      end
      target = pgt_model_pkg::calls::stream_set_a(resident.vid, resident.mac);
      if (target == set) target = pgt_model_pkg::calls::stream_set_b(resident.vid, resident.mac);
      if (target == set || visited.exists(target)) continue;
      stream_find(resident.vid, resident.mac, other);
      free = target == other.set_a ? other.free_a : other.free_b;
      if (free != 0) begin
        int to_set = target;
        int to_way = stream_lowest_way(free);
        int current = n;
        int way = w;

        // Move the chain from its end back to the new key's set
        forever begin
          int from_set = node_set[current];
          stream_relocate(from_set, way, to_set, to_way, slots[from_set*4+way]);
          to_set = from_set;
          to_way = way;
          if (node_parent[current] < 0) break;
          way = node_way[current];
          current = node_parent[current];
        end
        stream_store(to_set, to_way, entry);
        placed = 1;
        return;
      end
      if (node_depth[n] + 1 < STREAM_MAX_MOVES) begin
        node_set.push_back(target);
        node_parent.push_back(n);
        node_way.push_back(w);
        node_depth.push_back(node_depth[n] + 1);
        visited[target] = 1;
      end
    end
  end
endtask

// Place or update a key as software does
task automatic stream_place(bit [47:0] mac, bit [11:0] vid, bit [7:0] mask, bit [7:0] handle,
                            output bit placed);
  stream_found_t found;
  stream_entry_t entry;
  entry.mac = mac;
  entry.vid = vid;
  entry.mask = mask;
  entry.handle = handle;
  entry.valid = 1;
  stream_find(vid, mac, found);
  placed = 1;

  // Present already: write the new data over it
  if (found.hit) begin
    stream_store(found.set, found.way, entry);
    return;
  end

  // A free way of the emptier set
  if (found.free_a != 0 || found.free_b != 0) begin
    if (stream_free_count(found.free_a) >= stream_free_count(found.free_b))
      stream_store(found.set_a, stream_lowest_way(found.free_a), entry);
    else stream_store(found.set_b, stream_lowest_way(found.free_b), entry);
    return;
  end

  stream_cuckoo(entry, found.set_a, found.set_b, placed);
  if (!placed) begin
    stream_no_room++;
    $display("[%0t] %s: no room for %s", $time, test_name, stream_key_text(vid, mac));
  end
endtask

// Remove a key, returns whether it was present
task automatic stream_remove(bit [47:0] mac, bit [11:0] vid, output bit removed);
  stream_found_t found;
  stream_find(vid, mac, found);
  removed = found.hit;
  if (found.hit) stream_clear(found.set, found.way);
endtask

// Move a present key to its other set, or to another way when both sets are one
task automatic stream_move(bit [47:0] mac, bit [11:0] vid, output bit moved);
  stream_found_t found;
  int to_set;
  bit [3:0] free;
  stream_find(vid, mac, found);
  moved = 0;
  if (!found.hit) begin
    fail($sformatf("key %s missing before its move", stream_key_text(vid, mac)));
    return;
  end
  to_set = found.set == found.set_a ? found.set_b : found.set_a;
  free = to_set == found.set_a ? found.free_a : found.free_b;
  if (free == 0) return;
  stream_relocate(found.set, found.way, to_set, stream_lowest_way(free), found.entry);
  moved = 1;
endtask

// Read every way and compare it with the model
task automatic stream_compare_table(string when);
  int errors_before = error_count;
  int valid = 0;
  for (int set = 0; set < pgt_model_pkg::STREAM_SETS; set++)
    for (int way = 0; way < pgt_model_pkg::STREAM_WAYS; way++) begin
      stream_entry_t entry;
      stream_read(set, way, entry);
      valid += entry.valid;
    end
  $display("[%0t] %s: stream table read %s, %0d valid ways, %0d mismatches", $time, test_name,
           when, valid, error_count - errors_before);
endtask

// Stream keys of a test
stream_entry_t stream_keys[$];
bit stream_key_used[bit [59:0]];

function automatic stream_entry_t stream_random_key(bit [7:0] mask, bit [7:0] handle);
  stream_entry_t key;
  do begin
    key.mac = {16'($urandom), 32'($urandom)};
    key.vid = 12'(1 + $urandom_range(0, 4093));
  end while (stream_key_used.exists({key.vid, key.mac}) || key.mac[47:24] == 24'h025A00);
  stream_key_used[{key.vid, key.mac}] = 1;
  key.mask = mask;
  key.handle = handle;
  key.valid = 1;
  return key;
endfunction

// Tagged frame to a key from a port, numbered in its payload, with an optional R-tag
function automatic pgt_frame stream_frame(stream_entry_t key, int port, int serial,
                                          bit rtag = 0, bit [15:0] seq = 0, int length = 64);
  pgt_frame frame = new;
  bit [47:0] source = {24'h025A00, 16'd0, 8'(port)};
  for (int b = 5; b >= 0; b--) frame.data.push_back(key.mac[8*b+:8]);
  for (int b = 5; b >= 0; b--) frame.data.push_back(source[8*b+:8]);
  frame.data.push_back(8'h81);
  frame.data.push_back(8'h00);
  frame.data.push_back({4'd0, key.vid[11:8]});
  frame.data.push_back(key.vid[7:0]);
  if (rtag) begin
    frame.data.push_back(8'hF1);
    frame.data.push_back(8'hC1);
    frame.data.push_back(8'h00);
    frame.data.push_back(8'h00);
    frame.data.push_back(seq[15:8]);
    frame.data.push_back(seq[7:0]);
  end
  frame.data.push_back(8'h88);
  frame.data.push_back(8'hB5);
  frame.data.push_back(8'(port));
  for (int b = 3; b >= 0; b--) frame.data.push_back(8'(serial >> (8 * b)));
  while (frame.data.size() < length) frame.data.push_back(8'(frame.data.size()));
  frame.gap = 0;
  return frame;
endfunction

// Drop every frame that misses the stream table
task automatic stream_nonstream_off();
  for (int port = 0; port < 8; port++) reg_write(PGT_REG_NONSTREAM_MASK + 16'(4 * port), 32'h0);
endtask

// Place a list of keys, failing on no room
task automatic stream_place_all(ref stream_entry_t keys[$], input string what);
  int moves_before = stream_moves;
  foreach (keys[i]) begin
    bit placed;
    stream_place(keys[i].mac, keys[i].vid, keys[i].mask, keys[i].handle, placed);
    if (!placed) fail($sformatf("no room for %s key %0d of %0d", what, i, keys.size()));
  end
  $display("[%0t] %s: %0d %s keys placed with %0d moves", $time, test_name, keys.size(), what,
           stream_moves - moves_before);
endtask

// Find every key of a list
task automatic stream_find_all(ref stream_entry_t keys[$], input string what);
  int hits = 0;
  foreach (keys[i]) begin
    stream_found_t found;
    stream_find(keys[i].vid, keys[i].mac, found);
    if (found.hit && stream_same(found.entry, keys[i])) hits++;
    else fail($sformatf("%s key %s not found whole", what, stream_key_text(keys[i].vid,
                                                                             keys[i].mac)));
  end
  $display("[%0t] %s: %0d of %0d %s keys found", $time, test_name, hits, keys.size(), what);
endtask

// One frame per key from the 1G ports 2 to 5 in turn, then drain
task automatic stream_frames_all(ref stream_entry_t keys[$], input int serial_base);
  foreach (keys[i]) begin
    int port = 2 + i % 4;
    if (pgt_model_pkg::calls::stream_search(keys[i].vid, keys[i].mac) < 0)
      fail($sformatf("model misses key %s", stream_key_text(keys[i].vid, keys[i].mac)));
    rx_send(port, stream_frame(keys[i], port, serial_base + i));
  end
  while (rx_busy() != 0) wait_ns(1000);
  drain();
endtask

// 256 random keys placed, found and forwarded by their masks
task automatic test_stream_fill();
  stream_nonstream_off();
  for (int i = 0; i < 256; i++)
    stream_keys.push_back(stream_random_key(8'($urandom_range(1, 254)), 8'($urandom)));
  stream_place_all(stream_keys, "random");
  stream_find_all(stream_keys, "random");
  stream_compare_table("after the fill");
  stream_frames_all(stream_keys, 0);
endtask

// Masks that keep every egress port at or below its line rate
function automatic bit [7:0] stream_traffic_mask(int port, int pick);
  bit [7:0] masks[5][2] = '{'{8'h02, 8'h03}, '{8'h01, 8'h03}, '{8'h60, 8'h24}, '{8'h80, 8'h88},
                            '{8'h0C, 8'h18}};
  return masks[port][pick%2];
endfunction

// Line-rate frames on five ports while the driver keeps moving their keys
task automatic test_stream_move_traffic();
  int key_count[5] = '{3, 3, 2, 2, 2};
  int handles[5] = '{12, 11, 10, 13, 14};
  int frames[5];
  stream_entry_t port_keys[5][$];
  stream_entry_t all_keys[$];
  longint traffic_ns = 30_000;
  int moves = 0;
  int turn = 0;
  bit [15:0] seq = 0;
  void'($value$plusargs("STREAM_TRAFFIC_NS=%d", traffic_ns));
  stream_nonstream_off();

  // Handles: plain on port 0, recovery on port 1, generation on ports 2 and 3
  begin
    logic [31:0] unused;
    reg_write(PGT_REG_FRER_CFG, {16'd0, 3'd0, 5'd7, 6'd0, 2'b10});
    frer_command(11, 2, 0, unused);
    reg_write(PGT_REG_FRER_CFG, 32'h0000_0001);
    frer_command(10, 2, 0, unused);
    frer_command(13, 2, 0, unused);
  end

  // Keys per sending port
  for (int port = 0; port < 5; port++)
    for (int k = 0; k < key_count[port]; k++) begin
      stream_entry_t key = stream_random_key(stream_traffic_mask(port, k), 8'(handles[port]));
      port_keys[port].push_back(key);
      all_keys.push_back(key);
    end
  stream_place_all(all_keys, "traffic");

  // Frames at line rate, every eighth R-tagged frame of port 1 a duplicate
  for (int port = 0; port < 5; port++) begin
    frames[port] = int'(traffic_ns * 10 / (port < PGT_XG_PORTS ? 672 : 6720));
    for (int i = 0; i < frames[port]; i++) begin
      stream_entry_t key = port_keys[port][i%key_count[port]];
      if (port == 1 && i % 8 != 7) seq++;
      rx_send(port, stream_frame(key, port, i, port == 1, seq));
    end
  end
  $display("[%0t] %s: %0d, %0d, %0d, %0d and %0d frames queued on ports 0 to 4", $time,
           test_name, frames[0], frames[1], frames[2], frames[3], frames[4]);

  // Move keys round robin until every sender is idle
  while (rx_busy() != 0) begin
    bit moved;
    stream_entry_t key = all_keys[turn%all_keys.size()];
    stream_move(key.mac, key.vid, moved);
    moves += moved;
    turn++;
  end
  $display("[%0t] %s: %0d moves during traffic", $time, test_name, moves);
  if (moves < 2 * all_keys.size()) fail($sformatf("only %0d moves during traffic", moves));
  drain();
  stream_find_all(all_keys, "traffic");
  for (int port = 0; port < 5; port++) check_frer(handles[port]);
endtask

// Keys whose both sets lie in the given sets
function automatic void stream_trapped_keys(int sets[$], int count, bit [11:0] vid,
                                            ref stream_entry_t keys[$]);
  int tries = 0;
  while (keys.size() < count) begin
    stream_entry_t key;
    int set_a;
    int set_b;
    bit inside_a = 0;
    bit inside_b = 0;
    key.mac = {16'($urandom), 32'($urandom)};
    key.vid = vid;
    tries++;
    set_a = pgt_model_pkg::calls::stream_set_a(key.vid, key.mac);
    foreach (sets[i]) inside_a |= set_a == sets[i];
    if (!inside_a || stream_key_used.exists({key.vid, key.mac})) continue;
    set_b = pgt_model_pkg::calls::stream_set_b(key.vid, key.mac);
    foreach (sets[i]) inside_b |= set_b == sets[i];
    if (!inside_b) continue;
    stream_key_used[{key.vid, key.mac}] = 1;
    key.mask = 8'($urandom_range(1, 254));
    key.handle = 8'($urandom);
    key.valid = 1;
    keys.push_back(key);
  end
  $display("[%0t] %s: %0d keys confined to %0d sets after %0d tries", $time, test_name, count,
           sets.size(), tries);
endfunction

// Whether keys confined to a group of sets meet the capacity rule on every subset of it
function automatic bit stream_fits(int sets[$], stream_entry_t keys[$]);
  for (int subset = 1; subset < (1 << sets.size()); subset++) begin
    int confined = 0;
    foreach (keys[k]) begin
      bit inside_a = 0;
      bit inside_b = 0;
      int set_a = pgt_model_pkg::calls::stream_set_a(keys[k].vid, keys[k].mac);
      int set_b = pgt_model_pkg::calls::stream_set_b(keys[k].vid, keys[k].mac);
      foreach (sets[i]) begin
        if (!subset[i]) continue;
        inside_a |= set_a == sets[i];
        inside_b |= set_b == sets[i];
      end
      confined += int'(inside_a && inside_b);
    end
    if (confined > 4 * $countones(subset)) return 0;
  end
  return 1;
endfunction

// Whether a key has both sets in a group
function automatic bit stream_confined(int sets[$], stream_entry_t key);
  bit inside_a = 0;
  bit inside_b = 0;
  foreach (sets[i]) begin
    inside_a |= pgt_model_pkg::calls::stream_set_a(key.vid, key.mac) == sets[i];
    inside_b |= pgt_model_pkg::calls::stream_set_b(key.vid, key.mac) == sets[i];
  end
  return inside_a && inside_b;
endfunction

// Keys that break the capacity rule in one, two and three sets
task automatic test_stream_capacity();
  int groups[3][$] = '{'{17}, '{40, 41}, '{90, 91, 92}};
  stream_entry_t background[$];
  stream_entry_t placed_keys[$];
  stream_entry_t refused[$];
  int expected_refusals = 0;
  stream_nonstream_off();

  // Background keys, none confined to a group
  while (background.size() < 150) begin
    stream_entry_t key = stream_random_key(8'($urandom_range(1, 254)), 8'($urandom));
    bit confined = 0;
    for (int g = 0; g < 3; g++) confined |= stream_confined(groups[g], key);
    if (!confined) background.push_back(key);
  end
  stream_place_all(background, "background");
  placed_keys = background;

  // Four keys per set fit, and a key that breaks the rule on any subset does not
  for (int g = 0; g < 3; g++) begin
    stream_entry_t trapped[$];
    stream_entry_t accepted[$];
    int room = 4 * groups[g].size();
    trapped.delete();
    accepted.delete();
    stream_trapped_keys(groups[g], room + 1, 12'(2000 + g), trapped);
    foreach (trapped[i]) begin
      bit placed;
      bit fits;
      int writes_before = stream_writes;
      accepted.push_back(trapped[i]);
      fits = stream_fits(groups[g], accepted);
      if (!fits) begin
        void'(accepted.pop_back());
        expected_refusals++;
      end
      stream_place(trapped[i].mac, trapped[i].vid, trapped[i].mask, trapped[i].handle, placed);
      if (placed) placed_keys.push_back(trapped[i]);
      else refused.push_back(trapped[i]);
      if (placed != fits)
        fail($sformatf("confined key %0d of %0d sets: placed %0d, capacity rule says %0d", i,
                       groups[g].size(), placed, fits));
      if (!placed && stream_writes != writes_before)
        fail($sformatf("%0d writes made by a placement that found no room",
                       stream_writes - writes_before));
    end
    $display("[%0t] %s: %0d sets, %0d of %0d confined keys placed, %0d moves so far", $time,
             test_name, groups[g].size(), accepted.size(), trapped.size(), stream_moves);
  end
  if (stream_no_room != expected_refusals)
    fail($sformatf("%0d placements found no room, expected %0d", stream_no_room,
                   expected_refusals));

  // Nothing placed was lost, and the refused keys are absent
  stream_compare_table("after the refusals");
  stream_find_all(placed_keys, "placed");
  foreach (refused[i]) begin
    stream_found_t found;
    stream_find(refused[i].vid, refused[i].mac, found);
    if (found.hit) fail($sformatf("refused key %s found", stream_key_text(refused[i].vid,
                                                                          refused[i].mac)));
  end
  stream_frames_all(placed_keys, 0);
  foreach (refused[i]) rx_send(2, stream_frame(refused[i], 2, 100_000 + i));
  while (rx_busy() != 0) wait_ns(1000);
  drain();
endtask

// Core reset a number of cycles after a command, then a command in the first cycle after it
task automatic stream_reset_round(int round, int delay, logic [31:0] late_command,
                                  logic [31:0] first_command);
  logic [31:0] value;
  longint unsigned released;
  int polls = 0;
  $display("[%0t] %s: round %0d, core reset %0d cycles after command %08x", $time, test_name,
           round, delay, late_command);
  u_apb.write(PGT_REG_STBL_CMD, late_command);
  core_cycles(delay);
  #(0.3);
  core_rst_n = 0;
  pgt_model_pkg::calls::core_reset(strap);
  core_cycles(10);
  @(posedge clk);
  fork
    u_apb.write(PGT_REG_STBL_CMD, first_command);
    begin
      @(posedge clk);
      core_rst_n <= 1;
      released = cycles + 1;
    end
  join

  // Busy until the background clear has ended
  do begin
    reg_read(PGT_REG_STBL_CMD, value);
    polls++;
  end while (value[31] && polls < STREAM_POLL_LIMIT);
  if (value[31]) fail("first command after the core reset stays busy");
  $display("[%0t] %s: first command done within %0d cycles of the release, %0d polls", $time,
           test_name, cycles - released, polls);
endtask

// Core reset in the middle of commands, and commands right after it. The reset clears the
// data registers, so a find issued at once looks for the all-zero key, which is placed before.
task automatic test_stream_reset_cmd();
  stream_entry_t zero_key = '{mac: 0, vid: 0, mask: 8'h10, handle: 8'd5, valid: 1};
  stream_entry_t last_key;
  stream_entry_t old_keys[$];
  stream_entry_t new_keys[$];
  int zero_set = pgt_model_pkg::calls::stream_set_a(12'd0, 48'd0);
  int zero_set_b = pgt_model_pkg::calls::stream_set_b(12'd0, 48'd0);
  int delays[3] = '{0, 1, 3};
  stream_key_used[60'd0] = 1;

  // A key whose set A is the last set
  do last_key = stream_random_key(8'h20, 8'd7);
  while (pgt_model_pkg::calls::stream_set_a(last_key.vid, last_key.mac) !=
         pgt_model_pkg::STREAM_SETS - 1);

  for (int round = 0; round < 3; round++) begin
    stream_entry_t entry;
    stream_found_t zero_found;
    stream_found_t last_found;
    logic [31:0] late_command;
    logic [31:0] first_command;

    // A table with the all-zero key, the last-set key and 40 others
    stream_keys.delete();
    stream_keys.push_back(zero_key);
    stream_keys.push_back(last_key);
    for (int i = 0; i < 40; i++)
      stream_keys.push_back(stream_random_key(8'($urandom_range(1, 254)), 8'($urandom)));
    if (round == 0) old_keys = stream_keys;
    stream_place_all(stream_keys, "pre-reset");
    stream_find(12'd0, 48'd0, zero_found);
    stream_find(last_key.vid, last_key.mac, last_found);

    // A write, a find and a read cut by the reset
    entry = stream_random_key(8'h0F, 8'd6);
    stream_load(entry);
    case (round)
      0:
      late_command = stream_command_word(
          PGT_TBL_OP_WRITE, pgt_model_pkg::calls::stream_set_a(entry.vid, entry.mac), 0);
      1: late_command = stream_command_word(PGT_TBL_OP_FIND, 0, 0);
      default: late_command = stream_command_word(PGT_TBL_OP_READ, zero_found.set, zero_found.way);
    endcase
    first_command = round == 1 ?
        stream_command_word(PGT_TBL_OP_READ, last_found.set, last_found.way) :
        stream_command_word(PGT_TBL_OP_FIND, 0, 0);
    stream_reset_round(round, delays[round], late_command, first_command);

    // The first command's answer from the cleared table
    if (round == 1) begin
      reg_check(PGT_REG_STBL_CMD, first_command, 32'h8303_007F, "STBL_CMD after the first read");
      stream_unload(entry);
      if (!stream_same(entry, '{default: 0}))
        fail($sformatf("first read after the reset loads %s", stream_entry_text(entry)));
    end else begin
      logic [31:0] sets;
      reg_check(PGT_REG_STBL_CMD, stream_command_word(PGT_TBL_OP_FIND, zero_set, 0),
                32'hC303_007F, "STBL_CMD after the first find");
      stream_unload(entry);
      if (!stream_same(entry, '{default: 0}))
        fail($sformatf("first find after the reset loads %s", stream_entry_text(entry)));
      reg_read(PGT_REG_STBL_FIND, sets);
      if (sets !== {4'd0, 4'hF, 1'b0, 7'(zero_set_b), 4'd0, 4'hF, 1'b0, 7'(zero_set)})
        fail($sformatf("STBL_FIND reads %08x after the first find, expected every way free",
                       sets));
    end

    // The whole table reads cleared
    stream_compare_table($sformatf("after reset %0d", round));
    reg_write(PGT_REG_PORT_ENABLE, 32'hFF);
    stream_nonstream_off();
  end

  // New keys forwarded, keys from before the resets dropped
  for (int i = 0; i < 24; i++)
    new_keys.push_back(stream_random_key(8'($urandom_range(1, 254)), 8'($urandom)));
  wait_ns(500);
  stream_place_all(new_keys, "post-reset");
  stream_find_all(new_keys, "post-reset");
  stream_frames_all(new_keys, 0);
  for (int i = 1; i < 9; i++) rx_send(3, stream_frame(old_keys[i], 3, 1000 + i));
  while (rx_busy() != 0) wait_ns(1000);
  drain();
endtask

// A move with frame lookups started at every core-cycle offset around its write and clear
task automatic test_stream_move_offsets();
  int first = -60;
  int last = 60;
  int lead = 48;
  int trials = 0;
  stream_entry_t key;
  stream_found_t found;
  int locations[2][2];
  void'($value$plusargs("STREAM_OFFSET_LAST=%d", last));
  stream_nonstream_off();

  // A key with two distinct sets, sent from 10G port 0 to port 1 with generated numbers
  do key = stream_random_key(8'h02, 8'd20);
  while (pgt_model_pkg::calls::stream_set_a(key.vid, key.mac) ==
         pgt_model_pkg::calls::stream_set_b(key.vid, key.mac));
  begin
    logic [31:0] unused;
    reg_write(PGT_REG_FRER_CFG, 32'h0000_0001);
    frer_command(20, 2, 0, unused);
  end
  stream_keys.push_back(key);
  stream_place_all(stream_keys, "moved");
  stream_find(key.vid, key.mac, found);
  locations[0] = '{found.set, found.way};
  if (found.set == found.set_a) locations[1] = '{found.set_b, stream_lowest_way(found.free_b)};
  else locations[1] = '{found.set_a, stream_lowest_way(found.free_a)};
  $display("[%0t] %s: key %s moves between set %0d way %0d and set %0d way %0d", $time,
           test_name, stream_key_text(key.vid, key.mac), locations[0][0], locations[0][1],
           locations[1][0], locations[1][1]);

  // Each offset once in each direction
  for (int offset = first; offset <= last; offset++) begin
    for (int direction = 0; direction < 2; direction++) begin
      int from = direction;
      fork
        begin
          core_cycles(lead - first);
          rx_edge(0);
          rx_send(0, stream_frame(key, 0, trials));
        end
        begin
          core_cycles(lead - first + offset);
          stream_relocate(locations[from][0], locations[from][1], locations[1-from][0],
                          locations[1-from][1], key);
        end
      join
      trials++;
      wait_ns(400);
      while (rx_busy() != 0) wait_ns(100);
    end
    if ((offset - first) % 40 == 0)
      $display("[%0t] %s: offset %0d done, %0d frames matched", $time, test_name, offset,
               pgt_model_pkg::matched);
  end
  $display("[%0t] %s: %0d frames sent around %0d moves", $time, test_name, trials, stream_moves);
  drain();
  stream_find_all(stream_keys, "moved");
  check_frer(20);
endtask

// The rate test with stream-table writes throughout its window
task automatic test_stream_rate();
  int window_writes = 0;
  fork
    test_rate();
    begin
      stream_entry_t keys[$];
      int turn = 0;
      for (int i = 0; i < 48; i++) begin
        stream_entry_t key = stream_random_key(8'($urandom_range(1, 254)), 8'($urandom));
        key.vid = 12'(4000 + i % 64);
        keys.push_back(key);
      end
      stream_place_all(keys, "churn");
      wait (rate_monitor);
      while (rate_monitor) begin
        int writes_before = stream_writes;
        bit done;
        stream_entry_t key = keys[turn%keys.size()];
        if (turn % 8 == 7) begin
          stream_remove(key.mac, key.vid, done);
          stream_place(key.mac, key.vid, key.mask, key.handle, done);
        end else stream_move(key.mac, key.vid, done);
        if (rate_monitor) window_writes += stream_writes - writes_before;
        turn++;
      end
    end
  join
  $display("[%0t] %s: %0d stream table writes during the rate window", $time, test_name,
           window_writes);
  if (window_writes == 0) fail("no stream table write during the rate window");
endtask

initial begin
  wait (test_started);
  if (test_name == "stream_fill") begin
    test_found = 1;
    test_stream_fill();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "stream_move_traffic") begin
    test_found = 1;
    test_stream_move_traffic();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "stream_capacity") begin
    test_found = 1;
    test_stream_capacity();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "stream_reset_cmd") begin
    test_found = 1;
    test_stream_reset_cmd();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "stream_move_offsets") begin
    test_found = 1;
    test_stream_move_offsets();
    test_finished = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "stream_rate") begin
    test_found = 1;
    test_stream_rate();
    test_finished = 1;
  end
end
