// Replay servers for build U

typedef struct {
  u64_t        cycle;
  int          server;
  session_t    session;
  u64_t        first;
  int unsigned count;
  bit          valid;
  string       error;
} gfh_request_t;

class gfh_replay_server;
  int          index;
  bit          enabled;
  logic [47:0] mac;
  logic [31:0] ip;
  logic [15:0] port;
  int          round_trip;
  int          jitter;
  int          spread;
  int          drop_per_mille;
  int          duplicate_per_mille;
  bit          shuffle;
  bit          silent;
  bit          late;
  int          answer_limit;
  int          overrun_next;
  int          empty_next;
  int          cut_next;
  int          skip_next;
  bit          lose_first;
  int          overshoot;
  int          checksum_next;
  int          fcs_next;
  int          fcs_per_mille;
  int          requests;
  int          datagrams;

  function new(int index);
    this.index = index;
    enabled = 1'b1;
    mac = 48'h02_00_00_00_10_00 + 48'(index);
    ip = 32'h0a00_0a01 + 32'(index);
    port = 16'd30000 + 16'(index);
    round_trip = 12_000;
    jitter = 0;
    spread = 0;
    drop_per_mille = 0;
    duplicate_per_mille = 0;
    shuffle = 1'b0;
    silent = 1'b0;
    late = 1'b0;
    answer_limit = -1;
    overrun_next = 0;
    empty_next = 0;
    cut_next = 0;
    skip_next = 0;
    lose_first = 1'b0;
    overshoot = 0;
    checksum_next = 0;
    fcs_next = 0;
    fcs_per_mille = 0;
    requests = 0;
    datagrams = 0;
  endfunction

  // A server that answers every request for good, in time. A late server answers about when
  // the block gives the request up, so its range may be declared lost.
  function bit reliable();
    return enabled && !silent && !late && answer_limit < 0 && drop_per_mille < 1000;
  endfunction
endclass

class gfh_replay_farm;

  gfh_replay_server        servers    [SERVERS];
  gfh_publisher            publisher;
  gfh_pcap                 pcap;
  gfh_random               rng;
  logic             [47:0] local_mac;
  logic             [31:0] local_ip;
  logic             [15:0] local_port;
  int                      spacing;
  gfh_request_t            log        [      $];
  int                      errors;
  string                   error_text [      $];
  bit                      first_lost [u64_t];
  bit                      withheld   [u64_t];

  function new(gfh_publisher publisher, u64_t seed);
    this.publisher = publisher;
    rng = new(seed);
    foreach (servers[i]) servers[i] = new(i);
    local_mac = 48'h02_00_00_00_00_01;
    local_ip = 32'h0a00_0001;
    local_port = 16'd40000;
    spacing = 0;
    errors = 0;
  endfunction

  local function void fail(string text);
    errors++;
    error_text.push_back(text);
    $display("replay server: ERROR %s", text);
  endfunction

  // A withheld sequence is sent by no server
  function bit can_supply(logic [SERVERS-1:0] server_set, u64_t first = 0, u64_t last = 0);
    if (withheld.size() != 0)
      for (u64_t seq = first; seq <= last && seq - first < 100_000; seq++)
      if (withheld.exists(seq)) return 1'b0;
    foreach (servers[i]) if (server_set[i] && servers[i].reliable()) return 1'b1;
    return 1'b0;
  endfunction

  // Leave the withheld sequences out of an answer, splitting a datagram around each
  local function void withhold(ref gfh_datagram replies[$]);
    gfh_datagram kept[$];
    foreach (replies[i]) begin
      gfh_datagram part = null;
      foreach (replies[i].messages[m]) begin
        u64_t seq = replies[i].seq + u64_t'(m);
        if (withheld.exists(seq)) begin
          part = null;
          continue;
        end
        if (part == null) begin
          part = new();
          part.session = replies[i].session;
          part.seq = seq;
          part.kind = DG_DATA;
          kept.push_back(part);
        end
        part.messages.push_back(replies[i].messages[m]);
      end
    end
    replies = kept;
  endfunction

  // Decode one request frame, log it and queue the responses
  function void request(const ref bytes_t frame, input u64_t cycle, ref gfh_frame out[$]);
    gfh_parsed parsed;
    gfh_request_t entry;
    gfh_replay_server server = null;
    gfh_datagram replies[$];
    u64_t at;

    if (pcap != null) pcap.write(frame, cycle);
    entry.cycle = cycle;
    entry.server = -1;
    entry.valid = 1'b0;
    entry.error = "";
    parsed = parse_udp_frame(frame);
    if (!parsed.ok) entry.error = parsed.error;
    else if (!parsed.header_checksum_ok) entry.error = "IPv4 header checksum";
    else if (!parsed.udp_checksum_present) entry.error = "UDP checksum missing";
    else if (!parsed.udp_checksum_ok) entry.error = "UDP checksum";
    else if (parsed.vlan >= 0) entry.error = "802.1Q tag on a request";
    else if (parsed.src_mac != local_mac) entry.error = $sformatf("source MAC %h", parsed.src_mac);
    else if (parsed.src_ip != local_ip) entry.error = $sformatf("source IP %h", parsed.src_ip);
    else if (parsed.src_port != local_port)
      entry.error = $sformatf("source port %0d", parsed.src_port);
    else if (parsed.payload.size() != REQUEST_BYTES)
      entry.error = $sformatf("request of %0d bytes", parsed.payload.size());
    if (entry.error == "") begin
      foreach (servers[i])
      if (servers[i].mac == parsed.dst_mac && servers[i].ip == parsed.dst_ip
            && servers[i].port == parsed.dst_port)
        server = servers[i];
      if (server == null)
        entry.error = $sformatf(
            "no server at %h %h:%0d", parsed.dst_mac, parsed.dst_ip, parsed.dst_port
        );
    end
    if (entry.error != "") begin
      log.push_back(entry);
      fail($sformatf("bad request at cycle %0d: %s", cycle, entry.error));
      return;
    end

    entry.server  = server.index;
    entry.session = {get_bytes(parsed.payload, 0, 8), 16'(get_bytes(parsed.payload, 8, 2))};
    entry.first   = get_bytes(parsed.payload, 10, 8);
    entry.count   = get_bytes(parsed.payload, 18, 2);
    entry.valid   = 1'b1;
    if (entry.count == 0) fail($sformatf("request for no message at cycle %0d", cycle));
    if (entry.first == 0) fail($sformatf("request for sequence 0 at cycle %0d", cycle));
    if (!server.enabled) fail($sformatf("request to disabled server %0d", server.index));
    log.push_back(entry);
    server.requests++;
    if (server.silent) return;

    // Answer with house datagrams after the round trip
    publisher.replay(entry.session, entry.first, entry.count + server.overshoot, replies);
    if (withheld.size() != 0) withhold(replies);
    if (server.shuffle)
      for (int i = replies.size() - 1; i > 0; i--) begin
        int j = rng.range(0, i);
        gfh_datagram swap = replies[i];
        replies[i] = replies[j];
        replies[j] = swap;
      end
    at = cycle + u64_t'(server.round_trip) + u64_t'(rng.range(0, server.jitter));
    foreach (replies[i]) begin
      int copies = 1;
      if (server.answer_limit == 0) break;
      if (server.answer_limit > 0) server.answer_limit--;
      if (server.skip_next > 0) begin
        server.skip_next--;
        continue;
      end

      // Lose the first datagram of an answer, once for each sequence on any server
      if (server.lose_first && i == 0 && !first_lost.exists(replies[i].seq)) begin
        first_lost[replies[i].seq] = 1'b1;
        continue;
      end
      if (rng.chance_per_mille(server.drop_per_mille)) continue;
      if (rng.chance_per_mille(server.duplicate_per_mille)) copies = 2;
      for (int c = 0; c < copies; c++) begin
        // Delay each datagram on its own
        u64_t delay = server.spread > 0 ? u64_t'(rng.range(0, server.spread)) : 0;
        out.push_back(response(server, replies[i], at + delay));
      end
      at += u64_t'(spacing);
    end
  endfunction

  // Write the decoded requests next to the capture, for comparison with tshark
  function void write_log(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) return;
    foreach (log[i]) begin
      string name = "";
      for (int b = 9; b >= 0; b--) name = {name, string'(byte'(log[i].session[8*b+:8]))};
      if (log[i].valid)
        $fdisplay(
            fd,
            "%0d %0d %s %0d %0d",
            servers[log[i].server].ip,
            servers[log[i].server].port,
            name,
            log[i].first,
            log[i].count
        );
      else $fdisplay(fd, "invalid %s", log[i].error);
    end
    $fclose(fd);
  endfunction

  // Request frame laid out as the block must send it
  function bytes_t request_frame(int server, session_t session, u64_t first, int unsigned count);
    gfh_path_t path;
    bytes_t payload, frame;
    int offset;
    int unsigned saved = frame_identification;
    path.dst_mac = servers[server].mac;
    path.src_mac = local_mac;
    path.vlan = -1;
    path.src_ip = local_ip;
    path.dst_ip = servers[server].ip;
    path.src_port = local_port;
    path.dst_port = servers[server].port;
    path.option_words = 0;
    put_bytes(payload, session[79:16], 8);
    put_bytes(payload, u64_t'(session[15:0]), 2);
    put_bytes(payload, first, 8);
    put_bytes(payload, u64_t'(count), 2);
    frame_identification = 0;
    frame = build_udp_frame(path, payload, 1'b0, 1'b0, offset);
    frame_identification = saved;
    return frame;
  endfunction

  function gfh_frame response(gfh_replay_server server, gfh_datagram dgram, u64_t at);
    gfh_frame result = new();
    gfh_path_t path;
    bytes_t payload;
    bit bad_checksum = server.checksum_next > 0;
    path.dst_mac = local_mac;
    path.src_mac = server.mac;
    path.vlan = -1;
    path.src_ip = server.ip;
    path.dst_ip = local_ip;
    path.src_port = server.port;
    path.dst_port = local_port;
    path.option_words = 0;
    result.source = SRC_REPLAY;
    result.dgram = dgram;
    if (server.overrun_next > 0) begin
      dgram.overrun = 9;
      result.framing_error = 1'b1;
      server.overrun_next--;
    end

    // Send the last message with a zero length prefix
    if (server.empty_next > 0 && dgram.kind == DG_DATA && dgram.messages.size() != 0) begin
      gfh_datagram shown = new();
      gfh_message empty = new();
      shown.session = dgram.session;
      shown.seq = dgram.seq;
      shown.kind = dgram.kind;
      foreach (dgram.messages[m]) shown.messages.push_back(dgram.messages[m]);
      empty.seq = dgram.messages[$].seq;
      shown.messages[$] = empty;
      result.dgram = shown;
      result.framing_error = 1'b1;
      result.note = "zero length";
      server.empty_next--;
    end
    payload = result.dgram.encode();
    dgram.overrun = 0;
    if (bad_checksum) server.checksum_next--;
    result.checksum_error = bad_checksum;
    result.path = path;
    result.bytes = build_udp_frame(path, payload, 1'b0, bad_checksum, result.payload_offset);
    result.not_before = at;
    result.wire_seq = dgram.seq;
    result.fcs_error = rng.chance_per_mille(server.fcs_per_mille);
    if (server.fcs_next > 0) begin
      result.fcs_error = 1'b1;
      server.fcs_next--;
    end

    // End the frame inside its datagram, which the receiver drops for its length
    if (server.cut_next > 0) begin
      result.cut(result.payload_offset + DGRAM_HEADER_BYTES + 8);
      result.dropped = 1'b1;
      server.cut_next--;
    end
    server.datagrams++;
    return result;
  endfunction

endclass
