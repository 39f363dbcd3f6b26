// Ethernet, IPv4, UDP and house datagram codec

typedef struct {
  logic [47:0] dst_mac;
  logic [47:0] src_mac;
  int          vlan;
  logic [31:0] src_ip;
  logic [31:0] dst_ip;
  logic [15:0] src_port;
  logic [15:0] dst_port;
  int          option_words;
} gfh_path_t;

// IPv4 identification of the next frame built
int unsigned frame_identification = 0;

// Byte helpers
function automatic void put_bytes(ref bytes_t buffer, input u64_t value, input int count);
  for (int i = count - 1; i >= 0; i--) buffer.push_back(8'(value >> (8 * i)));
endfunction

function automatic u64_t get_bytes(const ref bytes_t buffer, input int offset, input int count);
  u64_t value = 0;
  for (int i = 0; i < count; i++) value = (value << 8) | u64_t'(buffer[offset+i]);
  return value;
endfunction

function automatic void set_bytes(ref bytes_t buffer, input int offset, input u64_t value,
                                  input int count);
  for (int i = 0; i < count; i++) buffer[offset+i] = 8'(value >> (8 * (count - 1 - i)));
endfunction

function automatic logic [47:0] group_mac(logic [31:0] group);
  return {24'h01_00_5e, 1'b0, group[22:0]};
endfunction

// Ones-complement sum over big-endian 16-bit words
function automatic int unsigned ones_sum(const ref bytes_t buffer, input int offset,
                                         input int count, input int unsigned sum);
  for (int i = 0; i < count; i += 2) begin
    int unsigned word = int'(buffer[offset+i]) << 8;
    if (i + 1 < count) word |= int'(buffer[offset+i+1]);
    sum += word;
  end
  return sum;
endfunction

function automatic logic [15:0] fold_sum(int unsigned sum);
  while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
  return 16'(sum);
endfunction

function automatic logic [15:0] udp_checksum(const ref bytes_t frame, input int ip_offset,
                                             input int udp_offset, input int udp_length);
  int unsigned sum = 0;
  logic [15:0] result;
  sum = ones_sum(frame, ip_offset + 12, 8, sum);
  sum += 17 + udp_length;
  sum = ones_sum(frame, udp_offset, udp_length, sum);
  result = ~fold_sum(sum);
  return result == 0 ? 16'hffff : result;
endfunction

class gfh_message;
  u64_t   seq;
  bytes_t data;
endclass

class gfh_datagram;
  session_t    session;
  u64_t        seq;
  dgram_kind_e kind;
  gfh_message  messages      [$];
  int          overrun;
  int          message_offset[$];

  function int unsigned count_field();
    case (kind)
      DG_HEARTBEAT: return 0;
      DG_END: return 32'hffff;
      default: return messages.size();
    endcase
  endfunction

  function int unsigned payload_bytes();
    int unsigned total = DGRAM_HEADER_BYTES;
    foreach (messages[i]) total += 2 + messages[i].data.size();
    return total;
  endfunction

  // Encode the UDP payload, with the last length prefix overrunning when asked
  function bytes_t encode();
    bytes_t buffer;
    message_offset.delete();
    put_bytes(buffer, session[79:16], 8);
    put_bytes(buffer, u64_t'(session[15:0]), 2);
    put_bytes(buffer, seq, 8);
    put_bytes(buffer, u64_t'(count_field()), 2);
    foreach (messages[i]) begin
      int unsigned length = messages[i].data.size();
      if (overrun != 0 && i == messages.size() - 1) length += overrun;
      put_bytes(buffer, u64_t'(length), 2);
      message_offset.push_back(buffer.size());
      foreach (messages[i].data[j]) buffer.push_back(messages[i].data[j]);
    end
    return buffer;
  endfunction
endclass

class gfh_frame;
  static int unsigned next_id             = 0;
  int unsigned        id;
  source_e            source;
  gfh_datagram        dgram;
  gfh_path_t          path;
  bytes_t             bytes;
  int                 payload_offset;
  bit                 fcs_error;
  bit                 checksum_error;
  bit                 framing_error;
  bit                 dropped;
  bit                 corrupt;
  bit                 may_overflow;
  u64_t               wire_seq;
  string              note;
  u64_t               not_before;

  // Filled in by the stream driver
  bit                 sent;
  bit                 cut_by_reset;
  u64_t               first_cycle;
  u64_t               last_cycle;
  time_t              ingress_time;
  u64_t               beat_cycles    [$];

  function new();
    id = next_id++;
    note = "";
    last_cycle = '1;
  endfunction

  function bit ended();
    return sent && !cut_by_reset;
  endfunction

  function bit good();
    return !fcs_error && !checksum_error && !framing_error && !dropped;
  endfunction

  function bit releases_messages();
    return !dropped && dgram != null;
  endfunction

  function int beats();
    return (bytes.size() + LINE_KEEP_WIDTH - 1) / LINE_KEEP_WIDTH;
  endfunction

  // Ethernet padding after the UDP datagram, which every receiver ignores. It delays tlast, and
  // so the frame result, behind the last message.
  function void pad(int count);
    repeat (count) bytes.push_back(8'h00);
  endfunction

  // Index of the beat that completes the arrival stamp of a message
  function int stamp_beat(int index);
    int length = dgram.messages[index].data.size();
    return (payload_offset + dgram.message_offset[index] + (length < 16 ? length : 16) - 1)
        / LINE_KEEP_WIDTH;
  endfunction

  // Cycle of the ingress beat holding a given frame byte
  function u64_t byte_cycle(int offset);
    int beat = offset / LINE_KEEP_WIDTH;
    return beat < beat_cycles.size() ? beat_cycles[beat] : '1;
  endfunction

  // A frame cut short ends the message at its last byte
  function u64_t message_last_cycle(int index);
    int last = payload_offset + dgram.message_offset[index] + dgram.messages[index].data.size() - 1;
    if (dgram.messages[index].data.size() == 0)
      last = payload_offset + dgram.message_offset[index] - 1;
    if (last >= bytes.size()) last = bytes.size() - 1;
    return byte_cycle(last);
  endfunction

  // Bytes of a message that the frame carries inside its UDP length
  function int carried_bytes(int index);
    int start = payload_offset + dgram.message_offset[index];
    int datagram_end = payload_offset + int'(get_bytes(bytes, payload_offset - 4, 2))
        - UDP_HEADER_BYTES;
    int frame_end = bytes.size() < datagram_end ? bytes.size() : datagram_end;
    int length = dgram.messages[index].data.size();
    if (frame_end - start < length) length = frame_end - start;
    return length < 0 ? 0 : length;
  endfunction

  // Cut the frame after a number of its bytes, with the UDP checksum left out, while its IPv4
  // and UDP lengths still count the whole datagram
  function void cut(int keep_bytes);
    set_bytes(bytes, payload_offset - 2, 0, 2);
    while (bytes.size() > keep_bytes) void'(bytes.pop_back());
    note = $sformatf("cut after %0d bytes", keep_bytes);
  endfunction

  // Arrival stamp: the beat completing the first 16 bytes of a message
  function u64_t message_stamp_cycle(int index);
    int length = dgram.messages[index].data.size();
    return byte_cycle(
        payload_offset + dgram.message_offset[index] + (length < 16 ? length : 16) - 1
    );
  endfunction

  function string describe();
    string text = $sformatf("frame %0d %s", id, source.name());
    if (dgram != null)
      text = {
        text, $sformatf(" seq %0d %s n=%0d", dgram.seq, dgram.kind.name(), dgram.messages.size())
      };
    if (fcs_error) text = {text, " fcs"};
    if (checksum_error) text = {text, " checksum"};
    if (framing_error) text = {text, " framing"};
    if (dropped) text = {text, " dropped"};
    if (note != "") text = {text, " ", note};
    return text;
  endfunction
endclass

// Build an Ethernet, optional 802.1Q, IPv4 and UDP frame without FCS
function automatic bytes_t build_udp_frame(gfh_path_t path, const ref bytes_t payload,
                                           input bit bad_header_checksum,
                                           input bit bad_udp_checksum, output int payload_offset);
  bytes_t frame;
  int ip_offset, udp_offset, header_words, udp_length;
  logic [15:0] checksum;

  put_bytes(frame, path.dst_mac, 6);
  put_bytes(frame, path.src_mac, 6);
  if (path.vlan >= 0) begin
    put_bytes(frame, 64'h8100, 2);
    put_bytes(frame, u64_t'(path.vlan & 12'hfff), 2);
  end
  put_bytes(frame, 64'h0800, 2);

  // IPv4 header with options
  ip_offset = frame.size();
  header_words = 5 + path.option_words;
  udp_length = UDP_HEADER_BYTES + payload.size();
  frame.push_back(8'(8'h40 | header_words));
  frame.push_back(8'h00);
  put_bytes(frame, u64_t'(header_words * 4 + udp_length), 2);
  put_bytes(frame, u64_t'(frame_identification++ & 16'hffff), 2);
  put_bytes(frame, 64'h4000, 2);
  frame.push_back(8'd64);
  frame.push_back(8'd17);
  put_bytes(frame, 0, 2);
  put_bytes(frame, u64_t'(path.src_ip), 4);
  put_bytes(frame, u64_t'(path.dst_ip), 4);
  for (int i = 0; i < path.option_words; i++)
  if (i == 0) put_bytes(frame, 64'h9404_0000, 4);
  else put_bytes(frame, 64'h0101_0101, 4);
  checksum = ~fold_sum(ones_sum(frame, ip_offset, header_words * 4, 0));
  if (bad_header_checksum) checksum ^= 16'h0100;
  set_bytes(frame, ip_offset + 10, u64_t'(checksum), 2);

  // UDP header and payload
  udp_offset = frame.size();
  put_bytes(frame, u64_t'(path.src_port), 2);
  put_bytes(frame, u64_t'(path.dst_port), 2);
  put_bytes(frame, u64_t'(udp_length), 2);
  put_bytes(frame, 0, 2);
  payload_offset = frame.size();
  foreach (payload[i]) frame.push_back(payload[i]);
  checksum = udp_checksum(frame, ip_offset, udp_offset, udp_length);
  if (bad_udp_checksum) checksum = checksum == 16'h5555 ? 16'h3333 : checksum ^ 16'h5555;
  set_bytes(frame, udp_offset + 6, u64_t'(checksum), 2);

  // Pad short frames
  while (frame.size() < MIN_FRAME_BYTES) frame.push_back(8'h00);
  return frame;
endfunction

// Parsed view of a received frame
class gfh_parsed;
  bit            ok;
  string         error;
  logic   [47:0] dst_mac;
  logic   [47:0] src_mac;
  int            vlan;
  int            option_words;
  logic   [31:0] src_ip;
  logic   [31:0] dst_ip;
  logic   [15:0] src_port;
  logic   [15:0] dst_port;
  bit            header_checksum_ok;
  bit            udp_checksum_ok;
  bit            udp_checksum_present;
  bytes_t        payload;
endclass

function automatic gfh_parsed parse_udp_frame(const ref bytes_t frame);
  gfh_parsed parsed = new();
  int offset, ip_offset, udp_offset, header_bytes, total_length, udp_length;
  logic [15:0] ether_type;

  parsed.ok   = 1'b0;
  parsed.vlan = -1;
  if (frame.size() < ETH_HEADER_BYTES + IPV4_HEADER_BYTES + UDP_HEADER_BYTES) begin
    parsed.error = "runt";
    return parsed;
  end
  parsed.dst_mac = get_bytes(frame, 0, 6);
  parsed.src_mac = get_bytes(frame, 6, 6);
  offset = 12;
  ether_type = get_bytes(frame, offset, 2);
  if (ether_type == 16'h8100) begin
    parsed.vlan = int'(get_bytes(frame, offset + 2, 2) & 12'hfff);
    offset += 4;
    ether_type = get_bytes(frame, offset, 2);
  end
  offset += 2;
  if (ether_type != 16'h0800) begin
    parsed.error = $sformatf("EtherType %h", ether_type);
    return parsed;
  end

  // IPv4 header
  ip_offset = offset;
  if (frame[ip_offset][7:4] != 4 || frame[ip_offset][3:0] < 5) begin
    parsed.error = "not IPv4";
    return parsed;
  end
  header_bytes = 4 * frame[ip_offset][3:0];
  parsed.option_words = frame[ip_offset][3:0] - 5;
  total_length = get_bytes(frame, ip_offset + 2, 2);
  if (ip_offset + header_bytes + UDP_HEADER_BYTES > frame.size()
      || ip_offset + total_length > frame.size() || total_length < header_bytes + UDP_HEADER_BYTES)
  begin
    parsed.error = "IPv4 length";
    return parsed;
  end
  parsed.header_checksum_ok = fold_sum(ones_sum(frame, ip_offset, header_bytes, 0)) == 16'hffff;
  if ((get_bytes(frame, ip_offset + 6, 2) & 16'h3fff) != 0) begin
    parsed.error = "fragment";
    return parsed;
  end
  if (frame[ip_offset+9] != 17) begin
    parsed.error = "not UDP";
    return parsed;
  end
  parsed.src_ip = get_bytes(frame, ip_offset + 12, 4);
  parsed.dst_ip = get_bytes(frame, ip_offset + 16, 4);

  // UDP header and checksum
  udp_offset = ip_offset + header_bytes;
  parsed.src_port = get_bytes(frame, udp_offset, 2);
  parsed.dst_port = get_bytes(frame, udp_offset + 2, 2);
  udp_length = get_bytes(frame, udp_offset + 4, 2);
  if (udp_length != total_length - header_bytes) begin
    parsed.error = "UDP length";
    return parsed;
  end
  parsed.udp_checksum_present = get_bytes(frame, udp_offset + 6, 2) != 0;
  parsed.udp_checksum_ok = parsed.udp_checksum_present && fold_sum(
      ones_sum(
          frame, ip_offset + 12, 8, 17 + udp_length
      ) + ones_sum(
          frame, udp_offset, udp_length, 0)
  ) == 16'hffff;
  for (int i = udp_offset + UDP_HEADER_BYTES; i < udp_offset + udp_length; i++)
  parsed.payload.push_back(frame[i]);
  parsed.ok = 1'b1;
  return parsed;
endfunction

// Decoded house datagram
class gfh_decoded;
  bit          ok;
  string       error;
  session_t    session;
  u64_t        seq;
  int unsigned count;
  gfh_message  messages[$];
endclass

function automatic gfh_decoded decode_datagram(const ref bytes_t payload);
  gfh_decoded decoded = new();
  int offset;
  decoded.ok = 1'b0;
  if (payload.size() < DGRAM_HEADER_BYTES) begin
    decoded.error = "short header";
    return decoded;
  end
  decoded.session = {get_bytes(payload, 0, 8), 16'(get_bytes(payload, 8, 2))};
  decoded.seq = get_bytes(payload, 10, 8);
  decoded.count = get_bytes(payload, 18, 2);
  offset = DGRAM_HEADER_BYTES;
  if (decoded.count != 0 && decoded.count != 32'hffff)
    for (int i = 0; i < decoded.count; i++) begin
      gfh_message message = new();
      int length;
      if (offset + 2 > payload.size()) begin
        decoded.error = "missing length prefix";
        return decoded;
      end
      length = get_bytes(payload, offset, 2);
      offset += 2;
      if (length == 0) begin
        decoded.error = "zero length";
        return decoded;
      end
      if (offset + length > payload.size()) begin
        decoded.error = "length prefix overruns";
        return decoded;
      end
      message.seq = decoded.seq + u64_t'(i);
      for (int j = 0; j < length; j++) message.data.push_back(payload[offset+j]);
      offset += length;
      decoded.messages.push_back(message);
    end
  decoded.ok = 1'b1;
  return decoded;
endfunction

// One output record as the sink took it
class gfh_record;
  logic        [     MSG_WIDTH-1:0] data        [$];
  logic        [MSG_KEEP_WIDTH-1:0] keep        [$];
  out_user_t                        user;
  u64_t                             valid_cycles[$];
  u64_t                             taken_cycle;
  int unsigned                      index;

  function int beats();
    return data.size();
  endfunction

  // Message bytes by tkeep
  function bytes_t bytes();
    bytes_t result;
    foreach (data[i])
    for (int b = 0; b < MSG_KEEP_WIDTH; b++) if (keep[i][b]) result.push_back(data[i][8*b+:8]);
    return result;
  endfunction

  function u64_t word();
    return data[0][63:0];
  endfunction

  function session_t session();
    session_t value = '0;
    for (int b = 0; b < 10; b++) value = {value[71:0], data[0][8*b+:8]};
    return value;
  endfunction

  function string describe();
    string text = $sformatf(
        "record %0d %s seq %0d epoch %0d source %0d",
        index,
        user.kind.name(),
        user.seq,
        user.epoch,
        user.source
    );
    if (user.kind == REC_MESSAGE)
      text = {
        text, $sformatf(" len %0d flags %b commit %0d", bytes().size(), user.flags, user.commit)
      };
    else if (user.kind inside {REC_COMMIT, REC_RETRACT, REC_LOSS})
      text = {text, $sformatf(" last %0d", word())};
    return text;
  endfunction
endclass
