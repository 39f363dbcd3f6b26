// Line receiver

module gfh_rx
  import gfh_pkg::*;
#(
    parameter source_e SOURCE = SRC_LINE_A
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gfh_cfg_t cfg_i,
    input time_t time_i,

    // Servers of the last accepted join that are enabled, read by the replay receiver only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SERVERS-1:0] servers_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frames from the MAC
    input  logic [     LINE_WIDTH-1:0] s_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] s_tkeep_i,
    input  logic                       s_tvalid_i,
    input  logic                       s_tlast_i,
    input  logic                       s_tuser_i,
    output logic                       s_tready_o,

    // Payload beats and frame result to gfh_dgram
    output logic     beat_valid_o,
    output rx_beat_t beat_o,
    output logic     done_valid_o,
    output rx_done_t done_o,

    // Counter events
    output logic     frame_o,
    output rx_drop_t drop_o
);

  `include "gfh_assert.svh"

  localparam int unsigned BeatIndexWidth = 11;
  localparam int unsigned Words = LINE_WIDTH / 16;
  localparam int unsigned PositionWidth = 6;
  localparam int unsigned ByteIndexWidth = BeatIndexWidth + 3;
  localparam int unsigned IpSumWidth = 21;
  localparam int unsigned UdpSumWidth = 26;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [3:0] IpVersion = 4'd4;
  localparam logic [3:0] MinHeaderLength = 4'd5;
  localparam logic [15:0] UdpHeaderBytes = 16'd8;
  localparam logic [15:0] MinUdpLength = UdpHeaderBytes + 16'(DGRAM_HEADER_BYTES);
  localparam logic [15:0] MaxTotalLength = 16'(MTU_BYTES);
  localparam logic [PositionWidth-1:0] IpStartPlain = 6'd7;
  localparam logic [PositionWidth-1:0] IpStartTagged = 6'd9;
  localparam logic [BeatIndexWidth-1:0] LastBeatIndex = '1;
  localparam bit Replay = SOURCE == SRC_REPLAY;
  localparam int unsigned LineIndex = (SOURCE == SRC_LINE_B) ? 1 : 0;

  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [PositionWidth-1:0] position_t;

  // Input stage
  logic                              ready_q;
  logic                              accept;
  logic                              in_valid_q;
  logic                              synced_q;
  logic        [     LINE_WIDTH-1:0] in_data_q;
  logic        [LINE_KEEP_WIDTH-1:0] in_keep_q;
  logic                              in_last_q;
  logic                              in_user_q;
  beat_index_t                       in_beat_q;
  beat_index_t                       next_beat_q;
  time_t                             in_time_q;

  // Header fields
  logic        [               15:0] word                [Words];
  logic                              vlan_now;
  logic                              vlan_q;
  logic                              type_bad_q;
  logic                              vlan_bad_q;
  logic        [                7:0] version_length_q;
  logic        [               15:0] total_length_q;
  logic        [               13:0] fragment_q;
  logic        [                7:0] protocol_q;
  // Only the replay receiver checks the source address
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [               31:0] source_ip_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [               31:0] dest_ip_q;
  logic        [               15:0] dest_port_q;
  logic        [               15:0] udp_length_q;
  logic        [               15:0] udp_checksum_q;

  // Positions derived from the header, one cycle behind the fields
  logic        [                3:0] header_length;
  position_t                         ip_start;
  position_t                         udp_start_q;
  logic        [    PositionWidth:0] payload_byte_q;
  logic        [               16:0] udp_before_q;
  logic        [               15:0] ip_payload_length_q;
  logic        [               16:0] udp_end_q;
  beat_index_t                       end_beat_q;
  logic        [                2:0] end_lane_q;

  // Checksums
  logic        [     IpSumWidth-1:0] ip_sum_q;
  logic        [    UdpSumWidth-1:0] udp_sum_q;
  logic        [               15:0] ip_term             [Words];
  logic        [               15:0] udp_term            [Words];
  logic        [               16:0] ip_fold;
  logic                              ip_checksum_ok;

  // Frame decision
  position_t                         word_position       [Words];
  logic                              frame_start;
  logic                              decision_beat;
  logic                              before_decision;
  logic        [                2:0] payload_lane;
  logic        [                2:0] last_lane;
  logic        [               15:0] dest_port_now;
  logic        [               15:0] udp_length_now;
  logic                              address_ok;
  rx_drop_t                          cause;
  logic                              decide;
  logic                              decided_q;
  logic                              pass_q;
  logic                              sent_last_q;
  logic                              emit;
  logic                              emit_last;
  logic        [LINE_KEEP_WIDTH-1:0] payload_keep;
  logic                              truncated;
  logic                              cut_short;

  // Frame result pipeline
  logic                              result_valid_q;
  logic                              result_fcs_q;
  logic                              result_length_q;
  logic                              sum_valid_q;
  logic                              sum_fcs_q;
  logic                              sum_length_q;
  logic                              sum_check_q;
  logic        [               17:0] sum_partial_q;
  logic        [               16:0] udp_fold;

  assign accept     = s_tvalid_i && ready_q;
  assign s_tready_o = ready_q;

  // Capture the input beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      in_valid_q  <= 1'b0;
      synced_q    <= 1'b0;
      in_keep_q   <= '0;
      in_last_q   <= 1'b0;
      in_user_q   <= 1'b0;
      in_beat_q   <= '0;
      next_beat_q <= '0;
      in_time_q   <= '0;
    end else begin
      ready_q    <= 1'b1;
      // Pass nothing up to and including the first tlast, since the MAC may be in mid-frame
      in_valid_q <= accept && synced_q;
      if (accept) begin
        synced_q  <= synced_q || s_tlast_i;
        in_keep_q <= s_tkeep_i;
        in_last_q <= s_tlast_i;
        in_user_q <= s_tuser_i;
        in_beat_q <= next_beat_q;
        if (s_tlast_i) begin
          next_beat_q <= '0;
        end else if (next_beat_q != LastBeatIndex) begin
          next_beat_q <= next_beat_q + 1'b1;
        end
        if (next_beat_q == '0) begin
          in_time_q <= time_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_data_q <= s_tdata_i;
    end
  end

  // Split the beat into network-order words
  for (genvar s = 0; s < Words; s++) begin : g_word
    assign word[s] = {in_data_q[16*s+:8], in_data_q[16*s+8+:8]};
    assign word_position[s] = position_t'({in_beat_q[3:0], 2'(s)});
  end

  assign frame_start = in_valid_q && (in_beat_q == '0);
  assign vlan_now = word[2] == EtherTypeVlan;
  assign ip_start = vlan_q ? IpStartTagged : IpStartPlain;

  // Find the highest kept lane of the beat
  always_comb begin
    last_lane = '0;
    for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
      if (in_keep_q[lane]) begin
        last_lane = 3'(lane);
      end
    end
  end

  // Capture header fields by word position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vlan_q           <= 1'b0;
      type_bad_q       <= 1'b0;
      vlan_bad_q       <= 1'b0;
      version_length_q <= '0;
      total_length_q   <= '0;
      fragment_q       <= '0;
      protocol_q       <= '0;
      source_ip_q      <= '0;
      dest_ip_q        <= '0;
      dest_port_q      <= '0;
      udp_length_q     <= '0;
      udp_checksum_q   <= '0;
    end else if (in_valid_q) begin
      if (in_beat_q == 11'd1) begin
        vlan_q <= vlan_now;
        type_bad_q <= !vlan_now && (word[2] != EtherTypeIpv4);
        vlan_bad_q <= !Replay && cfg_i.vlan_check &&
            (!vlan_now || (word[3][11:0] != cfg_i.vlan_id));
        version_length_q <= word[3][15:8];
      end
      if ((in_beat_q == 11'd2) && vlan_q) begin
        type_bad_q <= type_bad_q || (word[0] != EtherTypeIpv4);
        version_length_q <= word[1][15:8];
      end
      for (int s = 0; s < Words; s++) begin
        if (in_beat_q < 11'd16) begin
          if (word_position[s] == ip_start + 6'd1) total_length_q <= word[s];
          if (word_position[s] == ip_start + 6'd3) fragment_q <= word[s][13:0];
          if (word_position[s] == ip_start + 6'd4) protocol_q <= word[s][7:0];
          if (word_position[s] == ip_start + 6'd6) source_ip_q[31:16] <= word[s];
          if (word_position[s] == ip_start + 6'd7) source_ip_q[15:0] <= word[s];
          if (word_position[s] == ip_start + 6'd8) dest_ip_q[31:16] <= word[s];
          if (word_position[s] == ip_start + 6'd9) dest_ip_q[15:0] <= word[s];
          if (word_position[s] == udp_start_q + 6'd1) dest_port_q <= word[s];
          if (word_position[s] == udp_start_q + 6'd2) udp_length_q <= word[s];
          if (word_position[s] == udp_start_q + 6'd3) udp_checksum_q <= word[s];
        end
      end
    end
  end

  // Derive positions from the captured fields
  assign header_length = (version_length_q[3:0] < MinHeaderLength) ? MinHeaderLength :
      version_length_q[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      udp_start_q         <= IpStartPlain + 6'd10;
      payload_byte_q      <= 7'd42;
      udp_before_q        <= '0;
      ip_payload_length_q <= '0;
    end else begin
      udp_start_q <= ip_start + {1'b0, header_length, 1'b0};
      payload_byte_q <= {ip_start + {1'b0, header_length, 1'b0}, 1'b0} + 7'd8;
      udp_before_q <= {10'd0, udp_start_q, 1'b0} - 17'd1;
      ip_payload_length_q <= total_length_q - {10'd0, header_length, 2'b00};
    end
  end

  // Place the datagram end from the UDP length on the decision beat. Bytes after it, up to the
  // IPv4 end, are ignored. The length check keeps the end past the decision beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      udp_end_q  <= '0;
      end_beat_q <= '0;
      end_lane_q <= '0;
    end else if (decide) begin
      udp_end_q  <= {10'd0, udp_start_q, 1'b0} + {1'b0, udp_length_now};
      end_beat_q <= beat_index_t'((udp_before_q + {1'b0, udp_length_now}) >> 3);
      end_lane_q <= udp_before_q[2:0] + udp_length_now[2:0];
    end
  end

  // Mask the words that each checksum covers
  always_comb begin
    for (int s = 0; s < Words; s++) begin
      logic                           in_ip;
      logic                           in_pseudo;
      logic                           in_udp;
      logic      [ByteIndexWidth-1:0] byte_index;
      position_t                      first_word;
      byte_index = {in_beat_q, 2'(s), 1'b0};
      first_word = (in_beat_q == 11'd1) ? (vlan_now ? IpStartTagged : IpStartPlain) : ip_start;
      in_ip = (in_beat_q < 11'd16) && (word_position[s] >= first_word) &&
          ((in_beat_q < 11'd4) || (word_position[s] < udp_start_q));

      // The IPv4 end is one cycle behind its field, so it bounds only the UDP words
      in_pseudo = (in_beat_q < 11'd16) && (in_beat_q > 11'd1) &&
          (word_position[s] >= ip_start + 6'd6) && (word_position[s] < ip_start + 6'd10);
      in_udp = ((in_beat_q >= 11'd16) || (word_position[s] >= udp_start_q)) && (in_beat_q > 11'd3);
      ip_term[s] = in_ip && in_keep_q[2*s] ? word[s] : '0;
      udp_term[s][15:8] = in_keep_q[2*s] &&
          (in_pseudo || (in_udp && (!decided_q || ({3'd0, byte_index} < udp_end_q)))) ?
          word[s][15:8] : '0;
      udp_term[s][7:0] = in_keep_q[2*s+1] &&
          (in_pseudo || (in_udp && (!decided_q || ({3'd0, byte_index} + 17'd1 < udp_end_q)))) ?
          word[s][7:0] : '0;
    end
  end

  // Accumulate both checksums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_sum_q  <= '0;
      udp_sum_q <= '0;
    end else if (in_valid_q) begin
      ip_sum_q <= (frame_start ? '0 : ip_sum_q) + IpSumWidth'(ip_term[0]) +
          IpSumWidth'(ip_term[1]) + IpSumWidth'(ip_term[2]) + IpSumWidth'(ip_term[3]);
      udp_sum_q <= (frame_start ? '0 : udp_sum_q) + UdpSumWidth'(udp_term[0]) +
          UdpSumWidth'(udp_term[1]) + UdpSumWidth'(udp_term[2]) + UdpSumWidth'(udp_term[3]);
    end
  end

  // Fold the header sum once and accept either form of 0xFFFF
  assign ip_fold = {1'b0, ip_sum_q[15:0]} + 17'(ip_sum_q[IpSumWidth-1:16]);
  assign ip_checksum_ok = (ip_fold == 17'h0FFFF) || (ip_fold == 17'h1FFFE);

  // Take the UDP fields from this beat when they arrive with the payload
  always_comb begin
    dest_port_now  = dest_port_q;
    udp_length_now = udp_length_q;
    for (int s = 0; s < Words; s++) begin
      if (word_position[s] == udp_start_q + 6'd1) dest_port_now = word[s];
      if (word_position[s] == udp_start_q + 6'd2) udp_length_now = word[s];
    end
  end

  // Match addresses against the configuration
  if (Replay) begin : g_replay_filter
    logic [SERVERS-1:0] servers_q;
    logic               server_match;

    // Take the join set into a flop of this unit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        servers_q <= '0;
      end else begin
        servers_q <= servers_i;
      end
    end

    always_comb begin
      server_match = 1'b0;
      for (int n = 0; n < SERVERS; n++) begin
        if (servers_q[n] && cfg_i.server[n].enable && (cfg_i.server[n].ip == source_ip_q)) begin
          server_match = 1'b1;
        end
      end
    end

    assign address_ok = (dest_ip_q == cfg_i.local_ip) && (dest_port_now == cfg_i.local_port) &&
        server_match;
  end else begin : g_line_filter
    assign address_ok = (dest_ip_q == cfg_i.line[LineIndex].group) &&
        (dest_port_now == cfg_i.line[LineIndex].port);
  end

  // Decide on the beat that holds the first payload byte, or earlier at tlast
  assign payload_lane = payload_byte_q[2:0];
  assign decision_beat = in_beat_q == beat_index_t'(payload_byte_q[PositionWidth:3]);
  assign before_decision = in_beat_q < beat_index_t'(payload_byte_q[PositionWidth:3]);
  assign decide = in_valid_q && !decided_q && (decision_beat || in_last_q);

  always_comb begin
    cause = '0;
    if (in_last_q && (before_decision || (last_lane < payload_lane - 3'd1))) begin
      cause.runt = 1'b1;
    end else if (type_bad_q || (version_length_q[7:4] != IpVersion) ||
                 (version_length_q[3:0] < MinHeaderLength) || (protocol_q != ProtocolUdp)) begin
      cause.protocol = 1'b1;
    end else if (vlan_bad_q) begin
      cause.vlan = 1'b1;
    end else if (!ip_checksum_ok) begin
      cause.header_checksum = 1'b1;
    end else if (fragment_q[13] || (fragment_q[12:0] != '0)) begin
      cause.fragment = 1'b1;
    end else if ((total_length_q > MaxTotalLength) ||
                 (total_length_q < {10'd0, header_length, 2'b00}) ||
                 (ip_payload_length_q < MinUdpLength) ||
                 (udp_length_now < MinUdpLength) ||
                 (udp_length_now > ip_payload_length_q)) begin
      cause.length = 1'b1;
    end else if (!address_ok) begin
      cause.address = 1'b1;
    end
  end

  // Mark the payload lanes of the beat
  always_comb begin
    logic [LINE_KEEP_WIDTH-1:0] low_mask;
    logic [LINE_KEEP_WIDTH-1:0] high_mask;
    low_mask = decision_beat ? (8'hFF << payload_lane) : 8'hFF;
    high_mask = !decided_q ? 8'hFF : ((in_beat_q == end_beat_q) ?
        (8'hFF >> (3'd7 - end_lane_q)) : ((in_beat_q < end_beat_q) ? 8'hFF : 8'h00));
    payload_keep = in_keep_q & low_mask & high_mask;
  end

  assign emit = in_valid_q && ((decide && (cause == '0)) || (pass_q && !sent_last_q));
  assign emit_last = (decided_q && (in_beat_q >= end_beat_q)) || in_last_q;
  assign truncated = !decided_q || (in_beat_q < end_beat_q) ||
      ((in_beat_q == end_beat_q) && (last_lane < end_lane_q));

  // A frame that passed its header checks and ends before its UDP length. The replay receiver
  // counts it under DROP_LENGTH, and a line counts it with its datagram's framing.
  assign cut_short = in_valid_q && in_last_q && truncated && ((decide && (cause == '0)) || pass_q);

  // Track the decision within the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q   <= 1'b0;
      pass_q      <= 1'b0;
      sent_last_q <= 1'b0;
    end else if (in_valid_q) begin
      if (in_last_q) begin
        decided_q   <= 1'b0;
        pass_q      <= 1'b0;
        sent_last_q <= 1'b0;
      end else begin
        if (decide) begin
          decided_q <= 1'b1;
          pass_q    <= cause == '0;
        end
        if (emit && emit_last) begin
          sent_last_q <= 1'b1;
        end
      end
    end
  end

  // Register the payload beat and the counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
      beat_o       <= '0;
      frame_o      <= 1'b0;
      drop_o       <= '0;
    end else begin
      beat_valid_o <= emit;
      if (emit) begin
        beat_o.data         <= in_data_q;
        beat_o.keep         <= payload_keep;
        beat_o.first        <= !pass_q;
        beat_o.last         <= emit_last;
        beat_o.ingress_time <= in_time_q;
        if (!pass_q) beat_o.payload_length <= msg_len_t'(udp_length_now - UdpHeaderBytes);
      end
      frame_o <= in_valid_q && in_last_q;
      drop_o  <= decide ? cause : '0;
      if (Replay && cut_short) begin
        drop_o.length <= 1'b1;
      end
    end
  end

  // Finish the UDP checksum over two stages after tlast
  assign udp_fold = {1'b0, sum_partial_q[15:0]} + 17'(sum_partial_q[17:16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= 1'b0;
      result_fcs_q    <= 1'b0;
      result_length_q <= 1'b0;
      sum_valid_q     <= 1'b0;
      sum_fcs_q       <= 1'b0;
      sum_length_q    <= 1'b0;
      sum_check_q     <= 1'b0;
      sum_partial_q   <= '0;
      done_valid_o    <= 1'b0;
      done_o          <= '0;
    end else begin
      result_valid_q <= in_valid_q && in_last_q && ((decide && (cause == '0)) || pass_q);
      if (in_valid_q && in_last_q) begin
        result_fcs_q    <= in_user_q;
        result_length_q <= truncated;
      end

      sum_valid_q <= result_valid_q;
      if (result_valid_q) begin
        sum_fcs_q <= result_fcs_q;
        sum_length_q <= result_length_q;
        sum_check_q <= udp_checksum_q != '0;
        sum_partial_q <= 18'(udp_sum_q[15:0]) + 18'(udp_sum_q[UdpSumWidth-1:16]) +
            18'(udp_length_q) + 18'(ProtocolUdp);
      end

      done_valid_o <= sum_valid_q;
      if (sum_valid_q) begin
        done_o.fcs_error <= sum_fcs_q;
        done_o.length_error <= sum_length_q;
        done_o.checksum_error <= sum_check_q && (udp_fold != 17'h0FFFF) && (udp_fold != 17'h1FFFE);
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic open_q;

  // Follow the frames that passed until their result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (result_valid_q) begin
      open_q <= 1'b1;
    end else if (done_valid_o) begin
      open_q <= 1'b0;
    end
  end
`endif

  `GFH_ASSERT(keep_contiguous,
              s_tvalid_i |-> (s_tkeep_i != '0) && ((s_tkeep_i & (s_tkeep_i + 1'b1)) == '0))
  `GFH_ASSERT(keep_full_before_last, s_tvalid_i && !s_tlast_i |-> s_tkeep_i == '1)
  `GFH_ASSERT(ready_stays_high, s_tready_o |=> s_tready_o)
  `GFH_ASSERT(drop_one_cause, $onehot0(drop_o))
  `GFH_ASSERT(beat_keep_contiguous, beat_valid_o |-> $onehot0(beat_o.keep & ~(beat_o.keep << 1)))
  `GFH_ASSERT(middle_beats_full,
              beat_valid_o && !beat_o.first && !beat_o.last |-> beat_o.keep == '1)
  `GFH_ASSERT(result_after_tlast, result_valid_q |=> ##1 done_valid_o)
  `GFH_ASSERT(done_for_open_frame, done_valid_o |-> open_q)
  `GFH_ASSERT_KNOWN(outputs_known, {s_tready_o, beat_valid_o, done_valid_o, frame_o, drop_o})

endmodule
