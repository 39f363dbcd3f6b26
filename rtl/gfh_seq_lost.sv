// Lost ranges waiting for the output

module gfh_seq_lost
  import gfh_pkg::*;
#(
    parameter int unsigned WINDOW = HOLD_WINDOW
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic init_i,
    input seq_t next_i,

    // Ranges declared lost by the recovery engine
    input  logic       lost_valid_i,
    output logic       lost_ready_o,
    input  seq_range_t lost_i,

    // Ranges handed to the merge
    output logic        loss_valid_o,
    input  logic        loss_ready_i,
    output loss_range_t loss_o
);

  `include "gfh_assert.svh"

  // Lost sequences are kept as one bit each, in words of aligned blocks, so any number of ranges
  // fits. Every lost range lies inside the request window above next, so words over twice the
  // window never hold two live blocks. Each word carries its block number, and offsets of 24
  // bits from next cannot alias, as in the deadlines of gfh_rcv.
  localparam int unsigned Span = 2 * WINDOW;
  localparam int unsigned WordBits = Span < 32 ? Span : 32;
  localparam int unsigned Words = Span / WordBits;
  localparam int unsigned BitWidth = $clog2(WordBits);
  localparam int unsigned IndexWidth = Words > 1 ? $clog2(Words) : 1;
  localparam int unsigned OffsetWidth = SEQ_WIDTH < 24 ? SEQ_WIDTH : 24;
  localparam int unsigned BlockWidth = OffsetWidth - BitWidth;
  localparam int unsigned LengthWidth = $clog2(Span) + 1;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BitWidth-1:0] place_t;
  typedef logic [LengthWidth-1:0] length_t;

  typedef enum logic [2:0] {
    LOST_IDLE,
    LOST_CLIP,
    LOST_SET,
    LOST_SCAN,
    LOST_SUM_LOW,
    LOST_SUM_HIGH,
    LOST_HAND
  } lost_step_e;

  function automatic index_t index_of(block_t block);
    return index_t'(32'(block) % Words);
  endfunction

  // Bits from low up to top
  function automatic word_t span_mask(place_t low, place_t top);
    return ({WordBits{1'b1}} << low) & ({WordBits{1'b1}} >> (WordBits - 1 - 32'(top)));
  endfunction

  // Words of lost bits
  word_t      [Words-1:0] bits_q;
  block_t     [Words-1:0] block_q;
  logic       [Words-1:0] used_q;

  // Work in hand
  lost_step_e             step_q;
  offset_t                cursor_q;
  offset_t                first_q;
  offset_t                last_q;
  seq_t                   start_q;
  length_t                length_q;
  logic                   carry_q;
  seq_t                   end_q;
  index_t                 sweep_q;

  // Next, and whether it is lost, a cycle apart
  offset_t                next_q;
  seq_t                   next_full_q;
  logic                   hit_q;
  seq_t                   hit_seq_q;
  block_t                 next_block;
  index_t                 next_index;

  assign next_block = next_q[OffsetWidth-1:BitWidth];
  assign next_index = index_of(next_block);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q      <= '0;
      next_full_q <= '0;
      hit_q       <= 1'b0;
      hit_seq_q   <= '0;
    end else begin
      next_q      <= next_i[OffsetWidth-1:0];
      next_full_q <= next_i;
      hit_q       <= !init_i && used_q[next_index] && block_q[next_index] == next_block &&
          bits_q[next_index][next_q[BitWidth-1:0]];
      hit_seq_q   <= next_full_q;
    end
  end

  // Word under the cursor
  block_t cursor_block;
  index_t cursor_index;
  place_t cursor_place;
  logic   cursor_used;
  word_t  cursor_word;
  logic   at_last;
  word_t  set_mask;
  word_t  from_cursor;
  word_t  clear_bits;
  logic   run_here;
  logic   run_on;
  place_t run_stop;

  assign cursor_block = cursor_q[OffsetWidth-1:BitWidth];
  assign cursor_index = index_of(cursor_block);
  assign cursor_place = cursor_q[BitWidth-1:0];
  assign cursor_used = used_q[cursor_index] && block_q[cursor_index] == cursor_block;
  assign cursor_word = cursor_used ? bits_q[cursor_index] : '0;
  assign at_last = cursor_block == last_q[OffsetWidth-1:BitWidth];
  assign set_mask = span_mask(cursor_place, at_last ? last_q[BitWidth-1:0] : '1);
  assign from_cursor = {WordBits{1'b1}} << cursor_place;
  assign run_here = cursor_word[cursor_place];
  assign run_on = (~cursor_word & from_cursor) == '0;

  // First clear bit at or above the cursor
  always_comb begin
    run_stop = '0;
    for (int place = WordBits - 1; place >= 0; place--) begin
      if (!cursor_word[place] && from_cursor[place]) run_stop = place_t'(place);
    end
  end

  assign clear_bits = run_on ? from_cursor : (from_cursor & ~({WordBits{1'b1}} << run_stop));

  // Sweep words that next has passed
  block_t sweep_ahead;
  logic   sweep_stale;

  assign sweep_ahead = block_q[sweep_q] - next_block;
  assign sweep_stale = used_q[sweep_q] && sweep_ahead[BlockWidth-1];

  assign lost_ready_o = step_q == LOST_IDLE && !hit_q && !init_i;

  // Hand a run to the output register
  logic        loss_valid_q;
  loss_range_t loss_q;
  logic        hand;

  assign hand = step_q == LOST_HAND && (!loss_valid_q || loss_ready_i) && !init_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      step_q   <= LOST_IDLE;
      cursor_q <= '0;
      first_q  <= '0;
      last_q   <= '0;
      start_q  <= '0;
      length_q <= '0;
      carry_q  <= 1'b0;
      end_q    <= '0;
      sweep_q  <= '0;
    end else if (init_i) begin
      used_q <= '0;
      step_q <= LOST_IDLE;
    end else begin
      sweep_q <= (32'(sweep_q) == Words - 1) ? '0 : sweep_q + 1'b1;
      if (sweep_stale) used_q[sweep_q] <= 1'b0;

      unique case (step_q)
        LOST_IDLE: begin
          if (hit_q) begin
            step_q   <= LOST_SCAN;
            cursor_q <= hit_seq_q[OffsetWidth-1:0];
            start_q  <= hit_seq_q;
            length_q <= '0;
          end else if (lost_valid_i) begin
            step_q  <= LOST_CLIP;
            first_q <= lost_i.first[OffsetWidth-1:0];
            last_q  <= lost_i.last[OffsetWidth-1:0];
          end
        end

        // Set nothing below next
        LOST_CLIP: begin
          cursor_q <= offset_t'(first_q - next_q) >> (OffsetWidth - 1) != '0 ? next_q : first_q;
          step_q <= offset_t'(last_q - next_q) >> (OffsetWidth - 1) != '0 ? LOST_IDLE : LOST_SET;
        end

        // Set one word a cycle
        LOST_SET: begin
          used_q[cursor_index] <= 1'b1;
          cursor_q <= {cursor_block + 1'b1, place_t'(0)};
          if (at_last) step_q <= LOST_IDLE;
        end

        // Take the run from the cursor, one word a cycle
        LOST_SCAN: begin
          if (!run_here) begin
            step_q <= length_q == '0 ? LOST_IDLE : LOST_SUM_LOW;
          end else if (run_on && 32'(length_q) < Span) begin
            length_q <= length_q + length_t'(WordBits - 32'(cursor_place));
            cursor_q <= {cursor_block + 1'b1, place_t'(0)};
          end else begin
            length_q <= length_q + length_t'(run_on ? WordBits - 32'(cursor_place) :
                32'(run_stop) - 32'(cursor_place));
            step_q <= LOST_SUM_LOW;
          end
        end

        // Last sequence of the run, in halves
        LOST_SUM_LOW: begin
          {carry_q, end_q[SEQ_HALF-1:0]} <= {1'b0, start_q[SEQ_HALF-1:0]} +
              (SEQ_HALF + 1)'(length_q - 1'b1);
          step_q <= LOST_SUM_HIGH;
        end
        LOST_SUM_HIGH: begin
          end_q[SEQ_WIDTH-1:SEQ_HALF] <= start_q[SEQ_WIDTH-1:SEQ_HALF] + seq_half_t'(carry_q);
          step_q <= LOST_HAND;
        end

        LOST_HAND: begin
          if (hand) step_q <= LOST_IDLE;
        end

        default: step_q <= LOST_IDLE;
      endcase
    end
  end

  // Word contents
  always_ff @(posedge clk_i) begin
    if (!init_i && step_q == LOST_SET) begin
      bits_q[cursor_index]  <= (cursor_used ? bits_q[cursor_index] : '0) | set_mask;
      block_q[cursor_index] <= cursor_block;
    end
    if (!init_i && step_q == LOST_SCAN && run_here) begin
      bits_q[cursor_index] <= cursor_word & ~clear_bits;
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_valid_q <= 1'b0;
    end else if (init_i) begin
      loss_valid_q <= 1'b0;
    end else if (hand) begin
      loss_valid_q <= 1'b1;
    end else if (loss_ready_i) begin
      loss_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hand) begin
      loss_q.first <= start_q;
      loss_q.last  <= end_q;
    end
  end

  assign loss_valid_o = loss_valid_q;
  assign loss_o = loss_q;

  // Low offsets only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_high;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_high = ^{lost_i.first, lost_i.last};

  // Checks
  `GFH_ASSERT(lost_ordered, lost_valid_i && lost_ready_o |-> lost_i.first <= lost_i.last)
  `GFH_ASSERT(lost_within_window, lost_valid_i && lost_ready_o |-> lost_i.last - lost_i.first <
                                  seq_t'(WINDOW))
  `GFH_ASSERT(loss_handshake, loss_valid_o && !loss_ready_i && !init_i |=> loss_valid_o && $stable
                              (loss_o))

endmodule
