// Replay session client, build T

module gfh_rply_t
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 256,
    parameter int unsigned DATAGRAMS = 16,
    // Recent beats and front queue entries of the decoder
    parameter int unsigned DECODER_RECENT_BEATS = 16,
    parameter int unsigned DECODER_QUEUE_FRONT = DGRAM_QUEUE_DEPTH
) (
    input logic     clk_i,
    input logic     rst_ni,
    input gfh_cfg_t cfg_i,
    input time_t    time_i,

    // Recovery state from gfh_core, with the server that gfh_rcv names
    input logic                  active_i,
    input logic                  session_valid_i,
    input logic    [SERVERS-1:0] usable_i,
    input server_t               server_i,

    // Requests from gfh_rcv
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  request_t req_i,

    // Byte streams to and from the TCP engine
    output logic [     LINE_WIDTH-1:0] tcp_tx_tdata_o,
    output logic [LINE_KEEP_WIDTH-1:0] tcp_tx_tkeep_o,
    output logic                       tcp_tx_tvalid_o,
    input  logic                       tcp_tx_tready_i,
    input  logic [     LINE_WIDTH-1:0] tcp_rx_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] tcp_rx_tkeep_i,
    input  logic                       tcp_rx_tvalid_i,
    output logic                       tcp_rx_tready_o,

    // Connection sideband
    output logic        tcp_open_valid_o,
    input  logic        tcp_open_ready_i,
    output logic [31:0] tcp_open_ip_o,
    output logic [15:0] tcp_open_port_o,
    output logic        tcp_close_o,
    input  logic [ 1:0] tcp_state_i,

    // Session that data must carry
    input session_t session_i,
    input epoch_t   epoch_i,

    // Checked replay messages to gfh_arb
    output logic      replay_valid_o,
    input  logic      replay_ready_i,
    output msg_beat_t replay_o,

    // Connection status and events
    output server_t        server_o,
    output logic           logged_in_o,
    output logic           connection_failed_o,
    output logic           exhausted_o,
    output logic           moved_o,
    output logic           replay_down_o,
    output logic           request_sent_o,
    output logic           dropped_o,
    output count_t         drops_o,
    output count_t         refused_o,
    output logic           refusing_o,
    output csr_rx_events_t rx_events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned SpaceWidth = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned TxBytes = 32;
  localparam int unsigned TxBeats = TxBytes / LINE_KEEP_WIDTH;
  localparam int unsigned TxBeatWidth = $clog2(TxBeats);
  localparam int unsigned AttemptWidth = 4;
  localparam int unsigned BackoffWidth = 32;

  // TCP engine connection states
  localparam logic [1:0] TcpClosed = 2'd0;
  localparam logic [1:0] TcpEstablished = 2'd2;
  localparam logic [1:0] TcpFailed = 2'd3;

  // Client messages: length (type byte included), type and total bytes on the wire
  localparam logic [15:0] LoginLength = 16'd11;
  localparam logic [15:0] RequestLength = 16'd21;
  localparam logic [15:0] LogoutLength = 16'd1;
  localparam logic [7:0] TypeLogin = 8'h4C;
  localparam logic [7:0] TypeRequest = 8'h52;
  localparam logic [7:0] TypeLogout = 8'h4F;
  localparam int unsigned LoginBytes = 13;
  localparam int unsigned RequestBytes = 23;
  localparam int unsigned LogoutBytes = 3;

  typedef enum logic [3:0] {
    CONN_START      = 4'd0,
    CONN_IDLE       = 4'd1,
    CONN_BACKOFF    = 4'd2,
    CONN_OPEN       = 4'd3,
    CONN_CONNECTING = 4'd4,
    CONN_LOGIN      = 4'd5,
    CONN_LOGIN_WAIT = 4'd6,
    CONN_READY      = 4'd7,
    CONN_LOGOUT     = 4'd8,
    CONN_CLOSE      = 4'd9,
    CONN_CLOSING    = 4'd10
  } conn_state_e;

  // What follows a close
  typedef enum logic [1:0] {
    AFTER_IDLE    = 2'd0,
    AFTER_OPEN    = 2'd1,
    AFTER_BACKOFF = 2'd2
  } after_e;

  conn_state_e                         state_q;
  after_e                              after_q;
  server_t                             server_q;
  logic          [   AttemptWidth-1:0] failures_q;
  logic          [        SERVERS-1:0] tried_q;
  logic          [   BackoffWidth-1:0] timer_q;
  logic                                timer_zero;
  logic                                started_q;
  logic                                seen_open_q;
  logic                                abort_q;
  session_t                            login_session_q;
  epoch_t                              login_epoch_q;
  logic          [                1:0] tcp_state_q;
  logic                                session_match_q;
  logic                                accepted_q;

  // Transmit message
  logic          [                7:0] tx_byte_q        [TxBytes];
  logic                                tx_busy_q;
  logic          [    TxBeatWidth-1:0] tx_beat_q;
  logic          [    TxBeatWidth-1:0] tx_last_beat_q;
  logic          [                2:0] tx_last_lanes_q;
  logic                                tx_done;
  logic                                load_login;
  logic                                load_request;
  logic                                load_logout;

  // Receive path
  logic                                flush;
  logic                                disconnected;
  logic                                finishing;
  logic                                rx_whole;
  logic                                closing_up;
  logic                                rx_ready;
  logic                                parse;
  logic                                data_enable;
  logic          [     SpaceWidth-1:0] space;
  logic                                frame_done;
  logic                                beat_valid;
  rx_beat_t                            beat;
  logic                                rx_done_valid;
  rx_done_t                            rx_done;
  logic                                login_accepted;
  session_t                            login_session;
  logic                                login_rejected;
  logic                                server_end;
  logic                                rx_error;
  logic                                data_frame;
  logic                                rx_cut;
  logic                                cut_q;
  dgram_count_t                        counted;
  logic                                msg_valid;
  msg_beat_t                           msg;
  logic                                header_valid;
  dgram_header_t                       header;
  logic                                done_valid;
  frame_done_t                         done;
  dgram_count_t                        count;
  logic                                release_refusing;

  // Connection decisions
  logic                                connected;
  logic                                lost_connection;
  logic                                failure;
  logic                                session_changed;
  logic                                leave;
  logic                                move;
  logic                                enter_open;
  logic                                withdraw;
  logic          [   AttemptWidth-1:0] attempts;
  logic                                give_up_server;
  logic          [        SERVERS-1:0] usable;
  logic          [        SERVERS-1:0] tried_after;
  logic                                all_tried;
  logic          [BackoffWidth+15-1:0] backoff_wide;
  logic          [   BackoffWidth-1:0] backoff;

  // Sample the engine state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tcp_state_q <= TcpClosed;
    else tcp_state_q <= tcp_state_i;
  end

  always_comb begin
    for (int index = 0; index < SERVERS; index++) begin
      usable[index] = usable_i[index] && cfg_i.server[index].enable;
    end
  end

  // Count failures on the server and give it up after ATTEMPTS of them
  assign attempts = (cfg_i.attempts == '0) ? AttemptWidth'(1) : cfg_i.attempts;
  assign give_up_server = failures_q + 1'b1 >= attempts;
  assign tried_after = tried_q | (SERVERS'(1) << server_q);
  assign all_tried = (usable & ~tried_after) == '0;

  // Wait BACKOFF times two to the power of the failures before this one, saturating
  assign backoff_wide = (BackoffWidth + 15)'(cfg_i.backoff) << failures_q;
  assign backoff = (backoff_wide[BackoffWidth+15-1:BackoffWidth] != '0) ? '1 :
      backoff_wide[BackoffWidth-1:0];

  // Classify what ends a connection
  assign connected = state_q inside {CONN_CONNECTING, CONN_LOGIN, CONN_LOGIN_WAIT, CONN_READY,
                                     CONN_LOGOUT};
  assign lost_connection = (tcp_state_q == TcpFailed) ||
      ((tcp_state_q == TcpClosed) && seen_open_q);
  assign failure = connected && (lost_connection || rx_error || server_end ||
      (login_rejected && state_q != CONN_LOGOUT) ||
      (accepted_q && !session_match_q && state_q != CONN_LOGOUT) ||
      (state_q == CONN_LOGIN_WAIT && timer_zero));
  assign leave = !active_i;
  assign session_changed = epoch_i != login_epoch_q;
  assign move = server_i != server_q;
  assign timer_zero = timer_q == '0;

  // Open again from idle, after the backoff, or straight after closing for a move
  assign enter_open = !failure && (
      (state_q == CONN_IDLE && active_i && usable != '0) ||
      (state_q == CONN_BACKOFF && !leave && timer_zero) ||
      (state_q == CONN_CLOSING && tcp_state_q == TcpClosed && !tcp_close_o && !finishing &&
       !leave && after_q == AFTER_OPEN));

  // A failed connection is closed at once. The engine takes no more bytes, so a message still
  // being sent is withdrawn in the cycle of the close.
  assign withdraw = state_q == CONN_CLOSE && abort_q;

  // Compare the accepted session with the one logged in, a cycle after the message
  always_ff @(posedge clk_i) begin
    session_match_q <= login_session == login_session_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) accepted_q <= 1'b0;
    else accepted_q <= login_accepted;
  end

  // Connection state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= CONN_START;
      after_q             <= AFTER_IDLE;
      server_q            <= '0;
      failures_q          <= '0;
      tried_q             <= '0;
      timer_q             <= '0;
      started_q           <= 1'b0;
      seen_open_q         <= 1'b0;
      abort_q             <= 1'b0;
      login_epoch_q       <= '0;
      tcp_close_o         <= 1'b0;
      connection_failed_o <= 1'b0;
      exhausted_o         <= 1'b0;
      moved_o             <= 1'b0;
      replay_down_o       <= 1'b0;
    end else begin
      tcp_close_o         <= 1'b0;
      connection_failed_o <= 1'b0;
      exhausted_o         <= 1'b0;
      moved_o             <= 1'b0;
      replay_down_o       <= 1'b0;
      if (!timer_zero) timer_q <= timer_q - 1'b1;
      if (connected && tcp_state_q != TcpClosed) seen_open_q <= 1'b1;

      if (failure) begin
        // Count the failure, and give the server up once it has used its attempts. gfh_rcv then
        // names the next server, or the first after REPLAY_DOWN.
        connection_failed_o <= 1'b1;
        state_q             <= CONN_CLOSE;
        abort_q             <= 1'b1;
        after_q             <= leave ? AFTER_IDLE : AFTER_BACKOFF;
        timer_q             <= backoff;
        if (give_up_server) begin
          failures_q    <= '0;
          exhausted_o   <= 1'b1;
          replay_down_o <= all_tried;
          tried_q       <= all_tried ? '0 : tried_after;
        end else begin
          failures_q <= failures_q + 1'b1;
        end
      end else begin
        unique case (state_q)
          CONN_START: begin
            // Close whatever the engine still holds from before the reset
            if (tcp_state_i != TcpClosed) state_q <= CONN_CLOSE;
            else state_q <= CONN_IDLE;
            after_q <= AFTER_IDLE;
          end
          CONN_IDLE: begin
            if (enter_open) state_q <= CONN_OPEN;
            else if (!active_i) started_q <= 1'b0;
          end
          CONN_BACKOFF: begin
            if (leave) state_q <= CONN_IDLE;
            else if (enter_open) state_q <= CONN_OPEN;
          end
          CONN_OPEN: begin
            if (tcp_open_ready_i) begin
              state_q     <= CONN_CONNECTING;
              seen_open_q <= 1'b0;
            end
          end
          CONN_CONNECTING: begin
            if (leave || move) begin
              state_q <= CONN_CLOSE;
              after_q <= leave ? AFTER_IDLE : AFTER_OPEN;
            end else if (tcp_state_q == TcpEstablished) begin
              state_q <= CONN_LOGIN;
            end
          end
          CONN_LOGIN: begin
            if (leave || move) begin
              state_q <= CONN_CLOSE;
              after_q <= leave ? AFTER_IDLE : AFTER_OPEN;
            end else if (load_login) begin
              state_q       <= CONN_LOGIN_WAIT;
              login_epoch_q <= epoch_i;
              timer_q       <= cfg_i.request_timeout;
            end
          end
          CONN_LOGIN_WAIT: begin
            if (leave || move || session_changed) begin
              state_q <= CONN_LOGOUT;
              after_q <= leave ? AFTER_IDLE : AFTER_OPEN;
            end else if (accepted_q) begin
              state_q    <= CONN_READY;
              failures_q <= '0;
              tried_q    <= '0;
            end
          end
          CONN_READY: begin
            if (leave || move || session_changed) begin
              state_q <= CONN_LOGOUT;
              after_q <= leave ? AFTER_IDLE : AFTER_OPEN;
            end
          end
          CONN_LOGOUT: begin
            if (load_logout) state_q <= CONN_CLOSE;
          end
          CONN_CLOSE: begin
            // Close only after the last byte of the current message has gone, unless it failed
            if (abort_q || !tx_busy_q) begin
              tcp_close_o <= 1'b1;
              abort_q     <= 1'b0;
              state_q     <= CONN_CLOSING;
            end
          end
          CONN_CLOSING: begin
            if (tcp_state_q == TcpClosed && !tcp_close_o && !finishing) begin
              if (enter_open) state_q <= CONN_OPEN;
              else if (after_q == AFTER_BACKOFF && !leave) state_q <= CONN_BACKOFF;
              else state_q <= CONN_IDLE;
            end
          end
          default: state_q <= CONN_IDLE;
        endcase

        // Connect to the server that gfh_rcv names, and report a move to another one
        if (enter_open) begin
          server_q  <= server_i;
          started_q <= 1'b1;
          moved_o   <= started_q && move;
          if (!started_q || move) failures_q <= '0;
          if (!started_q) tried_q <= '0;
        end
      end
    end
  end

  assign tcp_open_valid_o = state_q == CONN_OPEN;
  assign tcp_open_ip_o = cfg_i.server[server_q].ip;
  assign tcp_open_port_o = cfg_i.server[server_q].port;
  assign server_o = server_q;
  assign logged_in_o = state_q == CONN_READY;

  // Load Login, Request and Logout into the transmit message
  assign load_login = state_q == CONN_LOGIN && session_valid_i && !tx_busy_q && !leave && !move;
  assign req_ready_o = state_q == CONN_READY && !tx_busy_q && !leave && !move && !session_changed;
  assign load_request = req_valid_i && req_ready_o;
  assign load_logout = state_q == CONN_LOGOUT && !tx_busy_q;
  assign tx_done = tcp_tx_tvalid_o && tcp_tx_tready_i && tx_beat_q == tx_last_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_busy_q       <= 1'b0;
      tx_beat_q       <= '0;
      tx_last_beat_q  <= '0;
      tx_last_lanes_q <= '0;
      request_sent_o  <= 1'b0;
    end else begin
      // Report a Request once its last byte has been taken. Only a Request takes three beats.
      request_sent_o <= tx_done &&
          tx_last_beat_q == TxBeatWidth'((RequestBytes - 1) / LINE_KEEP_WIDTH);

      if (withdraw) begin
        tx_busy_q <= 1'b0;
      end else if (load_login || load_request || load_logout) begin
        tx_busy_q <= 1'b1;
        tx_beat_q <= '0;
        if (load_login) begin
          tx_last_beat_q  <= TxBeatWidth'((LoginBytes - 1) / LINE_KEEP_WIDTH);
          tx_last_lanes_q <= 3'((LoginBytes - 1) % LINE_KEEP_WIDTH);
        end else if (load_request) begin
          tx_last_beat_q  <= TxBeatWidth'((RequestBytes - 1) / LINE_KEEP_WIDTH);
          tx_last_lanes_q <= 3'((RequestBytes - 1) % LINE_KEEP_WIDTH);
        end else begin
          tx_last_beat_q  <= TxBeatWidth'((LogoutBytes - 1) / LINE_KEEP_WIDTH);
          tx_last_lanes_q <= 3'((LogoutBytes - 1) % LINE_KEEP_WIDTH);
        end
      end else if (tcp_tx_tvalid_o && tcp_tx_tready_i) begin
        tx_beat_q <= tx_beat_q + 1'b1;
        if (tx_done) tx_busy_q <= 1'b0;
      end
    end
  end

  // Lay out the message bytes, big-endian fields after the length and type
  always_ff @(posedge clk_i) begin
    if (load_login) begin
      for (int index = 0; index < TxBytes; index++) tx_byte_q[index] <= 8'h00;
      tx_byte_q[0] <= LoginLength[15:8];
      tx_byte_q[1] <= LoginLength[7:0];
      tx_byte_q[2] <= TypeLogin;
      for (int index = 0; index < 10; index++) begin
        tx_byte_q[3+index] <= session_i[SESSION_WIDTH-1-8*index-:8];
      end
    end else if (load_request) begin
      for (int index = 0; index < TxBytes; index++) tx_byte_q[index] <= 8'h00;
      tx_byte_q[0] <= RequestLength[15:8];
      tx_byte_q[1] <= RequestLength[7:0];
      tx_byte_q[2] <= TypeRequest;
      for (int index = 0; index < 10; index++) begin
        tx_byte_q[3+index] <= req_i.session[SESSION_WIDTH-1-8*index-:8];
      end
      for (int index = 0; index < 8; index++) begin
        tx_byte_q[13+index] <= 8'(64'(req_i.first) >> (56 - 8 * index));
      end
      tx_byte_q[21] <= req_i.count[15:8];
      tx_byte_q[22] <= req_i.count[7:0];
    end else if (load_logout) begin
      for (int index = 0; index < TxBytes; index++) tx_byte_q[index] <= 8'h00;
      tx_byte_q[0] <= LogoutLength[15:8];
      tx_byte_q[1] <= LogoutLength[7:0];
      tx_byte_q[2] <= TypeLogout;
    end
  end

  // Keep the session that Login carried
  always_ff @(posedge clk_i) begin
    if (load_login) login_session_q <= session_i;
  end

  always_comb begin
    for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
      tcp_tx_tdata_o[8*lane+:8] = tx_byte_q[LINE_KEEP_WIDTH*32'(tx_beat_q)+lane];
    end
  end

  assign tcp_tx_tvalid_o = tx_busy_q;
  assign tcp_tx_tkeep_o = (tx_beat_q == tx_last_beat_q) ?
      LINE_KEEP_WIDTH'((16'h2 << tx_last_lanes_q) - 16'h1) : '1;

  // Parse the server messages, taking Data only once logged in. Bytes that arrive while the
  // state still shows the connection opening are kept, since a server may send at once.
  // Data is still taken while a Logout waits to go out before the close, because the
  // connection is up until then and the engine hands such a message over whole.
  assign closing_up = state_q == CONN_CLOSE && !abort_q;
  assign disconnected = !(state_q inside {CONN_CONNECTING, CONN_LOGIN, CONN_LOGIN_WAIT, CONN_READY,
                                          CONN_LOGOUT} || closing_up);

  // Finish a Data message whose last byte was taken before the connection went, with the
  // engine held off, and only then empty the ring. A close cuts short only what it did not
  // receive whole. The connection opens again only after the ring is empty.
  assign finishing = disconnected && rx_whole;
  assign flush = disconnected && !rx_whole;
  assign parse = state_q != CONN_CONNECTING;
  assign data_enable = state_q inside {CONN_READY, CONN_LOGOUT} || closing_up;

  // Take no byte from a failed connection, in the cycle of the close or while a whole message
  // finishes, since the receiver would drop it
  assign tcp_rx_tready_o = rx_ready && !(state_q == CONN_CLOSE && abort_q) && !tcp_close_o &&
      !finishing;
  assign frame_done = count.fail_fcs || count.fail_checksum || count.fail_framing || count.datagram;

  gfh_rply_t_rx #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .SPACE_WIDTH (SpaceWidth)
  ) u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .tcp_rx_tdata_i  (tcp_rx_tdata_i),
      .tcp_rx_tkeep_i  (tcp_rx_tkeep_i),
      .tcp_rx_tvalid_i (tcp_rx_tvalid_i),
      .tcp_rx_tready_o (rx_ready),
      .flush_i         (flush),
      .parse_i         (parse),
      .data_enable_i   (data_enable),
      .space_i         (space),
      .frame_done_i    (frame_done),
      .beat_valid_o    (beat_valid),
      .beat_o          (beat),
      .done_valid_o    (rx_done_valid),
      .done_o          (rx_done),
      .login_accepted_o(login_accepted),
      .login_session_o (login_session),
      .login_rejected_o(login_rejected),
      .end_of_session_o(server_end),
      .error_o         (rx_error),
      .data_frame_o    (data_frame),
      .cut_o           (rx_cut),
      .whole_o         (rx_whole)
  );

  gfh_dgram #(
      .SOURCE      (SRC_REPLAY),
      .RECENT_BEATS(DECODER_RECENT_BEATS),
      .QUEUE_FRONT (DECODER_QUEUE_FRONT)
  ) u_dgram (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .done_valid_i  (rx_done_valid),
      .done_i        (rx_done),
      .msg_valid_o   (msg_valid),
      .msg_o         (msg),
      .msg_late_o    (),
      .late_next_o   (),
      .msg_wait_o    (),
      .header_valid_o(header_valid),
      .header_o      (header),
      .done_valid_o  (done_valid),
      .done_o        (done),
      .events_o      (count)
  );

  gfh_rply_release #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .DATAGRAMS   (DATAGRAMS),
      .SPACE_WIDTH (SpaceWidth)
  ) u_release (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .msg_valid_i   (msg_valid),
      .msg_i         (msg),
      .header_valid_i(header_valid),
      .header_i      (header),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .session_i     (session_i),
      .epoch_i       (epoch_i),
      .space_o       (space),
      .replay_valid_o(replay_valid_o),
      .replay_ready_i(replay_ready_i),
      .replay_o      (replay_o),
      .dropped_o     (dropped_o),
      .drops_o       (drops_o),
      .refused_o     (refused_o),
      .refusing_o    (release_refusing)
  );

  // Deadlines stop while the engine is held off by the block itself
  assign refusing_o  = release_refusing || (data_enable && !tcp_rx_tready_o);

  // Count Data messages as the replay receiver's frames, which have no Ethernet or IP drops
  // A Data message that a close cuts short was never received whole, so its result in the
  // decoder counts nowhere, as FRAMES does not count it either.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_q <= 1'b0;
    else if (frame_done) cut_q <= 1'b0;
    else if (rx_cut) cut_q <= 1'b1;
  end

  assign counted = cut_q ? '0 : count;
  assign rx_events_o = rx_events_of(data_frame, '0, counted, 1'b0, dropped_o, 1'b0);

  // A decoder overflow is also reported as a framing failure. A retry can name the server its
  // range used last, but every request goes on the one connection.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{count.overflow, req_i.server, req_i.epoch};

  // Assertions
  // A beat not taken stays up unchanged, unless a failed connection is closed under it
  `GFH_ASSERT(TxStable,
              tcp_tx_tvalid_o && !tcp_tx_tready_i |=> tcp_close_o || (tcp_tx_tvalid_o && $stable
              ({tcp_tx_tdata_o, tcp_tx_tkeep_o})))
  `GFH_ASSERT_HANDSHAKE(OpenStable, tcp_open_valid_o, tcp_open_ready_i, {tcp_open_ip_o,
                                                                         tcp_open_port_o})
  `GFH_ASSERT(TxKeepNotEmpty, tcp_tx_tvalid_o |-> tcp_tx_tkeep_o[0])
  `GFH_ASSERT(CloseIsPulse, tcp_close_o |=> !tcp_close_o)
  `GFH_ASSERT(CloseNeverMidMessage, tcp_close_o |-> !tx_busy_q)
  `GFH_ASSERT(OpenNamedServer, tcp_open_valid_o && $rose(tcp_open_valid_o) |-> server_q == $past
                               (server_i))
  `GFH_ASSERT(RequestsOnlyLoggedIn, load_request |-> state_q == CONN_READY)
  `GFH_ASSERT(OneMessageLoad, $onehot0({load_login, load_request, load_logout}))
  `GFH_ASSERT(CutOnlyInDecoder, rx_cut |-> !cut_q && !frame_done)
  `GFH_ASSERT_KNOWN(ControlKnown, {tcp_tx_tvalid_o, tcp_rx_tready_o, tcp_open_valid_o, tcp_close_o,
                                   req_ready_o, replay_valid_o, logged_in_o})

endmodule
