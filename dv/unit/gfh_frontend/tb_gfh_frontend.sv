// Front-end testbench

module tb_gfh_frontend;
  import gfh_pkg::*;

  localparam int Chains = 3;
  localparam int Replay = 2;
  localparam int MaxCycles = 3_000_000;
  localparam int LatencyLimit = 4;
  localparam int LeaveDelay = 3;
  localparam int WaitLimit = 15;
  localparam int WaitWidth = 4;
  localparam int MaxLength = 2047;
  localparam int ShortLength = 6;
  localparam int QueueMessages = 520;
  localparam int MaxReports = 30;
  localparam longint unsigned TimeBase = 64'h0123_4567_89AB_0000;

  // Drop causes in counter order
  localparam int CauseNone = -1;
  localparam int CauseRunt = 0;
  localparam int CauseProtocol = 1;
  localparam int CauseVlan = 2;
  localparam int CauseHeaderChecksum = 3;
  localparam int CauseFragment = 4;
  localparam int CauseLength = 5;
  localparam int CauseAddress = 6;
  localparam int Causes = 7;

  // Datagram faults
  localparam int FaultNone = 0;
  localparam int FaultOverrun = 1;
  localparam int FaultTrailing = 2;
  localparam int FaultCountHigh = 3;
  localparam int FaultCountLow = 4;
  localparam int FaultHalfPrefix = 5;

  typedef byte unsigned bytes_t[$];

  logic clk;
  logic rst_ni;
  time_t time_now;
  gfh_cfg_t cfg;
  int unsigned cycle;
  bit resetting;
  bit reset_held;

  // Stimulus and results of each chain
  logic [LINE_WIDTH-1:0] tdata[Chains];
  logic [LINE_KEEP_WIDTH-1:0] tkeep[Chains];
  logic tvalid[Chains];
  logic tlast[Chains];
  logic tuser[Chains];
  logic tready[Chains];
  logic beat_valid[Chains];
  rx_beat_t beat[Chains];
  logic rx_done_valid[Chains];
  rx_done_t rx_done[Chains];
  logic frame_event[Chains];
  rx_drop_t drop[Chains];
  logic msg_valid[Chains];
  msg_beat_t msg[Chains];
  logic msg_late[Chains];
  logic late_next[Chains];
  logic late_next_seen[Chains];
  logic [WaitWidth-1:0] msg_wait[Chains];
  logic header_valid[Chains];
  dgram_header_t header[Chains];
  logic done_valid[Chains];
  frame_done_t done[Chains];
  dgram_count_t events[Chains];

  for (genvar c = 0; c < Chains; c++) begin : g_chain
    localparam source_e Source = (c == 0) ? SRC_LINE_A : ((c == 1) ? SRC_LINE_B : SRC_REPLAY);

    gfh_rx #(
        .SOURCE(Source)
    ) u_rx (
        .clk_i       (clk),
        .rst_ni      (rst_ni),
        .cfg_i       (cfg),
        .time_i      (time_now),
        .servers_i   ('1),
        .s_tdata_i   (tdata[c]),
        .s_tkeep_i   (tkeep[c]),
        .s_tvalid_i  (tvalid[c]),
        .s_tlast_i   (tlast[c]),
        .s_tuser_i   (tuser[c]),
        .s_tready_o  (tready[c]),
        .beat_valid_o(beat_valid[c]),
        .beat_o      (beat[c]),
        .done_valid_o(rx_done_valid[c]),
        .done_o      (rx_done[c]),
        .frame_o     (frame_event[c]),
        .drop_o      (drop[c])
    );

    gfh_dgram #(
        .SOURCE        (Source),
        .RX_LENGTH_DROP(Source == SRC_REPLAY)
    ) u_dgram (
        .clk_i         (clk),
        .rst_ni        (rst_ni),
        .beat_valid_i  (beat_valid[c]),
        .beat_i        (beat[c]),
        .done_valid_i  (rx_done_valid[c]),
        .done_i        (rx_done[c]),
        .msg_valid_o   (msg_valid[c]),
        .msg_o         (msg[c]),
        .msg_late_o    (msg_late[c]),
        .late_next_o   (late_next[c]),
        .msg_wait_o    (msg_wait[c]),
        .header_valid_o(header_valid[c]),
        .header_o      (header[c]),
        .done_valid_o  (done_valid[c]),
        .done_o        (done[c]),
        .events_o      (events[c])
    );
  end

  typedef class TbFrame;

  // Expected message
  class TbMessage;
    TbFrame          frame;
    int              index;
    longint unsigned seq;
    int              len;
    int              present;
    bit              cut;
    bit              aborted;
    bit              optional;
    byte unsigned    bytes      [$];
    int              first_byte;
    int              last_byte;
    int              beats;
    int              beat_index;
    int unsigned     first_out;
    bit              queued;
  endclass

  // Frame with its stimulus and its predicted results
  class TbFrame;
    string                  name;
    byte unsigned           data              [$];
    bit                     user;
    int                     gap;
    int                     duty;
    int unsigned            accept            [$];
    int                     chain;

    int                     drop_cause;
    bit                     passes;
    bit                     vlan;
    int                     header_length;
    int                     payload_offset;
    int                     payload_bytes;
    int                     udp_payload_bytes;
    bit                     fcs;
    bit                     checksum_bad;
    bit                     truncated;
    bit                     has_header;
    bit                     framing;
    bit                     may_overflow;
    bit                     zero;
    bit                     has_short;
    bit                     backlogged;
    int                     frame_id;
    bit              [79:0] session;
    longint unsigned        seq;
    int                     count;
    dgram_kind_e            kind;
    longint unsigned        ingress;
    TbMessage               msgs              [$];
    int                     emitted;
    bit                     header_seen;
    bit                     done_seen;
    int                     first_delay;
  endclass

  // Knobs of one frame
  class Knobs;
    bit        vlan            = 0;
    int        vid             = 0;
    int        header_length   = 5;
    int        ethertype       = 'h0800;
    int        inner_type      = 'h0800;
    int        version         = 4;
    int        protocol        = 17;
    int        fragment        = 0;
    bit        ip_checksum_bad = 0;
    int        total_delta     = 0;
    int        total_override  = -1;
    int        udp_delta       = 0;
    int        udp_override    = -1;
    bit [31:0] source_ip       = 32'h0a00_0001;
    bit [31:0] dest_ip         = 32'he000_0001;
    bit [15:0] source_port     = 16'd40000;
    bit [15:0] dest_port       = 16'd30001;
    int        udp_checksum    = 1;
    bit        fcs_error       = 0;
    int        truncate        = -1;
    int        extra_tail      = 0;
    int        gap             = 0;
    int        duty            = 67;
  endclass

  // House datagram
  class Dgram;
    bit              [79:0] session            = 80'h4755_4144_414c_5550_4531;
    longint unsigned        seq                = 1;
    int                     count              = -1;
    int                     lens          [$];
    int                     fault              = FaultNone;
    int                     overrun_length     = -1;
  endclass

  // Per-chain state
  class Chain;
    TbFrame       drive_q       [$];
    bit           driving;
    TbMessage     expect_msgs   [$];
    TbFrame       expect_headers[$];
    TbFrame       expect_dones  [$];
    int           expect_drops  [$];
    dgram_count_t expect_events [$];
    int           frames_sent;
    int           frames_seen;
    int           next_frame_id;
    TbMessage     current;
    int unsigned  last_event;
  endclass

  Chain chains[Chains];

  // Results
  int passed;
  int failed;
  int reports;
  int worst_latency;
  int worst_strict;
  int worst_unqueued;
  int latency_count;
  int latency_histogram[16];
  int cover_offset[2][16];
  int cover_end_lane[8];
  int cover_start_lane[8];
  int cover_out_end[16];
  int cover_drop[Causes];
  int cover_kind[3];
  int cover_fcs;
  int cover_checksum;
  int cover_truncated;
  int cover_framing;
  int cover_aborted;
  int cover_cut;
  int cover_overflow;
  int cover_backlog;
  int cover_queued;
  int cover_double_beat;
  int cover_queue_forward;
  int cover_header_forward;
  int cover_first_wait[WaitLimit+1];

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MaxReports) begin
        $display("FAIL  cycle %0d: %s", cycle, what);
      end
      reports++;
    end
  endfunction

  // Clock, cycle count and ingress time
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    time_now <= TimeBase + 64'(cycle);
  end

  // Give the asynchronous reset a cycle before checking outputs in reset
  always @(posedge clk) reset_held <= !rst_ni;

  // Watchdog
  always @(negedge clk) begin
    if (cycle > MaxCycles) begin
      $display("FAIL  watchdog: no end after %0d cycles", MaxCycles);
      $display("gfh_frontend: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Build helpers
  function automatic void put16(ref bytes_t b, input int value);
    b.push_back(8'(value >> 8));
    b.push_back(8'(value));
  endfunction

  function automatic int get16(ref bytes_t b, input int at);
    return (int'(b[at]) << 8) | int'(b[at+1]);
  endfunction

  // Sum 16-bit network words of a byte range, odd tail padded with zero
  function automatic longint unsigned sum_words(ref bytes_t b, input int from, input int upto);
    longint unsigned sum;
    sum = 0;
    for (int i = from; i < upto; i += 2) begin
      sum += longint'(b[i]) << 8;
      if (i + 1 < upto) begin
        sum += longint'(b[i+1]);
      end
    end
    return sum;
  endfunction

  function automatic int fold(input longint unsigned sum);
    while (sum > 64'hFFFF) begin
      sum = (sum & 64'hFFFF) + (sum >> 16);
    end
    return int'(sum);
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 35) return $urandom_range(512);
    if (pick < 70) return $urandom_range(40, 6);
    if (pick < 80) return 16 * $urandom_range(4, 1) + $urandom_range(2) - 1;
    if (pick < 90) return $urandom_range(120, 41);
    return $urandom_range(5);
  endfunction

  // Build the payload of a house datagram
  function automatic bytes_t build_payload(Dgram d);
    bytes_t p;
    int count;
    for (int i = 0; i < 10; i++) p.push_back(d.session[79-8*i-:8]);
    for (int i = 0; i < 8; i++) p.push_back(8'(d.seq >> (56 - 8 * i)));
    count = (d.count >= 0) ? d.count : d.lens.size();
    if (d.fault == FaultCountHigh) count++;
    if (d.fault == FaultCountLow) count--;
    put16(p, count);
    foreach (d.lens[i]) begin
      int len;
      len = d.lens[i];
      if ((d.fault == FaultOverrun) && (i == d.lens.size() - 1)) begin
        put16(p, (d.overrun_length >= 0) ? d.overrun_length : len + $urandom_range(40, 1));
      end else begin
        put16(p, len);
      end
      for (int j = 0; j < len; j++) p.push_back(8'($urandom));
    end
    if (d.fault == FaultTrailing) begin
      for (int j = $urandom_range(9, 1); j > 0; j--) p.push_back(8'($urandom));
    end
    if (d.fault == FaultHalfPrefix) p.push_back(8'h00);
    return p;
  endfunction

  // Build an Ethernet frame around a UDP payload
  function automatic TbFrame build_frame(string name, Knobs k, bytes_t payload);
    TbFrame f;
    bytes_t b;
    int e;
    int total;
    int udp_length;
    int udp_start;
    int ip_sum;
    longint unsigned sum;
    f = new();
    f.name = name;
    f.user = k.fcs_error;
    f.gap = k.gap;
    f.duty = k.duty;

    // Ethernet and tag
    for (int i = 0; i < 6; i++) b.push_back((i == 0) ? 8'h01 : 8'($urandom));
    for (int i = 0; i < 6; i++) b.push_back(8'($urandom));
    if (k.vlan) begin
      put16(b, 'h8100);
      put16(b, ($urandom_range(7) << 13) | (k.vid & 'hFFF));
      put16(b, k.inner_type);
    end else begin
      put16(b, k.ethertype);
    end
    e = b.size();

    // IPv4 header with options
    total = (k.total_override >= 0) ? k.total_override :
        4 * k.header_length + 8 + payload.size() + k.total_delta;
    b.push_back(8'((k.version << 4) | k.header_length));
    b.push_back(8'($urandom));
    put16(b, total);
    put16(b, $urandom_range(65535));
    case (k.fragment)
      1: put16(b, 'h2000);
      2: put16(b, $urandom_range(8191, 1));
      3: put16(b, 'h4000);
      default: put16(b, 0);
    endcase
    b.push_back(8'($urandom_range(255, 1)));
    b.push_back(8'(k.protocol));
    put16(b, 0);
    for (int i = 0; i < 4; i++) b.push_back(k.source_ip[31-8*i-:8]);
    for (int i = 0; i < 4; i++) b.push_back(k.dest_ip[31-8*i-:8]);
    for (int i = 20; i < 4 * k.header_length; i++) b.push_back(8'($urandom));
    ip_sum = fold(sum_words(b, e, e + 4 * k.header_length));
    ip_sum = (~ip_sum) & 'hFFFF;
    if (k.ip_checksum_bad) ip_sum ^= 'h0040;
    b[e+10] = 8'(ip_sum >> 8);
    b[e+11] = 8'(ip_sum);

    // UDP header and payload
    udp_start = b.size();
    udp_length = (k.udp_override >= 0) ? k.udp_override : 8 + payload.size() + k.udp_delta;
    put16(b, k.source_port);
    put16(b, k.dest_port);
    put16(b, udp_length);
    put16(b, 0);
    foreach (payload[i]) b.push_back(payload[i]);
    if (k.udp_checksum != 0) begin
      sum = sum_words(b, udp_start, b.size());
      sum += longint'(k.source_ip[31:16]) + longint'(k.source_ip[15:0]);
      sum += longint'(k.dest_ip[31:16]) + longint'(k.dest_ip[15:0]);
      sum += 17 + longint'(udp_length & 'hFFFF);
      ip_sum = (~fold(sum)) & 'hFFFF;
      if (ip_sum == 0) ip_sum = 'hFFFF;
      if (k.udp_checksum == 2) ip_sum = (ip_sum == 'h1234) ? 'h4321 : 'h1234;
      b[udp_start+6] = 8'(ip_sum >> 8);
      b[udp_start+7] = 8'(ip_sum);
    end

    // Padding, extra bytes and truncation
    while (b.size() < 60) b.push_back(8'h00);
    for (int i = 0; i < k.extra_tail; i++) b.push_back(8'($urandom));
    if ((k.truncate >= 0) && (k.truncate < b.size())) begin
      while (b.size() > k.truncate) void'(b.pop_back());
    end
    f.data = b;
    return f;
  endfunction

  // Predict every result of a frame from its bytes alone
  function automatic void predict(TbFrame f, int c);
    bytes_t b;
    int n;
    int e;
    int raw_length;
    int header_length;
    int p;
    int total;
    int udp_end;
    int udp_length;
    bit type_ok;
    bit address_ok;
    int end_of_data;
    bytes_t payload;
    b = f.data;
    n = b.size();
    f.chain = c;
    f.vlan = (n >= 14) && (b[12] == 8'h81) && (b[13] == 8'h00);
    e = f.vlan ? 18 : 14;
    raw_length = (n > e) ? (b[e] & 'hF) : 0;
    header_length = (raw_length < 5) ? 5 : raw_length;
    p = e + 4 * header_length + 8;
    f.header_length = header_length;
    f.payload_offset = p;
    f.drop_cause = CauseNone;
    f.passes = 1'b0;
    f.has_header = 1'b0;

    // Receiver checks in counter order
    if (n < p) begin
      f.drop_cause = CauseRunt;
    end else begin
      type_ok = f.vlan ? (get16(b, 16) == 'h0800) : (get16(b, 12) == 'h0800);
      total = get16(b, e + 2);
      udp_length = get16(b, p - 4);
      if (c == Replay) begin
        bit server;
        server = 1'b0;
        for (int s = 0; s < SERVERS; s++) begin
          if (cfg.server[s].enable && (cfg.server[s].ip == {b[e+12], b[e+13], b[e+14], b[e+15]}))
            server = 1'b1;
        end
        address_ok = server && ({b[e+16], b[e+17], b[e+18], b[e+19]} == cfg.local_ip) &&
            (get16(b, p - 6) == cfg.local_port);
      end else begin
        address_ok = ({b[e+16], b[e+17], b[e+18], b[e+19]} == cfg.line[c].group) &&
            (get16(b, p - 6) == cfg.line[c].port);
      end
      if (!type_ok || ((b[e] >> 4) != 4) || (raw_length < 5) || (b[e+9] != 17)) begin
        f.drop_cause = CauseProtocol;
      end else if ((c != Replay) && cfg.vlan_check && (!f.vlan || ((get16(
              b, 14
          ) & 'hFFF) != cfg.vlan_id))) begin
        f.drop_cause = CauseVlan;
      end else if (fold(sum_words(b, e, e + 4 * header_length)) != 'hFFFF) begin
        f.drop_cause = CauseHeaderChecksum;
      end else if ((get16(b, e + 6) & 'h3FFF) != 0) begin
        f.drop_cause = CauseFragment;
      end else if ((total > MTU_BYTES) || (total < 4 * header_length + 28) ||
                   (udp_length < 28) || (udp_length > total - 4 * header_length)) begin
        f.drop_cause = CauseLength;
      end else if (!address_ok) begin
        f.drop_cause = CauseAddress;
      end
    end
    if (f.drop_cause != CauseNone) begin
      chains[c].expect_drops.push_back(f.drop_cause);
      return;
    end

    // Payload, UDP checksum and the frame-end result, up to the UDP length
    f.passes = 1'b1;
    udp_end = p - 8 + udp_length;
    f.truncated = n < udp_end;
    end_of_data = f.truncated ? n : udp_end;
    for (int i = p; i < end_of_data; i++) payload.push_back(b[i]);
    f.payload_bytes = payload.size();
    f.udp_payload_bytes = udp_length - 8;
    f.fcs = f.user;
    f.checksum_bad = 1'b0;
    if (get16(b, p - 2) != 0) begin
      longint unsigned sum;
      sum = sum_words(b, e + 12, e + 20) + 17 + longint'(udp_length);
      sum += sum_words(b, p - 8, end_of_data);
      f.checksum_bad = fold(sum) != 'hFFFF;
    end

    // The replay receiver counts a frame that ends before its UDP length under DROP_LENGTH at
    // its end, and its decoder counts nothing for it
    if ((c == Replay) && f.truncated) chains[c].expect_drops.push_back(CauseLength);

    // Datagram decode
    if (payload.size() < DGRAM_HEADER_BYTES) begin
      dgram_count_t result;
      result = '0;
      result.fail_fcs = f.fcs;
      result.fail_checksum = !f.fcs && f.checksum_bad;
      result.fail_framing = !f.fcs && !f.checksum_bad;
      if (!((c == Replay) && f.truncated)) chains[c].expect_events.push_back(result);
      return;
    end
    begin
      int expected;
      int position;
      int found;
      dgram_count_t result;
      f.has_header = 1'b1;
      f.frame_id = chains[c].next_frame_id;
      chains[c].next_frame_id = (chains[c].next_frame_id + 1) % (1 << FRAME_ID_WIDTH);
      for (int i = 0; i < 10; i++) f.session[79-8*i-:8] = payload[i];
      f.seq = 0;
      for (int i = 0; i < 8; i++) f.seq = (f.seq << 8) | longint'(payload[10+i]);
      f.count = get16(payload, 18);
      f.kind = (f.count == 0) ? DG_HEARTBEAT : ((f.count == 'hFFFF) ? DG_END : DG_DATA);
      expected = (f.count == 'hFFFF) ? 0 : f.count;
      position = DGRAM_HEADER_BYTES;
      found = 0;
      f.has_short = 1'b0;
      while (found < expected) begin
        TbMessage m;
        int len;
        if (position + 2 > payload.size()) break;
        len = get16(payload, position);

        // A zero length fails the datagram, and neither it nor any message after it leaves
        if (len == 0) begin
          f.zero = 1'b1;
          break;
        end
        m = new();
        m.frame = f;
        m.index = found;
        m.seq = f.seq + longint'(found);
        // Cut a message that runs past the UDP length, and mark it aborted from its first beat
        m.cut = position + 2 + len > f.udp_payload_bytes;
        m.len = m.cut ? f.udp_payload_bytes - position - 2 : ((len > MaxLength) ? MaxLength : len);
        m.first_byte = p + position + 2;

        // A frame that ends before its UDP length leaves the last message short
        m.present = (position + 2 + m.len > payload.size()) ? payload.size() - position - 2 : m.len;
        m.aborted = m.cut || (m.present < m.len);
        for (int i = 0; i < m.present; i++) m.bytes.push_back(payload[position+2+i]);
        m.last_byte = (len == 0) ? p + position + 1 : p + position + 1 + len;

        // A message that its frame ends before completing leaves with the bytes there if its
        // first beat leaves before the frame ends, and is dropped otherwise. One of no bytes,
        // cut at its prefix, never leaves.
        m.beats = (m.present < m.len) ? (m.present + 15) / 16 :
            ((m.len == 0) ? 1 : (m.len + 15) / 16);
        m.optional = (m.present < m.len) || (m.present == 0);
        if (len < ShortLength) f.has_short = 1'b1;
        f.msgs.push_back(m);
        if (m.present > 0) chains[c].expect_msgs.push_back(m);
        found++;
        position += 2 + len;
        if (m.aborted) break;
      end
      f.framing = (found != expected) || (position != payload.size()) || f.zero;
      chains[c].expect_headers.push_back(f);
      chains[c].expect_dones.push_back(f);
      result = '0;
      result.fail_fcs = f.fcs;
      result.fail_checksum = !f.fcs && f.checksum_bad;
      result.fail_framing = !f.fcs && !f.checksum_bad &&
          (f.framing || f.truncated || f.may_overflow);
      if ((c == Replay) && f.truncated) begin
        result.fail_fcs = 1'b0;
        result.fail_checksum = 1'b0;
        result.fail_framing = 1'b0;
      end
      result.datagram = !f.fcs && !f.checksum_bad && !f.framing && !f.truncated && !f.may_overflow;
      result.heartbeat = result.datagram && (f.kind == DG_HEARTBEAT);
      result.overflow = f.may_overflow;
      if (result != '0) chains[c].expect_events.push_back(result);
    end
  endfunction

  // Queue a frame for a chain
  task automatic send(int c, TbFrame f);
    predict(f, c);
    chains[c].drive_q.push_back(f);
    chains[c].frames_sent++;
  endtask

  // Queue the frame that each receiver discards after a reset, with no expectation
  task automatic send_discarded();
    for (int c = 0; c < Chains; c++) begin
      Knobs k;
      k = good_knobs(c);
      chains[c].drive_q.push_back(
          build_frame("discarded after reset", k, build_payload(random_dgram(k, 64'd1, 4))));
    end
  endtask

  function automatic Knobs good_knobs(int c);
    Knobs k;
    k = new();
    if (c == Replay) begin
      k.dest_ip   = cfg.local_ip;
      k.dest_port = cfg.local_port;
      k.source_ip = cfg.server[$urandom_range(1, 0)].ip;
    end else begin
      k.dest_ip   = cfg.line[c].group;
      k.dest_port = cfg.line[c].port;
    end
    k.vlan = cfg.vlan_check || ($urandom_range(2) == 0);
    k.vid = cfg.vlan_check ? int'(cfg.vlan_id) : $urandom_range(4095);
    k.header_length = ($urandom_range(3) == 0) ? 5 : $urandom_range(15, 5);
    k.udp_checksum = ($urandom_range(4) == 0) ? 0 : 1;
    k.extra_tail = ($urandom_range(5) == 0) ? $urandom_range(12) : 0;
    return k;
  endfunction

  // Fill a datagram with random messages up to the MTU
  function automatic Dgram random_dgram(Knobs k, longint unsigned seq, int max_messages);
    Dgram d;
    int   room;
    int   run;
    d = new();
    d.seq = seq;
    room = MTU_BYTES - 4 * k.header_length - 8 - DGRAM_HEADER_BYTES;
    run = 0;
    for (int i = 0; i < max_messages; i++) begin
      int len;
      len = random_length();
      if ((len < ShortLength) && (run >= 3)) len = ShortLength + $urandom_range(20);
      run = (len < ShortLength) ? run + 1 : 0;
      if (len + 2 > room) break;
      d.lens.push_back(len);
      room -= len + 2;
    end
    return d;
  endfunction

  // Drive frames on a chain with the frame's valid duty
  task automatic drive(int c);
    TbFrame f;
    int beats;
    int next;
    bit presenting;
    bit ready_seen;
    forever begin
      @(negedge clk);
      if (resetting || (chains[c].drive_q.size() == 0)) begin
        tvalid[c] = 1'b0;
        chains[c].driving = 1'b0;
        continue;
      end
      f = chains[c].drive_q.pop_front();
      chains[c].driving = 1'b1;
      tvalid[c] = 1'b0;
      for (int i = 0; i < f.gap; i++) @(negedge clk);
      beats = (f.data.size() + 7) / 8;
      next = 0;
      presenting = 1'b0;
      ready_seen = 1'b0;
      while (next < beats) begin
        if (resetting) break;
        // A beat accepted at this edge was valid in the cycle before it
        if (presenting && ready_seen) begin
          f.accept.push_back(cycle - 1);
          if (next == 0) f.ingress = TimeBase + 64'(cycle) - 1;
          next++;
          presenting = 1'b0;
          if (next == beats) break;
        end
        if (presenting || ($urandom_range(99) < f.duty)) begin
          tvalid[c] = 1'b1;
          tlast[c]  = next == beats - 1;
          tuser[c]  = (next == beats - 1) && f.user;
          for (int lane = 0; lane < 8; lane++) begin
            int at;
            at = 8 * next + lane;
            tkeep[c][lane] = at < f.data.size();
            tdata[c][8*lane+:8] = (at < f.data.size()) ? f.data[at] : 8'h00;
          end
          presenting = 1'b1;
          ready_seen = tready[c];
        end else begin
          tvalid[c] = 1'b0;
          tlast[c]  = 1'b0;
        end
        @(negedge clk);
      end
      tvalid[c] = 1'b0;
      tlast[c]  = 1'b0;
    end
  endtask

  // Check a header event
  function automatic void check_header(int c, dgram_header_t h);
    TbFrame f;
    chains[c].last_event = cycle;
    if (chains[c].expect_headers.size() == 0) begin
      check(1'b0, $sformatf("chain %0d: unexpected header, frame %0d", c, h.frame));
      return;
    end
    f = chains[c].expect_headers.pop_front();
    check(
        (h.session == f.session) && (h.seq == seq_t'(f.seq)) && (h.count == count_t'(f.count)) &&
          (h.kind == f.kind) && (h.frame == frame_id_t'(f.frame_id)) &&
          (h.ingress_time == f.ingress),
        $sformatf(
        "chain %0d %s: header seq %0h count %0d kind %0d frame %0d, expected %0h %0d %0d %0d",
        c,
        f.name,
        h.seq,
        h.count,
        h.kind,
        h.frame,
        f.seq,
        f.count,
        f.kind,
        f.frame_id
        ));
    f.header_seen = 1'b1;
    cover_kind[f.kind]++;

    // A header that leaves late waited behind the messages of earlier frames, which the
    // latency limit does not cover
    f.backlogged = int'(cycle - f.accept[(f.payload_offset+DGRAM_HEADER_BYTES-1)/8]) > LatencyLimit;
    if (f.backlogged) cover_backlog++;
  endfunction

  // Check one message beat
  function automatic void check_beat(int c, msg_beat_t mb);
    TbMessage m;
    logic [MSG_WIDTH-1:0] data;
    int j;
    int latency;
    bit strict;
    int closing_len;
    if (mb.first) begin
      if (chains[c].current != null) begin
        check(1'b0, $sformatf("chain %0d: message started before the last one ended", c));
      end
      if (chains[c].expect_msgs.size() == 0) begin
        check(1'b0, $sformatf("chain %0d: unexpected message seq %0h", c, mb.desc.seq));
        return;
      end
      m = chains[c].expect_msgs.pop_front();
      m.beat_index = 0;
      m.first_out = cycle;
      m.queued = chains[c].last_event == cycle - 1;
      if ((m.index == 0) && (m.len > 0)) begin
        // A first beat marked late is stamped a cycle earlier by the arbiter
        m.frame.first_delay = int'(cycle - m.frame.accept[(m.first_byte + ((m.len < 16) ? m.len : 16) - 1) / 8]) - int'(msg_late[c]);
        if (msg_late[c] && !late_next_seen[c] && !m.queued) begin
          check(1'b0, $sformatf(
                "chain %0d %s: late first beat without warning a cycle before", c, m.frame.name));
        end
      end

      // A first beat gives the cycles it waited since the line beat that completed its first
      // 16 bytes, or its prefix if it is empty. A beat that leaves with that line beat takes
      // LeaveDelay cycles.
      if (!m.aborted && !m.frame.may_overflow) begin
        int completed;
        int waited;
        completed = (m.len == 0) ? m.first_byte - 1 :
            m.first_byte + ((m.len < 16) ? m.len : 16) - 1;
        waited = int'(cycle - m.frame.accept[completed/8]) - LeaveDelay;
        if (waited > WaitLimit) waited = WaitLimit;
        check(int'(msg_wait[c]) == waited, $sformatf(
              "chain %0d %s: message %0d waited %0d cycles, expected %0d",
              c,
              m.frame.name,
              m.index,
              msg_wait[c],
              waited
              ));
        if ((m.index == 0) && (waited >= 0)) cover_first_wait[waited]++;
      end
      chains[c].current = m;
      check(m.frame.header_seen && !m.frame.done_seen, $sformatf(
            "chain %0d %s: message %0d outside its header and done", c, m.frame.name, m.index));
    end
    m = chains[c].current;
    chains[c].last_event = cycle;
    if (m == null) begin
      check(1'b0, $sformatf("chain %0d: beat without a first beat", c));
      return;
    end
    j = m.beat_index;
    data = '0;
    for (int i = 0; i < 16; i++) begin
      if (16 * j + i < m.present) data[8*i+:8] = m.bytes[16*j+i];
    end
    check((mb.first == (j == 0)) && (mb.last == (j == m.beats - 1)), $sformatf(
          "chain %0d %s: message %0d beat %0d first %0d last %0d of %0d beats",
          c,
          m.frame.name,
          m.index,
          j,
          mb.first,
          mb.last,
          m.beats
          ));
    check(mb.data == data, $sformatf(
          "chain %0d %s: message %0d beat %0d data %h, expected %h",
          c,
          m.frame.name,
          m.index,
          j,
          mb.data,
          data
          ));
    // The closing beat of a message cut short by its frame gives the length it was cut to
    closing_len = (mb.last && (m.present < m.len)) ? m.present : m.len;
    check(
        (mb.desc.seq == seq_t'(m.seq)) && (mb.desc.len == msg_len_t'(closing_len)) &&
          (mb.desc.frame == frame_id_t'(m.frame.frame_id)) &&
          (mb.desc.ingress_time == m.frame.ingress) &&
          (mb.desc.source == source_e'(c)) && (mb.desc.epoch == '0) && (mb.desc.cls == CLS_NONE) &&
          !mb.desc.flags.speculative && !mb.desc.flags.replayed && !mb.desc.flags.stored,
        $sformatf(
        "chain %0d %s: message %0d descriptor seq %0h len %0d frame %0d, expected %0h %0d %0d",
        c,
        m.frame.name,
        m.index,
        mb.desc.seq,
        mb.desc.len,
        mb.desc.frame,
        m.seq,
        closing_len,
        m.frame.frame_id
        ));
    if (m.cut || !m.aborted) begin
      check(mb.desc.flags.aborted == m.aborted, $sformatf(
            "chain %0d %s: message %0d beat %0d aborted %0d, expected %0d from its first beat",
            c,
            m.frame.name,
            m.index,
            j,
            mb.desc.flags.aborted,
            m.aborted
            ));
    end else if (mb.last) begin
      check(mb.desc.flags.aborted == m.aborted, $sformatf(
            "chain %0d %s: message %0d aborted %0d, expected %0d",
            c,
            m.frame.name,
            m.index,
            mb.desc.flags.aborted,
            m.aborted
            ));
    end
    m.beat_index++;
    if (!mb.last && (m.beat_index < m.beats)) return;
    chains[c].current = null;
    m.frame.emitted++;
    if (m.aborted) begin
      cover_aborted++;
      if (m.cut) cover_cut++;
      return;
    end

    // Measure from the ingress beat that held the last byte
    latency = int'(cycle - m.frame.accept[m.last_byte/8]);
    strict  = (m.len >= ShortLength) && !m.frame.has_short && !m.frame.may_overflow &&
        !m.frame.backlogged;
    latency_count++;
    latency_histogram[(latency>15)?15 : latency]++;
    if (latency > worst_latency) worst_latency = latency;
    if (strict && (latency > worst_strict)) worst_strict = latency;
    if (!m.queued && (latency > worst_unqueued)) worst_unqueued = latency;
    if (m.queued) cover_queued++;
    if ((m.beats > 1) && (((m.first_byte + 16 * (m.beats - 1) - 1) / 8) == (m.last_byte / 8))) begin
      cover_double_beat++;
    end
    check(m.frame.may_overflow || (latency <= LatencyLimit) || (m.queued && !strict), $sformatf(
          "chain %0d %s: message %0d of %0d bytes took %0d cycles",
          c,
          m.frame.name,
          m.index,
          m.len,
          latency
          ));
    if (!m.frame.may_overflow) begin
      cover_offset[m.frame.vlan][m.frame.header_length]++;
      cover_end_lane[m.last_byte%8]++;
      cover_start_lane[m.first_byte%8]++;
      if (m.len > 0) cover_out_end[(m.len-1)%16]++;
    end
  endfunction

  // Check a datagram result
  function automatic void check_done(int c, frame_done_t d);
    TbFrame f;
    bit framing;
    chains[c].last_event = cycle;
    if (chains[c].expect_dones.size() == 0) begin
      check(1'b0, $sformatf("chain %0d: unexpected done, frame %0d", c, d.frame));
      return;
    end
    f = chains[c].expect_dones.pop_front();
    f.done_seen = 1'b1;
    check(chains[c].current == null, $sformatf("chain %0d %s: done inside a message", c, f.name));

    // A datagram that overflows the message queue emits only its first messages, and one with a
    // zero length prefix none from that prefix on
    if (f.may_overflow && f.zero) begin
      check(f.emitted <= f.msgs.size(), $sformatf(
            "chain %0d %s: %0d of %0d messages before the zero length", c, f.name, f.emitted,
            f.msgs.size()));
      while ((chains[c].expect_msgs.size() != 0) && (chains[c].expect_msgs[0].frame == f)) begin
        void'(chains[c].expect_msgs.pop_front());
      end
      framing = 1'b1;
    end else if (f.may_overflow) begin
      check((f.emitted >= QueueMessages) && (f.emitted < f.msgs.size()), $sformatf(
            "chain %0d %s: %0d of %0d messages before the overflow",
            c,
            f.name,
            f.emitted,
            f.msgs.size()
            ));
      while ((chains[c].expect_msgs.size() != 0) && (chains[c].expect_msgs[0].frame == f)) begin
        void'(chains[c].expect_msgs.pop_front());
      end
      framing = 1'b1;
    end else begin
      int required;
      required = 0;
      foreach (f.msgs[i]) if (!f.msgs[i].optional) required++;
      check((f.emitted >= required) && (f.emitted <= f.msgs.size()), $sformatf(
            "chain %0d %s: %0d of %0d messages before done", c, f.name, f.emitted, f.msgs.size()));
      while ((chains[c].expect_msgs.size() != 0) && (chains[c].expect_msgs[0].frame == f)) begin
        void'(chains[c].expect_msgs.pop_front());
      end
      framing = f.framing || f.truncated;
    end
    check(
        (d.frame == frame_id_t'(f.frame_id)) && (d.fcs_error == f.fcs) &&
          (d.checksum_error == f.checksum_bad) && (d.framing_error == framing) &&
          (d.ok == !(f.fcs || f.checksum_bad || framing)),
        $sformatf(
        "chain %0d %s: done %0d ok%0d fcs%0d sum%0d framing%0d, expected %0d %0d%0d%0d%0d",
        c,
        f.name,
        d.frame,
        d.ok,
        d.fcs_error,
        d.checksum_error,
        d.framing_error,
        f.frame_id,
        !(f.fcs || f.checksum_bad || framing),
        f.fcs,
        f.checksum_bad,
        framing
        ));
    if (f.fcs) cover_fcs++;
    if (f.checksum_bad) cover_checksum++;
    if (f.truncated) cover_truncated++;
    if (f.framing) cover_framing++;
  endfunction

  // Check the counter events
  function automatic void check_drop(int c, rx_drop_t d);
    int cause;
    cause = CauseNone;
    if (d.runt) cause = CauseRunt;
    if (d.protocol) cause = CauseProtocol;
    if (d.vlan) cause = CauseVlan;
    if (d.header_checksum) cause = CauseHeaderChecksum;
    if (d.fragment) cause = CauseFragment;
    if (d.length) cause = CauseLength;
    if (d.address) cause = CauseAddress;
    if (chains[c].expect_drops.size() == 0) begin
      check(1'b0, $sformatf("chain %0d: unexpected drop %b", c, d));
      return;
    end
    check($onehot(d) && (cause == chains[c].expect_drops[0]), $sformatf(
          "chain %0d: drop %b, expected cause %0d", c, d, chains[c].expect_drops[0]));
    cover_drop[chains[c].expect_drops[0]]++;
    void'(chains[c].expect_drops.pop_front());
  endfunction

  function automatic void check_events(int c, dgram_count_t ev);
    dgram_count_t expected;
    if (chains[c].expect_events.size() == 0) begin
      check(1'b0, $sformatf("chain %0d: unexpected counter event %b", c, ev));
      return;
    end
    expected = chains[c].expect_events.pop_front();
    check(ev == expected, $sformatf("chain %0d: counter event %b, expected %b", c, ev, expected));
    if (ev.overflow) cover_overflow++;
  endfunction

  // Watch every chain's outputs
  for (genvar c = 0; c < Chains; c++) begin : g_monitor
    always @(negedge clk) begin
      if (!rst_ni && reset_held) begin
        check(
            !tready[c] && !beat_valid[c] && !rx_done_valid[c] && !msg_valid[c] &&
              !header_valid[c] && !done_valid[c] && (drop[c] == '0) && (events[c] == '0),
            $sformatf("chain %0d: output active in reset", c));
      end else if (!resetting) begin
        if (drop[c] != '0) check_drop(c, drop[c]);
        if (frame_event[c]) chains[c].frames_seen++;
        if (header_valid[c]) check_header(c, header[c]);
        if (msg_valid[c]) check_beat(c, msg[c]);
        if (done_valid[c]) check_done(c, done[c]);
        if (events[c] != '0) check_events(c, events[c]);
        if (g_chain[c].u_dgram.u_queue.forward) cover_queue_forward++;
        if (g_chain[c].u_dgram.header_forward) cover_header_forward++;
      end
      late_next_seen[c] = late_next[c];
    end

    initial begin
      tvalid[c] = 1'b0;
      tlast[c]  = 1'b0;
      tuser[c]  = 1'b0;
      tkeep[c]  = '0;
      tdata[c]  = '0;
      wait (chains[c] != null);
      drive(c);
    end
  end

  function automatic bit chain_idle(int c);
    return (chains[c].drive_q.size() == 0) && !chains[c].driving &&
        (chains[c].expect_msgs.size() == 0) && (chains[c].expect_headers.size() == 0) &&
        (chains[c].expect_dones.size() == 0) && (chains[c].expect_drops.size() == 0) &&
        (chains[c].expect_events.size() == 0);
  endfunction

  // Wait until every chain has sent and resolved everything
  task automatic drain(string phase);
    int waited;
    bit idle;
    waited = 0;
    do begin
      @(negedge clk);
      idle = 1'b1;
      for (int c = 0; c < Chains; c++) idle &= chain_idle(c);
      waited++;
    end while (!idle && (waited < 200000));
    repeat (30) @(negedge clk);
    check(idle, $sformatf("%s: outputs still missing after %0d cycles", phase, waited));
    for (int c = 0; c < Chains; c++) begin
      check(chains[c].frames_seen == chains[c].frames_sent, $sformatf(
            "%s: chain %0d counted %0d frames of %0d",
            phase,
            c,
            chains[c].frames_seen,
            chains[c].frames_sent
            ));
      if (!chain_idle(c)) begin
        $display(
            "      chain %0d left: %0d messages, %0d headers, %0d dones, %0d drops, %0d events", c,
            chains[c].expect_msgs.size(), chains[c].expect_headers.size(),
            chains[c].expect_dones.size(), chains[c].expect_drops.size(),
            chains[c].expect_events.size());
      end
    end
    $display("phase %-28s done at cycle %0d: %0d checks passed, %0d failed", phase, cycle, passed,
             failed);
  endtask

  // Assert reset and clear every expectation and the frame counters, as the reset does
  task automatic assert_reset(int cycles);
    resetting = 1'b1;
    @(negedge clk);
    rst_ni = 1'b0;
    for (int c = 0; c < Chains; c++) begin
      chains[c].drive_q.delete();
      chains[c].expect_msgs.delete();
      chains[c].expect_headers.delete();
      chains[c].expect_dones.delete();
      chains[c].expect_drops.delete();
      chains[c].expect_events.delete();
      chains[c].next_frame_id = 0;
      chains[c].current = null;
      chains[c].frames_sent = 0;
      chains[c].frames_seen = 0;
    end
    repeat (cycles) @(negedge clk);
  endtask

  task automatic release_reset();
    rst_ni = 1'b1;
    resetting = 1'b0;
  endtask

  // Default configuration
  task automatic configure(bit vlan_check);
    cfg = '0;
    cfg.line[0].group = 32'he000_0101;
    cfg.line[0].port = 16'd30001;
    cfg.line[1].group = 32'he000_0202;
    cfg.line[1].port = 16'd30002;
    cfg.vlan_check = vlan_check;
    cfg.vlan_id = 12'd417;
    cfg.local_ip = 32'h0a01_0203;
    cfg.local_port = 16'd31000;
    cfg.server[0] = '{enable: 1'b1, mac: 48'h0200_0000_0001, ip: 32'h0a09_0001, port: 16'd4000};
    cfg.server[1] = '{enable: 1'b1, mac: 48'h0200_0000_0002, ip: 32'h0a09_0002, port: 16'd4000};
    cfg.server[2] = '{enable: 1'b0, mac: 48'h0200_0000_0003, ip: 32'h0a09_0003, port: 16'd4000};
    cfg.server[3] = '{enable: 1'b0, mac: 48'h0200_0000_0004, ip: 32'h0a09_0004, port: 16'd4000};
  endtask

  // Send one datagram on a chain
  task automatic send_dgram(int c, string name, Knobs k, Dgram d);
    send(c, build_frame(name, k, build_payload(d)));
  endtask

  // Sweep payload offsets and message end positions
  task automatic phase_offsets();
    longint unsigned seq;

    // Start just below a 32-bit boundary so that messages of one datagram cross it
    seq = 64'h0000_0000_FFFF_FFF0;
    for (int v = 0; v < 2; v++) begin
      for (int h = 5; h <= 15; h++) begin
        for (int duty = 0; duty < 2; duty++) begin
          Knobs k;
          Dgram d;
          k = good_knobs(0);
          k.vlan = v;
          k.header_length = h;
          k.duty = duty ? 100 : 67;
          d = new();
          d.seq = seq;
          for (int len = 6; len < 30; len++) d.lens.push_back(len);
          for (int i = 0; i < 8; i++) d.lens.push_back($urandom_range(100, 30));
          seq += d.lens.size();
          send_dgram(0, $sformatf("offset v%0d ihl%0d d%0d", v, h, k.duty), k, d);
        end
      end
    end
    drain("payload offsets");
  endtask

  // Send each kind of malformed frame on the line and replay chains
  task automatic phase_receiver_errors();
    string names[$];
    names = '{
        "runt",
        "runt in UDP header",
        "ethertype",
        "inner ethertype",
        "version",
        "header length",
        "protocol",
        "header checksum",
        "fragment MF",
        "fragment offset",
        "total length too large",
        "total length short",
        "UDP length",
        "UDP length below 28",
        "group",
        "port",
        "DF allowed",
        "checksum zero",
        "FCS error",
        "UDP checksum",
        "truncated"
    };
    foreach (names[i]) begin
      for (int c = 0; c < Chains; c++) begin
        Knobs k;
        Dgram d;
        k = good_knobs(c);
        d = random_dgram(k, 64'd1000 + 64'(100 * i), 12);
        case (names[i])
          "runt": k.truncate = $urandom_range(40, 1);
          "runt in UDP header": k.truncate = (k.vlan ? 18 : 14) + 4 * k.header_length + 7;
          "ethertype": begin
            k.vlan = 1'b0;
            k.ethertype = 'h86DD;
          end
          "inner ethertype": begin
            k.vlan = 1'b1;
            k.inner_type = 'h0806;
          end
          "version": k.version = 6;
          "header length": k.header_length = 4;
          "protocol": k.protocol = 6;
          "header checksum": k.ip_checksum_bad = 1'b1;
          "fragment MF": k.fragment = 1;
          "fragment offset": k.fragment = 2;
          "total length too large": k.total_override = 1501;
          "total length short": k.total_override = 4 * k.header_length + 4;
          "UDP length": k.udp_delta = 2;
          "UDP length below 28": k.udp_override = 27;
          "group": k.dest_ip ^= 32'h0000_0100;
          "port": k.dest_port ^= 16'h0001;
          "DF allowed": k.fragment = 3;
          "checksum zero": k.udp_checksum = 0;
          "FCS error": k.fcs_error = 1'b1;
          "UDP checksum": k.udp_checksum = 2;
          "truncated": k.truncate = 200;
          default: ;
        endcase
        if (names[i] == "truncated") begin
          d.lens.delete();
          d.lens = '{300, 200};
        end
        send_dgram(c, names[i], k, d);
      end
    end

    // Replay sources outside the enabled servers
    for (int s = 1; s < 4; s++) begin
      Knobs k;
      k = good_knobs(Replay);
      k.source_ip = (s == 3) ? 32'h0a09_0077 : cfg.server[s].ip;
      send_dgram(Replay, $sformatf("replay source %0d", s), k, random_dgram(k, 64'd5000, 5));
    end
    drain("receiver errors");
  endtask

  // Bytes between the UDP length and the IPv4 end are ignored, whether or not the frame carries
  // them all, and a UDP length that cuts the last message fails the frame
  task automatic phase_udp_padding();
    for (int c = 0; c < Chains; c++) begin
      for (int extra = 1; extra <= 17; extra += 4) begin
        Knobs k;
        k = good_knobs(c);
        k.total_delta = extra;
        k.extra_tail = extra + $urandom_range(9);
        send_dgram(c, $sformatf("UDP length %0d below the IPv4 payload", extra), k, random_dgram(
                   k, 64'd6000 + 64'(100 * extra), 8));
      end
      begin
        Knobs k;
        k = good_knobs(c);
        k.total_delta = 12;
        k.extra_tail = 5;
        send_dgram(c, "frame ends between the UDP and IPv4 ends", k, random_dgram(k, 64'd6600, 6));
        k = good_knobs(c);
        k.udp_delta = -3;
        k.total_delta = -3;
        k.extra_tail = 3;
        k.udp_checksum = 0;
        send_dgram(c, "UDP length cuts the last message", k, random_dgram(k, 64'd6700, 6));
      end
    end
    drain("UDP length below the IPv4 payload");
  endtask

  // VLAN check on and off
  task automatic phase_vlan();
    configure(1'b1);
    for (int c = 0; c < Chains; c++) begin
      Knobs k;
      k = good_knobs(c);
      send_dgram(c, "tagged, right VLAN", k, random_dgram(k, 64'd7000, 6));
      k = good_knobs(c);
      k.vid = (k.vid + 1) % 4096;
      send_dgram(c, "tagged, other VLAN", k, random_dgram(k, 64'd7100, 6));
      k = good_knobs(c);
      k.vlan = 1'b0;
      send_dgram(c, "untagged", k, random_dgram(k, 64'd7200, 6));
    end
    drain("VLAN check");
    configure(1'b0);
  endtask

  // Malformed datagrams, heartbeats, end of session and short payloads
  task automatic phase_datagrams();
    for (int c = 0; c < Chains; c++) begin
      for (int fault = FaultOverrun; fault <= FaultHalfPrefix; fault++) begin
        Knobs k;
        Dgram d;
        k = good_knobs(c);
        d = random_dgram(k, 64'd9000, 10);
        d.fault = fault;
        send_dgram(c, $sformatf("datagram fault %0d", fault), k, d);
      end
      begin
        Knobs   k;
        Dgram   d;
        bytes_t p;
        k = good_knobs(c);
        d = new();
        d.seq = 64'd12345;
        send_dgram(c, "heartbeat", k, d);
        d = new();
        d.seq = 64'd12345;
        d.count = 'hFFFF;
        send_dgram(c, "end of session", k, d);
        d = new();
        d.lens = '{0, 0, 0, 1, 0, 5, 300, 0};
        send_dgram(c, "empty messages", k, d);
        d = new();
        d.lens = '{10};
        d.overrun_length = 5000;
        d.fault = FaultOverrun;
        send_dgram(c, "overrun over 2047", k, d);
        for (int cut = 0; cut < 20; cut += 7) begin
          p.delete();
          for (int i = 0; i < cut; i++) p.push_back(8'($urandom));
          send(c, build_frame($sformatf("payload of %0d bytes", cut), k, p));
        end
        d = new();
        d.lens = '{16, 32, 48};
        d.fault = FaultOverrun;
        send_dgram(c, "overrun at 16-byte boundary", k, d);
        d = new();
        d.seq = 64'd2669;
        d.lens = '{40, 17, 21};
        d.fault = FaultOverrun;
        d.overrun_length = 32;
        send_dgram(c, "overrun by 11 bytes after a full first beat", k, d);
        d = new();
        d.seq = 64'hFFFF_FFFF_FFFF_FFFC;
        d.lens = '{8, 9, 10, 11, 12, 13, 14, 15};
        send_dgram(c, "sequence wraps", k, d);
      end
    end
    drain("datagram framing");
  endtask

  // Short messages that the queue absorbs, and a run that overflows it
  task automatic phase_short_messages();
    for (int c = 0; c < Chains; c++) begin
      Knobs k;
      Dgram d;
      k = good_knobs(c);
      k.duty = 100;

      // An empty decoder takes a full datagram of one-byte messages whole
      k.header_length = 5;
      d = new();
      while (3 * (d.lens.size() + 1) <= MTU_BYTES - 20 - 8 - DGRAM_HEADER_BYTES) begin
        d.lens.push_back(1);
      end
      send_dgram(c, "full datagram of one-byte messages", k, d);

      // A second one follows at 25 Gb/s, a frame of 1,538 byte times every 295 cycles
      k.gap = 295 - (MTU_BYTES + 14 + 7) / 8;
      d = new();
      d.seq = 64'd5000;
      while (3 * (d.lens.size() + 1) <= MTU_BYTES - 20 - 8 - DGRAM_HEADER_BYTES) begin
        d.lens.push_back(1);
      end
      send_dgram(c, "second full datagram at line rate", k, d);
      k = good_knobs(c);
      k.duty = 100;

      d = new();
      // Each burst of six is followed by enough bytes to repay the output cycles it took
      for (int r = 0; r < 10; r++) begin
        for (int i = 0; i < 6; i++) d.lens.push_back($urandom_range(5));
        d.lens.push_back($urandom_range(120, 100));
      end
      send_dgram(c, "short messages absorbed", k, d);
    end
    drain("short messages absorbed");

    for (int c = 0; c < Chains; c++) begin
      Knobs   k;
      Dgram   d;
      TbFrame overflow;
      k = good_knobs(c);
      k.duty = 100;

      // A full datagram of empty messages leaves more than the queue can hold waiting
      k.header_length = 5;
      d = new();
      while (2 * (d.lens.size() + 1) <= MTU_BYTES - 20 - 8 - DGRAM_HEADER_BYTES) begin
        d.lens.push_back(0);
      end
      overflow = build_frame("short messages overflow", k, build_payload(d));
      overflow.may_overflow = 1'b1;
      send(c, overflow);
      d = random_dgram(k, 64'd800, 40);
      send_dgram(c, "after overflow", k, d);

      // A burst of eight filling the last two beats is still draining when the payload of the
      // next frame arrives
      k.vlan = 1'b0;
      k.header_length = 5;
      k.extra_tail = 0;
      k.gap = 0;
      d = new();
      d.lens = '{200, 0, 0, 0, 0, 0, 0, 0, 0};
      send_dgram(c, "burst at the end", k, d);
      d = random_dgram(k, 64'd900, 20);
      send_dgram(c, "right after a burst", k, d);
    end
    drain("short messages");
  endtask

  // Full-rate trains of small messages
  task automatic phase_full_rate();
    int sizes[$];
    sizes = '{6, 7, 8, 9, 12, 16, 17, 18, 31, 33, 64, 512};
    foreach (sizes[s]) begin
      for (int c = 0; c < Chains; c++) begin
        for (int n = 0; n < 3; n++) begin
          Knobs k;
          Dgram d;
          k = good_knobs(c);
          k.duty = 100;
          k.gap = 0;
          d = new();
          d.seq = 64'(100000 * s + 1000 * n);
          while ((d.lens.size() + 1) * (sizes[s] + 2) <=
                 MTU_BYTES - 4 * k.header_length - 8 - DGRAM_HEADER_BYTES) begin
            d.lens.push_back(sizes[s]);
          end
          send_dgram(c, $sformatf("full rate %0d bytes", sizes[s]), k, d);
        end
      end
    end
    drain("full rate");
  endtask

  // Random traffic with occasional faults, back to back
  task automatic phase_random(int frames, string phase);
    longint unsigned seq[Chains];
    for (int c = 0; c < Chains; c++) seq[c] = {$urandom, $urandom};
    for (int n = 0; n < frames; n++) begin
      for (int c = 0; c < Chains; c++) begin
        Knobs k;
        Dgram d;
        int   pick;
        k = good_knobs(c);
        k.duty = ($urandom_range(4) == 0) ? 100 : $urandom_range(80, 55);
        k.gap = ($urandom_range(2) == 0) ? 0 : $urandom_range(6);
        pick = $urandom_range(99);
        d = random_dgram(k, seq[c], (pick < 5) ? 0 : $urandom_range(60, 1));
        if (pick < 3) d.count = 'hFFFF;
        case ($urandom_range(
            39
        ))
          0: k.fcs_error = 1'b1;
          1: k.udp_checksum = 2;
          2: k.ip_checksum_bad = 1'b1;
          3: k.dest_port ^= 16'h0100;
          4: k.fragment = 1;
          5: d.fault = $urandom_range(FaultHalfPrefix, FaultOverrun);
          6: k.truncate = $urandom_range(120, 20);
          default: ;
        endcase
        seq[c] += 64'(d.lens.size());
        send_dgram(c, $sformatf("%s %0d", phase, n), k, d);
      end
    end
    drain(phase);
  endtask

  // Send each frame on both line chains, one with its beats back to back and one with gaps. The
  // arbiter orders copies by arrival stamp, so the first message of a frame must leave a fixed
  // delay after the line beat that completes its first 16 bytes, whatever the beats before it.
  task automatic phase_equal_stamps(int frames, bit same_framing);
    TbFrame pairs    [$];
    int     compared;
    for (int n = 0; n < frames; n++) begin
      Knobs k[2];
      Dgram d;
      int steady;
      k[0] = good_knobs(0);
      k[1] = good_knobs(1);
      if (same_framing) begin
        k[1].vlan = k[0].vlan;
        k[1].vid = k[0].vid;
        k[1].header_length = k[0].header_length;
      end
      k[1].udp_checksum = k[0].udp_checksum;
      k[1].extra_tail = k[0].extra_tail;
      steady = $urandom_range(1);
      for (int c = 0; c < 2; c++) begin
        k[c].gap  = 0;
        k[c].duty = (c == steady) ? 100 : $urandom_range(80, 55);
      end
      d = random_dgram(k[0], 64'(1000 * n + 1), $urandom_range(8, 1));
      for (int c = 0; c < 2; c++) begin
        TbFrame f;
        f = build_frame($sformatf("equal stamps %0d", n), k[c], build_payload(d));
        f.first_delay = -1;
        send(c, f);
        pairs.push_back(f);
      end
    end
    drain("equal stamps");

    // Compare the first-message delays of each pair
    compared = 0;
    for (int i = 0; i + 1 < pairs.size(); i += 2) begin
      if ((pairs[i].first_delay < 0) || (pairs[i+1].first_delay < 0)) continue;
      compared++;
      check(pairs[i].first_delay == pairs[i+1].first_delay, $sformatf(
            "%s: first message %0d cycles after its line beat on line A, %0d on line B",
            pairs[i].name,
            pairs[i].first_delay,
            pairs[i+1].first_delay
            ));
    end
    check(compared >= frames / 2, $sformatf("equal stamps: only %0d pairs compared", compared));
    $display("equal stamps: %0d pairs compared", compared);
  endtask

  // Send on each line a datagram of one-byte messages and, right behind it, one whose first
  // message waits for that backlog to drain
  task automatic phase_waiting_first(int frames);
    int earlier[WaitLimit+1];
    int longer;
    int saturated;
    earlier = cover_first_wait;
    for (int n = 0; n < frames; n++) begin
      for (int c = 0; c < 2; c++) begin
        Knobs k;
        Dgram d;
        k = good_knobs(c);
        k.duty = 100;
        k.gap = 0;
        d = new();
        d.seq = 64'(10000 * n + 1);
        repeat ($urandom_range(60, 3)) d.lens.push_back(1);
        send_dgram(c, $sformatf("backlog %0d", n), k, d);
        d = random_dgram(k, 64'(10000 * n + 5000), $urandom_range(6, 1));
        send_dgram(c, $sformatf("first message waiting %0d", n), k, d);
      end
    end
    drain("first messages waiting");

    longer = 0;
    for (int w = 2; w < WaitLimit; w++) longer += cover_first_wait[w] - earlier[w];
    saturated = cover_first_wait[WaitLimit] - earlier[WaitLimit];
    check(longer != 0, "no first message waited from 2 to 14 cycles");
    check(saturated != 0, "no first message waited 15 cycles or more");
    $display("first messages waiting: %0d waited 2 to 14 cycles, %0d 15 or more", longer,
             saturated);
  endtask

  // Reset in the middle of traffic, then send in the first cycle after it
  task automatic phase_reset();
    for (int c = 0; c < Chains; c++) begin
      for (int n = 0; n < 4; n++) begin
        Knobs k;
        k = good_knobs(c);
        send_dgram(c, "before reset", k, random_dgram(k, 64'd50, 30));
      end
    end
    repeat ($urandom_range(400, 150)) @(negedge clk);
    assert_reset($urandom_range(4, 1));
    send_discarded();
    for (int c = 0; c < Chains; c++) begin
      Knobs k;
      k = good_knobs(c);
      k.duty = 100;
      send_dgram(c, "first after reset", k, random_dgram(k, 64'd77, 20));
    end
    release_reset();
    drain("reset in traffic");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int c = 0; c < Chains; c++) begin
      chains[c] = new();
    end
    passed = 0;
    failed = 0;
    reports = 0;
    resetting = 1'b0;
    configure(1'b0);
    rst_ni = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    $display("gfh_frontend: reset released at cycle %0d", cycle);
    send_discarded();

    phase_offsets();
    phase_receiver_errors();
    phase_udp_padding();
    phase_vlan();
    phase_datagrams();
    phase_short_messages();
    phase_full_rate();
    phase_reset();
    phase_random(150, "random");
    phase_equal_stamps(200, 1'b1);
    phase_equal_stamps(200, 1'b0);
    phase_waiting_first(40);

    // Coverage of offsets, end positions and results
    for (int v = 0; v < 2; v++) begin
      for (int h = 5; h <= 15; h++) begin
        check(cover_offset[v][h] != 0, $sformatf(
              "payload offset with tag %0d, IHL %0d not seen", v, h));
      end
    end
    for (int i = 0; i < 8; i++) begin
      check(cover_end_lane[i] != 0, $sformatf("no message ended in input lane %0d", i));
      check(cover_start_lane[i] != 0, $sformatf("no message started in input lane %0d", i));
    end
    for (int i = 0; i < 16; i++) begin
      check(cover_out_end[i] != 0, $sformatf("no message ended in output lane %0d", i));
    end
    for (int i = 0; i < 3; i++)
    check(cover_kind[i] != 0, $sformatf("datagram kind %0d not seen", i));
    for (int cause = 0; cause < Causes; cause++) begin
      check(cover_drop[cause] != 0, $sformatf("no frame dropped for cause %0d", cause));
    end
    check(cover_fcs != 0, "no FCS error seen");
    check(cover_checksum != 0, "no UDP checksum error seen");
    check(cover_truncated != 0, "no truncated frame seen");
    check(cover_framing != 0, "no framing error seen");
    check(cover_aborted != 0, "no aborted message seen");
    check(cover_cut != 0, "no message cut at its UDP length seen");
    check(cover_overflow != 0, "no queue overflow seen");
    check(cover_backlog != 0, "no frame waited behind the messages of earlier frames");
    check(cover_double_beat != 0, "no input beat that completed two output beats");
    check(cover_queue_forward != 0, "no queue refill read an entry from the write stage");
    check(cover_header_forward != 0, "no header read from the write stage");
    check(latency_count != 0, "no latency measured");

    $display("latency: %0d messages, worst %0d cycles, worst for 6 to 512 bytes %0d,",
             latency_count, worst_latency, worst_strict);
    $display("  worst not queued behind a predecessor %0d (limit %0d)", worst_unqueued,
             LatencyLimit);
    for (int i = 0; i < 16; i++) begin
      if (latency_histogram[i] != 0) $display("  %2d cycles: %0d", i, latency_histogram[i]);
    end
    $display("  queued behind a predecessor: %0d, double output beats: %0d", cover_queued,
             cover_double_beat);
    $display("  refills from the queue write stage: %0d, headers from the write stage: %0d",
             cover_queue_forward, cover_header_forward);
    $display("gfh_frontend: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gfh_frontend failed");
    $finish;
  end

endmodule
