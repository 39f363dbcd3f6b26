// Frame slots of a line buffer

module gfh_arb_slots
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation at a header
    input  logic        header_take_i,
    input  frame_id_t   header_frame_i,
    output frame_slot_t slot_write_o,
    output logic        slots_full_o,
    output logic        slots_high_o,

    // Resolution at the end of a frame
    input logic                             done_valid_i,
    // The error causes are counted elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_done_t                      done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             overflow_now_i,
    input frame_slot_t                      frame_slot_i,
    input entry_id_t                        end_id_i,
    input logic        [ENTRY_ADDR_WIDTH:0] end_index_i,

    // Last sequence of an accepted datagram
    input logic        last_start_i,
    input seq_t        last_first_i,
    input count_t      last_count_i,
    input frame_slot_t last_slot_i,

    // Speculative start, from a grant or from a fill passing straight through, and retirement
    input logic        spec_mark_i,
    input logic        spec_through_i,
    input frame_slot_t spec_slot_i,
    input logic        slot_retire_i,

    // End of a skipped frame, a cycle later
    input  frame_slot_t                      skip_slot_i,
    output logic        [ENTRY_ADDR_WIDTH:0] skip_end_index_o,
    output entry_id_t                        skip_end_id_o,

    // State of every slot and of the oldest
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
    output entry_id_t                     head_end_id_o
);

  `include "gfh_assert.svh"

  localparam int unsigned EntryPtrWidth = ENTRY_ADDR_WIDTH + 1;
  localparam int unsigned SlotCountWidth = FRAME_SLOT_WIDTH + 1;
  localparam int unsigned Half = SEQ_WIDTH / 2;

  typedef logic [EntryPtrWidth-1:0] entry_ptr_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;

  logic        [   LINE_FRAMES-1:0] slot_resolved_q;
  logic        [   LINE_FRAMES-1:0] slot_ok_q;
  logic        [   LINE_FRAMES-1:0] slot_overflow_q;
  logic        [   LINE_FRAMES-1:0] slot_last_valid_q;
  logic        [   LINE_FRAMES-1:0] slot_spec_sent_q;
  frame_id_t                        slot_frame_q        [LINE_FRAMES];
  entry_id_t                        slot_end_id_q       [LINE_FRAMES];
  entry_ptr_t                       slot_end_index_q    [LINE_FRAMES];
  seq_t                             slot_last_q         [LINE_FRAMES];
  frame_slot_t                      slot_write_q;
  frame_slot_t                      slot_done_q;
  frame_slot_t                      slot_read_q;
  slot_count_t                      slot_count_q;
  slot_count_t                      slot_waiting_q;
  logic                             done_take;
  logic                             done_ok;
  logic                             last_capture_q;
  seq_t                             last_first_q;
  count_t                           last_extra_q;
  frame_slot_t                      last_capture_slot_q;
  logic                             last_start_q;
  frame_slot_t                      last_slot_q;
  logic        [SEQ_WIDTH-Half-1:0] last_high_q;
  logic        [          Half-1:0] last_low_q;
  logic                             last_carry_q;

  assign done_take = done_valid_i && slot_waiting_q != '0 &&
      slot_frame_q[slot_done_q] == done_i.frame;
  assign done_ok = done_i.ok && !slot_overflow_q[slot_done_q] &&
      !(overflow_now_i && frame_slot_i == slot_done_q);

  // Take the start mark of a fill passing through straight into flops
  // The mark follows the classification answer late, so it is applied a cycle later, and the
  // slot flags and the oldest slot show it in the meantime.
  logic                   through_mark_q;
  logic [LINE_FRAMES-1:0] through_slots_q;
  logic                   through_head_q;
  logic [LINE_FRAMES-1:0] through_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      through_mark_q <= 1'b0;
    end else begin
      through_mark_q <= spec_through_i;
    end
  end

  always_ff @(posedge clk_i) begin
    through_slots_q <= LINE_FRAMES'(1) << spec_slot_i;
    through_head_q  <= spec_slot_i == (slot_retire_i ? slot_read_q + 1'b1 : slot_read_q);
  end

  assign through_sent = {LINE_FRAMES{through_mark_q}} & through_slots_q;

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
      last_capture_q    <= 1'b0;
      last_start_q      <= 1'b0;
    end else begin
      slot_spec_sent_q <= slot_spec_sent_q | through_sent;
      if (header_take_i) begin
        slot_resolved_q[slot_write_q]   <= 1'b0;
        slot_ok_q[slot_write_q]         <= 1'b0;
        slot_overflow_q[slot_write_q]   <= 1'b0;
        slot_last_valid_q[slot_write_q] <= 1'b0;
        slot_spec_sent_q[slot_write_q]  <= 1'b0;
        slot_write_q                    <= slot_write_q + 1'b1;
      end
      if (overflow_now_i) begin
        slot_overflow_q[frame_slot_i] <= 1'b1;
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
      slot_count_q   <= slot_count_q + slot_count_t'(header_take_i) - slot_count_t'(slot_retire_i);
      slot_waiting_q <= slot_waiting_q + slot_count_t'(header_take_i) - slot_count_t'(done_take);
      last_capture_q <= last_start_i;
      last_start_q   <= last_capture_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_take_i) begin
      slot_frame_q[slot_write_q] <= header_frame_i;
    end
    if (done_take) begin
      slot_end_id_q[slot_done_q]    <= end_id_i;
      slot_end_index_q[slot_done_q] <= end_index_i;
    end
    if (last_start_q) begin
      slot_last_q[last_slot_q] <= {last_high_q + (SEQ_WIDTH - Half)'(last_carry_q), last_low_q};
    end
    skip_end_index_o <= slot_end_index_q[skip_slot_i];
    skip_end_id_o    <= slot_end_id_q[skip_slot_i];
  end

  // Add the count to the first sequence, the halves in two stages
  always_ff @(posedge clk_i) begin
    if (last_start_i) begin
      last_first_q        <= last_first_i;
      last_extra_q        <= last_count_i - 1'b1;
      last_capture_slot_q <= last_slot_i;
    end
    if (last_capture_q) begin
      last_high_q <= last_first_q[SEQ_WIDTH-1:Half];
      last_slot_q <= last_capture_slot_q;
      {last_carry_q, last_low_q} <= {1'b0, last_first_q[Half-1:0]} + {1'b0, Half'(last_extra_q)};
    end
  end

  // Oldest slot, registered
  // The frame event and the retire read the oldest slot from these flops rather than through
  // the slot array. The next value is worked out for the oldest slot and the one after it, with
  // this cycle's writes, so that a retire only chooses between the two.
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
      head_next[option].spec_sent = slot_spec_sent_q[head_slot[option]] ||
          through_sent[head_slot[option]];
      head_next[option].frame     = slot_frame_q[head_slot[option]];
      head_next[option].end_id    = slot_end_id_q[head_slot[option]];
      if (header_take_i && slot_write_q == head_slot[option]) begin
        head_next[option].resolved  = 1'b0;
        head_next[option].ok        = 1'b0;
        head_next[option].spec_sent = 1'b0;
        head_next[option].frame     = header_frame_i;
      end
      if (done_take && slot_done_q == head_slot[option]) begin
        head_next[option].resolved = 1'b1;
        head_next[option].ok       = done_ok;
        head_next[option].end_id   = end_id_i;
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

  // Outputs
  assign slot_write_o      = slot_write_q;
  assign slots_full_o      = slot_count_q == slot_count_t'(LINE_FRAMES);
  assign slots_high_o      = slot_count_q >= slot_count_t'(LINE_FRAMES - 4);
  assign slot_read_o       = slot_read_q;
  assign slot_any_o        = slot_count_q != '0;
  assign slot_resolved_o   = slot_resolved_q;
  assign slot_ok_o         = slot_ok_q;
  assign slot_last_valid_o = slot_last_valid_q;
  assign slot_spec_sent_o  = slot_spec_sent_q | through_sent;
  for (genvar slot = 0; slot < LINE_FRAMES; slot++) begin : g_slot_out
    assign slot_frame_o[slot] = slot_frame_q[slot];
    assign slot_last_o[slot]  = slot_last_q[slot];
  end
  assign head_resolved_o  = head_q.resolved;
  assign head_ok_o        = head_q.ok;
  assign head_spec_sent_o = head_q.spec_sent || (through_mark_q && through_head_q);
  assign head_frame_o     = head_q.frame;
  assign head_end_id_o    = head_q.end_id;

  // Checks
  `GFH_ASSERT(slots_within_depth, slot_count_q <= slot_count_t'(LINE_FRAMES))
  `GFH_ASSERT(waiting_within_slots, slot_waiting_q <= slot_count_q)
  `GFH_ASSERT(no_header_when_full, header_take_i |-> !slots_full_o)
  `GFH_ASSERT(
      head_matches_slot,
      head_q.resolved == slot_resolved_q[slot_read_q] && head_q.ok == slot_ok_q[slot_read_q] && head_spec_sent_o == slot_spec_sent_o[slot_read_q])
  `GFH_ASSERT(
      head_fields_match,
      slot_count_q != '0 && slot_resolved_q[slot_read_q] |-> head_q.frame == slot_frame_q[slot_read_q] && head_q.end_id == slot_end_id_q[slot_read_q])
  `GFH_ASSERT(retire_only_resolved,
              slot_retire_i |-> slot_count_q != '0 && slot_resolved_q[slot_read_q])

endmodule
