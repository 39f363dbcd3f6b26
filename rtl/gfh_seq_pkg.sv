// Sequencer types and compares

package gfh_seq_pkg;
  import gfh_pkg::*;

  localparam int unsigned SEQ_PORTS = 3;
  localparam int unsigned SEQ_REPLAY = 2;
  localparam int unsigned SEQ_BLOCK_BITS = SEQ_WIDTH >= 32 ? 12 : 3;
  localparam int unsigned SEQ_BLOCK_WIDTH = SEQ_WIDTH - SEQ_BLOCK_BITS;
  localparam int unsigned SEQ_RUN_COUNT_WIDTH = $clog2(FILL_RUNS + 1);
  localparam int unsigned SEQ_COMPARE_WIDTH = SEQ_BLOCK_WIDTH > SEQ_HALF ?
      SEQ_BLOCK_WIDTH : SEQ_HALF;

  typedef logic [SEQ_RUN_COUNT_WIDTH-1:0] run_count_t;
  typedef logic [SEQ_BLOCK_WIDTH-1:0] window_block_t;
  typedef logic [SEQ_BLOCK_BITS:0] window_offset_t;

  // Place of a sequence against the window of two blocks
  typedef struct packed {
    logic           below;
    logic           above;
    window_offset_t offset;
  } window_place_t;

  // Change of the previous cycle, as later messages see it
  typedef enum logic [2:0] {
    CHANGE_NONE   = 3'd0,
    CHANGE_NEW    = 3'd1,
    CHANGE_AHEAD  = 3'd2,
    CHANGE_BEAT   = 3'd3,
    CHANGE_FILL   = 3'd4,
    CHANGE_RESIZE = 3'd5
  } seq_change_e;

  // First stage of one port: its halves compared with the state and the other ports, and the
  // entry it hits
  typedef struct packed {
    seq_order_t                 head;
    seq_order_t                 last_head;
    seq_order_t                 next;
    seq_order_t                 low;
    seq_order_t                 last_low;
    seq_order_t                 open_head;
    logic                       run_next_equal;
    seq_order_t [SEQ_PORTS-1:0] older;
    logic [SEQ_PORTS-1:0]       older_plus;
    seq_order_t [SEQ_PORTS-1:0] peer;
    logic                       outside;
    logic                       below_window;
    logic                       hit;
    gap_index_t                 index;
    logic                       at_first;
    logic                       at_last;
    logic                       at_top;
    logic                       top_past;
    logic                       intersects;
  } seq_compare_t;

  // State seen by the deciding ports
  typedef struct packed {
    seq_t        head;
    logic        open_valid;
    logic        open_line;
    logic        open_top;
    seq_t        open_head;
    run_count_t  run_count;
    seq_change_e last_kind;
    gap_index_t  last_index;
    logic        last_port_valid;
    logic [1:0]  last_port;
    logic        last_opened;
    logic        last_raised;
    logic        last_run;
    table_op_e   last_table;
    logic        last_grew;
    logic        barrier;
  } seq_state_t;

  // Port view of the state, the same whatever the earlier ports decide
  typedef struct packed {
    logic       active;
    logic       older_more;
    logic       head_less;
    logic       head_same;
    logic       head_more;
    logic       copy;
    logic       pending;
    logic       below_next;
    logic       at_next;
    logic       hit;
    logic       in_new;
    logic       unsure;
    gap_index_t moved_index;
    logic       at_first;
    logic       at_last;
    logic       top_past;
    logic       committed;
    logic       early;
  } seq_view_t;

  // Change made by an earlier port of the same cycle
  typedef struct packed {
    logic        changed;
    logic [1:0]  port;
    seq_change_e kind;
    logic        opened;
    logic        commit;
    logic        fail;
    logic        refused;
  } seq_earlier_t;

  typedef struct packed {
    seq_result_t   result;
    logic          stop;
    logic          accepted;
    seq_change_e   kind;
    logic          opened;
    logic          raised;
    logic          run_extend;
    logic          run_start;
    logic          commit;
    logic          fail;
    seq_t          head;
    table_change_t change;
    gap_index_t    index;
    logic          head_moved;
    logic          claims_next;
  } seq_decision_t;

  // Every port decided, with the change of the port that makes it
  typedef struct packed {
    seq_result_t [SEQ_PORTS-1:0] results;
    logic [SEQ_PORTS-1:0]        stops;
    logic [1:0]                  port;
    seq_decision_t               chosen;
    logic [GAP_ENTRIES-1:0]      change_from;
    logic                        claims_next;
  } seq_outcome_t;

  // Less and equal from one tree over the bits, in place of a subtractor and a separate equality.
  // Narrower operands are zero-extended, and the constant bits fall away in synthesis.
  function automatic logic [1:0] compare_bits(logic [SEQ_COMPARE_WIDTH-1:0] value,
                                              logic [SEQ_COMPARE_WIDTH-1:0] bound);
    logic [SEQ_COMPARE_WIDTH-1:0] less_bits;
    logic [SEQ_COMPARE_WIDTH-1:0] equal_bits;
    logic [SEQ_COMPARE_WIDTH-1:0] upper_less;
    logic [SEQ_COMPARE_WIDTH-1:0] upper_equal;
    less_bits  = ~value & bound;
    equal_bits = ~(value ^ bound);
    for (int width = 1; width < SEQ_COMPARE_WIDTH; width *= 2) begin
      upper_less  = less_bits >> width;
      upper_equal = ~(~equal_bits >> width);
      less_bits   = upper_less | (upper_equal & less_bits);
      equal_bits  = upper_equal & equal_bits;
    end
    return {less_bits[0], equal_bits[0]};
  endfunction

  function automatic seq_order_t order_of(seq_t value, seq_t bound);
    seq_order_t order;
    {order.high_less, order.high_equal} = compare_bits(
        SEQ_COMPARE_WIDTH'(value[SEQ_WIDTH-1:SEQ_HALF]),
        SEQ_COMPARE_WIDTH'(bound[SEQ_WIDTH-1:SEQ_HALF])
    );
    {order.low_less, order.low_equal} = compare_bits(SEQ_COMPARE_WIDTH'(value[SEQ_HALF-1:0]),
                                                     SEQ_COMPARE_WIDTH'(bound[SEQ_HALF-1:0]));
    return order;
  endfunction

  // Each reading uses only some of the four bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic less(seq_order_t order);
    return order.high_less || (order.high_equal && order.low_less);
  endfunction

  function automatic logic same(seq_order_t order);
    return order.high_equal && order.low_equal;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic seq_order_t mirror(seq_order_t order);
    seq_order_t mirrored;
    mirrored.high_less  = !order.high_less && !order.high_equal;
    mirrored.high_equal = order.high_equal;
    mirrored.low_less   = !order.low_less && !order.low_equal;
    mirrored.low_equal  = order.low_equal;
    return mirrored;
  endfunction

  // A value outside the window reads as below every bound, so it hits no entry
  function automatic seq_order_t order_in_window(window_place_t value, window_place_t bound);
    seq_order_t order;
    logic       outside;
    outside          = value.below || value.above;
    order.high_less  = outside || bound.above;
    order.high_equal = !outside && !bound.above && !bound.below;
    order.low_less   = value.offset < bound.offset;
    order.low_equal  = value.offset == bound.offset;
    return order;
  endfunction

  // Lowest set bit, from a prefix OR of every slot rather than a priority chain
  function automatic logic [GAP_ENTRIES-1:0] lowest_of(logic [GAP_ENTRIES-1:0] bits);
    logic [GAP_ENTRIES-1:0] lowest;
    for (int slot = 0; slot < GAP_ENTRIES; slot++) begin
      lowest[slot] = bits[slot] && !(|(bits & ~({GAP_ENTRIES{1'b1}} << slot)));
    end
    return lowest;
  endfunction

  function automatic gap_index_t index_of(logic [GAP_ENTRIES-1:0] one_hot);
    gap_index_t index;
    index = '0;
    for (int slot = 0; slot < GAP_ENTRIES; slot++) begin
      index |= {GAP_INDEX_WIDTH{one_hot[slot]}} & gap_index_t'(slot);
    end
    return index;
  endfunction

endpackage
