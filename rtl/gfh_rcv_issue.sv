// Request issue pipeline

module gfh_rcv_issue
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned WINDOW = HOLD_WINDOW,
    parameter int unsigned ENTRY_WIDTH = $clog2(ENTRIES),
    parameter int unsigned TOKEN_WIDTH = COUNT_WIDTH + 1,
    parameter int unsigned RESERVE_WIDTH = COUNT_WIDTH + $clog2(ENTRIES) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cancel_i,
    input logic recovering_i,
    input logic taking_offers_i,

    // Pacing and the request header
    input logic     [              3:0] pace_outstanding_i,
    input logic     [             15:0] pace_burst_i,
    input logic     [  TOKEN_WIDTH-1:0] tokens_i,
    input logic     [RESERVE_WIDTH-1:0] admission_i,
    input logic     [$clog2(HOLD_CELLS + 1)-1:0] reach_i,
    input seq_t                         next_i,
    input server_t                      server_i,
    input session_t                     session_i,
    input epoch_t                       epoch_i,
    input logic     [             31:0] gap_wait_i,
    input logic                         output_stalled_i,

    // Gap offers
    input  logic       offer_valid_i,
    output logic       offer_ready_o,
    input  seq_range_t offer_i,

    // Request table
    input logic      [    ENTRIES-1:0]       valid_i,
    input logic      [    ENTRIES-1:0]       in_flight_i,
    input seq_t      [    ENTRIES-1:0]       req_first_i,
    input count_t    [    ENTRIES-1:0]       req_count_i,
    input logic      [    ENTRIES-1:0]       low_valid_i,
    input logic      [    ENTRIES-1:0]       lost_pending_i,
    input seq_t      [    ENTRIES-1:0]       req_last_i,
    input logic      [    ENTRIES-1:0]       high_valid_i,
    input seq_t      [    ENTRIES-1:0]       high_first_i,
    input seq_t      [    ENTRIES-1:0]       high_last_i,
    input rcv_meta_t [    ENTRIES-1:0]       high_meta_i,
    input logic      [    ENTRIES-1:0]       level_due_i,
    input rcv_meta_t [    ENTRIES-1:0]       meta_i,
    input logic      [    ENTRIES-1:0]       merge_valid_i,
    input seq_t      [    ENTRIES-1:0]       merge_last_i,
    input rcv_meta_t [    ENTRIES-1:0]       merge_meta_i,
    input seq_t      [    ENTRIES-1:0]       low_first_i,
    input seq_t      [    ENTRIES-1:0]       low_last_i,
    input logic      [    ENTRIES-1:0][15:0] age_i,
    input logic      [    ENTRIES-1:0]       covers_next_i,
    input logic                              next_held_i,
    input logic                              next_due_i,
    input server_t                           next_server_i,
    input logic      [ENTRY_WIDTH-1:0]       next_owner_i,
    input logic                              own_valid_i,
    input seq_range_t                        own_range_i,
    input rcv_meta_t                         own_meta_i,
    input logic                              split_i,
    input logic      [  ENTRY_WIDTH:0]       in_flight_count_i,
    input logic      [  ENTRY_WIDTH:0]       free_count_i,
    input logic                              free_exists_i,
    input logic      [ENTRY_WIDTH-1:0]       free_index_i,

    // Parts of a retry range, or of a fresh part that has waited
    output logic       expand_o,
    output logic       expand_fresh_o,
    output logic       expand_level_o,
    output seq_range_t expand_range_o,
    input  logic       result_valid_i,
    input  logic       result_any_i,
    input  logic       result_multi_i,
    input  seq_range_t result_first_i,
    input  seq_range_t result_last_i,

    // Listed parts from next
    output logic       scan_o,
    output seq_range_t scan_range_o,
    input  logic       scan_taken_i,
    input  logic       scan_end_i,
    input  logic       scan_valid_i,

    // Requests
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output request_t req_o,

    // Writes to the request table
    output logic                         allocate_o,
    output logic       [ENTRY_WIDTH-1:0] write_slot_o,
    output logic                         from_fresh_o,
    output logic                         from_bottom_o,
    output logic                         from_level_o,
    output logic                         borrow_o,
    output seq_t                         write_first_o,
    output count_t                       count_o,
    output rcv_meta_t                    write_meta_o,
    output logic                         finish_o,
    output seq_t                         finish_last_o,
    output logic                         finish_spent_o,
    output seq_t                         rest_first_o,
    output seq_t                         rest_last_o,
    output logic                         no_parts_o,
    output logic                         blocked_o,
    output logic                         park_o,
    output seq_range_t                   park_range_o,
    output rcv_meta_t                    park_meta_o,
    output logic                         move_o,
    output logic       [ENTRY_WIDTH-1:0] move_slot_o,
    output logic       [    ENTRIES-1:0] owns_o,
    output logic                         bottom_o,
    output logic       [ENTRY_WIDTH-1:0] hold_slot_o,
    output logic                         idle_o,
    output logic                         busy_o
);

  `include "gfh_assert.svh"

  localparam int unsigned AttemptWidth = $bits(meta_i[0].attempts);

  // Ranges an entry owns besides its request in flight
  localparam int unsigned OwnedLow = 0;
  localparam int unsigned OwnedHigh = 1;
  localparam int unsigned OwnedLost = 2;
  localparam int unsigned OwnedKinds = 3;

  // Ranges that limit a part's count: the request range, in flight or being declared lost, the
  // retry work and the next level
  localparam int unsigned RoomRequest = 0;
  localparam int unsigned RoomLow = 1;
  localparam int unsigned RoomHigh = 2;
  localparam int unsigned RoomKinds = 3;

  // Room from a start to a range's first sequence, saturated to a count
  function automatic count_t room_of(logic valid, logic [31:0] distance);
    return (!valid || distance[31] || distance[31:16] != '0) ? '1 : count_t'(distance);
  endfunction

  typedef enum logic [3:0] {
    ISSUE_IDLE     = 4'd0,
    ISSUE_QUERY    = 4'd1,
    ISSUE_OFFSET   = 4'd2,
    ISSUE_LENGTH   = 4'd3,
    ISSUE_COUNT    = 4'd4,
    ISSUE_CLAMP    = 4'd5,
    ISSUE_TOP_LOW  = 4'd6,
    ISSUE_TOP_HIGH = 4'd7,
    ISSUE_SEND     = 4'd8,
    ISSUE_LOW      = 4'd9,
    ISSUE_HIGH     = 4'd10
  } issue_e;

  // A retry range sends its lowest part from its own entry, and its highest part from a free one.
  // A next level over next goes from its own entry as a lowest part. The part at next found by a
  // scan goes from a free entry or a borrowed slot.
  typedef enum logic [1:0] {
    SOURCE_FRESH  = 2'd0,
    SOURCE_BOTTOM = 2'd1,
    SOURCE_TOP    = 2'd2,
    SOURCE_NEXT   = 2'd3
  } source_e;

  typedef enum logic [2:0] {
    LANE_WAIT   = 3'd0,
    LANE_ASK    = 3'd1,
    LANE_ANSWER = 3'd2,
    LANE_CHECK  = 3'd3,
    LANE_ARMED  = 3'd4,
    LANE_MOVE   = 3'd5
  } lane_e;

  logic                     below_limit;
  logic   [    ENTRIES-1:0] bottom_ready;
  logic   [    ENTRIES-1:0] top_ready;
  logic   [    ENTRIES-1:0] was_in_flight_q;
  logic   [    ENTRIES-1:0] issue_owns;
  logic                     allocate;
  logic                     park;
  logic                     park_open;
  count_t                   count_q;
  logic   [ENTRY_WIDTH-1:0] issue_slot_q;

  // Register what the pipeline picks from. Only the pipeline allocates, at least three cycles
  // before it picks again, so a stale view errs on the safe side.
  logic                     free_exists_q;
  logic                     free_spare_q;
  logic   [ENTRY_WIDTH-1:0] free_index_q;
  logic                     borrow_exists_q;
  logic   [ENTRY_WIDTH-1:0] borrow_index_q;
  logic   [    ENTRIES-1:0] idle_slots;

  // Slots with no request in flight
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      idle_slots[entry] = valid_i[entry] && !in_flight_i[entry] && !lost_pending_i[entry] &&
          !issue_owns[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_limit     <= 1'b0;
      free_exists_q   <= 1'b0;
      free_spare_q    <= 1'b0;
      free_index_q    <= '0;
      borrow_exists_q <= 1'b0;
      borrow_index_q  <= '0;
      bottom_ready    <= '0;
      top_ready       <= '0;
      was_in_flight_q <= '0;
    end else begin
      borrow_exists_q <= idle_slots != '0 && !allocate;
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (idle_slots[entry]) borrow_index_q <= ENTRY_WIDTH'(entry);
      end
      below_limit   <= in_flight_count_i < (ENTRY_WIDTH + 1)'(pace_outstanding_i) && !allocate;
      free_exists_q <= free_exists_i && !allocate && !split_i && !park;
      free_spare_q  <= free_count_i > (ENTRY_WIDTH + 1)'(1) && !allocate && !split_i && !park;
      free_index_q  <= free_index_i;
      // Take retry work a cycle after its request ended, so the next level that the timeout
      // leaves is seen over next first
      was_in_flight_q <= in_flight_i;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        bottom_ready[entry] <= valid_i[entry] && low_valid_i[entry] && !in_flight_i[entry] &&
            !was_in_flight_q[entry] && !lost_pending_i[entry] && !issue_owns[entry];
        top_ready[entry] <= in_flight_i[entry] && low_valid_i[entry] && !issue_owns[entry];
      end
    end
  end

  // Issue pipeline
  issue_e                                             issue_q;
  source_e                                            source_q;
  logic       [ENTRY_WIDTH-1:0]                       hold_slot_q;
  logic       [ENTRY_WIDTH-1:0]                       rotate_q;
  logic                                               hold_blocked_q;
  logic                                               fresh_blocked_q;
  seq_range_t                                         fresh_q;
  logic                                               fresh_valid_q;
  logic                                               fresh_available;
  seq_range_t                                         part_q;
  logic                                               part_single_q;
  rcv_meta_t                                          issue_meta_q;
  seq_t                                               issue_next_q;
  logic       [           31:0]                       first_offset_q;
  logic       [           31:0]                       last_offset_q;
  seq_t                                               issue_first_q;
  logic       [           31:0]                       span_q;
  logic                                               count_zero_q;
  logic       [           31:0]                       window_room_q;
  logic                                               covers_next_q;
  count_t                                             limit_part_q;
  count_t                                             limit_pace_q;
  count_t                                             limit_cells_q;
  count_t                                             limit_guard_q;
  logic                                               cells_bind_q;
  logic       [           31:0]                       merge_offset_q;
  logic       [           31:0]                       merge_first_q;
  logic                                               merge_beyond_q;
  logic                                               merge_hit;
  logic                                               own_holds_q;
  logic       [           31:0]                       own_offset_q;
  logic                                               own_beyond_q;
  rcv_meta_t                                          own_meta_q;
  logic                                               own_hit;
  logic                                               clamped_q;
  logic                                               room_bind_q;
  logic       [           31:0]                       flight_offset_q [ENTRIES];
  logic                                               inside_q;
  logic       [    ENTRIES-1:0][OwnedKinds-1:0][31:0] owned_first_q;
  logic       [    ENTRIES-1:0][OwnedKinds-1:0][31:0] owned_last_q;
  count_t     [    ENTRIES-1:0][ RoomKinds-1:0]       room_next_q;
  count_t     [    ENTRIES-1:0][ RoomKinds-1:0]       room_part_q;
  logic       [    ENTRIES-1:0][OwnedKinds-1:0]       owned_pick_q;
  logic       [    ENTRIES-1:0][OwnedKinds-1:0]       owned_valid_q;
  logic       [    ENTRIES-1:0]                       flight_valid_q;
  logic                                               owned_inside_q;
  seq_t                                               skip_next_q;
  logic                                               skip_beyond_q;
  logic       [           31:0]                       fresh_offset_q;
  seq_range_t                                         park_part_q;
  seq_t                                               park_next_q;
  logic                                               park_whole_q;
  logic                                               guard_bind_q;
  logic                                               fresh_guarded_q;
  count_t                                             room_q          [ENTRIES];
  count_t                                             guard_room;
  logic       [    ENTRIES-1:0]                       span_below;
  logic       [    ENTRIES-1:0]                       burst_below;
  logic       [    ENTRIES-1:0]                       room_zero;
  logic                                               span_fits;
  logic                                               burst_fits;
  logic                                               guard_veto;
  logic       [           32:0]                       last_low_q;
  logic       [           32:0]                       after_low_q;
  logic       [           32:0]                       before_low_q;
  logic                                               consumed_q;
  logic       [  ENTRY_WIDTH:0]                       issue_limit_q;
  logic                                               hold_pick;
  logic       [ENTRY_WIDTH-1:0]                       hold_pick_slot;
  logic                                               hold_pick_top;
  logic                                               hold_pick_level;
  logic                                               level_q;
  logic                                               select_hold;
  logic                                               select_fresh;
  logic                                               from_hold;
  count_t                                             count_limit;

  assign fresh_available = fresh_valid_q || offer_valid_i;
  assign from_hold = source_q == SOURCE_BOTTOM || source_q == SOURCE_TOP;

  // Age of the fresh part. An offer can wait behind the part before it for a long time, and a
  // line may fill its range meanwhile, so a part that has waited is first checked against the
  // gap table and only its listed parts are sent.
  logic [4:0] offer_age_q;
  logic [4:0] fresh_age_q;
  logic       fresh_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_age_q <= '0;
      fresh_age_q <= '0;
    end else begin
      if (!offer_valid_i || offer_ready_o) offer_age_q <= '0;
      else if (!offer_age_q[4]) offer_age_q <= offer_age_q + 5'd1;
      if (offer_ready_o) fresh_age_q <= offer_age_q;
      else if (fresh_valid_q && !fresh_age_q[4]) fresh_age_q <= fresh_age_q + 5'd1;
    end
  end

  assign fresh_stale = fresh_valid_q && fresh_age_q[4];

  // Sequence of each entry's retry work, as an offset from next. The offsets only order the
  // work, so they take next a cycle late rather than from the input.
  logic [31:0] order_next_q;
  logic [31:0] offset_q     [ENTRIES];
  logic [31:0] reach_q      [ENTRIES];
  logic [31:0] level_offset_q[ENTRIES];
  logic [31:0] level_reach_q [ENTRIES];

  always_ff @(posedge clk_i) begin
    order_next_q <= next_i[31:0];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      offset_q[entry]       <= low_first_i[entry][31:0] - order_next_q;
      reach_q[entry]        <= low_last_i[entry][31:0] - order_next_q;
      level_offset_q[entry] <= high_first_i[entry][31:0] - order_next_q;
      level_reach_q[entry]  <= high_last_i[entry][31:0] - order_next_q;
    end
  end

  // Next level over next. Its entry sends none of its retry work above next, so the entry's own
  // slot is free for the level once its backoff has passed, and the level then goes from that
  // slot ahead of all other work.
  logic [ENTRIES-1:0] level_at_next_q;
  logic [ENTRIES-1:0] level_ready_q;
  logic [ENTRIES-1:0] level_go;
  logic [ENTRIES-1:0] bottom_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_at_next_q <= '0;
      level_ready_q   <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        level_at_next_q[entry] <= valid_i[entry] && high_valid_i[entry] &&
            (level_offset_q[entry][31] || level_offset_q[entry] == '0) &&
            !level_reach_q[entry][31];
        level_ready_q[entry] <= level_due_i[entry] && level_at_next_q[entry] &&
            low_valid_i[entry] && !in_flight_i[entry] && !issue_owns[entry];
      end
    end
  end

  assign level_go  = level_ready_q & level_due_i;
  assign bottom_go = bottom_ready & ~level_at_next_q;

  // Retry work whose range holds next, and whether the last request slot is kept for it. The
  // slot is kept while no request in flight covers next, so parts above next leave it free. A
  // next level over next in its backoff keeps no slot.
  logic [ENTRIES-1:0] at_next_q;
  logic               keep_slot_q;
  logic               spare_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_next_q    <= '0;
      keep_slot_q  <= 1'b0;
      spare_slot_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        at_next_q[entry] <= (offset_q[entry][31] || offset_q[entry] == '0) && !reach_q[entry][31];
      end
      keep_slot_q <= (at_next_q & valid_i & low_valid_i & ~lost_pending_i) != '0 &&
          (covers_next_i & in_flight_i) == '0;
      spare_slot_q <= in_flight_count_i + (ENTRY_WIDTH + 1)'(1) <
          (ENTRY_WIDTH + 1)'(pace_outstanding_i) && !allocate;
    end
  end

  // Oldest retry work, and of work of one age the lowest sequence. Work whose range holds next
  // goes first, since its part needs no cells and older work above next can find a cell each
  // time hold frees one.
  logic [ENTRIES-1:0] hold_ready;
  logic [ENTRY_WIDTH-1:0] oldest_slot;
  logic oldest_valid;
  logic above_open;

  // A top part never lies at next, so it leaves the last free entry to a fresh part, which may.
  // A table filled with retry work that hold cells hold back would otherwise leave a gap listed
  // again at next with no entry to send it from.
  assign above_open = below_limit && (!keep_slot_q || spare_slot_q);
  assign hold_ready = (below_limit ? ((bottom_go & at_next_q) | level_go) : '0) |
      (above_open ? (bottom_go | (free_spare_q ? top_ready : '0)) : '0);

  // Compare every pair of keys at once rather than through a tree of compares and muxes, which
  // keeps the pick to one compare deep. An entry wins when it beats every other ready entry, and
  // of equal keys the lower index wins.
  always_comb begin
    logic [48:0] key[ENTRIES];
    logic [ENTRIES-1:0][ENTRIES-1:0] lower_first;
    logic [ENTRIES-1:0] wins;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      key[entry] = {at_next_q[entry] || level_ready_q[entry], age_i[entry], ~offset_q[entry]};
    end

    // Lower index of each pair goes first on a key at least as high
    lower_first = '0;
    for (int low = 0; low < ENTRIES; low++) begin
      for (int high = low + 1; high < ENTRIES; high++) begin
        lower_first[low][high] = key[low] >= key[high];
      end
    end

    for (int entry = 0; entry < ENTRIES; entry++) begin
      wins[entry] = hold_ready[entry];
      for (int other = 0; other < ENTRIES; other++) begin
        if (other < entry && hold_ready[other] && lower_first[other][entry]) wins[entry] = 1'b0;
        if (other > entry && hold_ready[other] && !lower_first[entry][other]) wins[entry] = 1'b0;
      end
    end
    oldest_slot = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (wins[entry]) oldest_slot = oldest_slot | ENTRY_WIDTH'(entry);
    end
    oldest_valid = hold_ready != '0;
  end

  // Register the oldest work. The pick reads it a cycle later and takes it only while its entry
  // is still ready, which keeps the wide key compares off the issue fields.
  logic [ENTRY_WIDTH-1:0] oldest_q;
  logic                   oldest_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q       <= '0;
      oldest_valid_q <= 1'b0;
    end else begin
      oldest_q       <= oldest_slot;
      oldest_valid_q <= oldest_valid;
    end
  end

  // Pick the oldest retry work. Once retry work finds no count, take the entries in turn until
  // one is sent, so the entry whose part lies at next and needs no cells is reached.
  logic turn_mode_q;

  always_comb begin
    logic [ENTRY_WIDTH-1:0] turn_slot;
    hold_pick = turn_mode_q ? hold_ready != '0 : oldest_valid_q && hold_ready[oldest_q];
    turn_slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (hold_ready[entry]) turn_slot = ENTRY_WIDTH'(entry);
    end
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (hold_ready[entry] && ENTRY_WIDTH'(entry) > rotate_q) turn_slot = ENTRY_WIDTH'(entry);
    end
    hold_pick_slot  = turn_mode_q ? turn_slot : oldest_q;
    hold_pick_level = level_go[hold_pick_slot];
    hold_pick_top   = !bottom_go[hold_pick_slot] && !hold_pick_level;
  end

  // Request at next. Parts that hold cells hold back can fill every entry and the offer path, and
  // a next level at next can wait behind a request in flight of its entry, so next is watched on
  // its own. Once next has stood GAP_WAIT and 1,024 cycles with no request in flight over it, no
  // retry range over it and no next level over it in its backoff, a next level over it whose
  // backoff is spent moves to a free entry, where it is retried at once. With no such level the gap
  // table is asked for the listed parts from next. A part at next found twice in a row, a wait
  // apart, is due by its own sighting as well, and no entry holds it. It goes out from a free
  // entry, or else from the slot of an entry with no request in flight, and owns nothing, so its
  // timeout only ends it.
  lane_e                        lane_q;
  logic                         lane_seen_q;
  logic                         lane_stale_q;
  seq_t                         lane_next_q;
  logic                         lane_moved_q;
  logic                         lane_covered_q;
  logic                         lane_held_q;
  logic                         lane_stalled_q;
  logic       [           32:0] lane_count_q;
  logic       [           32:0] lane_limit_q;
  logic                         lane_reached_q;
  seq_range_t                   lane_part_q;
  logic                         lane_any_q;
  server_t                      lane_server_q;
  seq_range_t                   scan_range_q;
  logic                         lane_restart;
  logic                         select_next_open;
  logic                         select_next;
  logic                         lane_move_open;
  logic                         lane_go;
  logic       [ENTRY_WIDTH-1:0] lane_owner_q;

  always_ff @(posedge clk_i) begin
    lane_next_q <= next_i;
    if (scan_valid_i) begin
      lane_part_q <= result_first_i;
      lane_any_q  <= result_any_i;
    end

    // Send to the server of a next level at next, else to the current one
    if (lane_q == LANE_CHECK) lane_server_q <= next_due_i ? next_server_i : server_i;
    if (lane_q == LANE_WAIT) begin
      scan_range_q.first <= lane_next_q;
      scan_range_q.last  <= lane_next_q + seq_t'(WINDOW) - seq_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_moved_q   <= 1'b1;
      lane_covered_q <= 1'b0;
      lane_held_q    <= 1'b0;
      lane_stalled_q <= 1'b0;
      lane_limit_q   <= '1;
      lane_reached_q <= 1'b0;
    end else begin
      lane_moved_q   <= next_i[SEQ_HALF-1:0] != lane_next_q[SEQ_HALF-1:0];
      lane_covered_q <= (covers_next_i & in_flight_i) != '0;
      lane_held_q    <= next_held_i;
      lane_stalled_q <= output_stalled_i;
      lane_limit_q   <= 33'(gap_wait_i) + 33'd1024;
      lane_reached_q <= lane_count_q >= lane_limit_q;
    end
  end

  // Take the cancel a cycle late, which keeps its late inputs off the wait count
  logic lane_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lane_cancel_q <= 1'b0;
    else lane_cancel_q <= cancel_i;
  end

  assign lane_restart = lane_cancel_q || !recovering_i || lane_moved_q || lane_covered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q       <= LANE_WAIT;
      lane_seen_q  <= 1'b0;
      lane_stale_q <= 1'b0;
      lane_count_q <= '0;
      lane_owner_q <= '0;
    end else begin
      unique case (lane_q)
        LANE_WAIT: begin
          // Leave a due next level that finds no free entry to its own entry, which sends it
          if (lane_reached_q && lane_count_q != '0) begin
            if (!next_due_i) lane_q <= LANE_ASK;
            else if (free_exists_q) lane_q <= LANE_MOVE;
            lane_owner_q <= next_owner_i;
            lane_count_q <= '0;
          end else if (!lane_stalled_q && !lane_held_q) begin
            lane_count_q <= lane_count_q + 33'd1;
          end
        end
        LANE_ASK: begin
          if (scan_taken_i) begin
            lane_q       <= LANE_ANSWER;
            lane_stale_q <= lane_restart;
          end
        end
        LANE_ANSWER: begin
          if (lane_restart) lane_stale_q <= 1'b1;
          if (scan_end_i) lane_q <= (scan_valid_i && !lane_stale_q) ? LANE_CHECK : LANE_WAIT;
        end
        LANE_CHECK: begin
          // Arm on the second sighting
          lane_seen_q <= lane_any_q && lane_part_q.first == lane_next_q && !lane_held_q;
          lane_q <= (lane_any_q && lane_part_q.first == lane_next_q && !lane_held_q &&
                     lane_seen_q) ? LANE_ARMED : LANE_WAIT;
        end
        LANE_ARMED: if (select_next_open) lane_q <= LANE_WAIT;
        LANE_MOVE: if (lane_move_open || !next_due_i || !free_exists_q) lane_q <= LANE_WAIT;
        default: lane_q <= LANE_WAIT;
      endcase

      // Start again when next moves or is covered. A scan already taken runs to its end.
      if (lane_restart) begin
        lane_seen_q  <= 1'b0;
        lane_count_q <= '0;
        if (lane_q != LANE_ANSWER && !(lane_q == LANE_ASK && scan_taken_i)) lane_q <= LANE_WAIT;
      end
    end
  end

  assign scan_o = lane_q == LANE_ASK;
  assign scan_range_o = scan_range_q;

  // The part at next goes before every other
  assign select_next_open = issue_q == ISSUE_IDLE && recovering_i && lane_q == LANE_ARMED &&
      below_limit && (free_exists_q || borrow_exists_q);
  assign select_next = select_next_open && !cancel_i;

  // The table opens the moved level whatever the cancel, which clears the entry after it
  assign lane_move_open = issue_q == ISSUE_IDLE && recovering_i && lane_q == LANE_MOVE &&
      free_exists_q;
  assign lane_go = select_next_open || lane_move_open;

  // An armed part at next takes the next slot that frees, and a next level over next is moved to
  // a free entry. Retry work above next that times out on refusals alone would otherwise take
  // each slot back as it frees.
  logic lane_armed;

  assign lane_armed = lane_go || lane_q == LANE_ARMED || lane_q == LANE_MOVE;

  // Retry work goes before fresh parts. Work that found no count gives one turn to the fresh
  // part, which may lie at next and need no cells. The cancel carries late inputs, so the pick
  // loads the pipeline's fields without it, and the cancel returns the pipeline to idle, where
  // those fields are not read.
  logic select_hold_open;
  logic select_fresh_open;

  assign select_hold_open = issue_q == ISSUE_IDLE && recovering_i && !park_open &&
      !lane_armed && hold_pick &&
      !(hold_blocked_q && fresh_available && free_exists_q && above_open);
  assign select_fresh_open = issue_q == ISSUE_IDLE && recovering_i && !park_open &&
      !lane_armed && fresh_available && free_exists_q && above_open &&
      (hold_ready == '0 || hold_blocked_q);
  assign select_hold = select_hold_open && !cancel_i;
  assign select_fresh = select_fresh_open && !cancel_i;

  // Park a fresh part that hold cells or the window hold back in a free entry as retry work, so
  // the offer behind it is taken. That offer may be a gap listed again at next, which needs no
  // cells, and hold frees no cell before next moves. One free entry is kept for the offer. Only
  // the part last checked is parked, and only when no other entry's range cuts it short, so the
  // parked range has no other owner.
  assign park_open = issue_q == ISSUE_IDLE && recovering_i && fresh_valid_q && fresh_blocked_q &&
      !fresh_guarded_q && offer_valid_i && free_spare_q && !lane_armed;
  assign park = park_open && !cancel_i;
  assign offer_ready_o = !fresh_valid_q && offer_valid_i && taking_offers_i;

  // Reach of hold from next. A part asks only for sequences that hold can store together with
  // every sequence between next and them, so messages far above next never take the cells that
  // the answers at next need. A top part is aligned to its end, which must lie within the reach.
  logic [31:0] reach_start;
  logic        beyond_reach;
  count_t      reach_count;

  assign reach_start = (source_q == SOURCE_TOP) ? last_offset_q :
      (first_offset_q[31] ? '0 : first_offset_q);
  assign beyond_reach = reach_start > 32'(reach_i);
  assign reach_count = (source_q == SOURCE_TOP || beyond_reach) ? '1 :
      count_t'(32'(reach_i) + 32'd1 - reach_start);

  // Smallest count limit
  always_comb begin
    count_t part_limit;
    count_t other_limit;
    part_limit  = (limit_part_q <= limit_guard_q) ? limit_part_q : limit_guard_q;
    other_limit = (limit_pace_q <= limit_cells_q) ? limit_pace_q : limit_cells_q;
    count_limit = (part_limit <= other_limit) ? part_limit : other_limit;
  end

  assign allocate = issue_q == ISSUE_SEND && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q         <= ISSUE_IDLE;
      source_q        <= SOURCE_FRESH;
      level_q         <= 1'b0;
      fresh_valid_q   <= 1'b0;
      hold_slot_q     <= '0;
      issue_slot_q    <= '0;
      rotate_q        <= '0;
      hold_blocked_q  <= 1'b0;
      fresh_blocked_q <= 1'b0;
      fresh_guarded_q <= 1'b0;
      turn_mode_q     <= 1'b0;
      issue_limit_q   <= '0;
    end else begin
      if (offer_ready_o) begin
        fresh_valid_q   <= 1'b1;
        fresh_blocked_q <= 1'b0;
      end
      if (park) begin
        fresh_blocked_q <= 1'b0;
        if (park_whole_q) fresh_valid_q <= 1'b0;
      end

      unique case (issue_q)
        ISSUE_IDLE: begin
          issue_limit_q <= (ENTRY_WIDTH + 1)'(pace_outstanding_i);
          if (select_next_open) begin
            issue_q      <= ISSUE_OFFSET;
            source_q     <= SOURCE_NEXT;
            level_q      <= 1'b0;
            hold_slot_q  <= free_exists_q ? free_index_q : borrow_index_q;
            issue_slot_q <= free_exists_q ? free_index_q : borrow_index_q;
          end else if (select_hold_open) begin
            issue_q      <= ISSUE_QUERY;
            source_q     <= hold_pick_top ? SOURCE_TOP : SOURCE_BOTTOM;
            level_q      <= hold_pick_level;
            hold_slot_q  <= hold_pick_slot;
            rotate_q     <= hold_pick_slot;
            issue_slot_q <= hold_pick_top ? free_index_q : hold_pick_slot;
          end else if (select_fresh_open) begin
            issue_q      <= fresh_stale ? ISSUE_QUERY : ISSUE_OFFSET;
            source_q     <= SOURCE_FRESH;
            level_q      <= 1'b0;
            issue_slot_q <= free_index_q;
          end
        end
        ISSUE_QUERY: begin
          if (result_valid_i) issue_q <= result_any_i ? ISSUE_OFFSET : ISSUE_IDLE;
          // Drop a fresh part of which nothing is listed any more
          if (result_valid_i && !result_any_i && source_q == SOURCE_FRESH) fresh_valid_q <= 1'b0;
        end
        ISSUE_OFFSET: issue_q <= ISSUE_LENGTH;
        ISSUE_LENGTH: begin
          // Drop a part below next
          if (last_offset_q[31]) begin
            issue_q <= ISSUE_IDLE;
            if (source_q == SOURCE_FRESH && part_single_q) fresh_valid_q <= 1'b0;
          end else begin
            issue_q <= ISSUE_COUNT;
          end
        end
        ISSUE_COUNT: issue_q <= ISSUE_CLAMP;
        ISSUE_CLAMP: begin
          if (count_zero_q) issue_q <= ISSUE_IDLE;
          else if (source_q == SOURCE_TOP) issue_q <= ISSUE_TOP_LOW;
          else issue_q <= ISSUE_SEND;
          hold_blocked_q <= from_hold && count_zero_q;
          if (source_q == SOURCE_FRESH) begin
            fresh_blocked_q <= count_zero_q && room_bind_q && !owned_inside_q;
            fresh_guarded_q <= guard_bind_q;
            if (owned_inside_q && skip_beyond_q) fresh_valid_q <= 1'b0;
          end
          if (from_hold) turn_mode_q <= count_zero_q;
        end
        ISSUE_TOP_LOW: issue_q <= ISSUE_TOP_HIGH;
        ISSUE_TOP_HIGH: issue_q <= ISSUE_SEND;
        ISSUE_SEND: if (req_ready_i) issue_q <= ISSUE_LOW;
        ISSUE_LOW: issue_q <= ISSUE_HIGH;
        ISSUE_HIGH: begin
          issue_q <= ISSUE_IDLE;
          if (source_q == SOURCE_FRESH && consumed_q && part_single_q) fresh_valid_q <= 1'b0;
        end
        default: issue_q <= ISSUE_IDLE;
      endcase

      if (cancel_i) begin
        issue_q         <= ISSUE_IDLE;
        fresh_valid_q   <= 1'b0;
        hold_blocked_q  <= 1'b0;
        fresh_blocked_q <= 1'b0;
      end
    end
  end

  // Retry work, next levels and ranges being declared lost of the other entries. Each range has
  // one owner, so a part stops below such a range, and a fresh part that starts inside one moves
  // past it, since the owner asks for what is listed there. The entry whose work the pipeline
  // sends is left out. The flags are taken with the offsets, so a request that times out while
  // the part is checked still counts as in flight rather than being missed in both forms.
  logic [ENTRIES-1:0][OwnedKinds-1:0] owned_valid;

  // Issue datapath
  always_ff @(posedge clk_i) begin
    // Load the offer whenever no fresh part is held, which keeps the offer handshake off the wide
    // load enable
    if (!fresh_valid_q) fresh_q <= offer_i;

    // Keep the rest of a fresh part whose lower part is parked
    if (park && !park_whole_q) fresh_q.first <= park_next_q;

    unique case (issue_q)
      ISSUE_IDLE: begin
        part_q <= select_next_open ? lane_part_q : (fresh_valid_q ? fresh_q : offer_i);
        part_single_q <= 1'b1;
        issue_meta_q <= !select_hold_open ? '{
            server: server_i,
            attempts: AttemptWidth'(1),
            tried: SERVERS'(1) << server_i
        } : (hold_pick_level ? high_meta_i[hold_pick_slot] : meta_i[hold_pick_slot]);
        issue_next_q <= next_i;
      end
      ISSUE_QUERY: begin
        part_q        <= (source_q == SOURCE_TOP) ? result_last_i : result_first_i;
        part_single_q <= !result_multi_i;
        issue_next_q  <= next_i;
      end
      ISSUE_OFFSET: begin
        // Server of the part at next
        if (source_q == SOURCE_NEXT) begin
          issue_meta_q <= '{
              server: lane_server_q,
              attempts: AttemptWidth'(1),
              tried: SERVERS'(1) << lane_server_q
          };
        end
        first_offset_q <= part_q.first[31:0] - issue_next_q[31:0];
        fresh_offset_q <= fresh_q.last[31:0] - issue_next_q[31:0];
        last_offset_q  <= part_q.last[31:0] - issue_next_q[31:0];
        merge_offset_q <= merge_last_i[hold_slot_q][31:0] - issue_next_q[31:0];
        merge_first_q  <= part_q.first[31:0] - merge_last_i[hold_slot_q][31:0];
        merge_beyond_q <= $signed(merge_last_i[hold_slot_q][31:0] - part_q.last[31:0]) < 0;
        own_holds_q <= own_valid_i && $signed(own_range_i.first[31:0] - issue_next_q[31:0]) <= 0 &&
            $signed(own_range_i.last[31:0] - issue_next_q[31:0]) >= 0;
        own_offset_q <= own_range_i.last[31:0] - issue_next_q[31:0];
        own_beyond_q <= $signed(own_range_i.last[31:0] - part_q.last[31:0]) < 0;
        own_meta_q <= own_meta_i;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          flight_offset_q[entry] <= req_first_i[entry][31:0] - issue_next_q[31:0];
          flight_valid_q[entry] <= in_flight_i[entry];
          owned_valid_q[entry] <= owned_valid[entry];
          owned_first_q[entry][OwnedLow] <= low_first_i[entry][31:0] - issue_next_q[31:0];
          owned_last_q[entry][OwnedLow] <= low_last_i[entry][31:0] - issue_next_q[31:0];
          owned_first_q[entry][OwnedHigh] <= high_first_i[entry][31:0] - issue_next_q[31:0];
          owned_last_q[entry][OwnedHigh] <= high_last_i[entry][31:0] - issue_next_q[31:0];
          owned_first_q[entry][OwnedLost] <= req_first_i[entry][31:0] - issue_next_q[31:0];
          owned_last_q[entry][OwnedLost] <= req_last_i[entry][31:0] - issue_next_q[31:0];

          // Room to each range from next and from the part's first sequence. The length stage
          // takes the one that matches the start, which keeps the subtracts off the count.
          room_next_q[entry][RoomRequest] <= room_of(
              in_flight_i[entry] || owned_valid[entry][OwnedLost],
              req_first_i[entry][31:0] - issue_next_q[31:0]
          );
          room_part_q[entry][RoomRequest] <= room_of(
              in_flight_i[entry] || owned_valid[entry][OwnedLost],
              req_first_i[entry][31:0] - part_q.first[31:0]
          );
          room_next_q[entry][RoomLow] <= room_of(
              owned_valid[entry][OwnedLow], low_first_i[entry][31:0] - issue_next_q[31:0]
          );
          room_part_q[entry][RoomLow] <= room_of(
              owned_valid[entry][OwnedLow], low_first_i[entry][31:0] - part_q.first[31:0]
          );
          room_next_q[entry][RoomHigh] <= room_of(
              owned_valid[entry][OwnedHigh], high_first_i[entry][31:0] - issue_next_q[31:0]
          );
          room_part_q[entry][RoomHigh] <= room_of(
              owned_valid[entry][OwnedHigh], high_first_i[entry][31:0] - part_q.first[31:0]
          );
        end
      end
      ISSUE_LENGTH: begin
        // Start no lower than next
        issue_first_q <= first_offset_q[31] ? issue_next_q : part_q.first;
        covers_next_q <= source_q != SOURCE_TOP && (first_offset_q[31] || first_offset_q == '0);
        clamped_q <= own_hit ? own_beyond_q : (merge_hit && merge_beyond_q);
        if (own_hit) issue_meta_q <= own_meta_q;
        else if (merge_hit) issue_meta_q <= merge_meta_i[hold_slot_q];
        // A part with the own count starts at next, so nothing is taken off its span
        span_q <= ((merge_hit && merge_beyond_q && !own_hit) ? merge_offset_q :
            ((own_hit && own_beyond_q) ? own_offset_q : last_offset_q)) -
            (first_offset_q[31] ? '0 : first_offset_q);
        if (source_q == SOURCE_TOP) begin
          window_room_q <= (last_offset_q >= 32'(WINDOW)) ? '0 : '1;
        end else begin
          window_room_q <= first_offset_q[31] ? 32'(WINDOW) :
              (first_offset_q >= 32'(WINDOW) ? '0 : 32'(WINDOW) - first_offset_q);
        end
      end
      ISSUE_COUNT: begin
        // The room below the nearest request in flight joins the smallest limit a cycle later
        if (span_q < 32'(pace_burst_i) && span_fits) begin
          limit_part_q <= count_t'(span_q) + count_t'(1);
        end else begin
          limit_part_q <= burst_fits ? pace_burst_i : '1;
        end
        limit_guard_q <= guard_room;
        limit_pace_q <= (32'(tokens_i) < window_room_q) ? count_t'(tokens_i) :
            count_t'(window_room_q);
        // The first message of a part at next goes straight to the output, and the rest must
        // fit hold in whatever order they come
        if (admission_i >= RESERVE_WIDTH'(count_t'('1))) limit_cells_q <= reach_count;
        else if (count_t'(admission_i) + count_t'(covers_next_q) < reach_count) begin
          limit_cells_q <= count_t'(admission_i) + count_t'(covers_next_q);
        end else begin
          limit_cells_q <= reach_count;
        end
      end
      ISSUE_CLAMP: begin
        count_q <= count_limit;
        if (source_q == SOURCE_FRESH) begin
          park_part_q  <= part_q;
          park_next_q  <= part_q.last + seq_t'(1);
          park_whole_q <= last_offset_q == fresh_offset_q;
        end
        // Move a fresh part that starts in another entry's range past that range
        if (source_q == SOURCE_FRESH && owned_inside_q) fresh_q.first <= skip_next_q;
      end
      ISSUE_TOP_LOW: begin
        // Align the top part's end
        before_low_q <= 33'(part_q.last[31:0]) - 33'(count_q) + 33'd1;
      end
      ISSUE_TOP_HIGH: begin
        issue_first_q <= {
          part_q.last[SEQ_WIDTH-1:32] - (SEQ_WIDTH - 32)'(before_low_q[32]), before_low_q[31:0]
        };
      end
      ISSUE_SEND: begin
        last_low_q   <= 33'(issue_first_q[31:0]) + 33'(count_q) - 33'd1;
        after_low_q  <= 33'(issue_first_q[31:0]) + 33'(count_q);
        before_low_q <= 33'(issue_first_q[31:0]) - 33'd1;
        consumed_q   <= 32'(count_q) == span_q + 32'd1 && !clamped_q;
      end
      ISSUE_LOW: begin
        // Rest starts after the request
        if (source_q == SOURCE_FRESH && !(consumed_q && part_single_q)) begin
          fresh_q.first <= {
            issue_first_q[SEQ_WIDTH-1:32] + (SEQ_WIDTH - 32)'(after_low_q[32]), after_low_q[31:0]
          };
        end
      end
      default: ;
    endcase
  end

  // Requests in flight that the part would ask again. A gap that the gap table lists again next
  // to a requested one is offered again whole, so a part may start inside a request in flight
  // or run into one. A part that starts inside one waits until that request has ended, and any
  // other part stops below the first one above its start. A top part waits for every request in
  // flight inside it, since it is aligned to its end.
  always_ff @(posedge clk_i) begin
    if (issue_q == ISSUE_LENGTH) begin
      logic [31:0] start;
      start = first_offset_q[31] ? '0 : first_offset_q;
      inside_q <= 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [31:0] into;
        into = start - flight_offset_q[entry];
        if (flight_valid_q[entry] && into < 32'(req_count_i[entry])) inside_q <= 1'b1;
      end
    end
  end

  // Ranges owned by the other entries
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic other;
      other = !(from_hold && hold_slot_q == ENTRY_WIDTH'(entry));
      owned_valid[entry][OwnedLow] = other && valid_i[entry] && low_valid_i[entry];
      owned_valid[entry][OwnedHigh] = other && valid_i[entry] && high_valid_i[entry];
      owned_valid[entry][OwnedLost] = other && valid_i[entry] && lost_pending_i[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_q == ISSUE_LENGTH) begin
      logic [31:0] start;
      start = first_offset_q[31] ? '0 : first_offset_q;
      owned_inside_q <= 1'b0;
      owned_pick_q   <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int kind = 0; kind < OwnedKinds; kind++) begin
          logic holds_start;
          holds_start = owned_valid_q[entry][kind] && $signed(owned_first_q[entry][kind]) <=
              $signed(start) && $signed(owned_last_q[entry][kind]) >= $signed(start);
          if (holds_start) owned_inside_q <= 1'b1;
          owned_pick_q[entry][kind] <= holds_start;
        end
      end
    end
  end

  // Room of each entry above the start, the nearest of its ranges
  always_ff @(posedge clk_i) begin
    if (issue_q == ISSUE_LENGTH) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        count_t room;
        room = '1;
        for (int kind = 0; kind < RoomKinds; kind++) begin
          count_t candidate;
          candidate = first_offset_q[31] ? room_next_q[entry][kind] : room_part_q[entry][kind];
          if (candidate < room) room = candidate;
        end
        room_q[entry] <= room;
      end
    end
  end

  // End of the owned range that the start lies in
  always_ff @(posedge clk_i) begin
    if (issue_q == ISSUE_COUNT) begin
      seq_t        last;
      logic [31:0] last_offset;
      last = '0;
      last_offset = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (owned_pick_q[entry][OwnedLow]) begin
          last = last | low_last_i[entry];
          last_offset = last_offset | owned_last_q[entry][OwnedLow];
        end
        if (owned_pick_q[entry][OwnedHigh]) begin
          last = last | high_last_i[entry];
          last_offset = last_offset | owned_last_q[entry][OwnedHigh];
        end
        if (owned_pick_q[entry][OwnedLost]) begin
          last = last | req_last_i[entry];
          last_offset = last_offset | owned_last_q[entry][OwnedLost];
        end
      end
      skip_next_q   <= last + seq_t'(1);
      skip_beyond_q <= $signed(last_offset) >= $signed(fresh_offset_q);
    end
  end

  // Nearest request in flight or owned range above the start
  always_comb begin
    count_t level_room[2*ENTRIES];
    for (int entry = 0; entry < ENTRIES; entry++) level_room[ENTRIES+entry] = room_q[entry];
    for (int node = ENTRIES - 1; node >= 1; node--) begin
      level_room[node] = (level_room[2*node] < level_room[2*node+1]) ? level_room[2*node] :
          level_room[2*node+1];
    end
    level_room[0] = '0;
    guard_room = level_room[1];
  end

  // Compare the span and the burst with each entry's room in parallel, so the minimum above
  // feeds only a flop
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      span_below[entry]  = span_q < 32'(room_q[entry]);
      burst_below[entry] = pace_burst_i < room_q[entry];
      room_zero[entry]   = room_q[entry] == '0;
    end
  end

  assign span_fits = span_below == '1;
  assign burst_fits = burst_below == '1;
  assign guard_veto = inside_q || owned_inside_q || room_zero != '0 ||
      (source_q == SOURCE_TOP && !span_fits);

  always_ff @(posedge clk_i) begin
    if (issue_q == ISSUE_COUNT) begin
      cells_bind_q <= !covers_next_q && (admission_i == '0 || beyond_reach);
      room_bind_q <= window_room_q == '0 ||
          (!covers_next_q && (admission_i == '0 || beyond_reach)) || guard_veto;
      guard_bind_q <= guard_veto || !span_fits;
      count_zero_q <= pace_burst_i == '0 || tokens_i == '0 || window_room_q == '0 ||
          (!covers_next_q && (admission_i == '0 || beyond_reach)) || guard_veto;
    end
  end

  // A part of retry work or of a next level that starts at next goes with the own count of the
  // part at next, and stops where that part's range ends
  assign own_hit = source_q == SOURCE_BOTTOM && own_holds_q &&
      (first_offset_q[31] || first_offset_q == '0);

  // A part that starts in the range of a joined level goes with that level's attempts, and
  // stops where that range ends
  assign merge_hit = source_q == SOURCE_BOTTOM && !level_q && merge_valid_i[hold_slot_q] &&
      !merge_offset_q[31] && (merge_first_q[31] || merge_first_q == '0);

  assign req_valid_o = issue_q == ISSUE_SEND;
  assign req_o = '{
          session: session_i,
          first: issue_first_q,
          count: count_q,
          server: issue_meta_q.server,
          epoch: epoch_i
      };


  // Entry held by the pipeline, from the pick of retry work until the pipeline returns to idle.
  // It is kept one-hot in its own flops, because the held slot fans out to every wide pick of
  // the pipeline and would otherwise reach the table's level start through a long buffer chain.
  logic [ENTRIES-1:0] owns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owns_q <= '0;
    end else if (cancel_i) begin
      owns_q <= '0;
    end else if (select_hold) begin
      owns_q <= ENTRIES'(1) << hold_pick_slot;
    end else if (select_next) begin
      owns_q <= ENTRIES'(1) << (free_exists_q ? free_index_q : borrow_index_q);
    end else begin
      unique case (issue_q)
        ISSUE_QUERY: if (result_valid_i && !result_any_i) owns_q <= '0;
        ISSUE_LENGTH: if (last_offset_q[31]) owns_q <= '0;
        ISSUE_CLAMP: if (count_zero_q) owns_q <= '0;
        ISSUE_HIGH: owns_q <= '0;
        default: ;
      endcase
    end
  end

  assign issue_owns = owns_q;

  // Writes to the request table
  assign allocate_o = allocate;
  assign write_slot_o = issue_slot_q;
  assign from_fresh_o = source_q == SOURCE_FRESH || source_q == SOURCE_NEXT;
  assign from_bottom_o = source_q == SOURCE_BOTTOM;
  assign from_level_o = source_q == SOURCE_BOTTOM && level_q;
  assign borrow_o = source_q == SOURCE_NEXT;
  assign write_first_o = issue_first_q;
  assign count_o = count_q;
  assign write_meta_o = issue_meta_q;
  assign finish_o = issue_q == ISSUE_HIGH;
  assign finish_last_o = {
    issue_first_q[SEQ_WIDTH-1:32] + (SEQ_WIDTH - 32)'(last_low_q[32]), last_low_q[31:0]
  };
  assign finish_spent_o = consumed_q && part_single_q;
  assign rest_first_o = {
    issue_first_q[SEQ_WIDTH-1:32] + (SEQ_WIDTH - 32)'(after_low_q[32]), after_low_q[31:0]
  };
  assign rest_last_o = {
    issue_first_q[SEQ_WIDTH-1:32] - (SEQ_WIDTH - 32)'(before_low_q[32]), before_low_q[31:0]
  };
  assign no_parts_o = issue_q == ISSUE_QUERY && from_hold && result_valid_i && !result_any_i;
  assign blocked_o = issue_q == ISSUE_CLAMP && source_q == SOURCE_BOTTOM && !level_q &&
      count_zero_q && cells_bind_q;
  // The table opens the parked entry whatever the cancel, which clears the entry after it
  assign park_o = park_open;
  assign park_range_o = park_part_q;
  assign park_meta_o = '{
          server: server_i,
          attempts: AttemptWidth'(1),
          tried: SERVERS'(1) << server_i
      };
  assign owns_o = issue_owns;
  assign move_o = lane_move_open;
  assign move_slot_o = lane_owner_q;
  assign bottom_o = issue_q != ISSUE_IDLE && source_q == SOURCE_BOTTOM;
  assign hold_slot_o = hold_slot_q;
  assign expand_o = issue_q == ISSUE_QUERY;
  assign expand_fresh_o = source_q == SOURCE_FRESH;
  assign expand_level_o = from_level_o;
  assign expand_range_o = fresh_q;
  assign idle_o = issue_q == ISSUE_IDLE && !fresh_valid_q;
  assign busy_o = issue_q != ISSUE_IDLE;

  // With fewer than eight entries the top clamps the outstanding limit below four bits, so the
  // bits above the in-flight count width stay zero and are left unread.
  if (ENTRY_WIDTH + 1 < 4) begin : g_pace_high
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_pace;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_pace = ^pace_outstanding_i[3:ENTRY_WIDTH+1];
  end

  // Assertions
  `GFH_ASSERT(OutstandingRespected, allocate |-> in_flight_count_i < issue_limit_q)
  `GFH_ASSERT(RequestNonEmpty, req_valid_o |-> count_q != '0)
  `GFH_ASSERT_ONEHOT0(OneSelect, {select_hold, select_fresh, park, select_next, lane_move_open})
  `GFH_ASSERT(LanePartAtNext, select_next |-> lane_part_q.first <= lane_next_q)
  `GFH_ASSERT(OfferNotCancelled, offer_ready_o |-> !cancel_i)
  `GFH_ASSERT(
      OwnsHeld,
      owns_q == ((issue_q != ISSUE_IDLE && source_q != SOURCE_FRESH) ? ENTRIES'(1) << hold_slot_q : '0))
  `GFH_ASSERT_HANDSHAKE(RequestStable, req_valid_o, req_ready_i, req_o)

endmodule
