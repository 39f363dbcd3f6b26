// Line buffer of one line

module gfh_arb_buffer
  import gfh_pkg::*;
#(
    parameter source_e     SOURCE       = SRC_LINE_A,
    parameter int unsigned HIGH_WATER   = LINE_BEATS * 3 / 4,
    parameter int unsigned MESSAGE_ROOM = 128,
    parameter int unsigned WAIT_WIDTH   = 4
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Datagram decoder
    input logic                           msg_valid_i,
    input msg_beat_t                      msg_i,
    input logic          [WAIT_WIDTH-1:0] msg_wait_i,
    input logic                           header_valid_i,
    input dgram_header_t                  header_i,
    input logic                           done_valid_i,
    // Only ok and the frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_done_t                    done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block state
    input stamp_t                       stamp_i,
    input logic                         enable_i,
    input logic                         session_known_i,
    input session_t                     session_i,
    input logic     [PAST_SESSIONS-1:0] past_valid_i,
    input session_t [PAST_SESSIONS-1:0] past_i,
    input logic                         report_drop_i,
    input session_t                     join_session_i,

    // Session report
    output logic   report_judged_o,
    output logic   report_valid_o,
    output learn_t report_o,
    output logic   report_join_o,

    // Entries towards the classification queue
    input  logic        queue_full_i,
    output logic        queue_push_o,
    output line_entry_t intake_o,
    output logic        intake_held_o,
    output line_entry_t held_o,
    output logic        intake_valid_o,
    output logic        intake_take_o,
    output logic        backlog_o,
    output entry_id_t   intake_next_id_o,
    input  logic        skip_start_i,
    input  frame_slot_t skip_slot_i,

    // Frame slots
    input  logic                          spec_mark_i,
    input  logic                          spec_through_i,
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

    // Newest datagram taken, with its last sequence
    output logic        header_take_o,
    output logic        newest_data_o,
    output frame_slot_t newest_slot_o,
    output seq_half_t   newest_last_o,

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
  localparam int unsigned StageDepth = 4;

  typedef logic [BeatPtrWidth-1:0] beat_ptr_t;
  typedef logic [EntryPtrWidth-1:0] entry_ptr_t;

  // Write side
  beat_ptr_t         write_ptr_q;
  beat_ptr_t         free_ptr_q;
  beat_ptr_t         free_ptr_d;
  beat_ptr_t         beats_used;
  logic              frame_open_q;
  frame_slot_t       frame_slot_q;
  logic              message_keep_q;
  entry_id_t         entry_id_q;
  logic              header_take;
  logic              message_start;
  logic              message_keep;
  logic              beat_write;
  logic              overflow_now;
  logic              beat_room_q;
  line_beat_t        write_beat;
  line_entry_t       message_entry;
  line_entry_t       header_entry;
  entry_kind_e       header_kind;
  // Beat RAM address on its own counter, since the macro pins load it heavily
  beat_addr_t        beat_waddr_q;

  // Staging queue
  line_entry_t       stage_q         [StageDepth];
  logic        [2:0] stage_head_q;
  logic        [2:0] stage_count_q;
  logic              stage_room;
  logic              stage_valid;
  line_entry_t       stage_head;
  logic              stage_pop;
  logic              message_new;
  line_entry_t       stage_first_new;
  logic        [1:0] stage_new;
  logic              stage_pass;

  // Slots and intake
  frame_slot_t       slot_write;
  logic              slots_full;
  logic              slots_high;
  entry_ptr_t        end_index;
  entry_ptr_t        skip_end_index;
  entry_id_t         skip_end_id;
  logic              last_start;
  // Only the sequence, count and slot of the datagram view are read here
  /* verilator lint_off UNUSEDSIGNAL */
  line_entry_t       marker;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_ptr_t        entries_used;
  logic              intake_valid;
  logic              intake_stored;
  line_entry_t       intake;

  assign beats_used = write_ptr_q - free_ptr_q;
  assign stage_room = stage_count_q <= 3'(StageDepth - 2);

  always_comb begin
    unique case (header_i.kind)
      DG_HEARTBEAT: header_kind = ENTRY_HEARTBEAT;
      DG_END:       header_kind = ENTRY_END;
      default:      header_kind = ENTRY_DATA;
    endcase
  end

  // Admit while a whole message fits
  assign header_take = header_valid_i && enable_i && !slots_full && stage_room;
  assign message_start = msg_valid_i && msg_i.first;
  assign message_keep = frame_open_q && stage_room && beat_room_q &&
      entries_used <= entry_ptr_t'(LINE_ENTRIES - 2 * StageDepth);
  assign beat_write = msg_valid_i && (msg_i.first ? message_keep : message_keep_q);

  assign write_beat.first = msg_i.first;
  assign write_beat.last = msg_i.last;
  assign write_beat.aborted = msg_i.desc.flags.aborted;
  assign write_beat.tail = msg_i.desc.len[3:0];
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
    message_entry.stamp        = stamp_i - stamp_t'(msg_wait_i);
    message_entry.start        = write_ptr_q[LINE_ADDR_WIDTH-1:0];

    header_entry               = '0;
    header_entry.kind          = header_kind;
    header_entry.id            = entry_id_q + entry_id_t'(message_start && message_keep);
    header_entry.slot          = slot_write;
    header_entry.session       = header_i.session;
    header_entry.seq           = header_i.seq;
    header_entry.count         = header_i.count;
    header_entry.frame         = header_i.frame;
    header_entry.ingress_time  = header_i.ingress_time;
    header_entry.stamp         = stamp_i;
    header_entry.start         = write_ptr_q[LINE_ADDR_WIDTH-1:0] + beat_addr_t'(beat_write);
  end

  // Track the datagram and message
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
        frame_slot_q <= slot_write;
      end
      entry_id_q <= entry_id_q + entry_id_t'(message_start && message_keep) +
          entry_id_t'(header_take);
    end
  end

  // Remember the newest datagram taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_data_o <= 1'b0;
      newest_slot_o <= '0;
      newest_last_o <= '0;
    end else if (header_take) begin
      newest_data_o <= header_kind == ENTRY_DATA && header_i.count != '0;
      newest_slot_o <= slot_write;
      newest_last_o <= header_i.seq[SEQ_HALF-1:0] + SEQ_HALF'(header_i.count) - 1'b1;
    end
  end

  assign header_take_o = header_take;

  assign overflow_now = message_start && frame_open_q && !message_keep;
  assign overflow_o = overflow_now || (header_valid_i && enable_i && !header_take);

  // Stage new entries in order
  // A message goes before a header that arrives with it, and the first new entry passes straight
  // on when nothing is staged. The decoder sends one step a cycle, so the header valid alone
  // chooses the first new entry, which keeps the wide choice off the message valid and keep.
  assign message_new = message_start && message_keep;
  assign stage_first_new = header_valid_i ? header_entry : message_entry;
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

  // Compare every staged session with the join session, then pick the oldest
  // The pointer to the oldest staged entry fans out to every bit of it, so the compares read
  // the staged entries directly to keep that fanout off the learn output.
  logic [StageDepth-1:0] stage_joined;

  for (genvar index = 0; index < StageDepth; index++) begin : g_stage_joined
    assign stage_joined[index] = stage_q[index].session == join_session_i;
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

  // Frame slots
  gfh_arb_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .header_take_i    (header_take),
      .header_frame_i   (header_i.frame),
      .slot_write_o     (slot_write),
      .slots_full_o     (slots_full),
      .slots_high_o     (slots_high),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .overflow_now_i   (overflow_now),
      .frame_slot_i     (frame_slot_q),
      .end_id_i         (entry_id_q + entry_id_t'(message_new) + entry_id_t'(header_take)),
      .end_index_i      (end_index),
      .last_start_i     (last_start),
      .last_first_i     (marker.seq),
      .last_count_i     (marker.count),
      .last_slot_i      (marker.slot),
      .spec_mark_i      (spec_mark_i),
      .spec_through_i   (spec_through_i),
      .spec_slot_i      (spec_slot_i),
      .slot_retire_i    (slot_retire_i),
      .skip_slot_i      (skip_slot_i),
      .skip_end_index_o (skip_end_index),
      .skip_end_id_o    (skip_end_id),
      .slot_resolved_o  (slot_resolved_o),
      .slot_ok_o        (slot_ok_o),
      .slot_last_valid_o(slot_last_valid_o),
      .slot_spec_sent_o (slot_spec_sent_o),
      .slot_frame_o     (slot_frame_o),
      .slot_last_o      (slot_last_o),
      .slot_read_o      (slot_read_o),
      .slot_any_o       (slot_any_o),
      .head_resolved_o  (head_resolved_o),
      .head_ok_o        (head_ok_o),
      .head_spec_sent_o (head_spec_sent_o),
      .head_frame_o     (head_frame_o),
      .head_end_id_o    (head_end_id_o)
  );

  // Entry buffer and intake
  gfh_arb_intake #(
      .SOURCE(SOURCE)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .session_known_i (session_known_i),
      .session_i       (session_i),
      .past_valid_i    (past_valid_i),
      .past_i          (past_i),
      .report_drop_i   (report_drop_i),
      .join_session_i  (join_session_i),
      .stage_valid_i   (stage_valid),
      .stage_head_i    (stage_head),
      .stage_any_i     (stage_count_q != '0),
      .stage_oldest_i  (stage_q[2'(stage_head_q)]),
      .stage_joined_i  (stage_joined[2'(stage_head_q)]),
      .header_entry_i  (header_entry),
      .header_take_i   (header_take),
      .message_new_i   (message_new),
      .message_valid_i (msg_valid_i),
      .header_valid_i  (header_valid_i),
      .message_entry_i (message_entry),
      .stage_pop_o     (stage_pop),
      .slot_resolved_i (slot_resolved_o),
      .slot_ok_i       (slot_ok_o),
      .skip_end_index_i(skip_end_index),
      .skip_end_id_i   (skip_end_id),
      .end_index_o     (end_index),
      .last_start_o    (last_start),
      .marker_o        (marker),
      .queue_full_i    (queue_full_i),
      .queue_push_o    (queue_push_o),
      .intake_valid_o  (intake_valid),
      .intake_stored_o (intake_stored),
      .intake_take_o   (intake_take_o),
      .intake_o        (intake),
      .intake_held_o   (intake_held_o),
      .held_o          (held_o),
      .intake_next_id_o(intake_next_id_o),
      .skip_start_i    (skip_start_i),
      .skip_slot_i     (skip_slot_i),
      .entries_used_o  (entries_used),
      .report_judged_o (report_judged_o),
      .report_valid_o  (report_valid_o),
      .report_o        (report_o),
      .report_join_o   (report_join_o),
      .other_session_o (other_session_o),
      .end_valid_o     (end_valid_o),
      .end_seq_o       (end_seq_o),
      .end_time_o      (end_time_o)
  );

  assign intake_o       = intake;
  assign intake_valid_o = intake_valid;
  assign good_frame_o   = done_valid_i && done_i.ok;

  // Count entries behind the intake, in the entry buffer or staged
  assign backlog_o      = entries_used != '0 || stage_count_q > (intake_stored ? 3'd0 : 3'd1);

  // Free up to the oldest holder
  // Each holder's start is weighed for the wrap before the choice, which the intake valid
  // reaches late from the decoder.
  function automatic beat_ptr_t free_up_to(beat_addr_t start);
    return {free_ptr_q[LINE_ADDR_WIDTH] ^ (start < free_ptr_q[LINE_ADDR_WIDTH-1:0]), start};
  endfunction

  always_comb begin
    free_ptr_d = free_ptr_q;
    if (claim_held_i) begin
      free_ptr_d = free_up_to(claim_start_i);
    end else if (queue_held_i) begin
      free_ptr_d = free_up_to(queue_start_i);
    end else if (intake_valid) begin
      free_ptr_d = free_up_to(intake.start);
    end else if (entries_used == '0 && !stage_valid) begin
      free_ptr_d = write_ptr_q;
      if (write_ptr_q[LINE_ADDR_WIDTH-1:0] < free_ptr_q[LINE_ADDR_WIDTH-1:0]) begin
        free_ptr_d[LINE_ADDR_WIDTH] = !free_ptr_q[LINE_ADDR_WIDTH];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ptr_q <= '0;
    end else begin
      free_ptr_q <= free_ptr_d;
    end
  end

  // Outputs
  assign written_o      = beat_write;
  assign written_addr_o = write_ptr_q[LINE_ADDR_WIDTH-1:0];
  assign written_beat_o = write_beat;
  assign write_addr_o   = write_ptr_q[LINE_ADDR_WIDTH-1:0];
  assign beats_used_o   = beats_used;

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
          entries_used >= entry_ptr_t'(HIGH_WATER) || slots_high;
    end
  end

  // Checks
  `GFH_ASSERT(beats_never_overrun, beats_used <= beat_ptr_t'(LINE_BEATS))
  `GFH_ASSERT(beat_address_copy_matches, beat_waddr_q == write_ptr_q[LINE_ADDR_WIDTH-1:0])
  `GFH_ASSERT(free_point_monotonic, beat_ptr_t'(free_ptr_d - free_ptr_q) <= beats_used)
  `GFH_ASSERT(stage_within_depth, stage_count_q <= 3'(StageDepth))
  `GFH_ASSERT(stage_pop_has_entry, stage_pop |-> stage_valid)

endmodule
