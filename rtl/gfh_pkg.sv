// Guadalupe-FH shared types

package gfh_pkg;

  // Sizes
`ifdef GFH_FORMAL
  localparam int unsigned SEQ_WIDTH = 8;
  localparam int unsigned GAP_ENTRIES = 3;
  localparam int unsigned FILL_RUNS = 4;
  localparam int unsigned OUTSTANDING = 2;
  localparam int unsigned HOLD_WINDOW = 8;
  localparam int unsigned HOLD_CELLS = 8;
  localparam int unsigned LINE_BEATS = 1024;
  localparam int unsigned LINE_ENTRIES = 1024;
  localparam int unsigned LINE_FRAMES = 32;
  localparam int unsigned SERVERS = 2;
  localparam int unsigned STAMP_WIDTH = 8;
`else
  localparam int unsigned SEQ_WIDTH = 64;
  localparam int unsigned OUTSTANDING = 8;
`ifdef GFH_REDUCED
  // Reduced sizes for the layout of a unit past 40,000 cells
  // Hold window and cells. The hold keeps 512 cells because its links and free lists leave the
  // RAM macros below 4,096 bits, and at 256 cells their flops outweighed the full-size hold.
  localparam int unsigned HOLD_WINDOW = 128;
  localparam int unsigned HOLD_CELLS = 512;

  // Arbiter line buffers
  localparam int unsigned LINE_BEATS = 256;
  localparam int unsigned LINE_ENTRIES = 256;
  localparam int unsigned LINE_FRAMES = 8;

  // Gap table and fill runs
  localparam int unsigned GAP_ENTRIES = 4;
  localparam int unsigned FILL_RUNS = 2;
`else
  localparam int unsigned HOLD_WINDOW = 1024;
  localparam int unsigned HOLD_CELLS = 1024;
  localparam int unsigned LINE_BEATS = 1024;
  localparam int unsigned LINE_ENTRIES = 1024;
  localparam int unsigned LINE_FRAMES = 32;
  localparam int unsigned GAP_ENTRIES = 32;
  localparam int unsigned FILL_RUNS = 4;
`endif
  localparam int unsigned SERVERS = 4;
  localparam int unsigned STAMP_WIDTH = 32;
`endif

  localparam int unsigned SERVER_WIDTH = $clog2(SERVERS);
  localparam int unsigned TIME_WIDTH = 64;
  localparam int unsigned SESSION_WIDTH = 80;
  localparam int unsigned COUNT_WIDTH = 16;
  localparam int unsigned MSG_LEN_WIDTH = 11;
  localparam int unsigned FRAME_ID_WIDTH = 4;
  localparam int unsigned EPOCH_WIDTH = 2;
  // Sessions adopted since the join that the line intakes still recognize, besides the current one
  localparam int unsigned PAST_SESSIONS = 3;

  // Stream widths
  localparam int unsigned LINE_WIDTH = 64;
  localparam int unsigned LINE_KEEP_WIDTH = LINE_WIDTH / 8;
  localparam int unsigned MSG_WIDTH = 128;
  localparam int unsigned MSG_KEEP_WIDTH = MSG_WIDTH / 8;

  // House datagram
  localparam int unsigned DGRAM_HEADER_BYTES = 20;
  localparam int unsigned MTU_BYTES = 1500;
  localparam logic [COUNT_WIDTH-1:0] COUNT_HEARTBEAT = '0;
  localparam logic [COUNT_WIDTH-1:0] COUNT_END_OF_SESSION = '1;

  // DRAM and register ports
  localparam int unsigned DRAM_ADDR_WIDTH = 40;
  localparam int unsigned DRAM_DATA_WIDTH = 128;
  localparam int unsigned DRAM_STRB_WIDTH = DRAM_DATA_WIDTH / 8;
  localparam int unsigned DRAM_ID_WIDTH = 6;
`ifdef GFH_REDUCED
  // DRAM reads and writes in flight, reduced for the layout of gfh_spill
  localparam int unsigned DRAM_READS = 8;
  localparam int unsigned DRAM_WRITES = 4;
`else
  localparam int unsigned DRAM_READS = 32;
  localparam int unsigned DRAM_WRITES = 16;
`endif
  localparam int unsigned CSR_ADDR_WIDTH = 12;
  localparam int unsigned CSR_DATA_WIDTH = 32;

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [TIME_WIDTH-1:0] time_t;
  typedef logic [STAMP_WIDTH-1:0] stamp_t;
  typedef logic [SESSION_WIDTH-1:0] session_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [MSG_LEN_WIDTH-1:0] msg_len_t;
  typedef logic [FRAME_ID_WIDTH-1:0] frame_id_t;
  typedef logic [EPOCH_WIDTH-1:0] epoch_t;
  typedef logic [SERVER_WIDTH-1:0] server_t;
  typedef logic [DRAM_ADDR_WIDTH-1:0] dram_addr_t;

  // Message sources
  typedef enum logic [1:0] {
    SRC_LINE_A = 2'd0,
    SRC_LINE_B = 2'd1,
    SRC_REPLAY = 2'd2
  } source_e;

  // Classification results
  typedef enum logic [2:0] {
    CLS_NONE      = 3'd0,
    CLS_NEW       = 3'd1,
    CLS_AHEAD     = 3'd2,
    CLS_FILL      = 3'd3,
    CLS_PENDING   = 3'd4,
    CLS_DUPLICATE = 3'd5,
    // Replay at or above the head, dropped without a claim
    CLS_ABOVE     = 3'd6,
    // Fill that a full gap table cannot split, dropped without a claim
    CLS_REFUSED   = 3'd7
  } class_e;

  typedef struct packed {
    logic speculative;
    logic aborted;
    logic replayed;
    logic stored;
  } msg_flags_t;

  // Message descriptor, valid on the first beat of a message
  typedef struct packed {
    seq_t       seq;
    time_t      ingress_time;
    source_e    source;
    msg_len_t   len;
    frame_id_t  frame;
    epoch_t     epoch;
    class_e     cls;
    msg_flags_t flags;
  } msg_desc_t;

  // Message-aligned 128-bit beat, byte 0 of a message in lane 0 of its first beat
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [MSG_WIDTH-1:0] data;
    msg_desc_t            desc;
  } msg_beat_t;

  // Line receiver to datagram decoder: payload bytes of one UDP datagram
  typedef struct packed {
    logic [LINE_WIDTH-1:0]      data;
    logic [LINE_KEEP_WIDTH-1:0] keep;
    logic                       first;
    logic                       last;
    time_t                      ingress_time;
    msg_len_t                   payload_length;
  } rx_beat_t;

  // Frame result from the line receiver, a few cycles after tlast
  typedef struct packed {
    logic fcs_error;
    logic checksum_error;
    logic length_error;
  } rx_done_t;

  typedef enum logic [1:0] {
    DG_DATA      = 2'd0,
    DG_HEARTBEAT = 2'd1,
    DG_END       = 2'd2
  } dgram_kind_e;

  // Decoded datagram header
  typedef struct packed {
    session_t    session;
    seq_t        seq;
    count_t      count;
    dgram_kind_e kind;
    frame_id_t   frame;
    time_t       ingress_time;
  } dgram_header_t;

  // Datagram result, issued once per frame whose header was decoded
  typedef struct packed {
    frame_id_t frame;
    logic      ok;
    logic      fcs_error;
    logic      checksum_error;
    logic      framing_error;
  } frame_done_t;

  // Resolution of a speculative frame, ordered after every message of that frame on its stream
  typedef struct packed {
    source_e   source;
    frame_id_t frame;
    logic      commit;
  } frame_event_t;

  // Merge modes
  typedef enum logic [1:0] {
    MODE_CUT_THROUGH = 2'd0,
    MODE_HOLDING     = 2'd1,
    MODE_SPILLING    = 2'd2
  } mode_e;

  // Output records
  typedef enum logic [2:0] {
    REC_MESSAGE        = 3'd0,
    REC_COMMIT         = 3'd1,
    REC_RETRACT        = 3'd2,
    REC_LOSS           = 3'd3,
    REC_SESSION        = 3'd4,
    REC_END_OF_SESSION = 3'd5
  } record_e;

  // Output tuser, valid on every beat of a record
  typedef struct packed {
    seq_t       seq;
    time_t      ingress_time;
    source_e    source;
    record_e    kind;
    msg_flags_t flags;
    logic       commit;
    epoch_t     epoch;
  } out_user_t;

  localparam int unsigned OUT_USER_WIDTH = $bits(out_user_t);

  // Gap table entry
  typedef struct packed {
    seq_t   first;
    seq_t   last;
    stamp_t detected;
    logic   requested;
  } gap_t;

  // Replay request
  typedef struct packed {
    session_t session;
    seq_t     first;
    count_t   count;
    server_t  server;
    epoch_t   epoch;
  } request_t;

  // Configuration from the register file
  typedef struct packed {
    logic [31:0] group;
    logic [15:0] port;
  } line_filter_t;

  typedef struct packed {
    logic        enable;
    logic [47:0] mac;
    logic [31:0] ip;
    logic [15:0] port;
  } server_cfg_t;

  typedef struct packed {
    line_filter_t [1:0]        line;
    logic                      vlan_check;
    logic [11:0]               vlan_id;
    logic [47:0]               local_mac;
    logic [31:0]               local_ip;
    logic [15:0]               local_port;
    server_cfg_t [SERVERS-1:0] server;
    logic [15:0]               tick_cycles;
    logic [15:0]               pace_rate;
    logic [15:0]               pace_burst;
    logic [3:0]                pace_outstanding;
    logic [31:0]               gap_wait;
    logic [15:0]               skew_window;
    logic [31:0]               line_down_timeout;
    logic [31:0]               request_timeout;
    logic [31:0]               backoff;
    logic [3:0]                attempts;
    dram_addr_t                data_ring_base;
    dram_addr_t                data_ring_size;
    dram_addr_t                index_ring_base;
    dram_addr_t                index_ring_size;
    logic [15:0]               spill_low_water;
  } gfh_cfg_t;

  // Commands from the register file, one-cycle pulses with their arguments
  typedef struct packed {
    logic               join_session;
    logic               leave_session;
    logic               session_any;
    session_t           session;
    seq_t               first;
    logic [SERVERS-1:0] servers;
  } gfh_cmd_t;

  // gfh_rx and gfh_dgram

  // Receiver drop causes, at most one per frame, in counter order
  typedef struct packed {
    logic runt;
    logic protocol;
    logic vlan;
    logic header_checksum;
    logic fragment;
    logic length;
    logic address;
  } rx_drop_t;

  // Datagram results for the receiver counters, one per frame that passed the receiver
  typedef struct packed {
    logic fail_fcs;
    logic fail_checksum;
    logic fail_framing;
    logic datagram;
    logic heartbeat;
    logic overflow;
  } dgram_count_t;

  // Byte address in the datagram decoder's beat buffer
  localparam int unsigned DGRAM_ADDR_WIDTH = 13;
  localparam int unsigned DGRAM_QUEUE_DEPTH = 8;

  typedef logic [DGRAM_ADDR_WIDTH-1:0] dgram_addr_t;

  // Message found by the datagram parser, bytes from start up to limit (exclusive)
  typedef struct packed {
    dgram_addr_t start;
    dgram_addr_t limit;
    dgram_addr_t first_limit;
    msg_len_t    len;
    logic        tag;
  } dgram_msg_t;

  // gfh_rcv
  typedef enum logic [1:0] {
    RCV_IDLE      = 2'd0,
    RCV_WAIT_LIVE = 2'd1,
    RCV_CATCHUP   = 2'd2,
    RCV_LIVE      = 2'd3
  } rcv_state_e;

  // First datagram or heartbeat of a session that passed every check
  typedef struct packed {
    session_t session;
    seq_t     seq;
    time_t    ingress_time;
    source_e  source;
  } learn_t;

  typedef struct packed {
    seq_t first;
    seq_t last;
  } seq_range_t;

  typedef struct packed {
    logic request;
    logic retry;
    logic timeout;
    logic failover;
    logic loss;
  } rcv_events_t;

  // Server, attempts on it and servers used up, shared by a request and its retry ranges
  typedef struct packed {
    server_t            server;
    logic [3:0]         attempts;
    logic [SERVERS-1:0] tried;
  } rcv_meta_t;

  // gfh_arb and gfh_seq

  localparam int unsigned LINE_ADDR_WIDTH = $clog2(LINE_BEATS);
  localparam int unsigned ENTRY_ADDR_WIDTH = $clog2(LINE_ENTRIES);
  localparam int unsigned ENTRY_ID_WIDTH = 12;
  localparam int unsigned FRAME_SLOT_WIDTH = $clog2(LINE_FRAMES);
  localparam int unsigned TICKET_WIDTH = 5;

  typedef logic [LINE_ADDR_WIDTH-1:0] beat_addr_t;
  typedef logic [ENTRY_ID_WIDTH-1:0] entry_id_t;
  typedef logic [FRAME_SLOT_WIDTH-1:0] frame_slot_t;
  typedef logic [TICKET_WIDTH-1:0] ticket_t;

  // Operations on a classification port
  typedef enum logic [2:0] {
    SEQ_OP_NONE      = 3'd0,
    SEQ_OP_MESSAGE   = 3'd1,
    SEQ_OP_HEARTBEAT = 3'd2,
    SEQ_OP_COMMIT    = 3'd3,
    SEQ_OP_FAIL      = 3'd4,
    SEQ_OP_JOIN      = 3'd5
  } seq_op_e;

  // A message asks about seq to last (the rest of its frame once the frame has resolved, else seq);
  // a join carries the live head in seq and the first sequence wanted in last
  typedef struct packed {
    seq_op_e   op;
    seq_t      seq;
    seq_t      last;
    logic      speculative;
    frame_id_t frame;
    stamp_t    stamp;
  } seq_query_t;

  // Answer to a port operation, one cycle after it was presented
  typedef struct packed {
    logic   retry;
    class_e cls;
    logic   committed;
    logic   first;
  } seq_result_t;

  // Gap table entry as read by gfh_rcv
  typedef struct packed {
    logic      valid;
    logic      speculative;
    logic      immediate;
    source_e   source;
    frame_id_t frame;
    gap_t      gap;
  } seq_gap_t;

  typedef struct packed {
    logic opened;
    logic merged;
    logic split_refused;
  } seq_events_t;

  // A 64-bit compare made in halves in one stage and combined in the next
  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low_less;
    logic low_equal;
  } seq_order_t;

  // Change to the gap table made by a classified message
  typedef enum logic [2:0] {
    TABLE_NONE         = 3'd0,
    TABLE_APPEND       = 3'd1,
    TABLE_FILL_REMOVE  = 3'd2,
    TABLE_FILL_FIRST   = 3'd3,
    TABLE_FILL_LAST    = 3'd4,
    TABLE_FILL_SPLIT   = 3'd5,
    TABLE_FILL_REFUSED = 3'd6,
    TABLE_CLEAR_TAGS   = 3'd7
  } table_op_e;

  localparam int unsigned GAP_INDEX_WIDTH = $clog2(GAP_ENTRIES);

  typedef logic [GAP_INDEX_WIDTH-1:0] gap_index_t;

  typedef struct packed {
    table_op_e  op;
    gap_index_t index;
    seq_t       first;
    seq_t       last;
    stamp_t     stamp;
    logic       speculative;
    logic       touch;
  } table_change_t;

  // One edit of the gap table a cycle: modify an entry, and insert one (moving the rest up) or
  // remove one (moving the rest down). The modify index counts after the move.
  typedef struct packed {
    logic                     modify;
    gap_index_t               modify_index;
    gap_t                     modify_entry;
    logic                     modify_speculative;
    logic                     modify_immediate;
    logic                     modify_local;
    logic                     modify_first;
    logic                     modify_last;
    logic                     modify_detected;
    logic                     modify_unrequest;
    logic                     insert;
    gap_index_t               insert_index;
    gap_t                     insert_entry;
    logic                     insert_speculative;
    logic                     insert_immediate;
    logic                     insert_local;
    logic                     remove;
    gap_index_t               remove_index;
    logic                     set_count;
    logic [GAP_INDEX_WIDTH:0] new_count;
    logic                     clear_tags;
    logic                     clear_all;
  } table_edit_t;

  // Sequences a frame with open claims filled, listed again if the frame fails
  typedef struct packed {
    seq_t first;
    seq_t last;
  } fill_run_t;

  // Line buffer entries: a datagram header or a message
  typedef enum logic [1:0] {
    ENTRY_MESSAGE   = 2'd0,
    ENTRY_DATA      = 2'd1,
    ENTRY_HEARTBEAT = 2'd2,
    ENTRY_END       = 2'd3
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    entry_id_t   id;
    frame_slot_t slot;
    session_t    session;
    seq_t        seq;
    count_t      count;
    msg_len_t    len;
    frame_id_t   frame;
    time_t       ingress_time;
    stamp_t      stamp;
    beat_addr_t  start;
  } line_entry_t;

  // Beat as kept in a line buffer, with the low four bits of the length its decoder gave it
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 aborted;
    logic [3:0]           tail;
    logic [MSG_WIDTH-1:0] data;
  } line_beat_t;

  // Claimed message waiting to leave its line
  typedef struct packed {
    entry_id_t   id;
    frame_slot_t slot;
    seq_t        seq;
    time_t       ingress_time;
    msg_len_t    len;
    frame_id_t   frame;
    epoch_t      epoch;
    class_e      cls;
    ticket_t     ticket;
    stamp_t      stamp;
    beat_addr_t  start;
  } claim_t;

  // Messages a whole-frame skip passes over after the copy that started it
  localparam int unsigned SKIP_COUNT_WIDTH = $clog2(MTU_BYTES / 2);

  typedef struct packed {
    logic [1:0]                       duplicate;
    logic [1:0]                       frame_skipped;
    logic [1:0][SKIP_COUNT_WIDTH-1:0] skipped;
    logic [1:0]                       other_session;
    logic [1:0]                       overflow;
    logic [1:0]                       buffer_full;
    logic [1:0]                       went_down;
    logic                             frame_failed;
    logic                             replay_drop;
    logic                             replay_duplicate;
    logic                             session_change;
  } arb_events_t;

  // gfh_merge, gfh_hold and gfh_out

  // Output buffer in beats, FIFO plus the output register
  localparam int unsigned OUT_FIFO_DEPTH = 128;
  localparam int unsigned OUT_CAPACITY = OUT_FIFO_DEPTH + 1;
  localparam int unsigned OUT_CREDIT_WIDTH = $clog2(OUT_CAPACITY + 1);

  // Beats and hold cells of one message
  localparam int unsigned MSG_BEATS_WIDTH = MSG_LEN_WIDTH - 3;
  localparam int unsigned MSG_CELLS_WIDTH = MSG_LEN_WIDTH - 5;

  // Hold store
  localparam int unsigned HOLD_INDEX_WIDTH = $clog2(HOLD_WINDOW);
  localparam int unsigned HOLD_CELL_WIDTH = $clog2(HOLD_CELLS);
  localparam int unsigned HOLD_COUNT_WIDTH = $clog2(HOLD_CELLS + 1);
  localparam int unsigned HOLD_BANKS = 8;
  localparam int unsigned HOLD_BANK_DEPTH = HOLD_CELLS * 2 / HOLD_BANKS;
  localparam int unsigned HOLD_BANK_ADDR_WIDTH = $clog2(HOLD_BANK_DEPTH);
  localparam int unsigned HOLD_WORD_WIDTH = 2 * MSG_WIDTH;
  localparam int unsigned HOLD_RESERVE = HOLD_CELLS / 8;

  // Sequence halves for two-part compares
  localparam int unsigned SEQ_HALF = SEQ_WIDTH / 2;
  typedef logic [SEQ_HALF-1:0] seq_half_t;

  // Position of a sequence relative to next, exact within the offset range
  localparam int unsigned SEQ_OFFSET_WIDTH = 12;
  typedef logic signed [SEQ_OFFSET_WIDTH-1:0] seq_offset_t;

  typedef struct packed {
    logic        below;
    logic        above;
    seq_offset_t offset;
  } seq_pos_t;

  // Owner of the merge output channel
  typedef enum logic [2:0] {
    SEL_NONE   = 3'd0,
    SEL_LIVE   = 3'd1,
    SEL_HOLD   = 3'd2,
    SEL_SPILL  = 3'd3,
    SEL_REPLAY = 3'd4
  } merge_source_e;

  // Destination of a message inside the merge
  typedef enum logic [2:0] {
    ROUTE_NONE   = 3'd0,
    ROUTE_OUTPUT = 3'd1,
    ROUTE_LANE   = 3'd2,
    ROUTE_HOLD   = 3'd3,
    ROUTE_SPILL  = 3'd4,
    ROUTE_DROP   = 3'd5
  } merge_route_e;

  // Merge to output: one message beat or one record
  typedef struct packed {
    record_e                   kind;
    logic                      last;
    logic [MSG_KEEP_WIDTH-1:0] keep;
    logic [MSG_WIDTH-1:0]      data;
    msg_desc_t                 desc;
    seq_t                      range_last;
  } out_item_t;

  // Beat at the block output
  typedef struct packed {
    logic [MSG_WIDTH-1:0]      data;
    logic [MSG_KEEP_WIDTH-1:0] keep;
    logic                      last;
    out_user_t                 user;
  } out_beat_t;

  localparam int unsigned OUT_BEAT_WIDTH = $bits(out_beat_t);

  // Range declared lost by recovery
  typedef struct packed {
    seq_t first;
    seq_t last;
  } loss_range_t;

  // Session start or end from recovery, with the time and line of its datagram
  typedef struct packed {
    logic     end_of_session;
    session_t session;
    seq_t     seq;
    epoch_t   epoch;
    time_t    ingress_time;
    source_e  source;
  } session_event_t;

  // Hold map entry, one per sequence in the window
  typedef struct packed {
    logic [HOLD_CELL_WIDTH-1:0] first_cell;
    logic                       replay;
    msg_desc_t                  desc;
  } hold_entry_t;

  localparam int unsigned HOLD_ENTRY_WIDTH = $bits(hold_entry_t);

  function automatic logic [MSG_BEATS_WIDTH-1:0] msg_beats(msg_len_t len);
    return (len == '0) ? MSG_BEATS_WIDTH'(1) :
        MSG_BEATS_WIDTH'(len[MSG_LEN_WIDTH-1:4]) + MSG_BEATS_WIDTH'(len[3:0] != '0);
  endfunction

  function automatic logic [MSG_CELLS_WIDTH-1:0] msg_cells(msg_len_t len);
    return (len == '0) ? MSG_CELLS_WIDTH'(1) :
        MSG_CELLS_WIDTH'(len[MSG_LEN_WIDTH-1:6]) + MSG_CELLS_WIDTH'(len[5:0] != '0);
  endfunction

  // Valid bytes of a beat with `left` message bytes still to send
  function automatic logic [MSG_KEEP_WIDTH-1:0] keep_of(msg_len_t left);
    return (left >= msg_len_t'(MSG_KEEP_WIDTH)) ? '1 : ~({MSG_KEEP_WIDTH{1'b1}} << left[3:0]);
  endfunction

  // Position of seq against base. The low halves are subtracted and the high half is only
  // compared with base_hi, base_hi + 1 and base_hi - 1 (kept in registers), so no carry runs
  // past SEQ_HALF bits in one stage.
  localparam int unsigned SEQ_POS_WIDTH = (SEQ_HALF + 2 > SEQ_OFFSET_WIDTH + 1) ? SEQ_HALF + 2 :
      SEQ_OFFSET_WIDTH + 1;

  function automatic seq_pos_t seq_position(seq_t seq, seq_t base, seq_half_t base_hi_plus,
                                            seq_half_t base_hi_minus);
    seq_pos_t                        pos;
    logic        [       SEQ_HALF:0] low;
    logic                            borrow;
    logic                            zero_high;
    logic                            minus_high;
    seq_half_t                       seq_hi;
    seq_half_t                       base_hi;
    logic signed [SEQ_POS_WIDTH-1:0] wide;
    localparam logic signed [SEQ_POS_WIDTH-1:0] Top = SEQ_POS_WIDTH'(2 ** (SEQ_OFFSET_WIDTH - 1) - 1);
    localparam logic signed [SEQ_POS_WIDTH-1:0] Bottom = -SEQ_POS_WIDTH'(2 ** (SEQ_OFFSET_WIDTH - 1));
    seq_hi = seq[SEQ_WIDTH-1:SEQ_HALF];
    base_hi = base[SEQ_WIDTH-1:SEQ_HALF];
    low = {1'b0, seq[SEQ_HALF-1:0]} - {1'b0, base[SEQ_HALF-1:0]};
    borrow = low[SEQ_HALF];
    zero_high = ((seq_hi == base_hi) && !borrow) || ((seq_hi == base_hi_plus) && borrow);
    minus_high = ((seq_hi == base_hi) && borrow) || ((seq_hi == base_hi_minus) && !borrow);
    wide = $signed({{(SEQ_POS_WIDTH - SEQ_HALF) {minus_high}}, low[SEQ_HALF-1:0]});
    pos.offset = seq_offset_t'(wide);
    pos.below = 1'b0;
    pos.above = 1'b0;
    if (zero_high) begin
      pos.above = wide > Top;
    end else if (minus_high) begin
      pos.below = wide < Bottom;
    end else begin
      pos.above = seq_hi > base_hi;
      pos.below = !pos.above;
    end
    return pos;
  endfunction

  // Unsigned a > b from the two halves
  function automatic logic seq_greater(seq_t a, seq_t b);
    return (a[SEQ_WIDTH-1:SEQ_HALF] > b[SEQ_WIDTH-1:SEQ_HALF]) ||
        ((a[SEQ_WIDTH-1:SEQ_HALF] == b[SEQ_WIDTH-1:SEQ_HALF]) &&
         (a[SEQ_HALF-1:0] > b[SEQ_HALF-1:0]));
  endfunction

  // gfh_spill and gfh_axi

  // DRAM words are 16-byte beats, addressed by word
  localparam int unsigned DRAM_BEAT_BYTES = DRAM_DATA_WIDTH / 8;
  localparam int unsigned DRAM_WORD_WIDTH = DRAM_ADDR_WIDTH - $clog2(DRAM_BEAT_BYTES);
  localparam int unsigned DRAM_TAG_WIDTH = $clog2(DRAM_READS);
  localparam int unsigned DRAM_LEN_WIDTH = 8;
  localparam int unsigned DRAM_BURST_BEATS = 16;
  localparam int unsigned DRAM_BURST_WIDTH = $clog2(DRAM_BURST_BEATS);
  localparam logic [2:0] DRAM_SIZE_BEAT = 3'($clog2(DRAM_BEAT_BYTES));
  localparam logic [1:0] DRAM_BURST_INCR = 2'b01;
  localparam int unsigned AXI_READ_CLIENTS = 2;

  // Message ring records and index ring entries
  localparam int unsigned SPILL_BLOCK_MESSAGES = 64;
  localparam int unsigned SPILL_COUNT_WIDTH = $clog2(SPILL_BLOCK_MESSAGES + 1);
  localparam int unsigned SPILL_PREFIX_BYTES = 4;
  localparam int unsigned SPILL_OFFSET_WIDTH = 16;
  localparam int unsigned SPILL_FLAG_WIDTH = 3;
  localparam int unsigned SPILL_ENTRY_WORDS = 2;
  localparam int unsigned SPILL_FIELD_WIDTH = 64;
  localparam int unsigned SPILL_BYTES_WIDTH = 24;
  localparam int unsigned SPILL_CHECK_WIDTH = 16;
  localparam int unsigned SPILL_TOTAL_WIDTH = 32;
  localparam int unsigned SPILL_RESERVE_WIDTH = 8;
  localparam int unsigned SPILL_BLOCK_WORDS_WIDTH = 14;

  typedef logic [DRAM_WORD_WIDTH-1:0] dram_word_t;
  typedef logic [DRAM_TAG_WIDTH-1:0] dram_tag_t;
  typedef logic [DRAM_BURST_WIDTH-1:0] burst_len_t;
  typedef logic [SPILL_TOTAL_WIDTH-1:0] spill_total_t;
  typedef logic [SPILL_CHECK_WIDTH-1:0] spill_check_t;
  typedef logic [SPILL_RESERVE_WIDTH-1:0] spill_reserve_t;
  typedef logic [SPILL_BLOCK_WORDS_WIDTH-1:0] spill_words_t;

  typedef enum logic {
    AXI_RD_INDEX = 1'b0,
    AXI_RD_DATA  = 1'b1
  } axi_rd_client_e;

  typedef enum logic {
    AXI_WR_DATA  = 1'b0,
    AXI_WR_INDEX = 1'b1
  } axi_wr_client_e;

  // gfh_axi client requests and beats, len is beats minus one
  typedef struct packed {
    dram_addr_t addr;
    burst_len_t len;
  } axi_rd_cmd_t;

  typedef struct packed {
    logic [DRAM_DATA_WIDTH-1:0] data;
    logic                       last;
    logic                       error;
  } axi_rd_beat_t;

  typedef struct packed {
    axi_wr_client_e client;
    dram_addr_t     addr;
    burst_len_t     len;
  } axi_wr_cmd_t;

  typedef struct packed {
    logic [DRAM_DATA_WIDTH-1:0] data;
    logic                       last;
  } axi_wr_beat_t;

  typedef struct packed {
    axi_wr_client_e client;
    logic           error;
  } axi_wr_done_t;

  // Record prefix, stored little-endian ahead of the payload
  typedef struct packed {
    logic [SPILL_OFFSET_WIDTH-1:0] offset;
    logic [SPILL_FLAG_WIDTH-1:0]   flags;
    source_e                       source;
    msg_len_t                      len;
  } spill_prefix_t;

  // Index ring entry, one per block, first sequence in the lowest bytes
  typedef struct packed {
    spill_total_t                 total;
    spill_check_t                 check;
    logic [4:0]                   spare;
    logic                         discard;
    epoch_t                       epoch;
    logic [7:0]                   count;
    logic [SPILL_BYTES_WIDTH-1:0] bytes;
    dram_addr_t                   addr;
    logic [SPILL_FIELD_WIDTH-1:0] base_time;
    logic [SPILL_FIELD_WIDTH-1:0] first;
  } spill_entry_t;

  // Ring bounds in words: tail is the first word less than one burst from the end
  typedef struct packed {
    dram_word_t base;
    dram_word_t last;
    dram_word_t tail;
  } spill_ring_t;

  // Spill input: a frame resolution, a flush, a beat, or a beat after a resolution
  typedef struct packed {
    logic      resolve;
    logic      commit;
    logic      flush;
    logic      beat;
    msg_beat_t msg;
  } spill_input_t;

  // Writer item from the block logic to the packer, steps taken in field order
  typedef struct packed {
    logic                 resolve;
    logic                 commit;
    logic                 flush;
    logic                 spec_start;
    logic                 beat;
    logic                 open;
    logic                 first;
    logic                 last;
    logic [MSG_WIDTH-1:0] data;
    spill_prefix_t        prefix;
    spill_reserve_t       reserve;
    seq_t                 seq;
    time_t                ingress_time;
    epoch_t               epoch;
    spill_total_t         total;
  } spill_item_t;

  // Block handed from the index reader to the unpacker
  typedef struct packed {
    dram_word_t   skip;
    logic         discard;
    seq_t         first;
    seq_t         last;
    time_t        base_time;
    logic [7:0]   count;
    spill_words_t words;
    epoch_t       epoch;
    spill_total_t total;
    spill_total_t total_end;
  } spill_job_t;

  // Sequence range reported after a DRAM error response
  typedef struct packed {
    seq_t first;
    seq_t last;
  } spill_error_t;

  // gfh_csr

  localparam int unsigned CSR_RECEIVERS = 3;

  // Receiver counter events, one pulse per counted frame, datagram or message
  typedef struct packed {
    logic frame;
    logic drop_runt;
    logic drop_protocol;
    logic drop_vlan;
    logic drop_header_checksum;
    logic drop_fragment;
    logic drop_length;
    logic drop_address;
    logic fail_fcs;
    logic fail_checksum;
    logic fail_framing;
    logic datagram;
    logic heartbeat;
    logic duplicate;
    logic other_session;
    logic drop_buffer_full;
  } csr_rx_events_t;

  // Map a receiver's drop causes and datagram results to its counter events. A decoder
  // overflow is also reported as a framing failure, so it has no counter of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic csr_rx_events_t rx_events_of(logic frame, rx_drop_t drop, dgram_count_t count,
                                                  logic duplicate, logic other_session,
                                                  logic buffer_full);
    csr_rx_events_t events;
    events.frame                = frame;
    events.drop_runt            = drop.runt;
    events.drop_protocol        = drop.protocol;
    events.drop_vlan            = drop.vlan;
    events.drop_header_checksum = drop.header_checksum;
    events.drop_fragment        = drop.fragment;
    events.drop_length          = drop.length;
    events.drop_address         = drop.address;
    events.fail_fcs             = count.fail_fcs;
    events.fail_checksum        = count.fail_checksum;
    events.fail_framing         = count.fail_framing;
    events.datagram             = count.datagram;
    events.heartbeat            = count.heartbeat;
    events.duplicate            = duplicate;
    events.other_session        = other_session;
    events.drop_buffer_full     = buffer_full;
    return events;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Counter increments and interrupt causes of one cycle; receivers are line A, line B, replay
  typedef struct packed {
    csr_rx_events_t [CSR_RECEIVERS-1:0]             rx;
    logic [CSR_RECEIVERS-1:0][SKIP_COUNT_WIDTH-1:0] skipped;
    logic                                           gap_opened;
    logic                                           gap_merge;
    logic                                           gap_split_refused;
    logic                                           request;
    logic                                           retry;
    logic [3:0]                                     timeouts;
    logic                                           failover;
    logic                                           loss;
    seq_t                                           loss_first;
    seq_t                                           loss_last;
    logic                                           spill_drop;
    logic                                           spill_loss;
    seq_t                                           spill_loss_seq;
    logic                                           retract;
    logic [1:0]                                     frames_failed;
    count_t                                         replay_drop;
    count_t                                         replay_refusal;
    logic [1:0]                                     dram_errors;
    logic                                           session_change;
    logic                                           line_a_down;
    logic                                           line_b_down;
    logic                                           entered_live;
    logic                                           session_adopted;
    logic                                           end_of_session;
    logic                                           returned_idle;
    logic                                           replay_down;
    logic                                           skew_valid;
    logic                                           skew_late_b;
    stamp_t                                         skew;
  } csr_events_t;

  // Block state shown in the status registers
  typedef struct packed {
    rcv_state_e  state;
    mode_e       mode;
    logic        line_a_up;
    logic        line_b_up;
    epoch_t      epoch;
    logic        leaving;
    logic        draining;
    server_t     server;
    logic [1:0]  tcp_state;
    seq_t        next;
    seq_t        head;
    logic [31:0] spilled;
    logic [5:0]  gaps;
    logic [3:0]  in_flight;
    logic [15:0] tokens;
    session_t    session;
  } csr_status_t;

  // Steps of the old session's drain after a session change
  typedef enum logic [2:0] {
    DRAIN_NONE  = 3'd0,
    DRAIN_LOW   = 3'd1,
    DRAIN_HIGH  = 3'd2,
    DRAIN_RANGE = 3'd3,
    DRAIN_STEP  = 3'd4
  } drain_e;

endpackage
