// Replay port, build U

module gfh_rply_u
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 256,
    parameter int unsigned DATAGRAMS = 16
) (
    input logic     clk_i,
    input logic     rst_ni,
    input gfh_cfg_t cfg_i,

    // Requests from gfh_rcv
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  request_t req_i,
    output logic     req_sent_o,

    // Request frames to the unicast MAC
    output logic [     LINE_WIDTH-1:0] tx_tdata_o,
    output logic [LINE_KEEP_WIDTH-1:0] tx_tkeep_o,
    output logic                       tx_tvalid_o,
    output logic                       tx_tlast_o,
    input  logic                       tx_tready_i,

    // Response datagrams from the replay gfh_dgram
    input logic          msg_valid_i,
    input msg_beat_t     msg_i,
    input logic          header_valid_i,
    input dgram_header_t header_i,
    input logic          done_valid_i,
    input frame_done_t   done_i,

    // Session that responses must carry
    input session_t session_i,
    input epoch_t   epoch_i,

    // Checked replay messages to gfh_arb
    output logic      replay_valid_o,
    input  logic      replay_ready_i,
    output msg_beat_t replay_o,

    // Events
    output logic   dropped_o,
    output count_t drops_o,
    output count_t refused_o,
    output logic   refusing_o
);

  `include "gfh_assert.svh"

  // Request frame layout
  localparam int unsigned FrameBytes = 62;
  localparam int unsigned FrameBeats = (FrameBytes + LINE_KEEP_WIDTH - 1) / LINE_KEEP_WIDTH;
  localparam int unsigned BeatWidth = $clog2(FrameBeats);
  localparam int unsigned IpTotalLength = 48;
  localparam int unsigned UdpLength = 28;
  localparam int unsigned IpChecksumBeat = 3;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [7:0] TimeToLive = 8'd64;

  typedef struct packed {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    session_t    session;
    logic [63:0] first;
    count_t      count;
  } request_fields_t;

  request_fields_t                 fields_q;
  logic                            busy_q;
  logic            [BeatWidth-1:0] beat_q;
  logic            [          1:0] stage_q;
  logic            [         17:0] ip_part_q    [                           2];
  logic            [         17:0] udp_part_q   [                           4];
  logic            [         19:0] ip_sum_q;
  logic            [         20:0] udp_sum_q;
  logic            [         15:0] ip_check_q;
  logic            [         15:0] udp_check_q;
  logic                            checks_ready;
  logic            [          7:0] frame_byte   [FrameBeats * LINE_KEEP_WIDTH];
  logic            [         15:0] udp_word     [                          16];
  server_cfg_t                     server;

  // Select the server of the request
  assign server = cfg_i.server[req_i.server];

  assign req_ready_o = !busy_q;
  assign checks_ready = stage_q == 2'd3;

  // Latch the request fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      beat_q  <= '0;
      stage_q <= '0;
    end else begin
      if (req_valid_i && req_ready_o) begin
        busy_q  <= 1'b1;
        beat_q  <= '0;
        stage_q <= '0;
      end else if (busy_q) begin
        if (stage_q != 2'd3) stage_q <= stage_q + 2'd1;
        if (tx_tvalid_o && tx_tready_i) begin
          beat_q <= beat_q + BeatWidth'(1);
          if (tx_tlast_o) busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      fields_q.dst_mac  <= server.mac;
      fields_q.src_mac  <= cfg_i.local_mac;
      fields_q.src_ip   <= cfg_i.local_ip;
      fields_q.dst_ip   <= server.ip;
      fields_q.src_port <= cfg_i.local_port;
      fields_q.dst_port <= server.port;
      fields_q.session  <= req_i.session;
      fields_q.first    <= 64'(req_i.first);
      fields_q.count    <= req_i.count;
    end
  end

  // Gather the UDP checksum words, pseudo header included
  always_comb begin
    udp_word[0]  = fields_q.src_ip[31:16];
    udp_word[1]  = fields_q.src_ip[15:0];
    udp_word[2]  = fields_q.dst_ip[31:16];
    udp_word[3]  = fields_q.dst_ip[15:0];
    udp_word[4]  = fields_q.src_port;
    udp_word[5]  = fields_q.dst_port;
    udp_word[6]  = fields_q.session[79:64];
    udp_word[7]  = fields_q.session[63:48];
    udp_word[8]  = fields_q.session[47:32];
    udp_word[9]  = fields_q.session[31:16];
    udp_word[10] = fields_q.session[15:0];
    udp_word[11] = fields_q.first[63:48];
    udp_word[12] = fields_q.first[47:32];
    udp_word[13] = fields_q.first[31:16];
    udp_word[14] = fields_q.first[15:0];
    udp_word[15] = fields_q.count;
  end

  // Sum the checksums over three stages
  always_ff @(posedge clk_i) begin
    ip_part_q[0] <= 18'({8'h45, 8'h00}) + 18'(IpTotalLength) + 18'(16'h4000) +
        18'({TimeToLive, ProtocolUdp});
    ip_part_q[1] <= 18'(fields_q.src_ip[31:16]) + 18'(fields_q.src_ip[15:0]) +
        18'(fields_q.dst_ip[31:16]) + 18'(fields_q.dst_ip[15:0]);
    for (int group = 0; group < 4; group++) begin
      udp_part_q[group] <= 18'(udp_word[4*group]) + 18'(udp_word[4*group+1]) +
          18'(udp_word[4*group+2]) + 18'(udp_word[4*group+3]);
    end

    ip_sum_q <= 20'(ip_part_q[0]) + 20'(ip_part_q[1]);
    udp_sum_q <= 21'(udp_part_q[0]) + 21'(udp_part_q[1]) + 21'(udp_part_q[2]) +
        21'(udp_part_q[3]) + 21'(ProtocolUdp) + 21'(2 * UdpLength);

    ip_check_q <= ~fold(21'(ip_sum_q));
    udp_check_q <= udp_checksum(fold(udp_sum_q));
  end

  // Fold a ones' complement sum to 16 bits
  function automatic logic [15:0] fold(logic [20:0] sum);
    logic [16:0] once;
    once = 17'(sum[15:0]) + 17'(sum[20:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // A computed UDP checksum of zero is sent as all ones
  function automatic logic [15:0] udp_checksum(logic [15:0] folded);
    return (folded == 16'hffff) ? 16'hffff : ~folded;
  endfunction

  // Lay out the request frame
  always_comb begin
    for (int index = 0; index < FrameBeats * LINE_KEEP_WIDTH; index++) frame_byte[index] = 8'h00;
    for (int index = 0; index < 6; index++) begin
      frame_byte[index]   = fields_q.dst_mac[47-8*index-:8];
      frame_byte[6+index] = fields_q.src_mac[47-8*index-:8];
    end
    frame_byte[12] = EtherTypeIpv4[15:8];
    frame_byte[13] = EtherTypeIpv4[7:0];
    frame_byte[14] = 8'h45;
    frame_byte[16] = 8'(IpTotalLength >> 8);
    frame_byte[17] = 8'(IpTotalLength);
    frame_byte[20] = 8'h40;
    frame_byte[22] = TimeToLive;
    frame_byte[23] = ProtocolUdp;
    frame_byte[24] = ip_check_q[15:8];
    frame_byte[25] = ip_check_q[7:0];
    for (int index = 0; index < 4; index++) begin
      frame_byte[26+index] = fields_q.src_ip[31-8*index-:8];
      frame_byte[30+index] = fields_q.dst_ip[31-8*index-:8];
    end
    frame_byte[34] = fields_q.src_port[15:8];
    frame_byte[35] = fields_q.src_port[7:0];
    frame_byte[36] = fields_q.dst_port[15:8];
    frame_byte[37] = fields_q.dst_port[7:0];
    frame_byte[38] = 8'(UdpLength >> 8);
    frame_byte[39] = 8'(UdpLength);
    frame_byte[40] = udp_check_q[15:8];
    frame_byte[41] = udp_check_q[7:0];
    for (int index = 0; index < 10; index++) begin
      frame_byte[42+index] = fields_q.session[79-8*index-:8];
    end
    for (int index = 0; index < 8; index++) begin
      frame_byte[52+index] = fields_q.first[63-8*index-:8];
    end
    frame_byte[60] = fields_q.count[15:8];
    frame_byte[61] = fields_q.count[7:0];
  end

  // Send the frame a beat at a time, holding the checksum beats until the sums are ready
  always_comb begin
    for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
      tx_tdata_o[8*lane+:8] = frame_byte[LINE_KEEP_WIDTH*32'(beat_q)+lane];
    end
  end

  assign tx_tvalid_o = busy_q && (checks_ready || 32'(beat_q) < IpChecksumBeat);
  assign tx_tlast_o = 32'(beat_q) == FrameBeats - 1;
  assign tx_tkeep_o = tx_tlast_o ?
      LINE_KEEP_WIDTH'((1 << (FrameBytes - LINE_KEEP_WIDTH * (FrameBeats - 1))) - 1) : '1;
  assign req_sent_o = tx_tvalid_o && tx_tready_i && beat_q == '0;

  // Response buffer, releasing each datagram once it has passed every check
  gfh_rply_release #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .DATAGRAMS   (DATAGRAMS)
  ) u_release (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .msg_valid_i   (msg_valid_i),
      .msg_i         (msg_i),
      .header_valid_i(header_valid_i),
      .header_i      (header_i),
      .done_valid_i  (done_valid_i),
      .done_i        (done_i),
      .session_i     (session_i),
      .epoch_i       (epoch_i),
      .space_o       (),
      .replay_valid_o(replay_valid_o),
      .replay_ready_i(replay_ready_i),
      .replay_o      (replay_o),
      .dropped_o     (dropped_o),
      .drops_o       (drops_o),
      .refused_o     (refused_o),
      .refusing_o    (refusing_o)
  );

  // Mark the fields this port does not use
  /* verilator lint_off UNUSEDSIGNAL */
  // The request epoch and the server enable are used elsewhere
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{req_i.epoch, server.enable};

  // Assertions
  `GFH_ASSERT_HANDSHAKE(TxStable, tx_tvalid_o, tx_tready_i, {tx_tdata_o, tx_tkeep_o, tx_tlast_o})
  `GFH_ASSERT(ChecksumsReadyInTime, busy_q && 32'(beat_q) >= IpChecksumBeat |-> checks_ready)

endmodule
