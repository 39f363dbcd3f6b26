// Behavioural TCP offload engine

module gfh_tcp_engine
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  u64_t                        cycle_i,
    input  time_t                       time_i,
    input  logic  [     LINE_WIDTH-1:0] tx_tdata_i,
    input  logic  [LINE_KEEP_WIDTH-1:0] tx_tkeep_i,
    input  logic                        tx_tvalid_i,
    output logic                        tx_tready_o,
    output logic  [     LINE_WIDTH-1:0] rx_tdata_o,
    output logic  [LINE_KEEP_WIDTH-1:0] rx_tkeep_o,
    output logic                        rx_tvalid_o,
    input  logic                        rx_tready_i,
    input  logic                        open_valid_i,
    output logic                        open_ready_o,
    input  logic  [               31:0] open_ip_i,
    input  logic  [               15:0] open_port_i,
    input  logic                        close_i,
    output logic  [                1:0] state_o
);

  // Connection states on the sideband
  localparam logic [1:0] TCP_CLOSED = 2'd0;
  localparam logic [1:0] TCP_CONNECTING = 2'd1;
  localparam logic [1:0] TCP_ESTABLISHED = 2'd2;
  localparam logic [1:0] TCP_FAILED = 2'd3;

  // Session message types
  localparam byte unsigned MSG_LOGIN = 8'h4c;
  localparam byte unsigned MSG_REQUEST = 8'h52;
  localparam byte unsigned MSG_LOGOUT = 8'h4f;
  localparam byte unsigned MSG_ACCEPTED = 8'h41;
  localparam byte unsigned MSG_REJECTED = 8'h4a;
  localparam byte unsigned MSG_DATA = 8'h53;
  localparam byte unsigned MSG_HEARTBEAT = 8'h48;
  localparam byte unsigned MSG_END = 8'h5a;

  // One server message queued on the byte stream
  class gfh_tcp_item;
    bytes_t       bytes;
    u64_t         not_before;
    gfh_frame     frame;
    byte unsigned kind;
    int           taken;
    bit           on_wire;
    int           fails_at;
    u64_t         byte_cycles[$];
  endclass

  gfh_replay_farm farm;

  // Engine behaviour, set by the tests
  int unsigned tx_ready_percent = 100;
  int unsigned rx_valid_percent = 100;
  bit random_splits = 1'b1;
  int unsigned stall_per_mille = 0;
  int unsigned stall_max = 0;
  int unsigned connect_cycles = 300;
  int unsigned heartbeat_per_mille = 0;

  // Server behaviour per server, on top of the replay server model
  int reject_logins[SERVERS];
  int wrong_session_logins[SERVERS];
  bit refuse_connect[SERVERS];
  int drop_after_data[SERVERS];
  int end_after_data[SERVERS];
  int unknown_after_data[SERVERS];
  int misfit_after_data[SERVERS];
  int misfit_logins[SERVERS];
  int early_data[SERVERS];
  byte unsigned misfit_type = MSG_HEARTBEAT;
  int misfit_length = 2;
  bit drop_to_closed = 1'b0;

  // What was seen, for the tests
  int unsigned protocol_errors = 0;
  int unsigned session_errors = 0;
  int unsigned opens = 0;
  int unsigned closes = 0;
  int unsigned opens_to[SERVERS];
  int unsigned logins_to[SERVERS];
  int unsigned logouts = 0;
  int unsigned drops = 0;
  int unsigned data_sent = 0;
  int unsigned tx_bytes = 0;
  int unsigned rx_bytes = 0;
  u64_t window_closed_cycles = 0;
  u64_t longest_window_closed = 0;
  u64_t login_accepted_cycle = 0;
  u64_t open_cycles[$];
  u64_t end_cycles[$];
  u64_t failure_cycles[$];
  u64_t accept_cycles[$];
  int unsigned misfits_sent = 0;
  int unsigned early_data_sent = 0;
  gfh_frame delivered[$];

  // Connection state
  logic [1:0] state;
  int server;
  int connection;
  u64_t state_change_cycle;
  bit stale;
  bit login_seen;
  bit accepted;
  bit accept_delivered;
  bit logged_out;
  session_t login_session;
  bytes_t tx_buffer;
  u64_t message_start_cycle;
  gfh_tcp_item items[$];
  int data_since_open;
  bit drop_armed;
  bit server_ended;

  // Port state between cycles
  gfh_random rng = new(SEED);
  gfh_tcp_item beat_items[$];
  int beat_offsets[$];
  logic tx_waiting;
  logic [LINE_WIDTH-1:0] tx_data_q;
  logic [LINE_KEEP_WIDTH-1:0] tx_keep_q;
  logic open_waiting;
  logic [31:0] open_ip_q;
  logic [15:0] open_port_q;
  logic close_q;
  int stall_left;
  u64_t closed_since;

  initial begin
    foreach (reject_logins[i]) begin
      reject_logins[i] = 0;
      wrong_session_logins[i] = 0;
      refuse_connect[i] = 1'b0;
      drop_after_data[i] = -1;
      end_after_data[i] = -1;
      unknown_after_data[i] = -1;
      misfit_after_data[i] = -1;
      misfit_logins[i] = 0;
      early_data[i] = 0;
      opens_to[i] = 0;
      logins_to[i] = 0;
    end
  end

  function automatic void error(string text);
    protocol_errors++;
    if (protocol_errors <= 10) $display("[%0d] tcp engine: ERROR %s", cycle_i, text);
  endfunction

  function automatic void session_error(string text);
    session_errors++;
    if (session_errors <= 10) $display("[%0d] tcp engine: ERROR %s", cycle_i, text);
  endfunction

  // A reset of the block alone leaves the connection up, and what it still carries is discarded
  function automatic void block_reset();
    stale = 1'b1;
  endfunction

  function automatic string state_name(logic [1:0] value);
    case (value)
      TCP_CLOSED: return "CLOSED";
      TCP_CONNECTING: return "CONNECTING";
      TCP_ESTABLISHED: return "ESTABLISHED";
      default: return "FAILED";
    endcase
  endfunction

  function automatic void set_state(logic [1:0] value);
    if (value != state)
      $display(
          "[%0d] tcp engine: %s to %s, server %0d",
          cycle_i,
          state_name(
              state
          ),
          state_name(
              value
          ),
          server
      );
    state = value;
    state_change_cycle = cycle_i;
  endfunction

  // Forget the connection: queued bytes, the parse buffer and the login
  function automatic void drop_connection();
    items.delete();
    beat_items.delete();
    beat_offsets.delete();
    tx_buffer.delete();
    login_seen = 1'b0;
    accepted = 1'b0;
    accept_delivered = 1'b0;
    logged_out = 1'b0;
    data_since_open = 0;
    drop_armed = 1'b0;
    server_ended = 1'b0;
    stale = 1'b0;
  endfunction

  // Queue a server message in time order behind messages due no later
  function automatic gfh_tcp_item queue_message(byte unsigned kind, const ref bytes_t payload,
                                                input u64_t at, input gfh_frame frame);
    gfh_tcp_item item = new();
    int index = items.size();
    put_bytes(item.bytes, u64_t'(payload.size() + 1), 2);
    item.bytes.push_back(kind);
    foreach (payload[i]) item.bytes.push_back(payload[i]);
    item.kind = kind;
    item.frame = frame;
    item.not_before = at;
    item.taken = 0;
    item.on_wire = 1'b0;
    item.fails_at = 0;
    while (index > 0 && items[index-1].not_before > at && !items[index-1].on_wire) index--;
    items.insert(index, item);
    return item;
  endfunction

  // Wrap a build U response as a Data message, carrying its house datagram only
  function automatic void queue_data(gfh_frame response);
    gfh_frame frame = new();
    bytes_t payload;
    int udp_length = int'(get_bytes(response.bytes, response.payload_offset - 4, 2));
    for (int i = 0; i < udp_length - 8; i++)
    payload.push_back(response.bytes[response.payload_offset+i]);
    frame.source = SRC_REPLAY;
    frame.dgram = response.dgram;
    frame.bytes = payload;
    frame.payload_offset = 0;
    frame.wire_seq = response.wire_seq;
    frame.framing_error = response.framing_error;
    frame.note = "tcp";
    void'(queue_message(MSG_DATA, payload, response.not_before, frame));
  endfunction

  // A message of misfit_type whose length field is misfit_length. A Data message carries the
  // start of a house datagram of the login's session, or one that runs past the longest Data.
  function automatic void queue_misfit(u64_t at);
    gfh_tcp_item item;
    gfh_datagram dgram = new();
    gfh_message  message = new();
    bytes_t encoded, payload;
    int filler = misfit_length - 3 - int'(DGRAM_HEADER_BYTES);
    dgram.session = login_session;
    dgram.seq = 1;
    dgram.kind = DG_DATA;
    message.seq = 1;
    for (int i = 0; i < filler; i++) message.data.push_back(8'(rng.range(0, 255)));
    if (message.data.size() == 0) message.data.push_back(8'h00);
    dgram.messages.push_back(message);
    encoded = dgram.encode();
    for (int i = 0; i < misfit_length - 1; i++)
    payload.push_back(misfit_type == MSG_DATA && i < encoded.size() ? encoded[i] : 8'h00);
    item = queue_message(misfit_type, payload, at, null);
    item.fails_at = 3;
    misfits_sent++;
    $display("[%0d] tcp engine: type %h of length %0d queued by server %0d", cycle_i, misfit_type,
             misfit_length, server);
  endfunction

  // Data of the login's session from its first sequence, sent ahead of Login accepted. The
  // block drops it, so the reference model holds no copy of its messages.
  function automatic void queue_early_data(int count);
    gfh_datagram replies[$];
    farm.publisher.replay(login_session, 1, count, replies);
    foreach (replies[i]) begin
      gfh_frame frame = new();
      bytes_t   payload = replies[i].encode();
      frame.source = SRC_REPLAY;
      frame.dgram = replies[i];
      frame.bytes = payload;
      frame.payload_offset = 0;
      frame.wire_seq = replies[i].seq;
      frame.dropped = 1'b1;
      frame.note = "tcp before login";
      void'(queue_message(MSG_DATA, payload, cycle_i, frame));
      early_data_sent++;
    end
    $display("[%0d] tcp engine: %0d Data messages from sequence 1 queued ahead of Login accepted",
             cycle_i, replies.size());
  endfunction

  // Serve one whole client message
  function automatic void client_message(const ref bytes_t message, input u64_t start_cycle);
    bytes_t reply;
    int length = int'(get_bytes(message, 0, 2));
    byte unsigned kind = message[2];
    gfh_replay_server peer = farm.servers[server];
    u64_t at = cycle_i + u64_t'(peer.round_trip);
    gfh_tcp_item item;

    if (logged_out) session_error("bytes after Logout");
    case (kind)
      MSG_LOGIN: begin
        if (length != 11) session_error($sformatf("Login of length %0d", length));
        if (login_seen) session_error("second Login on one connection");
        login_seen = 1'b1;
        logins_to[server]++;
        login_session = {get_bytes(message, 3, 8), 16'(get_bytes(message, 11, 2))};
        $display("[%0d] tcp engine: Login to server %0d for %h", cycle_i, server, login_session);
        if (peer.silent || !peer.enabled) return;
        if (reject_logins[server] > 0) begin
          reject_logins[server]--;
          reply.push_back(8'h01);
          item = queue_message(MSG_REJECTED, reply, at, null);
          item.fails_at = 3;
          return;
        end
        if (misfit_logins[server] > 0) begin
          misfit_logins[server]--;
          queue_misfit(at);
          return;
        end
        if (early_data[server] > 0) begin
          queue_early_data(early_data[server]);
          early_data[server] = 0;
        end
        put_bytes(reply, login_session[79:16], 8);
        put_bytes(reply, u64_t'(login_session[15:0]), 2);
        if (wrong_session_logins[server] > 0) begin
          wrong_session_logins[server]--;
          reply[9] = reply[9] ^ 8'h5a;
          item = queue_message(MSG_ACCEPTED, reply, at, null);
          item.fails_at = item.bytes.size();
        end else begin
          accepted = 1'b1;
          void'(queue_message(MSG_ACCEPTED, reply, at, null));
        end
      end
      MSG_REQUEST: begin
        bytes_t frame;
        gfh_frame answers[$];
        session_t id = {get_bytes(message, 3, 8), 16'(get_bytes(message, 11, 2))};
        u64_t first = get_bytes(message, 13, 8);
        int unsigned count = int'(get_bytes(message, 21, 2));
        if (length != 21) session_error($sformatf("Request of length %0d", length));
        if (!accept_delivered) session_error("Request before Login accepted");
        if (id != login_session)
          session_error($sformatf("Request for %h on a login for %h", id, login_session));
        frame = farm.request_frame(server, id, first, count);
        farm.request(frame, start_cycle, answers);
        if (server_ended) answers.delete();
        if (drop_after_data[server] >= 0 && answers.size() != 0) drop_armed = 1'b1;
        foreach (answers[i]) queue_data(answers[i]);
      end
      MSG_LOGOUT: begin
        if (length != 1) session_error($sformatf("Logout of length %0d", length));
        logouts++;
        logged_out = 1'b1;
        $display("[%0d] tcp engine: Logout from server %0d", cycle_i, server);
      end
      default: session_error($sformatf("client message type %h", kind));
    endcase
  endfunction

  // Take the bytes of one client beat and cut them into messages
  function automatic void take_tx(logic [LINE_WIDTH-1:0] data, logic [LINE_KEEP_WIDTH-1:0] keep);
    for (int i = 0; i < LINE_KEEP_WIDTH; i++) begin
      if (!keep[i]) continue;
      if (tx_buffer.size() == 0) message_start_cycle = cycle_i;
      tx_buffer.push_back(data[8*i+:8]);
      tx_bytes++;
      if (tx_buffer.size() >= 3 && tx_buffer.size() == int'(get_bytes(tx_buffer, 0, 2)) + 2) begin
        bytes_t message = tx_buffer;
        tx_buffer.delete();
        client_message(message, message_start_cycle);
      end else if (tx_buffer.size() == 2 && get_bytes(tx_buffer, 0, 2) == 0) begin
        session_error("client message of length 0");
        tx_buffer.delete();
      end
    end
  endfunction

  // Record the bytes of a taken server beat
  function automatic void rx_taken();
    foreach (beat_items[i]) begin
      gfh_tcp_item item = beat_items[i];
      if (beat_offsets[i] == 0 && item.frame != null) begin
        item.frame.first_cycle  = cycle_i;
        item.frame.ingress_time = time_i;
      end
      item.byte_cycles.push_back(cycle_i);
      item.taken = beat_offsets[i] + 1;
      rx_bytes++;

      // The block can tell a failure once it has the byte that shows it
      if (item.taken == item.fails_at) failure_cycles.push_back(cycle_i);
      if (item.taken == item.bytes.size()) begin
        if (item.kind == MSG_ACCEPTED && accepted) begin
          accept_delivered = 1'b1;
          login_accepted_cycle = cycle_i;
          accept_cycles.push_back(cycle_i);
        end
        if (item.frame != null) finish_data(item);
        if (items.size() != 0 && items[0] == item) void'(items.pop_front());
      end
    end
    beat_items.delete();
    beat_offsets.delete();
  endfunction

  // A whole Data message reaches the reference model, with the cycle of each datagram byte
  function automatic void finish_data(gfh_tcp_item item);
    gfh_frame frame = item.frame;
    int size = frame.bytes.size();
    gfh_tcp_item failing;
    frame.beat_cycles.delete();
    for (int k = 0; k * LINE_KEEP_WIDTH < size; k++) begin
      int last = k * LINE_KEEP_WIDTH + LINE_KEEP_WIDTH - 1;
      if (last > size - 1) last = size - 1;
      frame.beat_cycles.push_back(item.byte_cycles[last+3]);
    end
    frame.last_cycle = cycle_i;
    frame.sent = 1'b1;
    data_sent++;
    data_since_open++;
    if (!stale) delivered.push_back(frame);

    // End of session or a type not in the table, each a connection failure for the block
    if (server >= 0 && end_after_data[server] == data_since_open) begin
      bytes_t none;
      end_after_data[server] = -1;
      failing = queue_message(MSG_END, none, cycle_i, null);
      failing.fails_at = 3;
      while (items.size() != 0 && items[$].kind != MSG_END) void'(items.pop_back());
      server_ended = 1'b1;
      $display("[%0d] tcp engine: End of session from server %0d", cycle_i, server);
    end
    if (server >= 0 && unknown_after_data[server] == data_since_open) begin
      bytes_t none;
      unknown_after_data[server] = -1;
      failing = queue_message(8'h7e, none, cycle_i, null);
      failing.fails_at = 3;
      $display("[%0d] tcp engine: message of unknown type from server %0d", cycle_i, server);
    end
    if (server >= 0 && misfit_after_data[server] == data_since_open) begin
      misfit_after_data[server] = -1;
      queue_misfit(cycle_i);
    end
  endfunction

  // Build the next server beat from the bytes due, split at any byte
  function automatic void load_rx();
    logic [LINE_WIDTH-1:0] data = '0;
    logic [LINE_KEEP_WIDTH-1:0] keep = '0;
    int limit = random_splits ? rng.range(1, LINE_KEEP_WIDTH) : LINE_KEEP_WIDTH;
    int lane = 0;
    foreach (items[i]) begin
      gfh_tcp_item item = items[i];
      int offset = item.taken;
      if (item.not_before > cycle_i || lane == limit) break;
      while (offset < item.bytes.size() && lane < limit) begin
        data[8*lane+:8] = item.bytes[offset];
        keep[lane] = 1'b1;
        beat_items.push_back(item);
        beat_offsets.push_back(offset);
        item.on_wire = 1'b1;
        offset++;
        lane++;
      end
    end
    if (lane == 0) return;
    rx_tdata_o  <= data;
    rx_tkeep_o  <= keep;
    rx_tvalid_o <= 1'b1;
  endfunction

  // Fail the connection inside a Data message, at a beat boundary
  function automatic bit drop_due();
    if (!drop_armed || server < 0 || data_since_open < drop_after_data[server]) return 1'b0;
    if (items.size() == 0 || items[0].frame == null) return 1'b0;
    return items[0].taken > 3 && items[0].taken < items[0].bytes.size();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_tready_o <= 1'b0;
      rx_tvalid_o <= 1'b0;
      rx_tdata_o <= '0;
      rx_tkeep_o <= '0;
      open_ready_o <= 1'b0;
      state_o <= TCP_CLOSED;
      state = TCP_CLOSED;
      server = -1;
      connection = 0;
      tx_waiting = 1'b0;
      open_waiting = 1'b0;
      close_q = 1'b0;
      stall_left = 0;
      closed_since = 0;
      drop_connection();
    end else begin
      // Client stream rules. A close may withdraw a beat that was not taken.
      if (tx_waiting && !close_i && (!tx_tvalid_i || tx_tkeep_i !== tx_keep_q || (tx_tdata_i & keep_mask(
              tx_keep_q
          )) !== (tx_data_q & keep_mask(
              tx_keep_q
          ))))
        error("tcp_tx beat changed before it was taken");
      if (tx_tvalid_i && !valid_keep(tx_tkeep_i))
        error($sformatf("tcp_tx tkeep %b not contiguous from lane 0", tx_tkeep_i));
      if (open_waiting && (!open_valid_i || open_ip_i !== open_ip_q || open_port_i !== open_port_q))
        error("open request dropped or changed before it was taken");
      if (close_i && close_q) error("tcp_close_o high for more than one cycle");
      if ($isunknown({tx_tvalid_i, open_valid_i, close_i})) error("unknown control input");
      tx_waiting   = tx_tvalid_i && !tx_tready_o;
      tx_data_q    = tx_tdata_i;
      tx_keep_q    = tx_tkeep_i;
      open_waiting = open_valid_i && !open_ready_o;
      open_ip_q    = open_ip_i;
      open_port_q  = open_port_i;
      close_q      = close_i;

      // Window closed by the block
      if (rx_tvalid_o && !rx_tready_i) begin
        window_closed_cycles++;
        closed_since++;
        if (closed_since > longest_window_closed) longest_window_closed = closed_since;
      end else closed_since = 0;

      // Taken client bytes
      if (tx_tvalid_i && tx_tready_o) begin
        if (state != TCP_ESTABLISHED)
          error($sformatf("tcp_tx bytes while the connection is %s", state_name(state)));
        else take_tx(tx_tdata_i, tx_tkeep_i);
      end

      // Taken server bytes
      if (rx_tvalid_o && rx_tready_i) rx_taken();

      // Close, open and connection progress
      if (close_i) begin
        closes++;
        end_cycles.push_back(cycle_i);
        $display("[%0d] tcp engine: close from the block", cycle_i);
        drop_connection();
        set_state(TCP_CLOSED);
        server = -1;
        rx_tvalid_o <= 1'b0;
      end else if (open_valid_i && open_ready_o) begin
        automatic int found = -1;
        if (state inside {TCP_CONNECTING, TCP_ESTABLISHED})
          error($sformatf("open while the connection is %s", state_name(state)));
        foreach (farm.servers[i])
        if (farm.servers[i].ip == open_ip_i && farm.servers[i].port == open_port_i) found = i;
        opens++;
        open_cycles.push_back(cycle_i);
        drop_connection();
        connection++;
        server = found;
        if (found < 0) error($sformatf("open to %h:%0d, no server there", open_ip_i, open_port_i));
        else begin
          opens_to[found]++;
          if (!farm.servers[found].enabled) error($sformatf("open to disabled server %0d", found));
        end
        set_state(TCP_CONNECTING);
        rx_tvalid_o <= 1'b0;
      end else if (state == TCP_CONNECTING && cycle_i - state_change_cycle >= connect_cycles) begin
        if (server < 0 || refuse_connect[server]) set_state(TCP_FAILED);
        else set_state(TCP_ESTABLISHED);
      end else if (state == TCP_ESTABLISHED && !(rx_tvalid_o && !rx_tready_i) && drop_due()) begin
        drops++;
        end_cycles.push_back(cycle_i);
        failure_cycles.push_back(cycle_i);
        drop_after_data[server] = -1;
        $display("[%0d] tcp engine: connection to server %0d dropped inside a Data message",
                 cycle_i, server);
        items.delete();
        beat_items.delete();
        beat_offsets.delete();
        set_state(drop_to_closed ? TCP_CLOSED : TCP_FAILED);
        rx_tvalid_o <= 1'b0;
      end
      state_o <= state;
      open_ready_o <= open_valid_i && !open_ready_o && rng.chance(50);

      // Server heartbeats at random
      if (state == TCP_ESTABLISHED && heartbeat_per_mille != 0 && rng.chance_per_mille(
              heartbeat_per_mille
          )) begin
        bytes_t none;
        void'(queue_message(MSG_HEARTBEAT, none, cycle_i, null));
      end

      // Stalls hold both directions
      if (stall_left > 0) stall_left--;
      else if (stall_per_mille != 0 && rng.chance_per_mille(stall_per_mille))
        stall_left = rng.range(1, stall_max);
      tx_tready_o <= stall_left == 0 && state == TCP_ESTABLISHED && rng.chance(tx_ready_percent);

      // Offer the next server beat unless one is waiting
      if (!(rx_tvalid_o && !rx_tready_i) && !close_i && state == TCP_ESTABLISHED) begin
        rx_tvalid_o <= 1'b0;
        if (stall_left == 0 && rng.chance(rx_valid_percent)) load_rx();
      end else if (state != TCP_ESTABLISHED) rx_tvalid_o <= 1'b0;
    end
  end

  function automatic logic [LINE_WIDTH-1:0] keep_mask(logic [LINE_KEEP_WIDTH-1:0] keep);
    logic [LINE_WIDTH-1:0] mask = '0;
    for (int i = 0; i < LINE_KEEP_WIDTH; i++) if (keep[i]) mask[8*i+:8] = 8'hff;
    return mask;
  endfunction

  function automatic bit valid_keep(logic [LINE_KEEP_WIDTH-1:0] keep);
    return keep != 0 && (keep & (keep + 1'b1)) == 0;
  endfunction

endmodule
