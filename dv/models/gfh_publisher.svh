// Feed publisher

class gfh_session_log;
  session_t   id;
  u64_t       first_seq;
  u64_t       next_seq;
  bit         ended;
  gfh_message messages  [u64_t];

  function bit has(u64_t seq);
    return messages.exists(seq);
  endfunction
endclass

class gfh_publisher;

  gfh_random      rng;
  gfh_session_log sessions     [$];
  gfh_session_log current;
  int             min_length;
  int             max_length;
  int             option_words;

  function new(u64_t seed);
    rng = new(seed);
    min_length = 8;
    max_length = 64;
    option_words = 0;
  endfunction

  // Ten ASCII characters, so a capture shows the session as text
  static function session_t session_name(int unsigned number);
    string text = $sformatf("GFH%07d", number % 10_000_000);
    session_t name = '0;
    for (int i = 0; i < 10; i++) name = {name[71:0], 8'(text[i])};
    return name;
  endfunction

  function void start_session(session_t id, u64_t first_seq = 1);
    current = new();
    current.id = id;
    current.first_seq = first_seq;
    current.next_seq = first_seq;
    current.ended = 1'b0;
    sessions.push_back(current);
  endfunction

  function gfh_session_log find(session_t id);
    foreach (sessions[i]) if (sessions[i].id == id) return sessions[i];
    return null;
  endfunction

  function gfh_message lookup(session_t id, u64_t seq);
    gfh_session_log log = find(id);
    if (log == null || !log.has(seq)) return null;
    return log.messages[seq];
  endfunction

  // Largest UDP payload that fits the MTU
  function int unsigned payload_limit();
    return MTU_BYTES - IPV4_HEADER_BYTES - 4 * option_words - UDP_HEADER_BYTES;
  endfunction

  function int unsigned max_message_length();
    return payload_limit() - DGRAM_HEADER_BYTES - 2;
  endfunction

  // Fill a message with a pattern that starts with its sequence
  function gfh_message new_message(int length);
    gfh_message message = new();
    message.seq = current.next_seq++;
    for (int i = 0; i < length; i++)
    if (i < 8) message.data.push_back(8'(message.seq >> (8 * (7 - i))));
    else message.data.push_back(8'(rng.next()));
    current.messages[message.seq] = message;
    return message;
  endfunction

  function int draw_length();
    return rng.range(min_length, max_length);
  endfunction

  // Datagram of up to count messages of random length
  function gfh_datagram datagram(int count);
    gfh_datagram dgram = new();
    int unsigned room = payload_limit() - DGRAM_HEADER_BYTES;
    dgram.session = current.id;
    dgram.seq = current.next_seq;
    dgram.kind = DG_DATA;
    for (int i = 0; i < count; i++) begin
      int length = draw_length();
      if (length + 2 > room) break;
      room -= length + 2;
      dgram.messages.push_back(new_message(length));
    end
    if (dgram.messages.size() == 0) dgram.messages.push_back(new_message(0));
    return dgram;
  endfunction

  // Datagram with the given message lengths
  function gfh_datagram datagram_of(int lengths[$]);
    gfh_datagram dgram = new();
    dgram.session = current.id;
    dgram.seq = current.next_seq;
    dgram.kind = DG_DATA;
    foreach (lengths[i]) dgram.messages.push_back(new_message(lengths[i]));
    return dgram;
  endfunction

  function gfh_datagram heartbeat();
    gfh_datagram dgram = new();
    dgram.session = current.id;
    dgram.seq = current.next_seq;
    dgram.kind = DG_HEARTBEAT;
    return dgram;
  endfunction

  function gfh_datagram end_of_session();
    gfh_datagram dgram = new();
    dgram.session = current.id;
    dgram.seq = current.next_seq;
    dgram.kind = DG_END;
    current.ended = 1'b1;
    return dgram;
  endfunction

  // Replay datagrams carrying stored messages from first on, packed up to the MTU
  function void replay(session_t id, u64_t first, int unsigned count, ref gfh_datagram out[$]);
    gfh_session_log log = find(id);
    gfh_datagram dgram = null;
    int unsigned room = 0;
    if (log == null) return;
    for (u64_t seq = first; seq < first + count; seq++) begin
      gfh_message message;
      if (!log.has(seq)) break;
      message = log.messages[seq];
      if (dgram == null || message.data.size() + 2 > room) begin
        dgram = new();
        dgram.session = id;
        dgram.seq = seq;
        dgram.kind = DG_DATA;
        room = payload_limit() - DGRAM_HEADER_BYTES;
        out.push_back(dgram);
      end
      dgram.messages.push_back(message);
      room -= message.data.size() + 2;
    end
  endfunction

endclass
