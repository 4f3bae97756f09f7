// Testbench types and file helpers

package pgt_tb_pkg;

  // Core cycle of the time-sync model, and start offers seen at the egress selectors
  typedef struct {
    longint unsigned cycle;
    int xg;
    int klass;
    string where;
    int path;
    int waited;
    real at;
  } offer_event_t;

  longint unsigned core_cycle = 0;
  offer_event_t offer_waits[$];
  offer_event_t offers_withdrawn[$];
  offer_event_t offers_taken[$];

  class pgt_frame;
    byte unsigned data[$];
    int port;
    int path;
    int klass;
    bit error;
    bit rx_error;
    bit no_last;
    int gap;
    longint start_ns;
    longint end_ns;
    int id;
    int phase;
    int source;
    bit optional;
    bit start_in_reset;
    bit truncated;
    int sent_beats;

    function pgt_frame copy();
      pgt_frame other = new;
      other.data = data;
      other.port = port;
      other.path = path;
      other.klass = klass;
      other.error = error;
      other.rx_error = rx_error;
      other.no_last = no_last;
      other.gap = gap;
      other.start_ns = start_ns;
      other.end_ns = end_ns;
      other.id = id;
      other.phase = phase;
      other.source = source;
      other.optional = optional;
      other.start_in_reset = start_in_reset;
      other.truncated = truncated;
      other.sent_beats = sent_beats;
      return other;
    endfunction

    function string hex(int limit = 64);
      string text = "";
      foreach (data[i]) begin
        if (i >= limit) begin
          text = {text, "..."};
          break;
        end
        text = {text, $sformatf("%02x", data[i])};
      end
      return text;
    endfunction

    function bit same(pgt_frame other);
      if (other.data.size() != data.size()) return 0;
      foreach (data[i]) if (data[i] != other.data[i]) return 0;
      return 1;
    endfunction
  endclass

  // Ethernet FCS
  function automatic bit [31:0] crc32(const ref byte unsigned data[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Little-endian binary output
  function automatic void put_word(int fd, bit [31:0] value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function automatic void put_half(int fd, bit [15:0] value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  // pcap files, nanosecond format, Ethernet link type
  function automatic int pcap_open(string name);
    int fd = $fopen(name, "wb");
    if (fd == 0) begin
      $display("FATAL cannot open %s", name);
      return 0;
    end
    put_word(fd, 32'hA1B2_3C4D);
    put_half(fd, 16'd2);
    put_half(fd, 16'd4);
    put_word(fd, 32'd0);
    put_word(fd, 32'd0);
    put_word(fd, 32'd65535);
    put_word(fd, 32'd1);
    return fd;
  endfunction

  // Records carry the frame as seen at the client followed by a computed FCS.
  function automatic void pcap_write(int fd, pgt_frame frame, longint time_ns);
    bit [31:0] fcs;
    int length;
    if (fd == 0) return;
    fcs = crc32(frame.data);
    length = frame.data.size() + 4;
    put_word(fd, 32'(time_ns / 1000000000));
    put_word(fd, 32'(time_ns % 1000000000));
    put_word(fd, length);
    put_word(fd, length);
    foreach (frame.data[i]) $fwrite(fd, "%c", frame.data[i]);
    put_word(fd, fcs);
  endfunction

  // Frame list reader: lines "phase port gap hexbytes", '#' starts a comment line
  function automatic int read_frames(string name, ref pgt_frame frames[$]);
    int fd;
    string line;
    int phase;
    int port;
    int gap;
    string text;
    int count = 0;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("ERROR cannot open frame file %s", name);
      return -1;
    end
    while ($fgets(line, fd) > 0) begin
      pgt_frame frame;
      if (line.len() < 3 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %s", phase, port, gap, text) != 4) continue;
      frame = new;
      frame.phase = phase;
      frame.port = port;
      frame.gap = gap;
      for (int i = 0; i + 1 < text.len(); i += 2) begin
        byte unsigned value;
        void'($sscanf(text.substr(i, i + 1), "%h", value));
        frame.data.push_back(value);
      end
      frame.id = count;
      frames.push_back(frame);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

endpackage
