// Hold drain at next

module gfh_hold_drain
  import gfh_pkg::*;
#(
    parameter  int unsigned BANKS         = HOLD_BANKS,
    // An entry lives five cycles from fetch to its last beat, so eight keep one message a cycle
    parameter  int unsigned ENTRIES       = 8,
    localparam int unsigned BankWidth     = $clog2(BANKS),
    localparam int unsigned BankAddrWidth = $clog2(HOLD_CELLS * 2 / BANKS)
) (
    input  logic                                                         clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [    HOLD_INDEX_WIDTH-1:0]                       next_idx_i,
    input  logic                                                         flush_i,
    input  logic                                                         block_i,
    input  logic                                                         commit_i,
    // Map lookup of the fetch index
    output logic        [    HOLD_INDEX_WIDTH-1:0]                       fetch_idx_o,
    input  logic                                                         fetch_valid_i,
    input  logic                                                         fetch_spec_i,
    output logic                                                         map_re_o,
    input  logic                                                         map_grant_i,
    input  hold_entry_t                                                  map_data_i,
    // Progress of the two write ports
    input  logic        [                     1:0]                       wr_busy_i,
    input  logic        [                     1:0][HOLD_INDEX_WIDTH-1:0] wr_idx_i,
    input  logic        [                     1:0][ MSG_BEATS_WIDTH-1:0] wr_words_i,
    // Cell links
    output logic                                                         link_re_o,
    output logic                                                         link_replay_o,
    output logic        [     HOLD_CELL_WIDTH-1:0]                       link_addr_o,
    input  logic                                                         link_grant_i,
    input  logic        [     HOLD_CELL_WIDTH-1:0]                       link_data_i,
    // Bank read
    output logic                                                         read_o,
    output logic        [           BankWidth-1:0]                       read_bank_o,
    output logic        [       BankAddrWidth-1:0]                       read_addr_o,
    input  logic                                                         read_grant_i,
    input  logic        [     HOLD_WORD_WIDTH-1:0]                       read_data_i,
    // Messages at next
    output logic                                                         out_valid_o,
    input  logic                                                         out_ready_i,
    output msg_beat_t                                                    out_o,
    // The parent takes a first beat or a freed cell by the ready itself, so the late ready
    // reaches the sweep at next and the free count without the buffers of the head selects
    output logic                                                         offer_first_o,
    output logic        [    HOLD_INDEX_WIDTH-1:0]                       take_idx_o,
    output logic                                                         offer_free_o,
    output logic        [     HOLD_CELL_WIDTH-1:0]                       free_cell_o,
    output logic                                                         idle_o
);

  `include "gfh_assert.svh"

  // Check the entry count, which the slot index wraps and a 4-bit count holds. The entry two
  // after the head must differ from the head, so at least four are kept.
  if ((ENTRIES < 4) || (ENTRIES > 8) || ((ENTRIES & (ENTRIES - 1)) != 0)) begin : g_entries_check
    $error("gfh_hold_drain: ENTRIES must be 4 or 8");
  end

  localparam int unsigned Beats = 6;

  typedef logic [$clog2(ENTRIES)-1:0] slot_t;
  typedef logic [3:0] count_t;
  typedef logic [2:0] beat_slot_t;
  typedef logic [HOLD_CELL_WIDTH-1:0] cell_t;
  typedef logic [MSG_BEATS_WIDTH-1:0] beats_t;

  typedef struct packed {
    logic [MSG_WIDTH-1:0] data;
    logic                 first;
    logic                 last;
    logic                 free;
    cell_t                owner;
  } drain_beat_t;

  // Fetched map entries, oldest at the head
  logic        [HOLD_INDEX_WIDTH-1:0] fetch_idx_q;
  logic                               restart_q;
  logic        [HOLD_INDEX_WIDTH-1:0] entry_idx_q    [ENTRIES];
  hold_entry_t                        entry_q        [ENTRIES];
  logic        [         ENTRIES-1:0] entry_spec_q;
  logic        [         ENTRIES-1:0] entry_loaded_q;
  slot_t                              head_q;
  count_t                             count_q;
  logic                               map_pending_q;
  slot_t                              map_slot_q;
  logic                               fetch;

  // State as the flush of the last cycle leaves it. The flush comes late from the merge, so it is
  // registered and applied to the control registers as they are read, and it reaches one flop
  // rather than every register of the drain. The data registers behind them need no flush.
  logic                               flush_q;
  logic                               restart;
  count_t                             count;
  logic                               map_pending;
  logic        [         ENTRIES-1:0] entry_loaded;
  count_t                             read_pos;
  beats_t                             read_word;
  logic                               link_ok;
  logic                               link_pending;
  logic                               read_pending;
  count_t                             buffer_count;

  assign fetch_idx_o = fetch_idx_q;
  // A fetch in a flush cycle is dropped like a read, since the flush takes priority over it
  assign map_re_o = !block_i && !restart && (count < count_t'(ENTRIES)) && fetch_valid_i;
  assign fetch = map_re_o && map_grant_i;

  // Read state of the entry being read
  count_t                            read_pos_q;
  beats_t                            read_word_q;
  cell_t                             read_cell_q;
  cell_t                             link_cell_q;
  logic                              link_ok_q;
  logic                              link_pending_q;
  logic                              read_pending_q;
  beats_t                            read_beat_q;
  logic                              read_pair_q;
  logic                              read_last_q;
  cell_t                             read_cell_pending_q;
  slot_t                             read_slot;
  hold_entry_t                       read_entry;
  logic                              read_active;
  beats_t                            beats;
  beats_t                            words;
  logic        [MSG_CELLS_WIDTH-1:0] cells;
  logic                              limited;
  beats_t                            allowed;
  logic        [MSG_CELLS_WIDTH-1:0] cell_index;
  logic                              more_cells;
  logic                              cell_known;
  cell_t                             word_cell;
  logic                              read_room;
  logic                              issue;
  logic                              word_last;

  assign read_slot = head_q + slot_t'(read_pos);
  assign read_entry = entry_q[read_slot];
  assign read_active = (read_pos < count) && entry_loaded[read_slot];
  assign beats = msg_beats(read_entry.desc.len);
  assign words = (beats >> 1) + beats_t'(beats[0]);
  assign cells = msg_cells(read_entry.desc.len);

  // Follow a message that a write port is still writing
  assign limited = wr_busy_i[read_entry.replay] &&
      (wr_idx_i[read_entry.replay] == entry_idx_q[read_slot]);
  assign allowed = limited ? wr_words_i[read_entry.replay] : words;

  // Cell of the next word. The successor link is fetched before a cell's last word is read,
  // so a cell is never freed while its link is still needed
  assign cell_index = MSG_CELLS_WIDTH'(read_word >> 1);
  assign more_cells = (cell_index + 1'b1) < cells;
  always_comb begin
    if (read_word == '0) begin
      word_cell  = read_entry.first_cell;
      cell_known = 1'b1;
    end else if (read_word[0]) begin
      word_cell  = read_cell_q;
      cell_known = !more_cells || link_ok;
    end else begin
      word_cell  = link_cell_q;
      cell_known = link_ok;
    end
  end

  // Reads are issued without looking at the flush, which comes late from the merge. A read or link
  // fetch issued in a flush cycle is dropped, because the flush clears its pending mark.
  assign link_re_o = read_active && (read_word != '0) && read_word[0] && more_cells &&
      !link_ok && !link_pending &&
      (!limited || (wr_words_i[read_entry.replay] > beats_t'({cell_index + 1'b1, 1'b0})));
  assign link_replay_o = read_entry.replay;
  assign link_addr_o = read_cell_q;

  // Keep room for a whole word in the beat buffer, counting the beats of the read in flight
  count_t buffer_count_q;
  count_t buffer_fill;
  logic [1:0] push_count;
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  assign restart      = restart_q || flush_q;
  assign count        = flush_q ? '0 : count_q;
  assign map_pending  = map_pending_q && !flush_q;
  assign entry_loaded = flush_q ? '0 : entry_loaded_q;
  assign read_pos     = flush_q ? '0 : read_pos_q;
  assign read_word    = flush_q ? '0 : read_word_q;
  assign link_ok      = link_ok_q && !flush_q;
  assign link_pending = link_pending_q && !flush_q;
  assign read_pending = read_pending_q && !flush_q;
  assign buffer_count = flush_q ? '0 : buffer_count_q;

  assign read_room = (buffer_count + count_t'(push_count)) <= count_t'(Beats - 2);
  assign read_o = read_active && cell_known && (read_word < allowed) && read_room;
  assign read_bank_o = BankWidth'(word_cell) ^ (BankWidth'(read_word[0]) << (BankWidth - 1));
  assign read_addr_o = BankAddrWidth'((32'(word_cell) >> BankWidth) * 2 + 32'(read_word[0]));
  assign issue = read_o && read_grant_i;
  assign word_last = read_word == words - 1'b1;

  // Beat buffer
  drain_beat_t buffer_q      [Beats];
  drain_beat_t head_beat_q;
  hold_entry_t head_entry_q;
  logic        head_spec_q;
  beat_slot_t  buffer_head_q;
  beat_slot_t  buffer_tail;
  drain_beat_t low_beat;
  drain_beat_t high_beat;
  logic        pop;

  always_comb begin
    low_beat.data   = read_data_i[MSG_WIDTH-1:0];
    low_beat.first  = read_beat_q == '0;
    low_beat.last   = read_last_q && !read_pair_q;
    low_beat.free   = low_beat.last;
    low_beat.owner  = read_cell_pending_q;
    high_beat.data  = read_data_i[HOLD_WORD_WIDTH-1:MSG_WIDTH];
    high_beat.first = 1'b0;
    high_beat.last  = read_last_q;
    high_beat.free  = read_last_q || read_beat_q[1];
    high_beat.owner = read_cell_pending_q;
  end

  assign push_count = read_pending ? (read_pair_q ? 2'd2 : 2'd1) : 2'd0;

  // The beat buffer is not a power of two deep
  function automatic beat_slot_t next_slot(beat_slot_t slot, logic [2:0] step);
    logic [3:0] sum;
    sum = {1'b0, slot} + {1'b0, step};
    return (sum >= 4'(Beats)) ? beat_slot_t'(sum - 4'(Beats)) : beat_slot_t'(sum);
  endfunction

  assign buffer_tail = next_slot(buffer_head_q, 3'(buffer_count));
  assign pop = out_valid_o && out_ready_i;

  assign out_valid_o = out_valid_q;
  always_comb begin
    out_o                        = '0;
    out_o.first                  = head_beat_q.first;
    out_o.last                   = head_beat_q.last;
    out_o.data                   = head_beat_q.data;
    out_o.desc                   = head_entry_q.desc;
    out_o.desc.flags.speculative = head_spec_q;
    out_o.desc.flags.stored      = 1'b1;
  end

  assign offer_first_o = out_valid_o && head_beat_q.first;
  assign take_idx_o    = entry_idx_q[head_q];
  assign offer_free_o  = out_valid_o && head_beat_q.free;
  assign free_cell_o   = head_beat_q.owner;

  // Keep the valid in a flop of its own, since the registered flush reaches every control
  // register and its buffers would otherwise delay the output
  assign buffer_fill = buffer_count + count_t'(push_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= !flush_i && (pop ? (buffer_fill > count_t'(1)) : (buffer_fill != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_count_q <= '0;
      buffer_head_q  <= '0;
    end else begin
      buffer_count_q <= buffer_fill - count_t'(pop);
      if (pop) begin
        buffer_head_q <= next_slot(buffer_head_q, 3'd1);
      end
    end
  end

  // A beat is stored even in a flush cycle, which empties the buffer anyway, so the late flush
  // does not gate the whole buffer
  always_ff @(posedge clk_i) begin
    if (read_pending) begin
      buffer_q[buffer_tail] <= low_beat;
      if (read_pair_q) begin
        buffer_q[next_slot(buffer_tail, 3'd1)] <= high_beat;
      end
    end
  end

  // Fetch, read and retire entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_idx_q         <= '0;
      restart_q           <= 1'b1;
      head_q              <= '0;
      count_q             <= '0;
      map_pending_q       <= 1'b0;
      map_slot_q          <= '0;
      entry_spec_q        <= '0;
      entry_loaded_q      <= '0;
      read_pos_q          <= '0;
      read_word_q         <= '0;
      link_ok_q           <= 1'b0;
      link_pending_q      <= 1'b0;
      read_pending_q      <= 1'b0;
      read_cell_q         <= '0;
      link_cell_q         <= '0;
      read_beat_q         <= '0;
      read_pair_q         <= 1'b0;
      read_last_q         <= 1'b0;
      read_cell_pending_q <= '0;
    end else begin
      entry_loaded_q <= entry_loaded;
      read_word_q    <= read_word;
      link_ok_q      <= link_ok;

      restart_q <= 1'b0;
      if (restart) begin
        fetch_idx_q <= next_idx_i;
      end else if (fetch) begin
        fetch_idx_q <= fetch_idx_q + 1'b1;
      end

      map_pending_q <= fetch;
      if (fetch) begin
        map_slot_q <= head_q + slot_t'(count);
        entry_spec_q[head_q+slot_t'(count)] <= fetch_spec_i && !commit_i;
        entry_loaded_q[head_q+slot_t'(count)] <= 1'b0;
      end
      if (map_pending) begin
        entry_loaded_q[map_slot_q] <= 1'b1;
      end
      if (commit_i) begin
        entry_spec_q <= '0;
      end

      // Retire the head entry after its last beat
      if (pop && out_o.last) begin
        head_q <= head_q + 1'b1;
        entry_loaded_q[head_q] <= 1'b0;
      end
      count_q <= count + count_t'(fetch) - count_t'(pop && out_o.last);

      link_pending_q <= link_re_o && link_grant_i;
      if (link_pending) begin
        link_cell_q <= link_data_i;
        link_ok_q   <= 1'b1;
      end

      read_pending_q <= issue;
      if (issue) begin
        read_beat_q         <= beats_t'({read_word, 1'b0});
        read_pair_q         <= beats_t'({read_word, 1'b1}) < beats;
        read_last_q         <= word_last;
        read_cell_pending_q <= word_cell;
        if (word_last) begin
          read_word_q <= '0;
          link_ok_q   <= 1'b0;
        end else begin
          read_word_q <= read_word + 1'b1;
        end
        if (!read_word[0] && (read_word != '0)) begin
          link_ok_q <= 1'b0;
        end
        read_cell_q <= word_cell;
      end
      read_pos_q <= read_pos + count_t'(issue && word_last) - count_t'(pop && out_o.last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      entry_idx_q[head_q+slot_t'(count)] <= fetch_idx_q;
    end
    // Loaded in a flush cycle too, because the flush leaves the entry unused
    if (map_pending) begin
      entry_q[map_slot_q] <= map_data_i;
    end
  end

  // Head beat and head entry in registers of their own, so the output leaves from flops. Each
  // takes what its slot will hold in the next cycle, and the late pop only selects the slot. The
  // beat and the entry after the head have registers too, because synthesis would otherwise move
  // the late pop and retire into the index of the buffer read.
  function automatic drain_beat_t beat_next(beat_slot_t slot, drain_beat_t held);
    if (read_pending && (slot == buffer_tail)) begin
      return low_beat;
    end
    if (read_pending && read_pair_q && (slot == next_slot(buffer_tail, 3'd1))) begin
      return high_beat;
    end
    return held;
  endfunction

  function automatic hold_entry_t entry_next(slot_t slot);
    return (map_pending && (map_slot_q == slot)) ? map_data_i : entry_q[slot];
  endfunction

  function automatic logic spec_next(slot_t slot);
    if (commit_i) begin
      return 1'b0;
    end
    if (fetch && (slot == head_q + slot_t'(count))) begin
      return fetch_spec_i;
    end
    return entry_spec_q[slot];
  endfunction

  drain_beat_t second_beat_q;
  beat_slot_t  second_slot;
  beat_slot_t  third_slot;
  drain_beat_t beat_stay;
  drain_beat_t beat_step;
  drain_beat_t third_beat;
  hold_entry_t second_entry_q;
  hold_entry_t entry_stay;
  hold_entry_t entry_step;
  hold_entry_t second_stay;
  hold_entry_t second_step;
  logic        spec_stay;
  logic        spec_step;
  logic        retire;

  assign second_slot = next_slot(buffer_head_q, 3'd1);
  assign third_slot  = next_slot(buffer_head_q, 3'd2);
  assign beat_stay   = beat_next(buffer_head_q, head_beat_q);
  assign beat_step   = beat_next(second_slot, second_beat_q);
  assign third_beat  = beat_next(third_slot, buffer_q[third_slot]);
  assign entry_stay  = (map_pending && (map_slot_q == head_q)) ? map_data_i : head_entry_q;
  assign entry_step  = (map_pending && (map_slot_q == head_q + 1'b1)) ? map_data_i :
      second_entry_q;
  assign second_stay = entry_step;
  assign second_step = entry_next(head_q + 2'd2);
  assign spec_stay  = spec_next(head_q);
  assign spec_step  = spec_next(head_q + 1'b1);
  assign retire     = pop && out_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_spec_q <= 1'b0;
    end else begin
      head_spec_q <= retire ? spec_step : spec_stay;
    end
  end

  always_ff @(posedge clk_i) begin
    head_beat_q    <= pop ? beat_step : beat_stay;
    second_beat_q  <= pop ? third_beat : beat_step;
    head_entry_q   <= retire ? entry_step : entry_stay;
    second_entry_q <= retire ? second_step : second_stay;
  end

  assign idle_o = (count == '0) && (buffer_count == '0) && !map_pending &&
      !read_pending && !link_pending;

  // Checks
  `GFH_ASSERT(fetch_bound, count <= count_t'(ENTRIES))
  `GFH_ASSERT(buffer_bound, buffer_count <= count_t'(Beats))
  `GFH_ASSERT(valid_follows_count, out_valid_q == (buffer_count != '0))
  `GFH_ASSERT(no_flush_on_take, flush_i |-> !pop)
  `GFH_ASSERT(
      entry_at_next,
      out_valid_o && out_o.first |-> (entry_q[head_q].desc.seq[HOLD_INDEX_WIDTH-1:0] == entry_idx_q[head_q]))
  `GFH_ASSERT(link_before_free, read_o && read_word[0] && more_cells |-> link_ok)
  `GFH_ASSERT(read_pos_bound, read_pos <= count)
  `GFH_ASSERT(head_copy,
              out_valid_o |-> (head_beat_q == buffer_q[buffer_head_q]) &&
                  (head_entry_q == entry_q[head_q]) && (head_spec_q == entry_spec_q[head_q]))
  `GFH_ASSERT(second_beat_copy,
              buffer_count >= count_t'(2) |-> second_beat_q == buffer_q[second_slot])
  `GFH_ASSERT(second_entry_copy,
              entry_loaded[head_q+1'b1] |-> second_entry_q == entry_q[head_q+1'b1])
  // A waiting beat stays until taken or flushed, though a commit may clear its speculative mark
  `GFH_ASSERT(out_stable,
              out_valid_o && !out_ready_i && !flush_i |=> flush_i || (out_valid_o && $stable
              ({out_o.first, out_o.last, out_o.data, out_o.desc.seq, out_o.desc.len})))

endmodule
