// Session message receiver, build T

module gfh_rply_t_rx
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 256,
    parameter int unsigned SPACE_WIDTH  = $clog2(BUFFER_BEATS + 1)
) (
    input logic  clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input time_t time_i,

    // Byte stream from the TCP engine
    input  logic [     LINE_WIDTH-1:0] tcp_rx_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] tcp_rx_tkeep_i,
    input  logic                       tcp_rx_tvalid_i,
    output logic                       tcp_rx_tready_o,

    // Connection control
    input logic flush_i,
    input logic parse_i,
    input logic data_enable_i,

    // Room in the release buffer, not counting the datagram being fed
    input logic [SPACE_WIDTH-1:0] space_i,
    input logic                   frame_done_i,

    // Datagram beats and result to gfh_dgram
    output logic     beat_valid_o,
    output rx_beat_t beat_o,
    output logic     done_valid_o,
    output rx_done_t done_o,

    // Server messages other than Data
    output logic     login_accepted_o,
    output session_t login_session_o,
    output logic     login_rejected_o,
    output logic     end_of_session_o,
    output logic     error_o,
    output logic     data_frame_o,
    output logic     cut_o,
    output logic     whole_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Slots = 16;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned FillWidth = SlotWidth + 1;
  // Eight beats hold at least eight bytes, enough for any step, so the tags never block the parser
  localparam int unsigned Tags = 8;
  localparam int unsigned TagWidth = $clog2(Tags);
  localparam int unsigned Lanes = LINE_KEEP_WIDTH;
  localparam int unsigned LeftWidth = MSG_LEN_WIDTH;
  localparam int unsigned HeaderBytes = 3;
  localparam int unsigned SessionBytes = SESSION_WIDTH / 8;

  // Server message types and their lengths, type byte included
  localparam logic [7:0] TypeAccepted = 8'h41;
  localparam logic [7:0] TypeRejected = 8'h4A;
  localparam logic [7:0] TypeData = 8'h53;
  localparam logic [7:0] TypeHeartbeat = 8'h48;
  localparam logic [7:0] TypeEnd = 8'h5A;
  localparam logic [15:0] LengthAccepted = 16'd11;
  localparam logic [15:0] LengthRejected = 16'd2;
  localparam logic [15:0] LengthDataMin = 16'd21;
  localparam logic [15:0] LengthDataMax = 16'd1473;
  localparam logic [15:0] LengthEmpty = 16'd1;

  // A message of L bytes takes (L - 1) / 16 + 1 beats of the release buffer, so a datagram of P
  // bytes and C messages takes at most C + (P - 20 - 3C) / 16. Two beats cover what the decoder
  // may release before the count is known.
  localparam int unsigned DatagramHeaderBytes = 20;
  localparam int unsigned HeadBeats = 2;
  localparam int unsigned NeedWidth = 19;

  // The datagram count sits in bytes 18 and 19, lanes 2 and 3 of the third beat
  localparam logic [1:0] CountChunk = 2'd2;
  localparam int unsigned CountLane = 2;
  localparam int unsigned FullRateMessages = 6;
  localparam int unsigned PaceCycles = 3;

  typedef enum logic [2:0] {
    PHASE_HEADER  = 3'd0,
    PHASE_RESERVE = 3'd1,
    PHASE_PAYLOAD = 3'd2,
    PHASE_STOP    = 3'd3
  } phase_e;

  typedef enum logic [1:0] {
    BODY_DATA     = 2'd0,
    BODY_ACCEPTED = 2'd1,
    BODY_REJECTED = 2'd2
  } body_e;

  // Byte ring
  logic   [          7:0] slot_q           [Slots];
  logic   [ TagWidth-1:0] slot_tag_q       [Slots];
  time_t                  beat_time_q      [ Tags];
  logic   [SlotWidth-1:0] read_q;
  logic   [SlotWidth-1:0] write_q;
  logic   [FillWidth-1:0] fill_q;
  logic   [ TagWidth-1:0] write_tag_q;
  logic                   take;
  logic   [FillWidth-1:0] in_count;
  logic   [FillWidth-1:0] out_count;
  logic   [FillWidth-1:0] fill_d;
  logic   [SlotWidth-1:0] read_d;
  logic   [SlotWidth-1:0] write_d;
  logic   [ TagWidth-1:0] write_tag_d;
  logic   [ TagWidth-1:0] oldest_tag_d;
  logic                   oldest_written;
  logic   [          7:0] view             [Lanes];
  logic                   ready_q;

  // Message state
  phase_e                 phase_q;
  body_e                  body_q;
  logic   [LeftWidth-1:0] left_q;
  logic                   first_q;
  logic                   forward_q;
  logic                   busy_q;
  logic                   feed_open_q;
  logic                   await_q;
  logic   [          1:0] need_step_q;
  logic   [LeftWidth-1:0] datagram_bytes_q;
  logic   [         15:0] message_count_q;
  logic   [NeedWidth-1:0] rest_q;
  logic   [NeedWidth-1:0] need_q;
  logic                   need_fits;
  time_t                  message_time_q;
  logic   [         15:0] header_length;
  logic   [          7:0] header_type;
  logic                   header_take;
  logic   [          3:0] chunk;
  logic                   chunk_take;
  logic                   chunk_last;
  logic                   reserve_done;
  logic                   abort;
  logic   [          1:0] done_pipe_q;
  logic                   cut_beat_q;
  logic   [          1:0] cut_pipe_q;
  logic   [          1:0] chunk_index_q;
  logic                   many_q;
  logic   [          1:0] pace_q;

  // Count the bytes of the arriving beat
  always_comb begin
    in_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (tcp_rx_tkeep_i[lane]) in_count = FillWidth'(lane + 1);
    end
  end

  assign take = tcp_rx_tvalid_i && tcp_rx_tready_o;
  assign tcp_rx_tready_o = ready_q;

  // View the next bytes of the stream in lane order
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      view[lane] = slot_q[read_q+SlotWidth'(lane)];
    end
  end

  assign header_length = {view[0], view[1]};
  assign header_type = view[2];

  // Take a header once its three bytes are in
  assign header_take = phase_q == PHASE_HEADER && !flush_i && parse_i &&
      fill_q >= FillWidth'(HeaderBytes);

  // Take the next chunk of a body, up to a beat and never past the message end
  assign chunk = (left_q >= LeftWidth'(Lanes)) ? 4'(Lanes) : 4'(left_q);
  assign chunk_take = phase_q == PHASE_PAYLOAD && !flush_i && fill_q >= FillWidth'(chunk) &&
      !(forward_q && (pace_q != '0 || await_q));
  assign chunk_last = LeftWidth'(chunk) == left_q;

  assign out_count = header_take ? FillWidth'(HeaderBytes) : (chunk_take ? FillWidth'(chunk) : '0);

  // Start a datagram once the one before has left the decoder and the first beats have room
  assign reserve_done = phase_q == PHASE_RESERVE && !flush_i && !busy_q &&
      (space_i >= SPACE_WIDTH'(HeadBeats));

  // Stop after the chunk that holds the count until the whole datagram has room. A datagram that
  // could never fit is fed anyway, and the release drops it whole.
  assign need_fits = need_q <= NeedWidth'(BUFFER_BEATS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      await_q     <= 1'b0;
      need_step_q <= '0;
    end else begin
      need_step_q <= {need_step_q[0], 1'b0};
      if (flush_i) begin
        await_q     <= 1'b0;
        need_step_q <= '0;
      end else if (chunk_take && forward_q && chunk_index_q == CountChunk) begin
        await_q     <= 1'b1;
        need_step_q <= 2'b01;
      end else if (await_q && need_step_q == '0 &&
                   (NeedWidth'(space_i) >= need_q || !need_fits)) begin
        await_q <= 1'b0;
      end
    end
  end

  // Work out the beats of the datagram over two stages
  always_ff @(posedge clk_i) begin
    if (reserve_done) datagram_bytes_q <= left_q;
    if (chunk_take && forward_q && chunk_index_q == CountChunk) begin
      message_count_q <= {view[CountLane], view[CountLane+1]};
    end
    rest_q <= NeedWidth'(datagram_bytes_q) - NeedWidth'(DatagramHeaderBytes) -
        NeedWidth'({message_count_q, 1'b0}) - NeedWidth'(message_count_q);
    need_q <= NeedWidth'(message_count_q) + (rest_q[NeedWidth-1] ? '0 : (rest_q >> 4));
  end

  // Pace a datagram of many messages to one beat in three cycles. A beat holds at most three
  // length prefixes and gfh_dgram queues eight messages and sends one a cycle, so at full rate a
  // run of 1-byte messages would overflow its queue. A datagram of at most six messages cannot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_index_q <= '0;
      many_q        <= 1'b0;
      pace_q        <= '0;
    end else begin
      if (pace_q != '0) pace_q <= pace_q - 1'b1;
      if (reserve_done) begin
        chunk_index_q <= '0;
        many_q        <= 1'b0;
      end else if (chunk_take && forward_q) begin
        if (chunk_index_q != CountChunk + 1) chunk_index_q <= chunk_index_q + 1'b1;
        if (chunk_index_q == CountChunk) begin
          many_q <= {view[CountLane], view[CountLane+1]} > count_t'(FullRateMessages);
        end
        if (many_q) pace_q <= 2'(PaceCycles - 1);
      end
    end
  end

  // Cut off a datagram in the decoder when the connection goes
  assign abort = flush_i && feed_open_q;
  assign cut_o = abort;

  // The ring holds every byte left of the Data message being fed
  assign whole_o = phase_q == PHASE_PAYLOAD && forward_q && LeftWidth'(fill_q) >= left_q;

  // Next ring state, for the registered ready
  always_comb begin
    if (flush_i) begin
      fill_d      = '0;
      read_d      = '0;
      write_d     = '0;
      write_tag_d = '0;
    end else begin
      fill_d      = fill_q + (take ? in_count : '0) - out_count;
      read_d      = read_q + SlotWidth'(out_count);
      write_d     = write_q + (take ? SlotWidth'(in_count) : '0);
      write_tag_d = write_tag_q + TagWidth'(take);
    end
  end

  // A slot written this cycle holds the newest tag
  always_comb begin
    oldest_written = 1'b0;
    if (take) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tcp_rx_tkeep_i[lane] && (write_q + SlotWidth'(lane) == read_d)) oldest_written = 1'b1;
      end
    end
    oldest_tag_d = oldest_written ? write_tag_q : slot_tag_q[read_d];
  end

  // Accept a beat only with room for eight bytes and a free time tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= flush_i || ((fill_d <= FillWidth'(Slots - Lanes)) &&
                             ((fill_d == '0) || (oldest_tag_d != write_tag_d)));
    end
  end

  // Advance the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      write_q     <= '0;
      fill_q      <= '0;
      write_tag_q <= '0;
    end else begin
      read_q      <= read_d;
      write_q     <= write_d;
      fill_q      <= fill_d;
      write_tag_q <= write_tag_d;
    end
  end

  // Store the bytes and the time of their beat
  always_ff @(posedge clk_i) begin
    if (take && !flush_i) begin
      beat_time_q[write_tag_q] <= time_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tcp_rx_tkeep_i[lane]) begin
          slot_q[write_q+SlotWidth'(lane)]     <= tcp_rx_tdata_i[8*lane+:8];
          slot_tag_q[write_q+SlotWidth'(lane)] <= write_tag_q;
        end
      end
    end
  end

  // Step through the server messages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q          <= PHASE_HEADER;
      body_q           <= BODY_DATA;
      left_q           <= '0;
      first_q          <= 1'b0;
      forward_q        <= 1'b0;
      login_accepted_o <= 1'b0;
      login_rejected_o <= 1'b0;
      end_of_session_o <= 1'b0;
      error_o          <= 1'b0;
    end else begin
      login_accepted_o <= 1'b0;
      login_rejected_o <= 1'b0;
      end_of_session_o <= 1'b0;
      error_o          <= 1'b0;

      if (flush_i) begin
        phase_q <= PHASE_HEADER;
      end else if (header_take) begin
        left_q  <= LeftWidth'(header_length - 16'd1);
        first_q <= 1'b1;
        unique case (header_type)
          TypeData: begin
            body_q <= BODY_DATA;
            if (header_length >= LengthDataMin && header_length <= LengthDataMax) begin
              forward_q <= data_enable_i;
              phase_q   <= data_enable_i ? PHASE_RESERVE : PHASE_PAYLOAD;
            end else begin
              error_o <= 1'b1;
              phase_q <= PHASE_STOP;
            end
          end
          TypeAccepted: begin
            body_q <= BODY_ACCEPTED;
            forward_q <= 1'b0;
            if (header_length == LengthAccepted) phase_q <= PHASE_PAYLOAD;
            else begin
              error_o <= 1'b1;
              phase_q <= PHASE_STOP;
            end
          end
          TypeRejected: begin
            body_q <= BODY_REJECTED;
            forward_q <= 1'b0;
            if (header_length == LengthRejected) phase_q <= PHASE_PAYLOAD;
            else begin
              error_o <= 1'b1;
              phase_q <= PHASE_STOP;
            end
          end
          TypeHeartbeat, TypeEnd: begin
            if (header_length == LengthEmpty) begin
              end_of_session_o <= header_type == TypeEnd;
            end else begin
              error_o <= 1'b1;
              phase_q <= PHASE_STOP;
            end
          end
          default: begin
            error_o <= 1'b1;
            phase_q <= PHASE_STOP;
          end
        endcase
      end else if (phase_q == PHASE_RESERVE) begin
        if (reserve_done) phase_q <= PHASE_PAYLOAD;
      end else if (chunk_take) begin
        left_q  <= left_q - LeftWidth'(chunk);
        first_q <= 1'b0;
        if (chunk_last) begin
          phase_q          <= PHASE_HEADER;
          login_accepted_o <= body_q == BODY_ACCEPTED;
          login_rejected_o <= body_q == BODY_REJECTED;
        end
      end
    end
  end

  // Keep the time of the first length byte
  always_ff @(posedge clk_i) begin
    if (header_take) message_time_q <= beat_time_q[slot_tag_q[read_q]];
  end

  // Collect the session of a Login accepted, eight bytes then two
  always_ff @(posedge clk_i) begin
    if (chunk_take && body_q == BODY_ACCEPTED) begin
      if (left_q == LeftWidth'(SessionBytes)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          login_session_o[SESSION_WIDTH-1-8*lane-:8] <= view[lane];
        end
      end else begin
        login_session_o[15:8] <= view[0];
        login_session_o[7:0]  <= view[1];
      end
    end
  end

  // Allow one datagram in the decoder at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      feed_open_q <= 1'b0;
    end else begin
      if (chunk_take && forward_q && first_q) busy_q <= 1'b1;
      else if (frame_done_i) busy_q <= 1'b0;

      if (abort || (chunk_take && forward_q && chunk_last)) feed_open_q <= 1'b0;
      else if (chunk_take && forward_q && first_q) feed_open_q <= 1'b1;
    end
  end

  // Send the datagram beats, ending a cut-off datagram with one marked byte
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
      beat_o       <= '0;
      data_frame_o <= 1'b0;
      cut_beat_q   <= 1'b0;
    end else begin
      beat_valid_o <= abort || (chunk_take && forward_q);
      data_frame_o <= chunk_take && forward_q && chunk_last;
      cut_beat_q   <= abort;
      if (abort) begin
        beat_o.data  <= '0;
        beat_o.keep  <= LINE_KEEP_WIDTH'(1);
        beat_o.first <= 1'b0;
        beat_o.last  <= 1'b1;
      end else if (chunk_take && forward_q) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          beat_o.data[8*lane+:8] <= (4'(lane) < chunk) ? view[lane] : 8'h00;
          beat_o.keep[lane]      <= 4'(lane) < chunk;
        end
        beat_o.first        <= first_q;
        beat_o.last         <= chunk_last;
        beat_o.ingress_time <= message_time_q;
      end
    end
  end

  // Report each datagram two cycles after its last beat, as gfh_rx does, with a cut one marked
  // in step with its own last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pipe_q  <= '0;
      cut_pipe_q   <= '0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_pipe_q  <= {done_pipe_q[0], beat_valid_o && beat_o.last};
      cut_pipe_q   <= {cut_pipe_q[0], beat_valid_o && beat_o.last && cut_beat_q};
      done_valid_o <= done_pipe_q[1];
      done_o       <= '{fcs_error: 1'b0, checksum_error: 1'b0, length_error: cut_pipe_q[1]};
    end
  end

  // Assertions
  `GFH_ASSERT(
      RxKeepContiguous,
      tcp_rx_tvalid_i |-> (tcp_rx_tkeep_i != '0) && ((tcp_rx_tkeep_i & (tcp_rx_tkeep_i + 1'b1)) == '0))
  `GFH_ASSERT(FillBounded, fill_q <= FillWidth'(Slots))
  `GFH_ASSERT(TakeHasRoom, take && !flush_i |-> fill_q <= FillWidth'(Slots - Lanes))
  `GFH_ASSERT(OneDatagramInDecoder, reserve_done |-> !busy_q && !feed_open_q)
  `GFH_ASSERT(FeedOnlyAfterReserve, chunk_take && forward_q && first_q |-> !busy_q)
  `GFH_ASSERT(MiddleBeatsInsideFeed, beat_valid_o && !beat_o.last |-> feed_open_q)
  `GFH_ASSERT(MiddleBeatsFull, beat_valid_o && !beat_o.last |-> beat_o.keep == '1)
  `GFH_ASSERT(OneMessageEventPerCycle, $onehot0({login_accepted_o, login_rejected_o,
                                                 end_of_session_o, error_o}))
  `GFH_ASSERT_KNOWN(OutputsKnown, {tcp_rx_tready_o, beat_valid_o, done_valid_o, login_accepted_o,
                                   login_rejected_o, end_of_session_o, error_o})

endmodule
