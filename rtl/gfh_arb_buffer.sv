// Line buffer writer and entry intake

module gfh_arb_buffer
  import gfh_pkg::*;
#(
    parameter source_e     SOURCE       = SRC_LINE_A,
    parameter int unsigned HIGH_WATER   = 896,
    parameter int unsigned MESSAGE_ROOM = 128
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Datagram decoder
    input logic          msg_valid_i,
    input msg_beat_t     msg_i,
    input logic          msg_late_i,
    input logic          header_valid_i,
    input dgram_header_t header_i,
    input logic          done_valid_i,
    // The error causes are counted elsewhere; only ok and the frame are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_done_t   done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block state
    input stamp_t   stamp_i,
    input stamp_t   stamp_previous_i,
    input logic     enable_i,
    input logic     session_known_i,
    input session_t session_i,
    input logic     previous_valid_i,
    input session_t previous_i,
    input logic     report_drop_i,

    // Session report
    output logic   report_valid_o,
    output learn_t report_o,

    // Entries towards the classification queue
    input  logic        queue_full_i,
    output logic        queue_push_o,
    output line_entry_t intake_o,
    output entry_id_t   intake_next_id_o,
    output logic        direct_o,
    output line_entry_t direct_entry_o,
    input  logic        skip_start_i,
    input  frame_slot_t skip_slot_i,

    // Frame slots
    input  logic                          spec_mark_i,
    input  frame_slot_t                   spec_slot_i,
    input  logic                          slot_retire_i,
    output logic        [LINE_FRAMES-1:0] slot_resolved_o,
    output logic        [LINE_FRAMES-1:0] slot_ok_o,
    output logic        [LINE_FRAMES-1:0] slot_last_valid_o,
    output logic        [LINE_FRAMES-1:0] slot_spec_sent_o,
    output frame_id_t   [LINE_FRAMES-1:0] slot_frame_o,
    output seq_t        [LINE_FRAMES-1:0] slot_last_o,
    output frame_slot_t                   slot_read_o,
    output logic                          slot_any_o,
    output logic                          head_resolved_o,
    output logic                          head_ok_o,
    output logic                          head_spec_sent_o,
    output frame_id_t                     head_frame_o,
    output entry_id_t                     head_end_id_o,

    // Beats
    input  logic                           beat_read_i,
    input  beat_addr_t                     beat_raddr_i,
    output line_beat_t                     beat_rdata_o,
    output logic                           written_o,
    output beat_addr_t                     written_addr_o,
    output line_beat_t                     written_beat_o,
    output beat_addr_t                     write_addr_o,
    output logic       [LINE_ADDR_WIDTH:0] beats_used_o,
    output logic                           high_water_o,

    // Oldest holders of beats
    input logic       claim_held_i,
    input beat_addr_t claim_start_i,
    input logic       queue_held_i,
    input beat_addr_t queue_start_i,

    // Events
    output logic  good_frame_o,
    output logic  other_session_o,
    output logic  end_valid_o,
    output seq_t  end_seq_o,
    output time_t end_time_o,
    output logic  overflow_o
);

  `include "gfh_assert.svh"

  localparam int unsigned BeatPtrWidth = LINE_ADDR_WIDTH + 1;
  localparam int unsigned EntryPtrWidth = ENTRY_ADDR_WIDTH + 1;
  localparam int unsigned SlotCountWidth = FRAME_SLOT_WIDTH + 1;
  localparam int unsigned StageDepth = 4;
  localparam int unsigned Half = SEQ_WIDTH / 2;

  typedef logic [BeatPtrWidth-1:0] beat_ptr_t;
  typedef logic [EntryPtrWidth-1:0] entry_ptr_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;

  // Used across sections
  logic                               queue_push;
  logic                               jump_ahead;

  // ---------------------------------------------------------------------------------------------
  // Frame slots

  logic        [     LINE_FRAMES-1:0] slot_resolved_q;
  logic        [     LINE_FRAMES-1:0] slot_ok_q;
  logic        [     LINE_FRAMES-1:0] slot_overflow_q;
  logic        [     LINE_FRAMES-1:0] slot_last_valid_q;
  logic        [     LINE_FRAMES-1:0] slot_spec_sent_q;
  frame_id_t                          slot_frame_q        [LINE_FRAMES];
  entry_id_t                          slot_end_id_q       [LINE_FRAMES];
  entry_ptr_t                         slot_end_index_q    [LINE_FRAMES];
  seq_t                               slot_last_q         [LINE_FRAMES];
  frame_slot_t                        slot_write_q;
  frame_slot_t                        slot_done_q;
  frame_slot_t                        slot_read_q;
  slot_count_t                        slot_count_q;
  slot_count_t                        slot_waiting_q;
  logic                               done_ok;
  entry_id_t                          done_end_id;

  // ---------------------------------------------------------------------------------------------
  // Write side

  beat_ptr_t                          write_ptr_q;
  beat_ptr_t                          free_ptr_q;
  beat_ptr_t                          free_ptr_d;
  beat_ptr_t                          beats_used;
  logic                               frame_open_q;
  frame_slot_t                        frame_slot_q;
  logic                               message_keep_q;
  entry_id_t                          entry_id_q;
  logic                               header_take;
  logic                               message_start;
  logic                               message_keep;
  logic                               beat_write;
  logic                               done_take;
  line_beat_t                         write_beat;
  line_entry_t                        message_entry;
  line_entry_t                        header_entry;
  entry_kind_e                        header_kind;

  // Staging queue of new entries, two may arrive in one cycle
  line_entry_t                        stage_q             [ StageDepth];
  logic        [                 2:0] stage_head_q;
  logic        [                 2:0] stage_count_q;
  logic                               stage_room;
  logic                               stage_valid;
  line_entry_t                        stage_head;
  logic                               stage_pop;
  logic                               message_new;
  line_entry_t                        stage_first_new;
  logic        [                 1:0] stage_new;
  logic                               stage_pass;

  // Entry buffer
  entry_ptr_t                         entry_write_q;
  entry_ptr_t                         entry_read_q;
  entry_ptr_t                         entries_used;
  entry_ptr_t                         entries_used_q;
  logic                               beat_room_q;
  logic                               entry_ram_write;
  logic                               entry_ram_read;
  line_entry_t                        entry_rdata;
  logic                               entry_rdata_valid_q;

  // RAM addresses on their own counters
  // The macro address pins load these nets heavily, so the pointers that the control logic reads
  // are kept apart from them.
  beat_addr_t                         beat_waddr_q;
  logic        [ENTRY_ADDR_WIDTH-1:0] entry_waddr_q;
  logic        [ENTRY_ADDR_WIDTH-1:0] entry_raddr_q;

  assign beats_used   = write_ptr_q - free_ptr_q;
  assign entries_used = entries_used_q;
  assign stage_room   = stage_count_q <= 3'(StageDepth - 2);

  always_comb begin
    unique case (header_i.kind)
      DG_HEARTBEAT: header_kind = ENTRY_HEARTBEAT;
      DG_END:       header_kind = ENTRY_END;
      default:      header_kind = ENTRY_DATA;
    endcase
  end

  // Admit datagrams and messages while there is room for a whole message
  assign header_take = header_valid_i && enable_i && slot_count_q != slot_count_t'(LINE_FRAMES) &&
      stage_room;
  assign message_start = msg_valid_i && msg_i.first;
  assign message_keep = frame_open_q && stage_room && beat_room_q &&
      entries_used <= entry_ptr_t'(LINE_ENTRIES - 2 * StageDepth);
  assign beat_write = msg_valid_i && (msg_i.first ? message_keep : message_keep_q);
  assign done_take = done_valid_i && slot_waiting_q != '0 &&
      slot_frame_q[slot_done_q] == done_i.frame;

  assign write_beat.first = msg_i.first;
  assign write_beat.last = msg_i.last;
  assign write_beat.aborted = msg_i.desc.flags.aborted;
  assign write_beat.data = msg_i.data;

  always_comb begin
    message_entry              = '0;
    message_entry.kind         = ENTRY_MESSAGE;
    message_entry.id           = entry_id_q;
    message_entry.slot         = frame_slot_q;
    message_entry.seq          = msg_i.desc.seq;
    message_entry.len          = msg_i.desc.len;
    message_entry.frame        = msg_i.desc.frame;
    message_entry.ingress_time = msg_i.desc.ingress_time;
    message_entry.stamp        = msg_late_i ? stamp_previous_i : stamp_i;
    message_entry.start        = write_ptr_q[LINE_ADDR_WIDTH-1:0];

    header_entry               = '0;
    header_entry.kind          = header_kind;
    header_entry.id            = entry_id_q + entry_id_t'(message_start && message_keep);
    header_entry.slot          = slot_write_q;
    header_entry.session       = header_i.session;
    header_entry.seq           = header_i.seq;
    header_entry.count         = header_i.count;
    header_entry.frame         = header_i.frame;
    header_entry.ingress_time  = header_i.ingress_time;
    header_entry.stamp         = stamp_i;
    header_entry.start         = write_ptr_q[LINE_ADDR_WIDTH-1:0] + beat_addr_t'(beat_write);
  end

  // Track the datagram and the message being written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q    <= '0;
      beat_waddr_q   <= '0;
      frame_open_q   <= 1'b0;
      frame_slot_q   <= '0;
      message_keep_q <= 1'b0;
      entry_id_q     <= '0;
    end else begin
      if (beat_write) begin
        write_ptr_q  <= write_ptr_q + 1'b1;
        beat_waddr_q <= beat_waddr_q + 1'b1;
      end
      if (message_start) begin
        message_keep_q <= message_keep;
      end
      if (header_valid_i) begin
        frame_open_q <= header_take;
        frame_slot_q <= slot_write_q;
      end
      entry_id_q <= entry_id_q + entry_id_t'(message_start && message_keep) +
          entry_id_t'(header_take);
    end
  end

  assign overflow_o = (message_start && frame_open_q && !message_keep) ||
      (header_valid_i && enable_i && !header_take);

  // Stage new entries in order, the message before a header that arrives with it; the first
  // new entry passes straight on when nothing is staged
  assign message_new = message_start && message_keep;
  assign stage_first_new = message_new ? message_entry : header_entry;
  assign stage_new = 2'(message_new) + 2'(header_take);
  assign stage_pass = stage_count_q == '0 && stage_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_head_q  <= '0;
      stage_count_q <= '0;
    end else begin
      stage_head_q  <= stage_head_q + 3'(stage_pop && stage_count_q != '0);
      stage_count_q <= stage_count_q + 3'(stage_new) - 3'(stage_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_pass) begin
      if (stage_new == 2'd2) begin
        stage_q[2'(stage_head_q+stage_count_q)] <= header_entry;
      end
    end else begin
      if (stage_new != '0) begin
        stage_q[2'(stage_head_q+stage_count_q)] <= stage_first_new;
      end
      if (stage_new == 2'd2) begin
        stage_q[2'(stage_head_q+stage_count_q+3'd1)] <= header_entry;
      end
    end
  end

  assign stage_valid = stage_count_q != '0 || stage_new != '0;
  assign stage_head  = stage_count_q != '0 ? stage_q[2'(stage_head_q)] : stage_first_new;

  // Beat buffer
  gfh_ram_1r1w #(
      .WIDTH($bits(line_beat_t)),
      .DEPTH(LINE_BEATS)
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (beat_write),
      .waddr_i(beat_waddr_q),
      .wdata_i(write_beat),
      .re_i   (beat_read_i),
      .raddr_i(beat_raddr_i),
      .rdata_o(beat_rdata_o)
  );

  // Entry buffer
  gfh_ram_1r1w #(
      .WIDTH($bits(line_entry_t)),
      .DEPTH(LINE_ENTRIES)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (entry_ram_write),
      .waddr_i(entry_waddr_q),
      .wdata_i(stage_head),
      .re_i   (entry_ram_read),
      .raddr_i(entry_raddr_q),
      .rdata_o(entry_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Frame slots

  logic                             last_start;
  logic                             last_capture_q;
  seq_t                             last_first_q;
  count_t                           last_extra_q;
  frame_slot_t                      last_capture_slot_q;
  logic                             last_start_q;
  frame_slot_t                      last_slot_q;
  logic        [SEQ_WIDTH-Half-1:0] last_high_q;
  logic        [          Half-1:0] last_low_q;
  logic                             last_carry_q;

  assign done_ok = done_i.ok && !slot_overflow_q[slot_done_q] &&
      !(message_start && frame_open_q && !message_keep && frame_slot_q == slot_done_q);
  assign done_end_id = entry_id_q + entry_id_t'(message_start && message_keep) +
      entry_id_t'(header_take);

  // Allocate at a header, resolve at done, retire in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_resolved_q   <= '0;
      slot_ok_q         <= '0;
      slot_overflow_q   <= '0;
      slot_last_valid_q <= '0;
      slot_spec_sent_q  <= '0;
      slot_write_q      <= '0;
      slot_done_q       <= '0;
      slot_read_q       <= '0;
      slot_count_q      <= '0;
      slot_waiting_q    <= '0;
    end else begin
      if (header_take) begin
        slot_resolved_q[slot_write_q]   <= 1'b0;
        slot_ok_q[slot_write_q]         <= 1'b0;
        slot_overflow_q[slot_write_q]   <= 1'b0;
        slot_last_valid_q[slot_write_q] <= 1'b0;
        slot_spec_sent_q[slot_write_q]  <= 1'b0;
        slot_write_q                    <= slot_write_q + 1'b1;
      end
      if (message_start && frame_open_q && !message_keep) begin
        slot_overflow_q[frame_slot_q] <= 1'b1;
      end
      if (done_take) begin
        slot_resolved_q[slot_done_q] <= 1'b1;
        slot_ok_q[slot_done_q] <= done_ok;
        slot_done_q <= slot_done_q + 1'b1;
      end
      if (last_start_q) begin
        slot_last_valid_q[last_slot_q] <= 1'b1;
      end
      if (spec_mark_i) begin
        slot_spec_sent_q[spec_slot_i] <= 1'b1;
      end
      if (slot_retire_i) begin
        slot_read_q <= slot_read_q + 1'b1;
      end
      slot_count_q   <= slot_count_q + slot_count_t'(header_take) - slot_count_t'(slot_retire_i);
      slot_waiting_q <= slot_waiting_q + slot_count_t'(header_take) - slot_count_t'(done_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_take) begin
      slot_frame_q[slot_write_q] <= header_i.frame;
    end
    if (done_take) begin
      slot_end_id_q[slot_done_q]    <= done_end_id;
      slot_end_index_q[slot_done_q] <= entry_write_q + entry_ptr_t'(entry_ram_write);
    end
    if (last_start_q) begin
      slot_last_q[last_slot_q] <= {last_high_q + (SEQ_WIDTH - Half)'(last_carry_q), last_low_q};
    end
  end

  // Oldest slot, registered
  // The frame event and the retire read the oldest slot from these flops rather than through
  // the slot array, because that event reaches hold through the merge in the same cycle. The
  // next value is worked out for the oldest slot and the one after it, with this cycle's
  // writes, so that a retire only chooses between the two.
  typedef struct packed {
    logic      resolved;
    logic      ok;
    logic      spec_sent;
    frame_id_t frame;
    entry_id_t end_id;
  } slot_head_t;

  frame_slot_t head_slot[2];
  slot_head_t  head_next[2];
  slot_head_t  head_q;

  assign head_slot[0] = slot_read_q;
  assign head_slot[1] = slot_read_q + 1'b1;

  for (genvar option = 0; option < 2; option++) begin : g_head_next
    always_comb begin
      head_next[option].resolved  = slot_resolved_q[head_slot[option]];
      head_next[option].ok        = slot_ok_q[head_slot[option]];
      head_next[option].spec_sent = slot_spec_sent_q[head_slot[option]];
      head_next[option].frame     = slot_frame_q[head_slot[option]];
      head_next[option].end_id    = slot_end_id_q[head_slot[option]];
      if (header_take && slot_write_q == head_slot[option]) begin
        head_next[option].resolved  = 1'b0;
        head_next[option].ok        = 1'b0;
        head_next[option].spec_sent = 1'b0;
        head_next[option].frame     = header_i.frame;
      end
      if (done_take && slot_done_q == head_slot[option]) begin
        head_next[option].resolved = 1'b1;
        head_next[option].ok       = done_ok;
        head_next[option].end_id   = done_end_id;
      end
      if (spec_mark_i && spec_slot_i == head_slot[option]) begin
        head_next[option].spec_sent = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= head_next[slot_retire_i];
    end
  end

  assign head_resolved_o  = head_q.resolved;
  assign head_ok_o        = head_q.ok;
  assign head_spec_sent_o = head_q.spec_sent;
  assign head_frame_o     = head_q.frame;
  assign head_end_id_o    = head_q.end_id;

  assign good_frame_o     = done_valid_i && done_i.ok;

  // ---------------------------------------------------------------------------------------------
  // Entry intake: markers are handled here, messages and heartbeats go on to the queue

  typedef enum logic [1:0] {
    VERDICT_ACCEPT = 2'd0,
    VERDICT_DROP   = 2'd1,
    VERDICT_WAIT   = 2'd2
  } verdict_e;

  logic        intake_valid;
  line_entry_t intake;
  logic        intake_take;
  logic        intake_bypass;
  logic        intake_marker;
  verdict_e    verdict;
  logic        verdict_other;
  logic        frame_accept_q;
  frame_slot_t frame_accept_slot_q;
  logic        skip_valid_q;
  frame_slot_t skip_slot_q;
  logic        intake_skipped;
  entry_id_t   intake_next_id_q;
  // Only the session, slot, sequence and time of the datagram view are read
  /* verilator lint_off UNUSEDSIGNAL */
  line_entry_t marker;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        marker_here;

  // Entries older than the staging queue sit in the entry buffer
  assign intake_bypass = !entry_rdata_valid_q && entries_used == '0 && stage_valid;
  assign intake_valid = entry_rdata_valid_q || intake_bypass;
  assign intake = entry_rdata_valid_q ? entry_rdata : stage_head;
  assign intake_marker = intake.kind != ENTRY_MESSAGE;
  assign intake_skipped = skip_valid_q && intake.slot == skip_slot_q;

  // Judge datagrams on a view of the intake that a message arriving now cannot be, so that the
  // session compares do not wait for the message inputs
  assign marker = entry_rdata_valid_q ? entry_rdata :
      (stage_count_q != '0 ? stage_q[2'(stage_head_q)] : header_entry);
  assign marker_here = entry_rdata_valid_q ? entry_rdata.kind != ENTRY_MESSAGE :
      entries_used == '0 && (stage_count_q != '0 ? stage_q[2'(stage_head_q)].kind != ENTRY_MESSAGE :
      header_take && !message_new);

  // Judge the session of a datagram
  always_comb begin
    verdict       = VERDICT_ACCEPT;
    verdict_other = 1'b0;
    if (!enable_i) begin
      verdict = VERDICT_DROP;
    end else if (session_known_i && marker.session == session_i) begin
      verdict = VERDICT_ACCEPT;
    end else if (session_known_i && previous_valid_i && marker.session == previous_i) begin
      verdict       = VERDICT_DROP;
      verdict_other = 1'b1;
    end else if (!slot_resolved_q[marker.slot]) begin
      verdict = VERDICT_WAIT;
    end else if (!slot_ok_q[marker.slot]) begin
      verdict = VERDICT_DROP;
    end else if (report_drop_i) begin
      verdict       = VERDICT_DROP;
      verdict_other = 1'b1;
    end else begin
      verdict = VERDICT_WAIT;
    end
  end

  // Offer a datagram of an unknown session once it has passed its checks. A header taken in this
  // cycle waits a cycle, since its slot's flags still belong to the slot's previous frame.
  assign report_valid_o = marker_here && (entry_rdata_valid_q || stage_count_q != '0) &&
      !(skip_valid_q && marker.slot == skip_slot_q) && enable_i &&
      !(session_known_i && marker.session == session_i) &&
      !(session_known_i && previous_valid_i && marker.session == previous_i) &&
      slot_resolved_q[marker.slot] && slot_ok_q[marker.slot];

  assign report_o.session = marker.session;
  assign report_o.seq = marker.seq;
  assign report_o.ingress_time = marker.ingress_time;
  assign report_o.source = SOURCE;

  always_comb begin
    intake_take = 1'b0;
    queue_push  = 1'b0;
    if (intake_valid) begin
      if (intake_skipped) begin
        intake_take = 1'b1;
      end else if (intake_marker) begin
        if (verdict == VERDICT_DROP) begin
          intake_take = 1'b1;
        end else if (verdict == VERDICT_ACCEPT) begin
          intake_take = intake.kind == ENTRY_DATA || !queue_full_i;
          queue_push  = intake.kind != ENTRY_DATA && !queue_full_i;
        end
      end else if (!frame_accept_q || intake.slot != frame_accept_slot_q) begin
        intake_take = 1'b1;
      end else begin
        intake_take = !queue_full_i;
        queue_push  = !queue_full_i;
      end
    end
  end

  assign queue_push_o = queue_push;
  assign intake_o = intake;

  // A message that finds the intake idle and its datagram accepted is pushed as it arrives
  assign direct_o = message_new && !entry_rdata_valid_q && entries_used == '0 &&
      stage_count_q == '0 && frame_accept_q && frame_accept_slot_q == frame_slot_q &&
      !queue_full_i && !(skip_valid_q && skip_slot_q == frame_slot_q);
  assign direct_entry_o = message_entry;
  assign intake_next_id_o = intake_next_id_q;

  assign other_session_o = marker_here && !(skip_valid_q && marker.slot == skip_slot_q) &&
      verdict == VERDICT_DROP && verdict_other;
  assign end_valid_o = queue_push && intake.kind == ENTRY_END;
  assign end_seq_o = marker.seq;
  assign end_time_o = marker.ingress_time;

  // Read the entry buffer one entry ahead of the intake
  assign entry_ram_write = stage_valid && !(intake_bypass && intake_take) &&
      entries_used != entry_ptr_t'(LINE_ENTRIES);
  assign stage_pop = (intake_bypass && intake_take) || entry_ram_write;
  assign entry_ram_read = entries_used != '0 && (!entry_rdata_valid_q || intake_take) &&
      !jump_ahead;

  logic       jump_q;
  entry_ptr_t jump_end_q;
  entry_id_t  jump_end_id_q;
  entry_ptr_t jump_distance;
  entry_ptr_t entries_gone;

  // Pass over a skipped frame still in the entry buffer
  // The jump is taken a cycle after the skip so that the classification answer does not reach
  // the RAM read port. Entries of the frame read in between are taken as skipped at the intake.
  assign jump_distance = jump_end_q - entry_read_q;
  assign jump_ahead = jump_q && jump_distance != '0 && jump_distance <= entries_used;
  assign entries_gone = jump_ahead ? jump_distance : entry_ptr_t'(entry_ram_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_write_q       <= '0;
      entry_read_q        <= '0;
      entry_waddr_q       <= '0;
      entry_raddr_q       <= '0;
      entries_used_q      <= '0;
      jump_q              <= 1'b0;
      entry_rdata_valid_q <= 1'b0;
      frame_accept_q      <= 1'b0;
      frame_accept_slot_q <= '0;
      skip_valid_q        <= 1'b0;
      skip_slot_q         <= '0;
      intake_next_id_q    <= '0;
      last_capture_q      <= 1'b0;
      last_start_q        <= 1'b0;
    end else begin
      if (entry_ram_write) begin
        entry_write_q <= entry_write_q + 1'b1;
        entry_waddr_q <= entry_waddr_q + 1'b1;
      end
      entries_used_q <= entries_used_q + entry_ptr_t'(entry_ram_write) - entries_gone;
      jump_q         <= skip_start_i && slot_resolved_q[skip_slot_i];
      if (jump_ahead) begin
        entry_read_q        <= jump_end_q;
        entry_raddr_q       <= jump_end_q[ENTRY_ADDR_WIDTH-1:0];
        entry_rdata_valid_q <= 1'b0;
      end else begin
        if (entry_ram_read) begin
          entry_read_q  <= entry_read_q + 1'b1;
          entry_raddr_q <= entry_raddr_q + 1'b1;
        end
        entry_rdata_valid_q <= entry_ram_read || (entry_rdata_valid_q && !intake_take);
      end
      if (intake_take) begin
        intake_next_id_q <= intake.id + 1'b1;
      end
      if (jump_ahead) begin
        intake_next_id_q <= jump_end_id_q;
      end

      // Follow the datagram at the intake
      if (intake_take && intake.kind == ENTRY_DATA && !intake_skipped) begin
        frame_accept_q      <= verdict == VERDICT_ACCEPT;
        frame_accept_slot_q <= intake.slot;
      end
      if (skip_start_i) begin
        skip_valid_q <= 1'b1;
        skip_slot_q  <= skip_slot_i;
      end else if (intake_take && intake_marker && intake.slot != skip_slot_q) begin
        skip_valid_q <= 1'b0;
      end

      last_capture_q <= last_start;
      last_start_q   <= last_capture_q;
    end
  end

  always_ff @(posedge clk_i) begin
    jump_end_q    <= slot_end_index_q[skip_slot_i];
    jump_end_id_q <= slot_end_id_q[skip_slot_i];
  end

  // Work out the last sequence of an accepted datagram, the halves in two stages after the intake
  assign last_start = marker_here && marker.kind == ENTRY_DATA &&
      !(skip_valid_q && marker.slot == skip_slot_q) && verdict == VERDICT_ACCEPT;

  always_ff @(posedge clk_i) begin
    if (last_start) begin
      last_first_q        <= marker.seq;
      last_extra_q        <= marker.count - 1'b1;
      last_capture_slot_q <= marker.slot;
    end
    if (last_capture_q) begin
      last_high_q <= last_first_q[SEQ_WIDTH-1:Half];
      last_slot_q <= last_capture_slot_q;
      {last_carry_q, last_low_q} <= {1'b0, last_first_q[Half-1:0]} + {1'b0, Half'(last_extra_q)};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Free point of the beat buffer

  // The oldest entry still holding beats bounds the free point
  always_comb begin
    free_ptr_d = free_ptr_q;
    if (claim_held_i) begin
      free_ptr_d = {free_ptr_q[LINE_ADDR_WIDTH], claim_start_i};
    end else if (queue_held_i) begin
      free_ptr_d = {free_ptr_q[LINE_ADDR_WIDTH], queue_start_i};
    end else if (intake_valid) begin
      free_ptr_d = {free_ptr_q[LINE_ADDR_WIDTH], intake.start};
    end else if (entries_used == '0 && !stage_valid) begin
      free_ptr_d = write_ptr_q;
    end
    // Carry the wrap bit when the free point passes the end of the buffer
    if (free_ptr_d[LINE_ADDR_WIDTH-1:0] < free_ptr_q[LINE_ADDR_WIDTH-1:0]) begin
      free_ptr_d[LINE_ADDR_WIDTH] = !free_ptr_q[LINE_ADDR_WIDTH];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ptr_q <= '0;
    end else begin
      free_ptr_q <= free_ptr_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs

  assign written_o         = beat_write;
  assign written_addr_o    = write_ptr_q[LINE_ADDR_WIDTH-1:0];
  assign written_beat_o    = write_beat;
  assign write_addr_o      = write_ptr_q[LINE_ADDR_WIDTH-1:0];
  assign beats_used_o      = beats_used;
  assign slot_read_o       = slot_read_q;
  assign slot_any_o        = slot_count_q != '0;

  assign slot_resolved_o   = slot_resolved_q;
  assign slot_ok_o         = slot_ok_q;
  assign slot_last_valid_o = slot_last_valid_q;
  assign slot_spec_sent_o  = slot_spec_sent_q;
  for (genvar slot = 0; slot < LINE_FRAMES; slot++) begin : g_slot_out
    assign slot_frame_o[slot] = slot_frame_q[slot];
    assign slot_last_o[slot]  = slot_last_q[slot];
  end

  // Release waiting messages near a full buffer
  // Room for a message is judged on the previous cycle's fill, one beat short to cover the
  // beat written since.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_water_o <= 1'b0;
      beat_room_q  <= 1'b1;
    end else begin
      beat_room_q <= beats_used < beat_ptr_t'(LINE_BEATS - MESSAGE_ROOM);
      high_water_o <= beats_used >= beat_ptr_t'(HIGH_WATER) ||
          entries_used >= entry_ptr_t'(HIGH_WATER) ||
          slot_count_q >= slot_count_t'(LINE_FRAMES - 4);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks

  `GFH_ASSERT(beats_never_overrun, beats_used <= beat_ptr_t'(LINE_BEATS))
  `GFH_ASSERT(entries_never_overrun, entries_used <= entry_ptr_t'(LINE_ENTRIES))
  `GFH_ASSERT(entry_count_matches, entries_used_q == entry_ptr_t'(entry_write_q - entry_read_q))
  `GFH_ASSERT(
      address_copies_match,
      beat_waddr_q == write_ptr_q[LINE_ADDR_WIDTH-1:0] && entry_waddr_q == entry_write_q[ENTRY_ADDR_WIDTH-1:0] && entry_raddr_q == entry_read_q[ENTRY_ADDR_WIDTH-1:0])
  `GFH_ASSERT(free_point_monotonic, beat_ptr_t'(free_ptr_d - free_ptr_q) <= beats_used)
  `GFH_ASSERT(stage_within_depth, stage_count_q <= 3'(StageDepth))
  `GFH_ASSERT(slots_within_depth, slot_count_q <= slot_count_t'(LINE_FRAMES))
  `GFH_ASSERT(
      head_matches_slot,
      head_q.resolved == slot_resolved_q[slot_read_q] && head_q.ok == slot_ok_q[slot_read_q] && head_q.spec_sent == slot_spec_sent_q[slot_read_q])
  `GFH_ASSERT(
      head_fields_match,
      slot_count_q != '0 && slot_resolved_q[slot_read_q] |-> head_q.frame == slot_frame_q[slot_read_q] && head_q.end_id == slot_end_id_q[slot_read_q])
  `GFH_ASSERT(retire_only_resolved,
              slot_retire_i |-> slot_count_q != '0 && slot_resolved_q[slot_read_q])
  `GFH_ASSERT(queue_push_has_room, queue_push |-> !queue_full_i)
  `GFH_ASSERT(last_from_taken_datagram,
              last_start |-> intake_take && intake == marker && intake.kind == ENTRY_DATA)
  `GFH_ASSERT(direct_is_pushed, direct_o |-> queue_push && intake == message_entry)

endmodule
