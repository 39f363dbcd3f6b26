// Replay datagram release

module gfh_rply_release
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 256,
    parameter int unsigned DATAGRAMS = 16,
    parameter int unsigned SPACE_WIDTH = $clog2(BUFFER_BEATS + 1)
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Datagrams from the replay gfh_dgram
    input logic          msg_valid_i,
    input msg_beat_t     msg_i,
    input logic          header_valid_i,
    input dgram_header_t header_i,
    input logic          done_valid_i,
    input frame_done_t   done_i,

    // Session that data must carry
    input session_t session_i,
    input epoch_t   epoch_i,

    // Room for the next datagram, zero while the datagram table is full. Build U does not wait
    // for it, and a datagram that finds no room is dropped whole.
    output logic [SPACE_WIDTH-1:0] space_o,

    // Checked replay messages to gfh_arb
    output logic      replay_valid_o,
    input  logic      replay_ready_i,
    output msg_beat_t replay_o,

    // Events, with a passed data datagram of another session dropped and its messages, and the
    // messages of a passed data datagram of the session that found no room
    output logic   dropped_o,
    output count_t drops_o,
    output count_t refused_o,
    output logic   refusing_o
);

  `include "gfh_assert.svh"

  localparam int unsigned PointerWidth = $clog2(BUFFER_BEATS);
  localparam int unsigned InfoCountWidth = $clog2(DATAGRAMS + 1);

  typedef struct packed {
    logic                 datagram_first;
    logic                 first;
    logic                 last;
    msg_len_t             len;
    logic [MSG_WIDTH-1:0] data;
  } stored_beat_t;

  typedef struct packed {
    seq_t      seq;
    time_t     ingress_time;
    frame_id_t frame;
  } datagram_info_t;

  localparam int unsigned StoredWidth = $bits(stored_beat_t);
  localparam int unsigned InfoWidth = $bits(datagram_info_t);

  logic           [    PointerWidth:0] write_q;
  logic           [    PointerWidth:0] start_q;
  logic           [    PointerWidth:0] commit_q;
  logic           [    PointerWidth:0] read_q;
  logic           [    PointerWidth:0] used;
  logic                                buffer_full;
  logic                                open_q;
  logic                                keep_q;
  logic                                carries_data_q;
  logic                                other_session_q;
  count_t                              count_q;
  logic                                datagram_first_q;
  datagram_info_t                      info_q;
  logic                                write_beat;
  stored_beat_t                        write_data;
  logic                                ram_write_q;
  logic           [  PointerWidth-1:0] ram_waddr_q;
  stored_beat_t                        ram_wdata_q;
  logic                                read_behind_write;
  logic                                commit;
  logic                                info_ready;
  logic                                info_valid;
  logic           [InfoCountWidth-1:0] info_count;
  datagram_info_t                      info_head;
  logic                                queued_valid;
  logic                                queued_ready;
  datagram_info_t                      queued_info;
  seq_t                                seq_after_head;
  seq_t                                seq_after;
  logic                                read_issue;
  logic                                read_valid_q;
  stored_beat_t                        read_data;
  logic                                staged_ready;
  logic           [               1:0] staged_count;
  logic                                staged_valid;
  msg_beat_t                           staged_beat;
  msg_beat_t                           assembled;
  seq_t                                seq_q;
  datagram_info_t                      current_q;
  datagram_info_t                      current;

  // Offer room only while the table can take one more datagram. The beats of the open datagram
  // are not counted, since the room asked for covers them.
  assign used = write_q - read_q;
  assign space_o = (info_count == InfoCountWidth'(DATAGRAMS)) ? '0 :
      SPACE_WIDTH'(BUFFER_BEATS) - SPACE_WIDTH'((open_q ? start_q : write_q) - read_q);

  assign buffer_full = used == (PointerWidth + 1)'(BUFFER_BEATS);
  assign write_beat = msg_valid_i && open_q && keep_q && !buffer_full;
  assign commit = done_valid_i && open_q && keep_q && done_i.ok && !(msg_valid_i && buffer_full);

  assign write_data = '{
          datagram_first: datagram_first_q && msg_i.first,
          first: msg_i.first,
          last: msg_i.last,
          len: msg_i.desc.len,
          data: msg_i.data
      };

  // Keep a data datagram of the current session while there is room, roll it back unless it
  // passes every check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q          <= '0;
      start_q          <= '0;
      commit_q         <= '0;
      open_q           <= 1'b0;
      keep_q           <= 1'b0;
      carries_data_q   <= 1'b0;
      other_session_q  <= 1'b0;
      datagram_first_q <= 1'b0;
      dropped_o        <= 1'b0;
      drops_o          <= '0;
      refused_o        <= '0;
    end else begin
      dropped_o <= 1'b0;
      drops_o   <= '0;
      refused_o <= '0;
      if (header_valid_i) begin
        open_q           <= 1'b1;
        keep_q           <= header_i.session == session_i && header_i.kind == DG_DATA && info_ready;
        carries_data_q   <= header_i.kind == DG_DATA;
        other_session_q  <= header_i.session != session_i;
        start_q          <= write_q;
        datagram_first_q <= 1'b1;
      end

      if (write_beat) begin
        write_q <= write_q + 1'b1;
        if (msg_i.first) datagram_first_q <= 1'b0;
      end else if (msg_valid_i && open_q && keep_q) begin
        keep_q <= 1'b0;
      end

      if (done_valid_i && open_q) begin
        open_q <= 1'b0;
        if (commit) begin
          commit_q <= write_q + (PointerWidth + 1)'(write_beat);
        end else begin
          write_q   <= start_q;
          dropped_o <= carries_data_q && other_session_q && done_i.ok;
          if (carries_data_q && other_session_q && done_i.ok) drops_o <= count_q;
          if (carries_data_q && !other_session_q && done_i.ok) refused_o <= count_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_valid_i) begin
      info_q.seq          <= header_i.seq;
      info_q.ingress_time <= header_i.ingress_time;
      info_q.frame        <= header_i.frame;
      count_q             <= header_i.count;
    end
  end

  // Stage the buffer write
  // The RAM is written from registers because the macro holds its data 50 ps past the clock,
  // which would take a chain of hold buffers on every input bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= write_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_beat) begin
      ram_waddr_q <= write_q[PointerWidth-1:0];
      ram_wdata_q <= write_data;
    end
  end

  gfh_ram_1r1w #(
      .WIDTH(StoredWidth),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (ram_write_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata_q),
      .re_i   (read_issue),
      .raddr_i(read_q[PointerWidth-1:0]),
      .rdata_o(read_data)
  );

  gfh_fifo #(
      .WIDTH(InfoWidth),
      .DEPTH(DATAGRAMS)
  ) u_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (commit),
      .in_ready_o (info_ready),
      .in_data_i  (info_q),
      .out_valid_o(queued_valid),
      .out_ready_i(queued_ready),
      .out_data_o (queued_info),
      .count_o    (info_count)
  );

  // Register the head entry, which the descriptor and the next sequence are built from
  gfh_skid #(
      .WIDTH(InfoWidth)
  ) u_info_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queued_valid),
      .in_ready_o (queued_ready),
      .in_data_i  (queued_info),
      .out_valid_o(info_valid),
      .out_ready_i(read_valid_q && read_data.datagram_first),
      .out_data_o (info_head)
  );

  assign seq_after_head = info_head.seq + seq_t'(1);
  assign seq_after = seq_q + seq_t'(1);

  // Read committed beats, at most two ahead of the consumer
  // A last beat committed in the cycle it arrived is still in the write stage in the next cycle,
  // so its read waits that one cycle.
  assign read_behind_write = ram_write_q && ram_waddr_q == read_q[PointerWidth-1:0];
  assign read_issue = read_q != commit_q && !read_behind_write &&
      (32'(staged_count) + 32'(read_valid_q)) < 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= '0;
      read_valid_q <= 1'b0;
      seq_q        <= '0;
    end else begin
      read_valid_q <= read_issue;
      if (read_issue) read_q <= read_q + 1'b1;
      if (read_valid_q && read_data.first) begin
        seq_q <= read_data.datagram_first ? seq_after_head : seq_after;
      end
    end
  end

  // Hold the datagram's fields once its entry leaves the queue
  assign current = read_data.datagram_first ? info_head : current_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_q && read_data.datagram_first) current_q <= info_head;
  end

  // Restore the descriptor from the datagram and the running sequence
  always_comb begin
    assembled                   = '0;
    assembled.first             = read_data.first;
    assembled.last              = read_data.last;
    assembled.data              = read_data.data;
    assembled.desc.seq          = read_data.datagram_first ? info_head.seq : seq_q;
    assembled.desc.ingress_time = current.ingress_time;
    assembled.desc.source       = SRC_REPLAY;
    assembled.desc.len          = read_data.len;
    assembled.desc.frame        = current.frame;
    assembled.desc.epoch        = epoch_i;
    assembled.desc.cls          = CLS_NONE;
    assembled.desc.flags        = '{speculative: 1'b0, aborted: 1'b0, replayed: 1'b1, stored: 1'b0};
  end

  gfh_fifo #(
      .WIDTH($bits(msg_beat_t)),
      .DEPTH(2)
  ) u_staged (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_valid_q),
      .in_ready_o (staged_ready),
      .in_data_i  (assembled),
      .out_valid_o(staged_valid),
      .out_ready_i(replay_ready_i),
      .out_data_o (staged_beat),
      .count_o    (staged_count)
  );

  assign replay_valid_o = staged_valid;
  assign replay_o = staged_beat;
  assign refusing_o = (staged_valid && !replay_ready_i) || (open_q && !keep_q);

  // The running sequence replaces the datagram's own after its first message
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{current.seq, done_i.frame, done_i.fcs_error,
      done_i.checksum_error, done_i.framing_error};

  // Assertions
  `GFH_ASSERT_HANDSHAKE(ReplayStable, replay_valid_o, replay_ready_i, replay_o)
  `GFH_ASSERT(StagedNeverRefuses, read_valid_q |-> staged_ready)
  `GFH_ASSERT(InfoPresentForRead, read_valid_q && read_data.datagram_first |-> info_valid)
  `GFH_ASSERT(InfoTakesCommit, commit |-> info_ready)
  `GFH_ASSERT(NoBeatOutsideDatagram, msg_valid_i |-> open_q || header_valid_i)
  `GFH_ASSERT(NoHeaderWhileOpen, header_valid_i |-> !open_q || done_valid_i)
  `GFH_ASSERT(BufferBounded, used <= (PointerWidth + 1)'(BUFFER_BEATS))

endmodule
