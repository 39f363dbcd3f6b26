// Gap table queries

module gfh_seq_table_query
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Listed parts of a range
    input  logic       query_valid_i,
    output logic       query_ready_o,
    input  seq_range_t query_i,
    output logic       answer_valid_o,
    input  logic       answer_ready_i,
    output logic       answer_part_o,
    output seq_range_t answer_o,
    output logic       answer_end_o,

    // Search steps of the sequencer
    output logic       search_o,
    output seq_range_t range_o,
    output seq_t       cursor_o,
    input  logic       apply_i,
    input  logic       edit_prev_i,
    input  logic       init_i,
    input  logic       undo_i,

    // Entries and their compares
    input gap_t [  GAP_ENTRIES-1:0] entry_i,
    input logic [GAP_INDEX_WIDTH:0] count_i,
    input logic [  GAP_ENTRIES-1:0] first_a_less_i,
    input logic [  GAP_ENTRIES-1:0] first_b_at_most_i,
    input logic [  GAP_ENTRIES-1:0] last_c_less_i,
    input logic [  GAP_ENTRIES-1:0] last_c_same_i,
    input logic [  GAP_ENTRIES-1:0] last_d_more_i
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;

  typedef logic [GAP_INDEX_WIDTH:0] count_t;

  typedef enum logic [1:0] {
    ASK_IDLE   = 2'd0,
    ASK_SEARCH = 2'd1,
    ASK_ANSWER = 2'd2
  } ask_e;

  ask_e                     ask_q;
  seq_range_t               range_q;
  seq_t                     cursor_q;
  logic                     first_q;
  logic                     answer_valid_q;
  logic                     answer_part_q;
  seq_range_t               answer_q;
  logic                     answer_end_q;
  logic       [Entries-1:0] hits;
  gap_index_t               index;
  logic                     more;
  seq_range_t               part;
  logic                     found;

  // Find entries past the cursor
  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      hits[slot] = count_t'(slot) < count_i && !last_c_less_i[slot] &&
          (first_q || !last_c_same_i[slot]) && first_b_at_most_i[slot];
    end
  end

  gfh_lowest_index #(
      .WIDTH(Entries)
  ) u_index (
      .bits_i (hits),
      .index_o(index)
  );

  // Clip the lowest hit to the range
  always_comb begin
    more = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (hits[slot] && slot > int'(index)) more = 1'b1;
    end
    part.first = first_a_less_i[index] ? range_q.first : entry_i[index].first;
    part.last  = last_d_more_i[index] ? range_q.last : entry_i[index].last;
  end

  // The compares are a cycle old, so they hold only after a cycle without an edit
  assign found = apply_i && !edit_prev_i && !init_i && !undo_i;
  assign query_ready_o = ask_q == ASK_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_q          <= ASK_IDLE;
      first_q        <= 1'b0;
      answer_valid_q <= 1'b0;
      answer_part_q  <= 1'b0;
      answer_end_q   <= 1'b0;
    end else begin
      unique case (ask_q)
        ASK_IDLE: begin
          if (query_valid_i) begin
            ask_q   <= ASK_SEARCH;
            first_q <= 1'b1;
          end
        end
        ASK_SEARCH: begin
          if (found) begin
            ask_q          <= ASK_ANSWER;
            answer_valid_q <= 1'b1;
            answer_part_q  <= hits != '0;
            answer_end_q   <= hits == '0 || !more;
          end
        end
        ASK_ANSWER: begin
          if (answer_ready_i) begin
            answer_valid_q <= 1'b0;
            ask_q          <= answer_end_q ? ASK_IDLE : ASK_SEARCH;
            first_q        <= 1'b0;
          end
        end
        default: ask_q <= ASK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ask_q == ASK_IDLE && query_valid_i) begin
      range_q  <= query_i;
      cursor_q <= query_i.first;
    end
    if (ask_q == ASK_SEARCH && found) begin
      answer_q <= hits != '0 ? part : range_q;
      cursor_q <= part.last;
    end
  end

  assign search_o       = ask_q == ASK_SEARCH;
  assign range_o        = range_q;
  assign cursor_o       = cursor_q;
  assign answer_valid_o = answer_valid_q;
  assign answer_part_o  = answer_part_q;
  assign answer_o       = answer_q;
  assign answer_end_o   = answer_end_q;

  // Checks
  `GFH_ASSERT(query_ordered, query_valid_i && query_ready_o |-> query_i.first <= query_i.last)
  `GFH_ASSERT(
      answer_within_query,
      answer_valid_o && answer_part_o |-> answer_o.first <= answer_o.last && answer_o.first >= range_q.first && answer_o.last <= range_q.last)
  `GFH_ASSERT_HANDSHAKE(answer_handshake, answer_valid_o, answer_ready_i, {answer_part_o, answer_o,
                                                                           answer_end_o})
  `GFH_ASSERT(apply_only_searching, apply_i |-> ask_q == ASK_SEARCH)

endmodule
