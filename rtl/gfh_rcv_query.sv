// Recovery gap table queries

module gfh_rcv_query
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned ENTRY_WIDTH = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cancel_i,

    // Request table
    input logic [    ENTRIES-1:0] valid_i,
    input logic [    ENTRIES-1:0] in_flight_i,
    input logic [    ENTRIES-1:0] dirty_i,
    input logic [    ENTRIES-1:0] lost_pending_i,
    input logic [    ENTRIES-1:0] req_tag_i,
    input seq_t [    ENTRIES-1:0] req_first_i,
    input seq_t [    ENTRIES-1:0] req_last_i,
    input seq_t [    ENTRIES-1:0] low_first_i,
    input seq_t [    ENTRIES-1:0] low_last_i,
    input seq_t [    ENTRIES-1:0] high_first_i,
    input seq_t [    ENTRIES-1:0] high_last_i,
    input logic                   expand_i,
    input logic [ENTRY_WIDTH-1:0] expand_slot_i,
    input logic                   expand_fresh_i,
    input logic                   expand_level_i,
    input seq_range_t             expand_range_i,

    // Listed parts from next
    input  logic       scan_i,
    input  seq_range_t scan_range_i,
    output logic       scan_taken_o,
    output logic       scan_end_o,
    output logic       scan_valid_o,

    // Listed parts of a range
    output logic       query_valid_o,
    input  logic       query_ready_i,
    output seq_range_t query_o,
    input  logic       answer_valid_i,
    output logic       answer_ready_o,
    input  logic       answer_part_i,
    input  seq_range_t answer_i,
    input  logic       answer_end_i,

    // Ranges declared lost
    output logic       lost_valid_o,
    input  logic       lost_ready_i,
    output seq_range_t lost_o,

    // Parts for the issue pipeline
    output logic       result_valid_o,
    output logic       result_any_o,
    output logic       result_multi_o,
    output seq_range_t result_first_o,
    output seq_range_t result_last_o,

    // Results for the request table
    output logic                   busy_o,
    output logic [ENTRY_WIDTH-1:0] slot_o,
    output logic                   tag_o,
    output logic                   clean_o,
    output logic                   lost_done_o,
    output logic                   dirty_take_o,
    output logic [ENTRY_WIDTH-1:0] dirty_slot_o
);

  `include "gfh_assert.svh"

  typedef enum logic [2:0] {
    QUERY_IDLE   = 3'd0,
    QUERY_SETUP  = 3'd1,
    QUERY_SEND   = 3'd2,
    QUERY_ANSWER = 3'd3
  } query_e;

  typedef enum logic [1:0] {
    ASK_DIRTY  = 2'd0,
    ASK_LOST   = 2'd1,
    ASK_EXPAND = 2'd2,
    ASK_SCAN   = 2'd3
  } ask_e;

  query_e                       query_q;
  ask_e                         ask_q;
  logic       [ENTRY_WIDTH-1:0] query_slot_q;
  logic                         query_tag_q;
  logic                         query_stale_q;
  logic                         query_found_q;
  seq_range_t                   query_range_q;
  logic                         answer_take;
  logic                         query_done;
  logic                         lost_valid_q;
  seq_range_t                   lost_q;
  logic                         ask_lost;
  logic                         ask_expand;
  logic                         ask_dirty;
  logic       [ENTRY_WIDTH-1:0] lost_slot;
  logic       [ENTRY_WIDTH-1:0] dirty_slot;
  logic                         result_valid_q;
  logic                         result_any_q;
  logic                         result_multi_q;
  seq_range_t                   result_first_q;
  seq_range_t                   result_last_q;
  logic                         expand_asked_q;
  logic       [    ENTRIES-1:0] dirty_mask;
  logic                         clean_q;
  logic                         scan_take;
  logic                         scan_end_q;
  logic                         scan_valid_q;

  // Losses, retry parts, retire checks
  always_comb begin
    dirty_mask = in_flight_i & dirty_i;
    lost_slot  = '0;
    dirty_slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (valid_i[entry] && lost_pending_i[entry]) lost_slot = ENTRY_WIDTH'(entry);
      if (dirty_mask[entry]) dirty_slot = ENTRY_WIDTH'(entry);
    end
    ask_lost   = (valid_i & lost_pending_i) != '0;
    ask_expand = expand_i && !expand_asked_q;
    ask_dirty  = dirty_mask != '0;
  end

  // A scan from next goes last
  assign scan_take = query_q == QUERY_IDLE && !cancel_i && !lost_valid_q && !ask_lost &&
      !ask_expand && !ask_dirty && scan_i;

  assign answer_ready_o = query_q == QUERY_ANSWER && !lost_valid_q;
  assign answer_take = answer_valid_i && answer_ready_o;
  assign query_done = answer_take && answer_end_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q        <= QUERY_IDLE;
      ask_q          <= ASK_DIRTY;
      scan_end_q     <= 1'b0;
      scan_valid_q   <= 1'b0;
      query_slot_q   <= '0;
      query_tag_q    <= 1'b0;
      query_stale_q  <= 1'b0;
      query_found_q  <= 1'b0;
      lost_valid_q   <= 1'b0;
      result_valid_q <= 1'b0;
      expand_asked_q <= 1'b0;
    end else begin
      result_valid_q <= 1'b0;
      scan_end_q     <= 1'b0;
      scan_valid_q   <= 1'b0;
      if (lost_valid_q && lost_ready_i) lost_valid_q <= 1'b0;
      if (!expand_i) expand_asked_q <= 1'b0;

      // Answers to a query that a cancel overtook are taken and dropped
      if (cancel_i && query_q != QUERY_IDLE) query_stale_q <= 1'b1;

      unique case (query_q)
        QUERY_IDLE: begin
          if (!cancel_i && !lost_valid_q && (ask_lost || ask_expand || ask_dirty || scan_i)) begin
            query_q       <= QUERY_SETUP;
            query_stale_q <= 1'b0;
            if (ask_lost) begin
              ask_q        <= ASK_LOST;
              query_slot_q <= lost_slot;
            end else if (ask_expand) begin
              ask_q          <= ASK_EXPAND;
              query_slot_q   <= expand_slot_i;
              expand_asked_q <= 1'b1;
            end else if (ask_dirty) begin
              ask_q        <= ASK_DIRTY;
              query_slot_q <= dirty_slot;
              query_tag_q  <= req_tag_i[dirty_slot];
            end else begin
              ask_q <= ASK_SCAN;
            end
          end
        end
        QUERY_SETUP: query_q <= QUERY_SEND;
        QUERY_SEND: begin
          if (query_ready_i) begin
            query_q       <= QUERY_ANSWER;
            query_found_q <= 1'b0;
          end
        end
        QUERY_ANSWER: begin
          if (answer_take && answer_part_i) begin
            query_found_q <= 1'b1;
            if (ask_q == ASK_LOST && !query_stale_q) lost_valid_q <= 1'b1;
          end
          if (query_done) begin
            query_q <= QUERY_IDLE;
            if (ask_q == ASK_EXPAND && !query_stale_q) result_valid_q <= 1'b1;
            if (ask_q == ASK_SCAN) begin
              scan_end_q   <= 1'b1;
              scan_valid_q <= !query_stale_q;
            end
          end
        end
        default:     query_q <= QUERY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (query_q == QUERY_SETUP) begin
      unique case (ask_q)
        ASK_EXPAND: begin
          if (expand_fresh_i) query_range_q <= expand_range_i;
          else if (expand_level_i) begin
            query_range_q <= '{high_first_i[query_slot_q], high_last_i[query_slot_q]};
          end else begin
            query_range_q <= '{low_first_i[query_slot_q], low_last_i[query_slot_q]};
          end
        end
        ASK_SCAN:   query_range_q <= scan_range_i;
        default:    query_range_q <= '{req_first_i[query_slot_q], req_last_i[query_slot_q]};
      endcase
    end
    if (query_q == QUERY_SEND) begin
      result_any_q   <= 1'b0;
      result_multi_q <= 1'b0;
    end
    if (answer_take && answer_part_i) begin
      lost_q <= answer_i;
      if (!query_found_q) result_first_q <= answer_i;
      else result_multi_q <= 1'b1;
      result_last_q <= answer_i;
      result_any_q  <= 1'b1;
    end
  end

  // A retire check that found nothing listed ends the request in the next cycle, while the
  // query still names its entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clean_q <= 1'b0;
    else
      clean_q <= query_done && !query_stale_q && ask_q == ASK_DIRTY && !query_found_q &&
          !answer_part_i && !cancel_i;
  end

  assign query_valid_o = query_q == QUERY_SEND;
  assign query_o = query_range_q;
  assign lost_valid_o = lost_valid_q;
  assign lost_o = lost_q;
  assign result_valid_o = result_valid_q;
  assign result_any_o = result_any_q;
  assign result_multi_o = result_multi_q;
  assign result_first_o = result_first_q;
  assign result_last_o = result_last_q;
  assign busy_o = query_q != QUERY_IDLE;
  assign slot_o = query_slot_q;
  assign tag_o = query_tag_q;
  assign clean_o = clean_q;
  assign lost_done_o = query_done && ask_q == ASK_LOST;
  assign dirty_take_o = query_q == QUERY_IDLE && !cancel_i && !lost_valid_q && !ask_lost &&
      !ask_expand && ask_dirty;
  assign dirty_slot_o = dirty_slot;
  assign scan_taken_o = scan_take;
  assign scan_end_o = scan_end_q;
  assign scan_valid_o = scan_valid_q;

  // Assertions
  `GFH_ASSERT(LostHasEntry, lost_valid_o |-> ask_q == ASK_LOST)
  `GFH_ASSERT(CleanOnlyRetire, clean_q |-> ask_q == ASK_DIRTY)
  `GFH_ASSERT(ScanEndOnly, scan_end_q |-> ask_q == ASK_SCAN)
  `GFH_ASSERT_HANDSHAKE(QueryStable, query_valid_o, query_ready_i, query_o)
  `GFH_ASSERT_HANDSHAKE(LostStable, lost_valid_o, lost_ready_i, lost_o)

endmodule
