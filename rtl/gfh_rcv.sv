// Recovery engine

module gfh_rcv
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned WINDOW = HOLD_WINDOW,
    parameter int unsigned CELL_WIDTH = $clog2(HOLD_CELLS + 1)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input gfh_cfg_t cfg_i,
    input gfh_cmd_t cmd_i,

    // Join and session
    output logic     learning_o,
    output session_t join_session_o,
    output logic     join_any_o,
    input  logic     learn_valid_i,
    input  learn_t   learn_i,
    input  logic     adopt_valid_i,
    input  learn_t   adopt_i,
    output logic     init_valid_o,
    output seq_t     init_next_o,
    output seq_t     init_head_o,
    output logic     leave_o,
    output session_t session_o,
    output epoch_t   epoch_o,

    // END_OF_SESSION taken by the output, which ends recovery. It is tied low by default until the
    // output side reports it.
    input logic session_end_i = 1'b0,

    // Sequence state
    input seq_t                   next_i,
    input mode_e                  mode_i,
    input logic  [CELL_WIDTH-1:0] hold_free_cells_i,
    input logic                   refusing_i,
    input logic                   replay_refused_i,
    input logic                   output_stalled_i,

    // Gap offers
    input  logic       offer_valid_i,
    output logic       offer_ready_o,
    input  seq_range_t offer_i,

    // Listed parts of a range
    output logic       query_valid_o,
    input  logic       query_ready_i,
    output seq_range_t query_o,
    input  logic       answer_valid_i,
    output logic       answer_ready_o,
    input  logic       answer_part_i,
    input  seq_range_t answer_i,
    input  logic       answer_end_i,

    // Replay fills
    input logic replay_fill_valid_i,
    input seq_t replay_fill_seq_i,

    // Requests
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output request_t req_o,

    // Connection events of build T, tied low in build U
    input  logic    connection_failed_i = 1'b0,
    input  logic    connection_moved_i = 1'b0,
    input  logic    server_exhausted_i = 1'b0,
    input  server_t connection_server_i = '0,
    input  logic    replay_down_i = 1'b0,

    // Ranges declared lost
    output logic       lost_valid_o,
    input  logic       lost_ready_i,
    output seq_range_t lost_o,

    // Status
    output rcv_state_e                      state_o,
    output logic        [      SERVERS-1:0] usable_servers_o,
    output logic        [             31:0] requests_o,
    output logic        [             31:0] retries_o,
    output rcv_events_t                     events_o,
    output logic        [$clog2(ENTRIES):0] connection_timeouts_o,
    output logic        [  COUNT_WIDTH-1:0] tokens_o,
    output logic        [$clog2(ENTRIES):0] in_flight_o,
    output server_t                         server_o
);

  `include "gfh_assert.svh"

  localparam int unsigned EntryWidth = $clog2(ENTRIES);
  localparam int unsigned AttemptWidth = 4;
  localparam int unsigned TokenWidth = COUNT_WIDTH + 1;
  localparam int unsigned ReserveWidth = COUNT_WIDTH + EntryWidth + 1;
  // Requests and fills lie within a window and a burst of next, so 24-bit offsets from next
  // cannot alias
  localparam int unsigned OffsetWidth = 24;

  // Server, attempts on it and servers used up, shared by a request and its retry ranges
  typedef struct packed {
    server_t                 server;
    logic [AttemptWidth-1:0] attempts;
    logic [SERVERS-1:0]      tried;
  } meta_t;

  typedef struct packed {
    session_t session;
    seq_t     seq;
  } learned_t;

  // Pacing and timer registers, sampled once a cycle
  typedef struct packed {
    logic [15:0]        tick_cycles;
    logic [15:0]        pace_rate;
    logic [15:0]        pace_burst;
    logic [3:0]         pace_outstanding;
    logic [31:0]        request_timeout;
    logic [31:0]        backoff;
    logic [3:0]         attempts;
    logic [SERVERS-1:0] enabled;
  } pacing_t;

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

  // A retry range sends its lowest part from its own entry, and its highest part from a free one
  typedef enum logic [1:0] {
    SOURCE_FRESH  = 2'd0,
    SOURCE_BOTTOM = 2'd1,
    SOURCE_TOP    = 2'd2
  } source_e;

  typedef enum logic [2:0] {
    QUERY_IDLE   = 3'd0,
    QUERY_SETUP  = 3'd1,
    QUERY_SEND   = 3'd2,
    QUERY_ANSWER = 3'd3
  } query_e;

  typedef enum logic [1:0] {
    ASK_DIRTY  = 2'd0,
    ASK_LOST   = 2'd1,
    ASK_EXPAND = 2'd2
  } ask_e;

  // Register the commands and the pacing registers, which fan out widely
  gfh_cmd_t cmd_q;
  pacing_t  pacing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q    <= '0;
      pacing_q <= '0;
    end else begin
      cmd_q <= cmd_i;
      pacing_q.tick_cycles <= cfg_i.tick_cycles;
      pacing_q.pace_rate <= cfg_i.pace_rate;
      pacing_q.pace_burst <= cfg_i.pace_burst;
      pacing_q.pace_outstanding <= (cfg_i.pace_outstanding > 4'(ENTRIES)) ? 4'(ENTRIES) :
          cfg_i.pace_outstanding;
      pacing_q.request_timeout <= cfg_i.request_timeout;
      pacing_q.backoff <= cfg_i.backoff;
      pacing_q.attempts <= (cfg_i.attempts == '0) ? 4'd1 : cfg_i.attempts;
      for (int server = 0; server < SERVERS; server++) begin
        pacing_q.enabled[server] <= cfg_i.server[server].enable;
      end
    end
  end

  // Recovery state and session
  rcv_state_e               state_q;
  session_t                 session_q;
  session_t                 join_session_q;
  logic                     join_any_q;
  seq_t                     join_first_q;
  logic       [SERVERS-1:0] servers_q;
  epoch_t                   epoch_q;
  logic       [        1:0] init_step_q;
  learned_t                 learned_q;
  seq_t                     init_first_q;
  logic                     head_high_greater_q;
  logic                     head_high_equal_q;
  logic                     head_low_greater_q;
  logic                     cancel;
  logic                     learn_take;
  logic                     adopt_take;
  logic                     session_end;
  logic       [SERVERS-1:0] usable_servers;
  server_t                  current_server_q;
  logic                     recovering;
  logic                     table_empty;
  logic                     issue_idle;

  assign usable_servers = servers_q & pacing_q.enabled;
  assign recovering = (state_q == RCV_CATCHUP || state_q == RCV_LIVE) && init_step_q == '0;
  assign learn_take = state_q == RCV_WAIT_LIVE && learn_valid_i && init_step_q == '0;
  assign adopt_take = (state_q == RCV_CATCHUP || state_q == RCV_LIVE) && adopt_valid_i &&
      init_step_q == '0;
  assign session_end = session_end_i && (state_q == RCV_CATCHUP || state_q == RCV_LIVE);
  assign cancel = cmd_q.join_session || cmd_q.leave_session || learn_take || adopt_take ||
      session_end;

  // Lowest server in a set
  function automatic server_t lowest_server(logic [SERVERS-1:0] set);
    server_t found;
    found = '0;
    for (int server = SERVERS - 1; server >= 0; server--) begin
      if (set[server]) found = server_t'(server);
    end
    return found;
  endfunction

  // Next server after a given one in index order, wrapping around
  function automatic server_t server_after(server_t current, logic [SERVERS-1:0] set);
    server_t found;
    found = current;
    for (int step = SERVERS - 1; step >= 1; step--) begin
      if (set[(32'(current)+step)%SERVERS]) found = server_t'((32'(current) + step) % SERVERS);
    end
    return found;
  endfunction

  // Double the backoff for each attempt already made, saturating at 32 bits
  function automatic logic [31:0] scaled_backoff(logic [31:0] base,
                                                 logic [AttemptWidth-1:0] attempts);
    logic [AttemptWidth-1:0] shift;
    logic [47:0] wide;
    shift = (attempts > AttemptWidth'(1)) ? attempts - AttemptWidth'(1) : '0;
    wide  = 48'(base) << shift;
    return (wide[47:32] != '0) ? '1 : wide[31:0];
  endfunction

  // The merge takes an init a cycle late, so its mode is read only once the init has settled
  logic [1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= '0;
    else if (init_step_q == 2'd2) settle_q <= 2'd3;
    else if (settle_q != '0) settle_q <= settle_q - 2'd1;
  end

  // Follow join, learn, leave and the end of session
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= RCV_IDLE;
      session_q           <= '0;
      join_session_q      <= '0;
      join_any_q          <= 1'b0;
      join_first_q        <= '0;
      servers_q           <= '0;
      epoch_q             <= '0;
      init_step_q         <= '0;
      learned_q           <= '0;
      init_first_q        <= '0;
      head_high_greater_q <= 1'b0;
      head_high_equal_q   <= 1'b0;
      head_low_greater_q  <= 1'b0;
      init_valid_o        <= 1'b0;
      init_next_o         <= '0;
      init_head_o         <= '0;
      leave_o             <= 1'b0;
    end else begin
      init_valid_o <= 1'b0;
      leave_o      <= 1'b0;

      if (cmd_q.join_session) begin
        state_q        <= RCV_WAIT_LIVE;
        join_session_q <= cmd_q.session;
        join_any_q     <= cmd_q.session_any;
        join_first_q   <= cmd_q.first;
        servers_q      <= cmd_q.servers;
        epoch_q        <= epoch_q + 1'b1;
        init_step_q    <= '0;
      end else if (cmd_q.leave_session) begin
        state_q     <= RCV_IDLE;
        leave_o     <= 1'b1;
        init_step_q <= '0;
      end else if (session_end) begin
        state_q <= RCV_IDLE;
      end else if (learn_take || adopt_take) begin
        // A session adopted later is joined again from its first sequence
        learned_q.session <= learn_take ? learn_i.session : adopt_i.session;
        learned_q.seq <= learn_take ? learn_i.seq : adopt_i.seq;
        init_first_q <= learn_take ? join_first_q : seq_t'(1);
        if (adopt_take) epoch_q <= epoch_q + 1'b1;
        init_step_q <= 2'd1;
      end else if (init_step_q == 2'd1) begin
        // Compare the first sequence with the live head in two halves
        if (init_first_q == '0) init_first_q <= learned_q.seq;
        head_high_greater_q <= learned_q.seq[SEQ_WIDTH-1:SEQ_WIDTH/2] >
            init_first_q[SEQ_WIDTH-1:SEQ_WIDTH/2];
        head_high_equal_q <= learned_q.seq[SEQ_WIDTH-1:SEQ_WIDTH/2] ==
            init_first_q[SEQ_WIDTH-1:SEQ_WIDTH/2];
        head_low_greater_q <= learned_q.seq[SEQ_WIDTH/2-1:0] >= init_first_q[SEQ_WIDTH/2-1:0];
        init_step_q <= 2'd2;
      end else if (init_step_q == 2'd2) begin
        init_valid_o <= 1'b1;
        init_next_o <= init_first_q;
        init_head_o <= (head_high_greater_q || (head_high_equal_q && head_low_greater_q)) ?
            learned_q.seq : init_first_q;
        session_q <= learned_q.session;
        state_q <= RCV_CATCHUP;
        init_step_q <= '0;
      end else if (state_q == RCV_CATCHUP && mode_i == MODE_CUT_THROUGH && settle_q == '0 &&
                   table_empty && issue_idle) begin
        state_q <= RCV_LIVE;
      end else if (state_q == RCV_LIVE && mode_i != MODE_CUT_THROUGH) begin
        state_q <= RCV_CATCHUP;
      end
    end
  end

  assign learning_o = state_q == RCV_WAIT_LIVE && init_step_q == '0;
  assign join_session_o = join_session_q;
  assign join_any_o = join_any_q;
  assign session_o = session_q;
  assign epoch_o = epoch_q;
  assign state_o = state_q;
  assign usable_servers_o = usable_servers;

  // Microsecond tick and token bucket
  logic   [          15:0] tick_count_q;
  logic   [          15:0] tick_count_d;
  logic                    tick_q;
  logic   [TokenWidth-1:0] tokens_q;
  logic   [TokenWidth-1:0] tokens_d;
  count_t                  debit_q;
  logic                    allocate;
  count_t                  count_q;

  // The debit lands a cycle after the request is taken, before the next count is decided
  always_comb begin
    tokens_d = tokens_q - TokenWidth'(debit_q) + (tick_q ? TokenWidth'(pacing_q.pace_rate) : '0);
    if (tokens_d > TokenWidth'(pacing_q.pace_burst)) tokens_d = TokenWidth'(pacing_q.pace_burst);
  end

  // Register the tick, so it is high in the last cycle of each period. A length of zero stops it.
  assign tick_count_d = (pacing_q.tick_cycles == '0 || tick_q) ? '0 : tick_count_q + 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      tick_q       <= 1'b0;
      tokens_q     <= '0;
      debit_q      <= '0;
    end else begin
      tick_count_q <= tick_count_d;
      tick_q <= pacing_q.tick_cycles != '0 && tick_count_d >= pacing_q.tick_cycles - 16'd1;
      debit_q <= allocate ? count_q : '0;
      tokens_q <= tokens_d;
    end
  end

  // Request table: one request in flight per entry, a range whose parts wait for a retry at the
  // entry's level (low), and a range that timed out at that level and waits for the next (high)
  logic   [   ENTRIES-1:0] valid_q;
  logic   [   ENTRIES-1:0] req_valid_q;
  logic   [   ENTRIES-1:0] req_tag_q;
  logic   [   ENTRIES-1:0] dirty_q;
  seq_t                    req_first_q    [ENTRIES];
  seq_t                    req_last_q     [ENTRIES];
  count_t                  req_count_q    [ENTRIES];
  meta_t                   meta_q         [ENTRIES];
  logic   [          31:0] remaining_q    [ENTRIES];
  count_t                  pending_q      [ENTRIES];
  logic   [   ENTRIES-1:0] low_valid_q;
  logic   [   ENTRIES-1:0] low_blocked_q;
  seq_t                    low_first_q    [ENTRIES];
  seq_t                    low_last_q     [ENTRIES];
  logic   [   ENTRIES-1:0] high_valid_q;
  seq_t                    high_first_q   [ENTRIES];
  seq_t                    high_last_q    [ENTRIES];
  meta_t                   high_meta_q    [ENTRIES];
  meta_t                   req_meta_q     [ENTRIES];
  logic   [   ENTRIES-1:0] merge_valid_q;
  seq_t                    merge_last_q   [ENTRIES];
  meta_t                   merge_meta_q   [ENTRIES];
  logic   [          31:0] backoff_q      [ENTRIES];
  logic   [   ENTRIES-1:0] lost_pending_q;
  logic   [   ENTRIES-1:0] level_start;
  logic                    split;
  logic   [EntryWidth-1:0] split_from;
  logic                    park;

  // Hold a refusal by the stores until hold frees a cell, while a request in flight covers next.
  // A refused message is not sent again, so deadlines would otherwise run on while hold stays
  // full. With no request at next, hold frees no cell, so the deadlines run to free an entry.
  logic                    refused_q;
  logic   [CELL_WIDTH-1:0] refused_free_q;
  logic                    refusing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q      <= 1'b0;
      refused_free_q <= '0;
    end else if (cancel) begin
      refused_q <= 1'b0;
    end else if (replay_refused_i) begin
      refused_q      <= 1'b1;
      refused_free_q <= hold_free_cells_i;
    end else if (hold_free_cells_i > refused_free_q) begin
      refused_q <= 1'b0;
    end
  end

  // Place each request against next and the latest fill, as 32-bit offsets inside the window
  logic                   fill_valid_q;
  logic                   fill_valid_qq;
  logic [OffsetWidth-1:0] fill_low_q;
  logic [OffsetWidth-1:0] next_offset_q [ENTRIES];
  logic [OffsetWidth-1:0] fill_offset_q [ENTRIES];
  logic [    ENTRIES-1:0] settled_q;
  logic [    ENTRIES-1:0] covers_next;
  logic [    ENTRIES-1:0] passed;
  logic [    ENTRIES-1:0] fill_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q  <= 1'b0;
      fill_valid_qq <= 1'b0;
    end else begin
      fill_valid_q  <= replay_fill_valid_i;
      fill_valid_qq <= fill_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_low_q <= replay_fill_seq_i[OffsetWidth-1:0];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      next_offset_q[entry] <= next_i[OffsetWidth-1:0] - req_first_q[entry][OffsetWidth-1:0];
      fill_offset_q[entry] <= fill_low_q - req_first_q[entry][OffsetWidth-1:0];
    end
  end

  // The offsets of a request are stale in the cycle after it is written
  logic                  issue_writes;
  logic [EntryWidth-1:0] issue_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        settled_q[entry] <= !(issue_writes && issue_slot_q == EntryWidth'(entry));
      end
    end
  end

  // Compare the offsets with the count a cycle later. A request written in this cycle takes
  // no result from the request it replaces.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      covers_next <= '0;
      passed      <= '0;
      fill_hit    <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic fresh;
        logic covers;
        fresh  = settled_q[entry] && !(issue_writes && issue_slot_q == EntryWidth'(entry));
        covers = next_offset_q[entry] < OffsetWidth'(req_count_q[entry]);
        covers_next[entry] <= fresh && covers;
        passed[entry] <= fresh && !next_offset_q[entry][OffsetWidth-1] && !covers;
        fill_hit[entry] <= fresh && fill_valid_qq &&
            fill_offset_q[entry] < OffsetWidth'(req_count_q[entry]);
      end
    end
  end

  // Requests sent earlier to the same server. A server answers in order, so a replay fill inside
  // one of them shows that the server has reached it and pushes the deadlines of those behind it.
  // The push lands a cycle after the fill, which keeps the compare off the timeout path.
  logic [ENTRIES-1:0] earlier_q[ENTRIES];
  logic [ENTRIES-1:0] pushed_q;

  assign refusing = refusing_i ||
      ((replay_refused_i || refused_q) && (covers_next & valid_q & req_valid_q) != '0);

  // Decide what a timeout does: another attempt on the server, a failover, or a loss
  logic  [ENTRIES-1:0] timeout_due;
  logic  [ENTRIES-1:0] expired_q;
  logic  [ENTRIES-1:0] abandoned_q;
  logic  [ENTRIES-1:0] timeout;
  logic  [ENTRIES-1:0] timeout_failover;
  logic  [ENTRIES-1:0] timeout_lost;
  meta_t               timeout_meta     [ENTRIES];
  logic  [       31:0] timeout_backoff  [ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [SERVERS-1:0] untried;
      logic               again;
      untried = usable_servers & ~req_meta_q[entry].tried;
      again = req_meta_q[entry].attempts < AttemptWidth'(pacing_q.attempts);
      timeout_due[entry] = valid_q[entry] && req_valid_q[entry] && (expired_q[entry] ||
          (settled_q[entry] && !fill_hit[entry] && !pushed_q[entry] && remaining_q[entry] == '0));
      timeout_failover[entry] = !again && untried != '0 && !abandoned_q[entry];
      timeout_lost[entry] = (!again && untried == '0) || abandoned_q[entry];
      timeout_meta[entry] = req_meta_q[entry];
      timeout_backoff[entry] = '0;
      if (again) begin
        timeout_meta[entry].attempts = req_meta_q[entry].attempts + AttemptWidth'(1);
        timeout_backoff[entry] = scaled_backoff(pacing_q.backoff, req_meta_q[entry].attempts);
      end else begin
        // The last attempt on a server fails over at once, without a backoff
        timeout_meta[entry].server = server_after(req_meta_q[entry].server, untried);
        timeout_meta[entry].attempts = AttemptWidth'(1);
        timeout_meta[entry].tried = req_meta_q[entry].tried |
            (SERVERS'(1) << server_after(req_meta_q[entry].server, untried));
      end
    end
  end

  // Take one timeout a cycle, so each is counted. The others wait at zero.
  assign timeout = timeout_due & (~timeout_due + ENTRIES'(1));

  // Requests sent before the connection moved stay on the old one and keep their deadlines
  logic [ENTRIES-1:0] old_connection_q;
  logic [ENTRIES-1:0] failed_q;
  logic [ENTRIES-1:0] on_connection;

  assign on_connection = valid_q & req_valid_q & ~old_connection_q & ~expired_q & ~timeout;

  // A failed connection times out every request in flight on it, counted at once, and
  // REPLAY_DOWN declares the ranges of all requests in flight lost. Both wait here for their turn
  // at the timeout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q        <= '0;
      abandoned_q      <= '0;
      failed_q         <= '0;
      old_connection_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (cancel || timeout[entry] || !(valid_q[entry] && req_valid_q[entry])) begin
          expired_q[entry]   <= 1'b0;
          abandoned_q[entry] <= 1'b0;
          failed_q[entry]    <= 1'b0;
        end
        if (!cancel && on_connection[entry] && connection_failed_i) begin
          expired_q[entry] <= 1'b1;
          failed_q[entry]  <= 1'b1;
        end
        if (!cancel && valid_q[entry] && req_valid_q[entry] && !timeout[entry] && replay_down_i) begin
          expired_q[entry]   <= 1'b1;
          abandoned_q[entry] <= 1'b1;
        end
        if (connection_moved_i && valid_q[entry] && req_valid_q[entry]) begin
          old_connection_q[entry] <= 1'b1;
        end
      end
      if (allocate) old_connection_q[issue_slot_q] <= 1'b0;
      if (cancel) old_connection_q <= '0;
    end
  end

  logic [EntryWidth:0] failed_count;

  always_comb begin
    failed_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      failed_count += (EntryWidth + 1)'(on_connection[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) connection_timeouts_o <= '0;
    else connection_timeouts_o <= (connection_failed_i && !cancel) ? failed_count : '0;
  end

  `GFH_ASSERT(AbandonedExpires, (abandoned_q & ~expired_q) == '0)

  // In-flight count, free entries and the work that waits for a request
  logic [  EntryWidth:0] in_flight;
  logic [  EntryWidth:0] free_count;
  logic                  free_exists;
  logic [EntryWidth-1:0] free_index;
  logic [   ENTRIES-1:0] bottom_ready;
  logic [   ENTRIES-1:0] top_ready;
  logic                  below_limit;
  logic [   ENTRIES-1:0] issue_owns;

  // A request that timed out is no longer in flight, although its range waits for the retry
  always_comb begin
    in_flight  = '0;
    free_count = '0;
    free_index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      in_flight += (EntryWidth + 1)'(valid_q[entry] && req_valid_q[entry]);
      free_count += (EntryWidth + 1)'(!valid_q[entry]);
    end
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) free_index = EntryWidth'(entry);
    end
    free_exists = valid_q != '1;
  end

  assign table_empty = valid_q == '0;

  // Register what the issue pipeline picks from. Only the pipeline itself allocates, at least
  // three cycles before it picks again, so a stale view errs on the safe side.
  logic                  free_exists_q;
  logic                  free_spare_q;
  logic [EntryWidth-1:0] free_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_limit   <= 1'b0;
      free_exists_q <= 1'b0;
      free_spare_q  <= 1'b0;
      free_index_q  <= '0;
      bottom_ready  <= '0;
      top_ready     <= '0;
    end else begin
      below_limit   <= in_flight < (EntryWidth + 1)'(pacing_q.pace_outstanding) && !allocate;
      free_exists_q <= free_exists && !allocate && !split && !park;
      free_spare_q  <= free_count > (EntryWidth + 1)'(1) && !allocate && !split && !park;
      free_index_q  <= free_index;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        bottom_ready[entry] <= valid_q[entry] && low_valid_q[entry] && !req_valid_q[entry] &&
            !lost_pending_q[entry] && !issue_owns[entry];
        top_ready[entry] <= valid_q[entry] && low_valid_q[entry] && req_valid_q[entry] &&
            !issue_owns[entry];
      end
    end
  end

  // Issue pipeline
  issue_e                        issue_q;
  source_e                       source_q;
  logic       [  EntryWidth-1:0] hold_slot_q;
  logic       [  EntryWidth-1:0] rotate_q;
  logic                          hold_blocked_q;
  logic                          fresh_blocked_q;
  seq_range_t                    fresh_q;
  logic                          fresh_valid_q;
  logic                          fresh_available;
  seq_range_t                    part_q;
  logic                          part_single_q;
  meta_t                         issue_meta_q;
  seq_t                          issue_next_q;
  logic       [            31:0] first_offset_q;
  logic       [            31:0] last_offset_q;
  seq_t                          issue_first_q;
  logic       [            31:0] span_q;
  logic                          count_zero_q;
  logic       [            31:0] window_room_q;
  logic                          covers_next_q;
  count_t                        limit_part_q;
  count_t                        limit_pace_q;
  count_t                        limit_cells_q;
  logic                          cells_bind_q;
  logic       [            31:0] merge_offset_q;
  logic       [            31:0] merge_first_q;
  logic                          merge_beyond_q;
  logic                          merge_hit;
  logic                          clamped_q;
  logic                          room_bind_q;
  logic       [            32:0] last_low_q;
  logic       [            32:0] after_low_q;
  logic       [            32:0] before_low_q;
  logic                          consumed_q;
  logic       [ReserveWidth-1:0] reserved_q;
  logic       [ReserveWidth-1:0] admission_q;
  logic       [    EntryWidth:0] issue_limit_q;
  logic                          hold_pick;
  logic       [  EntryWidth-1:0] hold_pick_slot;
  logic                          hold_pick_top;
  logic                          select_hold;
  logic                          select_fresh;
  logic                          result_valid;
  logic                          result_any;
  logic                          result_multi;
  seq_range_t                    result_first;
  seq_range_t                    result_last;
  count_t                        count_limit;

  assign fresh_available = fresh_valid_q || offer_valid_i;
  assign issue_idle = issue_q == ISSUE_IDLE && !fresh_valid_q;

  // Age of the retry work of each entry, in units of 16 cycles
  logic [15:0] age_clock_q;
  logic [ 3:0] age_divider_q;
  logic [15:0] stamp_q       [ENTRIES];
  logic [15:0] age_q         [ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_clock_q   <= '0;
      age_divider_q <= '0;
    end else begin
      age_divider_q <= age_divider_q + 4'd1;
      if (age_divider_q == '1) age_clock_q <= age_clock_q + 16'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (level_start[entry] || ((split || park) && free_index == EntryWidth'(entry))) begin
        stamp_q[entry] <= age_clock_q;
      end
      age_q[entry] <= age_clock_q - stamp_q[entry];
    end
  end

  // Find the oldest retry work with a tree of compares
  logic [ENTRIES-1:0] hold_ready;
  logic [EntryWidth-1:0] oldest_slot;

  // A top part never lies at next, so it leaves the last free entry to a fresh part, which may.
  // A table filled with retry work that hold cells hold back would otherwise leave a gap listed
  // again at next with no entry to send it from.
  assign hold_ready = below_limit ? (bottom_ready | (free_spare_q ? top_ready : '0)) : '0;

  always_comb begin
    logic                  level_valid[2*ENTRIES];
    logic [          15:0] level_age  [2*ENTRIES];
    logic [EntryWidth-1:0] level_slot [2*ENTRIES];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level_valid[ENTRIES+entry] = hold_ready[entry];
      level_age[ENTRIES+entry]   = age_q[entry];
      level_slot[ENTRIES+entry]  = EntryWidth'(entry);
    end
    for (int node = ENTRIES - 1; node >= 1; node--) begin
      if (level_valid[2*node] && (!level_valid[2*node+1] ||
                                  level_age[2*node] >= level_age[2*node+1])) begin
        level_valid[node] = 1'b1;
        level_age[node]   = level_age[2*node];
        level_slot[node]  = level_slot[2*node];
      end else begin
        level_valid[node] = level_valid[2*node+1];
        level_age[node]   = level_age[2*node+1];
        level_slot[node]  = level_slot[2*node+1];
      end
    end
    level_valid[0] = 1'b0;
    level_age[0]   = '0;
    level_slot[0]  = '0;
    oldest_slot    = level_slot[1];
  end

  // Pick the oldest retry work. Once retry work finds no count, take the entries in turn until
  // one is sent, so the entry whose part lies at next and needs no cells is reached.
  logic turn_mode_q;

  always_comb begin
    logic [EntryWidth-1:0] turn_slot;
    hold_pick = hold_ready != '0;
    turn_slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (hold_ready[entry]) turn_slot = EntryWidth'(entry);
    end
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (hold_ready[entry] && EntryWidth'(entry) > rotate_q) turn_slot = EntryWidth'(entry);
    end
    hold_pick_slot = turn_mode_q ? turn_slot : oldest_slot;
    hold_pick_top  = !bottom_ready[hold_pick_slot];
  end

  // Retry work goes before fresh parts. Work that found no count gives one turn to the fresh
  // part, which may lie at next and need no cells.
  assign select_hold = issue_q == ISSUE_IDLE && recovering && !cancel && !park && hold_pick &&
      !(hold_blocked_q && fresh_available && free_exists_q && below_limit);
  assign select_fresh = issue_q == ISSUE_IDLE && recovering && !cancel && !park &&
      fresh_available && free_exists_q && below_limit && (!hold_pick || hold_blocked_q);

  // Park a fresh part that hold cells or the window hold back in a free entry as retry work, so
  // the offer behind it is taken. That offer may be a gap listed again at next, which needs no
  // cells, and hold frees no cell before next moves. One free entry is kept for the offer.
  assign park = issue_q == ISSUE_IDLE && recovering && !cancel && fresh_valid_q &&
      fresh_blocked_q && offer_valid_i && free_spare_q;
  assign offer_ready_o = !fresh_valid_q && offer_valid_i && !cancel &&
      (state_q == RCV_CATCHUP || state_q == RCV_LIVE);

  // Limit the count by part, burst, tokens, window and free hold cells
  always_comb begin
    if (limit_part_q <= limit_pace_q && limit_part_q <= limit_cells_q) count_limit = limit_part_q;
    else if (limit_pace_q <= limit_cells_q) count_limit = limit_pace_q;
    else count_limit = limit_cells_q;
  end

  assign allocate = issue_q == ISSUE_SEND && req_ready_i;
  assign issue_writes = allocate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q         <= ISSUE_IDLE;
      source_q        <= SOURCE_FRESH;
      fresh_valid_q   <= 1'b0;
      hold_slot_q     <= '0;
      issue_slot_q    <= '0;
      rotate_q        <= '0;
      hold_blocked_q  <= 1'b0;
      fresh_blocked_q <= 1'b0;
      turn_mode_q     <= 1'b0;
      issue_limit_q   <= '0;
    end else begin
      if (offer_ready_o) begin
        fresh_valid_q   <= 1'b1;
        fresh_blocked_q <= 1'b0;
      end
      if (park) fresh_valid_q <= 1'b0;

      unique case (issue_q)
        ISSUE_IDLE: begin
          issue_limit_q <= (EntryWidth + 1)'(pacing_q.pace_outstanding);
          if (select_hold) begin
            issue_q      <= ISSUE_QUERY;
            source_q     <= hold_pick_top ? SOURCE_TOP : SOURCE_BOTTOM;
            hold_slot_q  <= hold_pick_slot;
            rotate_q     <= hold_pick_slot;
            issue_slot_q <= hold_pick_top ? free_index_q : hold_pick_slot;
          end else if (select_fresh) begin
            issue_q      <= ISSUE_OFFSET;
            source_q     <= SOURCE_FRESH;
            issue_slot_q <= free_index_q;
          end
        end
        ISSUE_QUERY: begin
          if (result_valid) issue_q <= result_any ? ISSUE_OFFSET : ISSUE_IDLE;
        end
        ISSUE_OFFSET: issue_q <= ISSUE_LENGTH;
        ISSUE_LENGTH: begin
          // A part wholly below next is already delivered
          if (last_offset_q[31]) begin
            issue_q <= ISSUE_IDLE;
            if (source_q == SOURCE_FRESH) fresh_valid_q <= 1'b0;
          end else begin
            issue_q <= ISSUE_COUNT;
          end
        end
        ISSUE_COUNT: issue_q <= ISSUE_CLAMP;
        ISSUE_CLAMP: begin
          if (count_zero_q) issue_q <= ISSUE_IDLE;
          else if (source_q == SOURCE_TOP) issue_q <= ISSUE_TOP_LOW;
          else issue_q <= ISSUE_SEND;
          hold_blocked_q <= source_q != SOURCE_FRESH && count_zero_q;
          if (source_q == SOURCE_FRESH) fresh_blocked_q <= count_zero_q && room_bind_q;
          if (source_q != SOURCE_FRESH) turn_mode_q <= count_zero_q;
        end
        ISSUE_TOP_LOW: issue_q <= ISSUE_TOP_HIGH;
        ISSUE_TOP_HIGH: issue_q <= ISSUE_SEND;
        ISSUE_SEND: if (req_ready_i) issue_q <= ISSUE_LOW;
        ISSUE_LOW: issue_q <= ISSUE_HIGH;
        ISSUE_HIGH: begin
          issue_q <= ISSUE_IDLE;
          if (source_q == SOURCE_FRESH && consumed_q) fresh_valid_q <= 1'b0;
        end
        default: issue_q <= ISSUE_IDLE;
      endcase

      if (cancel) begin
        issue_q         <= ISSUE_IDLE;
        fresh_valid_q   <= 1'b0;
        hold_blocked_q  <= 1'b0;
        fresh_blocked_q <= 1'b0;
      end
    end
  end

  // Datapath of the issue pipeline
  always_ff @(posedge clk_i) begin
    if (offer_ready_o) fresh_q <= offer_i;

    unique case (issue_q)
      ISSUE_IDLE: begin
        part_q <= fresh_valid_q ? fresh_q : offer_i;
        part_single_q <= 1'b1;
        issue_meta_q <= select_hold ? meta_q[hold_pick_slot] : '{
            server: current_server_q,
            attempts: AttemptWidth'(1),
            tried: SERVERS'(1) << current_server_q
        };
        issue_next_q <= next_i;
      end
      ISSUE_QUERY: begin
        part_q        <= (source_q == SOURCE_TOP) ? result_last : result_first;
        part_single_q <= !result_multi;
        issue_next_q  <= next_i;
      end
      ISSUE_OFFSET: begin
        first_offset_q <= part_q.first[31:0] - issue_next_q[31:0];
        last_offset_q  <= part_q.last[31:0] - issue_next_q[31:0];
        merge_offset_q <= merge_last_q[hold_slot_q][31:0] - issue_next_q[31:0];
        merge_first_q  <= part_q.first[31:0] - merge_last_q[hold_slot_q][31:0];
        merge_beyond_q <= $signed(merge_last_q[hold_slot_q][31:0] - part_q.last[31:0]) < 0;
      end
      ISSUE_LENGTH: begin
        // Start no lower than next
        issue_first_q <= first_offset_q[31] ? issue_next_q : part_q.first;
        covers_next_q <= source_q != SOURCE_TOP && (first_offset_q[31] || first_offset_q == '0);
        clamped_q <= merge_hit && merge_beyond_q;
        if (merge_hit) issue_meta_q <= merge_meta_q[hold_slot_q];
        span_q <= ((merge_hit && merge_beyond_q) ? merge_offset_q : last_offset_q) -
            (first_offset_q[31] ? '0 : first_offset_q);
        if (source_q == SOURCE_TOP) begin
          window_room_q <= (last_offset_q >= 32'(WINDOW)) ? '0 : '1;
        end else begin
          window_room_q <= first_offset_q[31] ? 32'(WINDOW) :
              (first_offset_q >= 32'(WINDOW) ? '0 : 32'(WINDOW) - first_offset_q);
        end
      end
      ISSUE_COUNT: begin
        limit_part_q <= (span_q < 32'(pacing_q.pace_burst)) ? count_t'(span_q) + count_t'(1) :
            pacing_q.pace_burst;
        limit_pace_q <= (32'(tokens_q) < window_room_q) ? count_t'(tokens_q) :
            count_t'(window_room_q);
        limit_cells_q <= (covers_next_q || admission_q > ReserveWidth'(count_t'('1))) ? '1 :
            count_t'(admission_q);
      end
      ISSUE_CLAMP: count_q <= count_limit;
      ISSUE_TOP_LOW: begin
        // A part sent from the top ends where the listed part ends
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
        // The part left over starts after the request
        if (source_q == SOURCE_FRESH && !consumed_q) begin
          fresh_q.first <= {
            issue_first_q[SEQ_WIDTH-1:32] + (SEQ_WIDTH - 32)'(after_low_q[32]), after_low_q[31:0]
          };
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (issue_q == ISSUE_COUNT) begin
      cells_bind_q <= !covers_next_q && admission_q == '0;
      room_bind_q <= window_room_q == '0 || (!covers_next_q && admission_q == '0);
      count_zero_q <= pacing_q.pace_burst == '0 || tokens_q == '0 || window_room_q == '0 ||
          (!covers_next_q && admission_q == '0);
    end
  end

  // A part that starts in the range of a joined level goes with that level's attempts, and
  // stops where that range ends
  assign merge_hit = source_q == SOURCE_BOTTOM && merge_valid_q[hold_slot_q] &&
      !merge_offset_q[31] && (merge_first_q[31] || merge_first_q == '0);

  assign req_valid_o = issue_q == ISSUE_SEND;
  assign req_o = '{
          session: session_q,
          first: issue_first_q,
          count: count_q,
          server: issue_meta_q.server,
          epoch: epoch_q
      };

  // Order requests by server as they are sent, and push the later ones a cycle after a fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) earlier_q[entry] <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        pushed_q[entry] <= (earlier_q[entry] & fill_hit & valid_q & req_valid_q) != '0;
      end
      if (allocate) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          earlier_q[entry][issue_slot_q] <= 1'b0;
          earlier_q[issue_slot_q][entry] <= valid_q[entry] && req_valid_q[entry] &&
              EntryWidth'(entry) != issue_slot_q &&
              req_meta_q[entry].server == issue_meta_q.server;
        end
      end
    end
  end

  // Hold cells reserved for the messages still owed by requests in flight. Releases are summed
  // over two stages, so the reservation errs high for a few cycles.
  count_t                    entry_release_q[ENTRIES];
  logic   [ReserveWidth-1:0] release_q;
  count_t                    reserve_q;
  logic   [  ReserveWidth:0] reserved_sum;
  logic   [     ENTRIES-1:0] req_end;

  assign reserved_sum = {1'b0, reserved_q} + (ReserveWidth + 1)'(reserve_q) - {1'b0, release_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q   <= '0;
      reserve_q   <= '0;
      reserved_q  <= '0;
      admission_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) entry_release_q[entry] <= '0;
    end else begin
      logic [ReserveWidth-1:0] released;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_release_q[entry] <= '0;
        if (req_end[entry]) begin
          entry_release_q[entry] <= pending_q[entry];
        end else if (valid_q[entry] && req_valid_q[entry] && fill_hit[entry] &&
                     pending_q[entry] != '0) begin
          entry_release_q[entry] <= count_t'(1);
        end
      end
      released = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        released += ReserveWidth'(entry_release_q[entry]);
      end
      release_q <= released;
      reserve_q <= allocate ? count_q : '0;
      reserved_q <= reserved_sum[ReserveWidth] ? '0 : reserved_sum[ReserveWidth-1:0];
      admission_q <= (ReserveWidth'(hold_free_cells_i) > reserved_q) ?
          ReserveWidth'(hold_free_cells_i) - reserved_q : '0;
      if (cancel) begin
        release_q  <= '0;
        reserve_q  <= '0;
        reserved_q <= '0;
        for (int entry = 0; entry < ENTRIES; entry++) entry_release_q[entry] <= '0;
      end
    end
  end

  // Query pipeline: retire checks, losses and the parts of retry ranges
  query_e                      query_q;
  ask_e                        ask_q;
  logic       [EntryWidth-1:0] query_slot_q;
  logic                        query_tag_q;
  logic                        query_stale_q;
  logic                        query_found_q;
  seq_range_t                  query_range_q;
  logic                        answer_take;
  logic                        query_done;
  logic                        lost_valid_q;
  seq_range_t                  lost_q;
  logic                        ask_lost;
  logic                        ask_expand;
  logic                        ask_dirty;
  logic       [EntryWidth-1:0] lost_slot;
  logic       [EntryWidth-1:0] dirty_slot;
  logic                        result_valid_q;
  logic                        result_any_q;
  logic                        result_multi_q;
  seq_range_t                  result_first_q;
  seq_range_t                  result_last_q;
  logic                        expand_asked_q;
  logic       [   ENTRIES-1:0] dirty_mask;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      dirty_mask[entry] = valid_q[entry] && req_valid_q[entry] && dirty_q[entry];
    end
    lost_slot  = '0;
    dirty_slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (valid_q[entry] && lost_pending_q[entry]) lost_slot = EntryWidth'(entry);
      if (dirty_mask[entry]) dirty_slot = EntryWidth'(entry);
    end
    ask_lost   = (valid_q & lost_pending_q) != '0;
    ask_expand = issue_q == ISSUE_QUERY && !expand_asked_q;
    ask_dirty  = dirty_mask != '0;
  end

  assign answer_ready_o = query_q == QUERY_ANSWER && !lost_valid_q;
  assign answer_take = answer_valid_i && answer_ready_o;
  assign query_done = answer_take && answer_end_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q        <= QUERY_IDLE;
      ask_q          <= ASK_DIRTY;
      query_slot_q   <= '0;
      query_tag_q    <= 1'b0;
      query_stale_q  <= 1'b0;
      query_found_q  <= 1'b0;
      lost_valid_q   <= 1'b0;
      result_valid_q <= 1'b0;
      expand_asked_q <= 1'b0;
    end else begin
      result_valid_q <= 1'b0;
      if (lost_valid_q && lost_ready_i) lost_valid_q <= 1'b0;
      if (issue_q != ISSUE_QUERY) expand_asked_q <= 1'b0;

      // Answers to a query that a cancel overtook are taken and dropped
      if (cancel && query_q != QUERY_IDLE) query_stale_q <= 1'b1;

      unique case (query_q)
        QUERY_IDLE: begin
          if (!cancel && !lost_valid_q && (ask_lost || ask_expand || ask_dirty)) begin
            query_q       <= QUERY_SETUP;
            query_stale_q <= 1'b0;
            if (ask_lost) begin
              ask_q        <= ASK_LOST;
              query_slot_q <= lost_slot;
            end else if (ask_expand) begin
              ask_q          <= ASK_EXPAND;
              query_slot_q   <= hold_slot_q;
              expand_asked_q <= 1'b1;
            end else begin
              ask_q        <= ASK_DIRTY;
              query_slot_q <= dirty_slot;
              query_tag_q  <= req_tag_q[dirty_slot];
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
          end
        end
        default:     query_q <= QUERY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (query_q == QUERY_SETUP) begin
      unique case (ask_q)
        ASK_EXPAND: query_range_q <= '{low_first_q[query_slot_q], low_last_q[query_slot_q]};
        default:    query_range_q <= '{req_first_q[query_slot_q], req_last_q[query_slot_q]};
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

  assign result_valid = result_valid_q;
  assign result_any = result_any_q;
  assign result_multi = result_multi_q;
  assign result_first = result_first_q;
  assign result_last = result_last_q;

  assign query_valid_o = query_q == QUERY_SEND;
  assign query_o = query_range_q;
  assign lost_valid_o = lost_valid_q;
  assign lost_o = lost_q;

  // Table entries: allocate, time out, back off, start the next level, retire
  logic query_clean;
  logic lost_done;
  logic hold_no_parts;

  // A retire check that found nothing listed ends the request in the next cycle, while the
  // query still names its entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) query_clean <= 1'b0;
    else
      query_clean <= query_done && !query_stale_q && ask_q == ASK_DIRTY && !query_found_q &&
        !answer_part_i && !cancel;
  end
  assign lost_done = query_done && ask_q == ASK_LOST;
  assign hold_no_parts = issue_q == ISSUE_QUERY && result_valid && !result_any;

  // Start the next level once the current one has nothing in flight. In a full table, parts that
  // full hold holds back are joined by the next level, so the part at next can go. The joined
  // range keeps its own attempts, and the parts held back keep theirs.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level_start[entry] = valid_q[entry] && !req_valid_q[entry] && !lost_pending_q[entry] &&
          high_valid_q[entry] && backoff_q[entry] == '0 && !timeout[entry] &&
          !issue_owns[entry] && (!low_valid_q[entry] || (low_blocked_q[entry] && valid_q == '1));
    end
  end

  // Move the next level of an entry whose current level full hold holds back into a free entry,
  // so its lowest part, which may lie at next and need no cells, can go. Only a table with no
  // free entry lets such parts join the next level instead. The move waits for the issue pipeline
  // to hold an in-place part, so no free entry is claimed.
  always_comb begin
    split = 1'b0;
    split_from = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (valid_q[entry] && !req_valid_q[entry] && !lost_pending_q[entry] && high_valid_q[entry] &&
          backoff_q[entry] == '0 && !timeout[entry] && !issue_owns[entry] &&
          low_valid_q[entry] && low_blocked_q[entry]) begin
        split      = 1'b1;
        split_from = EntryWidth'(entry);
      end
    end
    split = split && free_exists && issue_q != ISSUE_IDLE && source_q == SOURCE_BOTTOM && !cancel;
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      issue_owns[entry] = issue_q != ISSUE_IDLE && source_q != SOURCE_FRESH &&
          hold_slot_q == EntryWidth'(entry);
      req_end[entry] = valid_q[entry] && req_valid_q[entry] && (timeout[entry] ||
          (passed[entry] && !fill_hit[entry]) ||
          (query_clean && query_slot_q == EntryWidth'(entry) &&
           query_tag_q == req_tag_q[entry]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      req_valid_q    <= '0;
      req_tag_q      <= '0;
      dirty_q        <= '0;
      low_valid_q    <= '0;
      low_blocked_q  <= '0;
      high_valid_q   <= '0;
      lost_pending_q <= '0;
      merge_valid_q  <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        remaining_q[entry] <= '0;
        pending_q[entry]   <= '0;
        backoff_q[entry]   <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // Deadline of the request in flight
        if (valid_q[entry] && req_valid_q[entry]) begin
          if (fill_hit[entry]) begin
            remaining_q[entry] <= pacing_q.request_timeout;
            dirty_q[entry]     <= 1'b1;
            if (pending_q[entry] != '0) pending_q[entry] <= pending_q[entry] - 1'b1;
          end else if (pushed_q[entry]) begin
            remaining_q[entry] <= pacing_q.request_timeout;
          end else if (remaining_q[entry] != '0 && !output_stalled_i &&
                       (!refusing || covers_next[entry])) begin
            // A local refusal freezes the deadline, except for the request that next waits on
            remaining_q[entry] <= remaining_q[entry] - 32'd1;
          end
        end

        if (req_end[entry]) begin
          req_valid_q[entry] <= 1'b0;
          dirty_q[entry]     <= 1'b0;
        end

        // A timeout moves the request's range to the next level, or declares it lost
        if (timeout[entry]) begin
          if (timeout_lost[entry]) begin
            lost_pending_q[entry] <= 1'b1;
          end else begin
            high_valid_q[entry] <= 1'b1;
            backoff_q[entry]    <= timeout_backoff[entry];
          end
        end else if (high_valid_q[entry] && backoff_q[entry] != '0) begin
          backoff_q[entry] <= backoff_q[entry] - 32'd1;
        end

        if (lost_done && query_slot_q == EntryWidth'(entry)) lost_pending_q[entry] <= 1'b0;

        if (level_start[entry]) begin
          low_valid_q[entry]   <= 1'b1;
          low_blocked_q[entry] <= 1'b0;
          high_valid_q[entry]  <= 1'b0;
          merge_valid_q[entry] <= low_valid_q[entry];
        end

        // Retire an entry with nothing in flight and nothing to send
        if (valid_q[entry] && !req_valid_q[entry] && !low_valid_q[entry] &&
            !high_valid_q[entry] && !lost_pending_q[entry] && !issue_owns[entry] &&
            !(query_q != QUERY_IDLE && query_slot_q == EntryWidth'(entry))) begin
          valid_q[entry] <= 1'b0;
        end
      end

      if (query_q == QUERY_IDLE && !cancel && !lost_valid_q && !ask_lost && !ask_expand &&
          ask_dirty) begin
        dirty_q[dirty_slot] <= 1'b0;
      end

      if (split || park) begin
        valid_q[free_index]        <= 1'b1;
        req_valid_q[free_index]    <= 1'b0;
        dirty_q[free_index]        <= 1'b0;
        low_valid_q[free_index]    <= 1'b1;
        low_blocked_q[free_index]  <= 1'b0;
        high_valid_q[free_index]   <= 1'b0;
        lost_pending_q[free_index] <= 1'b0;
        merge_valid_q[free_index]  <= 1'b0;
      end
      if (split) high_valid_q[split_from] <= 1'b0;

      // Retry work with no listed part left
      if (hold_no_parts) low_valid_q[hold_slot_q] <= 1'b0;

      // Admission held a part back
      if (issue_q == ISSUE_CLAMP && source_q == SOURCE_BOTTOM && count_zero_q && cells_bind_q) begin
        low_blocked_q[hold_slot_q] <= 1'b1;
      end

      // Write the request and shrink the retry range it came from
      if (allocate) begin
        valid_q[issue_slot_q]     <= 1'b1;
        req_valid_q[issue_slot_q] <= 1'b1;
        req_tag_q[issue_slot_q]   <= !req_tag_q[issue_slot_q];
        dirty_q[issue_slot_q]     <= 1'b0;
        remaining_q[issue_slot_q] <= pacing_q.request_timeout;
        pending_q[issue_slot_q]   <= count_q;
        if (source_q != SOURCE_BOTTOM) begin
          merge_valid_q[issue_slot_q]  <= 1'b0;
          low_valid_q[issue_slot_q]    <= 1'b0;
          high_valid_q[issue_slot_q]   <= 1'b0;
          lost_pending_q[issue_slot_q] <= 1'b0;
        end
        if (source_q == SOURCE_BOTTOM) low_blocked_q[issue_slot_q] <= 1'b0;
      end
      if (issue_q == ISSUE_HIGH && source_q != SOURCE_FRESH && consumed_q && part_single_q) begin
        low_valid_q[hold_slot_q] <= 1'b0;
      end

      if (cancel) begin
        valid_q        <= '0;
        req_valid_q    <= '0;
        dirty_q        <= '0;
        low_valid_q    <= '0;
        low_blocked_q  <= '0;
        high_valid_q   <= '0;
        lost_pending_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (timeout[entry] && !timeout_lost[entry]) begin
        if (!high_valid_q[entry]) high_first_q[entry] <= req_first_q[entry];
        high_last_q[entry] <= req_last_q[entry];
        high_meta_q[entry] <= timeout_meta[entry];
      end
      if (level_start[entry]) begin
        low_first_q[entry]  <= high_first_q[entry];
        merge_last_q[entry] <= high_last_q[entry];
        merge_meta_q[entry] <= high_meta_q[entry];
        if (!low_valid_q[entry]) begin
          low_last_q[entry] <= high_last_q[entry];
          meta_q[entry]     <= high_meta_q[entry];
        end
      end
    end
    if (split) begin
      low_first_q[free_index] <= high_first_q[split_from];
      low_last_q[free_index]  <= high_last_q[split_from];
      meta_q[free_index]      <= high_meta_q[split_from];
    end
    if (park) begin
      low_first_q[free_index] <= fresh_q.first;
      low_last_q[free_index] <= fresh_q.last;
      meta_q[free_index] <= '{
          server: current_server_q,
          attempts: AttemptWidth'(1),
          tried: SERVERS'(1) << current_server_q
      };
    end
    if (allocate) begin
      req_first_q[issue_slot_q] <= issue_first_q;
      req_count_q[issue_slot_q] <= count_q;
      req_meta_q[issue_slot_q]  <= issue_meta_q;
      if (source_q != SOURCE_BOTTOM) meta_q[issue_slot_q] <= issue_meta_q;
    end
    if (issue_q == ISSUE_HIGH) begin
      req_last_q[issue_slot_q] <= {
        issue_first_q[SEQ_WIDTH-1:32] + (SEQ_WIDTH - 32)'(last_low_q[32]), last_low_q[31:0]
      };
      if (source_q == SOURCE_BOTTOM && !(consumed_q && part_single_q)) begin
        low_first_q[hold_slot_q] <= {
          issue_first_q[SEQ_WIDTH-1:32] + (SEQ_WIDTH - 32)'(after_low_q[32]), after_low_q[31:0]
        };
      end
      if (source_q == SOURCE_TOP && !(consumed_q && part_single_q)) begin
        low_last_q[hold_slot_q] <= {
          issue_first_q[SEQ_WIDTH-1:32] - (SEQ_WIDTH - 32)'(before_low_q[32]), before_low_q[31:0]
        };
      end
    end
  end

  // Server for new requests, moved on by every failover
  logic                  failover_now;
  logic [EntryWidth-1:0] failover_slot;

  always_comb begin
    failover_now  = 1'b0;
    failover_slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (timeout[entry] && timeout_failover[entry]) begin
        failover_now  = 1'b1;
        failover_slot = EntryWidth'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_server_q <= '0;
    end else if (cmd_q.join_session) begin
      current_server_q <= lowest_server(cmd_q.servers & pacing_q.enabled);
    end else if (replay_down_i) begin
      current_server_q <= lowest_server(usable_servers);
    end else if (server_exhausted_i && connection_server_i == current_server_q) begin
      current_server_q <= server_after(current_server_q, usable_servers);
    end else if (failover_now) begin
      current_server_q <= timeout_meta[failover_slot].server;
    end
  end

  // Counters and events
  logic [31:0] requests_q;
  logic [31:0] retries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
      retries_q  <= '0;
      events_o   <= '0;
    end else begin
      events_o <= '0;
      if (allocate) begin
        requests_q <= requests_q + 32'd1;
        events_o.request <= 1'b1;
      end
      if (allocate && source_q != SOURCE_FRESH) begin
        retries_q <= retries_q + 32'd1;
        events_o.retry <= 1'b1;
      end
      if (cmd_q.join_session) begin
        requests_q <= '0;
        retries_q  <= '0;
      end
      // Requests of a failed connection were counted with the failure
      events_o.timeout  <= (timeout & ~failed_q) != '0;
      events_o.failover <= failover_now;
      if (lost_valid_q && lost_ready_i) events_o.loss <= 1'b1;
    end
  end

  assign requests_o = requests_q;
  assign retries_o  = retries_q;

  // Recovery status
  assign tokens_o    = tokens_q[COUNT_WIDTH-1:0];
  assign in_flight_o = in_flight;
  assign server_o    = current_server_q;

  // Only the low half of a fill is compared, inside the request window, and the time and line
  // of a learned datagram are for the SESSION record
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{replay_fill_seq_i[SEQ_WIDTH-1:OffsetWidth], learn_i.ingress_time,
      learn_i.source, adopt_i.ingress_time, adopt_i.source, cfg_i};

  // Assertions
  `GFH_ASSERT(TokensWithinBurst, tokens_q <= TokenWidth'(pacing_q.pace_burst) || $changed
              (pacing_q.pace_burst))
  `GFH_ASSERT(DebitCovered, allocate |-> TokenWidth'(count_q) <= tokens_q)
  `GFH_ASSERT(OutstandingRespected, allocate |-> in_flight < issue_limit_q)
  `GFH_ASSERT(RequestNonEmpty, req_valid_o |-> count_q != '0)
  `GFH_ASSERT(AllocateFreeSlot, allocate && source_q != SOURCE_BOTTOM |-> !valid_q[issue_slot_q])
  `GFH_ASSERT(
      AllocateInPlace,
      allocate && source_q == SOURCE_BOTTOM |-> valid_q[issue_slot_q] && !req_valid_q[issue_slot_q])
  `GFH_ASSERT(LostHasEntry, lost_valid_o |-> ask_q == ASK_LOST)
  `GFH_ASSERT_HANDSHAKE(RequestStable, req_valid_o, req_ready_i, req_o)
  `GFH_ASSERT_HANDSHAKE(QueryStable, query_valid_o, query_ready_i, query_o)
  `GFH_ASSERT_HANDSHAKE(LostStable, lost_valid_o, lost_ready_i, lost_o)

endmodule
