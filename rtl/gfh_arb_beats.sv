// Beats of the head claim towards the output

module gfh_arb_beats
  import gfh_pkg::*;
#(
    parameter source_e SOURCE = SRC_LINE_A
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input epoch_t                   epoch_i,
    input logic   [LINE_FRAMES-1:0] slot_resolved_i,
    input logic   [LINE_FRAMES-1:0] slot_ok_i,
    input logic   [LINE_FRAMES-1:0] slot_spec_sent_i,

    // Claim queue
    // The id and stamp of the head claim serve its release outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  claim_t           claim_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             claim_head_valid_i,
    input  logic       [2:0] claim_count_i,
    input  beat_addr_t       claim_next_start_i,
    input  logic             claim_push_i,
    input  beat_addr_t       claim_push_start_i,
    input  logic             ahead_released_i,
    output logic             claim_pop_o,

    // Beat buffer
    output logic                           beat_read_o,
    output beat_addr_t                     beat_raddr_o,
    input  line_beat_t                     beat_rdata_i,
    input  logic                           written_i,
    input  beat_addr_t                     written_addr_i,
    input  line_beat_t                     written_beat_i,
    input  beat_addr_t                     write_addr_i,
    input  logic       [LINE_ADDR_WIDTH:0] beats_used_i,

    // Towards the output
    output logic      beat_valid_o,
    output logic      beat_through_o,
    output msg_beat_t beat_o,
    output logic      beat_start_o,
    output logic      beat_top_o,
    output ticket_t   beat_ticket_o,
    output logic      beat_owner_o,
    input  logic      grant_i,
    input  logic      through_take_i,
    output logic      start_taken_o,
    output logic      spec_mark_o,
    output logic      spec_through_o,
    output logic      streaming_o
);

  `include "gfh_assert.svh"

  localparam int unsigned BeatPtrWidth = LINE_ADDR_WIDTH + 1;

  typedef logic [BeatPtrWidth-1:0] beat_ptr_t;

  // Held beat and its address
  typedef struct packed {
    beat_addr_t addr;
    line_beat_t beat;
  } held_beat_t;

  /* verilator lint_off UNUSEDSIGNAL */
  claim_t           claim_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             claim_head_valid;
  logic       [2:0] claim_count_q;
  logic             claim_head_dead;
  logic             claim_drop;
  logic             claim_pop;
  logic             spec_mark;
  beat_addr_t       fetch_addr;
  // Fetch address copy for the RAM pins, which load it heavily
  beat_addr_t       fetch_raddr;
  line_beat_t       beat_rdata;
  logic             beat_read;
  logic             streaming_q;
  beat_addr_t       want_held;
  beat_addr_t       want;
  logic             want_valid;
  logic             current_speculative_q;
  held_beat_t       recent_q;
  logic             recent_valid_q;
  held_beat_t       middle_q;
  logic             middle_valid_q;
  held_beat_t       older_q;
  logic             older_valid_q;
  held_beat_t       fetched_q             [2];
  logic       [1:0] fetched_count_q;
  logic             fetch_inflight_q;
  beat_addr_t       fetch_inflight_addr_q;
  beat_ptr_t        fetch_distance;
  logic             fetch_in_sync;
  logic             from_fetched;
  logic             from_landing;
  logic             from_middle;
  logic             from_older;
  logic             from_recent;
  logic             candidate_any;
  line_beat_t       candidate;
  logic             start_ready;
  logic             ahead_wait;
  logic             beat_take;
  logic             speculative_now;

  assign claim_head = claim_head_i;
  assign claim_head_valid = claim_head_valid_i;
  assign claim_count_q = claim_count_i;
  assign beat_rdata = beat_rdata_i;

  assign want = streaming_q ? want_held : claim_head.start;
  assign want_valid = streaming_q || claim_head_valid;

  // Drop dead head claims
  assign claim_head_dead = claim_head.epoch != epoch_i ||
      (slot_resolved_i[claim_head.slot] && !slot_ok_i[claim_head.slot]);
  assign claim_drop = !streaming_q && claim_head_valid && claim_head_dead;

  // Find the wanted beat
  assign fetch_in_sync = fetched_count_q != '0 ? fetched_q[0].addr == want :
      (fetch_inflight_q ? fetch_inflight_addr_q == want :
      (fetch_addr == want || (middle_valid_q && middle_q.addr == want) ||
      (older_valid_q && older_q.addr == want) || (recent_valid_q && recent_q.addr == want)));
  assign from_fetched = fetched_count_q != '0 && fetched_q[0].addr == want;
  assign from_landing = fetched_count_q == '0 && fetch_inflight_q && fetch_inflight_addr_q == want;
  assign from_middle = !from_fetched && !from_landing && middle_valid_q && middle_q.addr == want;
  assign from_older = !from_fetched && !from_landing && !from_middle && older_valid_q &&
      older_q.addr == want;
  assign from_recent = !from_fetched && !from_landing && !from_middle && !from_older &&
      recent_valid_q && recent_q.addr == want;
  assign candidate_any = from_fetched || from_landing || from_middle || from_older || from_recent;
  assign candidate = from_fetched ? fetched_q[0].beat : (from_landing ? beat_rdata :
      (from_middle ? middle_q.beat : (from_older ? older_q.beat : recent_q.beat)));

  // Hold a message beyond a gap until it is released
  assign ahead_wait = claim_head.cls == CLS_AHEAD && !ahead_released_i;

  assign start_ready = !streaming_q && claim_head_valid && !claim_head_dead && !ahead_wait;
  assign speculative_now = !slot_resolved_i[claim_head.slot] || slot_spec_sent_i[claim_head.slot];

  // Offer the head claim, and the entry being answered while the queue is empty
  assign beat_valid_o = want_valid && candidate_any && (streaming_q || start_ready);
  assign beat_through_o = !streaming_q && !claim_head_valid && !claim_head_dead && candidate_any;
  assign beat_start_o = !streaming_q;
  assign beat_top_o = claim_head.cls != CLS_FILL;
  assign beat_ticket_o = claim_head.ticket;
  assign beat_owner_o = slot_spec_sent_i[claim_head.slot];
  assign beat_take = grant_i || through_take_i;
  assign spec_mark = grant_i && beat_start_o && speculative_now;

  always_comb begin
    beat_o                        = '0;
    beat_o.first                  = candidate.first;
    beat_o.last                   = candidate.last;
    beat_o.data                   = candidate.data;
    beat_o.desc.seq               = claim_head.seq;
    beat_o.desc.ingress_time      = claim_head.ingress_time;
    beat_o.desc.source            = SOURCE;
    // Take the low length bits from the beat, which differ only on the closing beat of a record
    // cut short by its frame, where they give the bytes that beat holds
    beat_o.desc.len               = {claim_head.len[MSG_LEN_WIDTH-1:4], candidate.tail};
    beat_o.desc.frame             = claim_head.frame;
    beat_o.desc.epoch             = claim_head.epoch;
    beat_o.desc.cls               = claim_head.cls;
    beat_o.desc.flags.speculative = streaming_q ? current_speculative_q : speculative_now;
    beat_o.desc.flags.aborted     = candidate.aborted;
  end

  // Pop the head on the queued grant alone, since a fill leaving at once never enters the queue
  assign claim_pop = (grant_i && candidate.last) || claim_drop;

  // Next wanted beat, for a take with and without a claim pushed, and without a take
  beat_addr_t want_step;
  beat_addr_t want_pushed;
  beat_addr_t want_alone;
  beat_addr_t want_kept;

  assign want_step = want + 1'b1;
  assign want_pushed = !candidate.last ? want_step : (claim_count_q >= 3'd2 ? claim_next_start_i :
      (claim_count_q == 3'd1 ? claim_push_start_i : want_step));
  assign want_alone = !candidate.last ? want_step :
      (claim_count_q >= 3'd2 ? claim_next_start_i : want_step);
  assign want_kept = !claim_drop ? want : (claim_count_q >= 3'd2 ? claim_next_start_i :
      claim_push_start_i);

  // Keep the next wanted beat for each outcome of the answer
  // The push and a fill leaving at once follow the answer late, so they only go into the
  // outcome flops, and the outcome is picked with plain gates at the start of the next cycle.
  // A fill leaving at once goes on to its next beat.
  localparam int unsigned Through = 0;
  localparam int unsigned Pushed = 1;
  localparam int unsigned Alone = 2;

  beat_addr_t want_option     [3];
  beat_addr_t want_option_q   [3];
  beat_addr_t fetch_option    [3];
  beat_addr_t fetch_option_q  [3];
  beat_addr_t raddr_option_q  [3];
  logic       through_q;
  logic       pushed_q;
  logic       pick_through;
  logic       pick_pushed;
  logic       pick_alone;

  assign want_option[Through] = want_step;
  assign want_option[Pushed] = grant_i ? want_pushed : want_kept;
  assign want_option[Alone] = grant_i ? want_alone : want_kept;

  assign pick_through = through_q;
  assign pick_pushed = !through_q && pushed_q;
  assign pick_alone = !through_q && !pushed_q;

  function automatic beat_addr_t pick_option(beat_addr_t options[3]);
    return ({LINE_ADDR_WIDTH{pick_through}} & options[Through]) |
        ({LINE_ADDR_WIDTH{pick_pushed}} & options[Pushed]) |
        ({LINE_ADDR_WIDTH{pick_alone}} & options[Alone]);
  endfunction

  assign want_held = pick_option(want_option_q);
  assign fetch_addr = pick_option(fetch_option_q);
  assign fetch_raddr = pick_option(raddr_option_q);

  // Fetch ahead from the beat buffer, skipping the beat that the just-written path will offer
  assign fetch_distance = {1'b0, write_addr_i - fetch_addr};
  assign beat_read = want_valid && fetch_in_sync && !from_middle && !from_older && !from_recent &&
      (32'(fetched_count_q) + 32'(fetch_inflight_q)) < 2 &&
      fetch_distance != '0 && fetch_distance <= beats_used_i &&
      !(recent_valid_q && recent_q.addr == fetch_addr) &&
      !(middle_valid_q && middle_q.addr == fetch_addr) &&
      !(older_valid_q && older_q.addr == fetch_addr);

  // Move the fetch address to the wanted beat out of sync, else step it past each read
  logic       fetch_resync;
  beat_addr_t fetch_kept;

  assign fetch_resync = !fetch_in_sync || !want_valid ||
      (!beat_read && (from_middle || from_older || from_recent) && grant_i);
  assign fetch_kept = beat_read ? fetch_addr + 1'b1 : fetch_addr;

  for (genvar option = 0; option < 3; option++) begin : g_fetch_option
    assign fetch_option[option] = fetch_resync ? want_option[option] : fetch_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q           <= 1'b0;
      through_q             <= 1'b0;
      pushed_q              <= 1'b0;
      current_speculative_q <= 1'b0;
      recent_valid_q        <= 1'b0;
      middle_valid_q        <= 1'b0;
      older_valid_q         <= 1'b0;
      fetched_count_q       <= '0;
      fetch_inflight_q      <= 1'b0;
      fetch_inflight_addr_q <= '0;
      for (int option = 0; option < 3; option++) begin
        want_option_q[option]  <= '0;
        fetch_option_q[option] <= '0;
        raddr_option_q[option] <= '0;
      end
    end else begin
      if (beat_take) begin
        streaming_q <= !candidate.last;
        if (beat_start_o) begin
          current_speculative_q <= speculative_now;
        end
      end

      // Take the answer's outcome straight into flops
      through_q <= through_take_i;
      pushed_q  <= claim_push_i;
      for (int option = 0; option < 3; option++) begin
        want_option_q[option]  <= want_option[option];
        fetch_option_q[option] <= fetch_option[option];
        raddr_option_q[option] <= fetch_option[option];
      end

      // Keep the three newest beats
      recent_valid_q <= written_i;
      middle_valid_q <= recent_valid_q;
      older_valid_q <= middle_valid_q;

      if (!fetch_in_sync || !want_valid) begin
        fetched_count_q  <= '0;
        fetch_inflight_q <= 1'b0;
      end else begin
        fetch_inflight_q <= beat_read;
        fetch_inflight_addr_q <= fetch_addr;
        fetched_count_q <= fetched_count_q + 2'(fetch_inflight_q && !(from_landing && grant_i)) -
            2'(from_fetched && grant_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    recent_q.addr <= written_addr_i;
    recent_q.beat <= written_beat_i;
    middle_q      <= recent_q;
    older_q       <= middle_q;
    if (fetch_in_sync && want_valid) begin
      if (from_fetched && grant_i) begin
        fetched_q[0] <= fetched_q[1];
        if (fetch_inflight_q) begin
          fetched_q[fetched_count_q[1]].addr <= fetch_inflight_addr_q;
          fetched_q[fetched_count_q[1]].beat <= beat_rdata;
        end
      end else if (fetch_inflight_q && !(from_landing && grant_i)) begin
        fetched_q[fetched_count_q[0]].addr <= fetch_inflight_addr_q;
        fetched_q[fetched_count_q[0]].beat <= beat_rdata;
      end
    end
  end


  assign claim_pop_o   = claim_pop;
  assign spec_mark_o   = spec_mark;
  assign spec_through_o = through_take_i && speculative_now;
  assign streaming_o   = streaming_q;
  assign start_taken_o = beat_take && beat_start_o;
  assign beat_read_o   = beat_read;
  assign beat_raddr_o  = fetch_raddr;

  // Checks
  `GFH_ASSERT(grant_only_when_offered, grant_i |-> beat_valid_o)
  `GFH_ASSERT(through_only_when_offered, through_take_i |-> beat_through_o && !grant_i)
  `GFH_ASSERT(through_into_empty_queue, beat_through_o |-> !beat_valid_o)
  `GFH_ASSERT(message_beats_in_order, beat_take && streaming_q |-> !candidate.first)
  `GFH_ASSERT(message_starts_first, beat_take && !streaming_q |-> candidate.first)
  `GFH_ASSERT(fetch_copy_matches, fetch_raddr == fetch_addr)
  `GFH_ASSERT(fetch_within_two, 32'(fetched_count_q) + 32'(fetch_inflight_q) <= 2)
  `GFH_ASSERT(tail_of_length, beat_take && !(candidate.aborted && candidate.last) |->
                                  candidate.tail == claim_head.len[3:0])
  `GFH_ASSERT_KNOWN(beat_valid_known, beat_valid_o)

endmodule
