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

    // End of session at the output
    input logic session_end_i = 1'b0,

    // Sequence state
    input seq_t                   next_i,
    input mode_e                  mode_i,
    input logic  [CELL_WIDTH-1:0] hold_free_cells_i,
    input logic                   refusing_i,
    input logic                   replay_refused_i,
    input seq_t                   refuse_seq_i,
    input logic                   output_stalled_i,

    // Message starts on the line and replay decoders, for the cells a message needs
    input logic     [2:0] seen_valid_i = '0,
    input msg_len_t [2:0] seen_len_i = '0,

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

    // Replay fills, and replay copies dropped as splits of a full gap table
    input logic replay_fill_valid_i,
    input seq_t replay_fill_seq_i,
    input logic replay_split_valid_i = 1'b0,
    input seq_t replay_split_seq_i = '0,

    // Requests
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output request_t req_o,

    // Connection events of build T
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
  localparam int unsigned TokenWidth = COUNT_WIDTH + 1;
  localparam int unsigned ReserveWidth = COUNT_WIDTH + EntryWidth + 1;

  typedef struct packed {
    session_t session;
    seq_t     seq;
  } learned_t;

  // Pacing and timer registers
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

  // Register commands and pacing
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

  // Register next as it enters the unit. Its offsets from each request then reach the compare
  // in the same cycle as a replay fill's, so a request that next passes still takes its own
  // last fill and pushes the requests behind it.
  seq_t next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) next_q <= '0;
    else next_q <= next_i;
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
  server_t                  current_server;
  logic                     recovering;
  logic                     table_empty;
  logic                     issue_idle;
  logic                     issue_busy;

  assign usable_servers = servers_q & pacing_q.enabled;
  assign recovering = (state_q == RCV_CATCHUP || state_q == RCV_LIVE) && init_step_q == '0;
  assign learn_take = state_q == RCV_WAIT_LIVE && learn_valid_i && init_step_q == '0;
  assign adopt_take = (state_q == RCV_CATCHUP || state_q == RCV_LIVE) && adopt_valid_i &&
      init_step_q == '0;
  assign session_end = session_end_i && (state_q == RCV_CATCHUP || state_q == RCV_LIVE);

  // Cancel for a learn a cycle after it is taken. The learn input arrives late in the cycle, and
  // while the unit waits for the live feed and then runs the init, no request, entry or query is
  // active, so the cancel loses nothing by waiting a cycle.
  logic learn_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) learn_take_q <= 1'b0;
    else learn_take_q <= learn_take;
  end

  assign cancel = cmd_q.join_session || cmd_q.leave_session || learn_take_q || adopt_take ||
      session_end;

  // The merge takes an init a cycle late, so its mode is read only once the init has settled
  logic [1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= '0;
    else if (init_step_q == 2'd2) settle_q <= 2'd3;
    else if (settle_q != '0) settle_q <= settle_q - 2'd1;
  end

  // Finish the init. A learn or an adoption is taken only at init step 0, so the learn input is
  // left out of the condition, which keeps it off the epoch and the init outputs.
  logic init_done;

  assign init_done = init_step_q == 2'd2 && !cmd_q.join_session && !cmd_q.leave_session &&
      !session_end;

  // Follow join, learn and leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= RCV_IDLE;
      join_session_q      <= '0;
      join_any_q          <= 1'b0;
      join_first_q        <= '0;
      servers_q           <= '0;
      init_step_q         <= '0;
      learned_q           <= '0;
      init_first_q        <= '0;
      head_high_greater_q <= 1'b0;
      head_high_equal_q   <= 1'b0;
      head_low_greater_q  <= 1'b0;
      init_valid_o        <= 1'b0;
      leave_o             <= 1'b0;
    end else begin
      init_valid_o <= init_done;
      leave_o      <= 1'b0;

      if (cmd_q.join_session) begin
        state_q        <= RCV_WAIT_LIVE;
        join_session_q <= cmd_q.session;
        join_any_q     <= cmd_q.session_any;
        join_first_q   <= cmd_q.first;
        servers_q      <= cmd_q.servers;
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
        init_step_q <= 2'd1;
      end else if (init_step_q == 2'd1) begin
        // Compare head in halves
        if (init_first_q == '0) init_first_q <= learned_q.seq;
        head_high_greater_q <= learned_q.seq[SEQ_WIDTH-1:SEQ_WIDTH/2] >
            init_first_q[SEQ_WIDTH-1:SEQ_WIDTH/2];
        head_high_equal_q <= learned_q.seq[SEQ_WIDTH-1:SEQ_WIDTH/2] ==
            init_first_q[SEQ_WIDTH-1:SEQ_WIDTH/2];
        head_low_greater_q <= learned_q.seq[SEQ_WIDTH/2-1:0] >= init_first_q[SEQ_WIDTH/2-1:0];
        init_step_q <= 2'd2;
      end else if (init_step_q == 2'd2) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      session_q   <= '0;
      init_next_o <= '0;
      init_head_o <= '0;
    end else if (init_done) begin
      // Move the epoch only here, since a leave during the init leaves the session unadopted
      epoch_q <= epoch_q + 1'b1;
      init_next_o <= init_first_q;
      init_head_o <= (head_high_greater_q || (head_high_equal_q && head_low_greater_q)) ?
          learned_q.seq : init_first_q;
      session_q <= learned_q.session;
    end
  end

  assign learning_o = state_q == RCV_WAIT_LIVE && init_step_q == '0;
  assign join_session_o = join_session_q;
  assign join_any_o = join_any_q;
  assign session_o = session_q;
  assign epoch_o = epoch_q;
  assign state_o = state_q;
  assign usable_servers_o = usable_servers;

  // Tick and token bucket
  logic                    tick_q;
  logic   [TokenWidth-1:0] tokens;
  logic                    allocate;
  count_t                  count;

  gfh_rcv_tokens #(
      .TOKEN_WIDTH(TokenWidth)
  ) u_tokens (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_cycles_i(pacing_q.tick_cycles),
      .pace_rate_i  (pacing_q.pace_rate),
      .pace_burst_i (pacing_q.pace_burst),
      .debit_valid_i(allocate),
      .debit_count_i(count),
      .tick_o       (tick_q),
      .tokens_o     (tokens)
  );

  // Request table
  logic       [     ENTRIES-1:0]       valid;
  logic       [     ENTRIES-1:0]       in_flight;
  logic       [     ENTRIES-1:0]       req_tag;
  logic       [     ENTRIES-1:0]       dirty;
  seq_t       [     ENTRIES-1:0]       req_first;
  seq_t       [     ENTRIES-1:0]       req_last;
  count_t     [     ENTRIES-1:0]       req_count;
  rcv_meta_t  [     ENTRIES-1:0]       req_meta;
  count_t     [     ENTRIES-1:0]       pending;
  logic       [     ENTRIES-1:0]       req_end;
  logic       [     ENTRIES-1:0]       low_valid;
  seq_t       [     ENTRIES-1:0]       low_first;
  seq_t       [     ENTRIES-1:0]       low_last;
  rcv_meta_t  [     ENTRIES-1:0]       meta;
  logic       [     ENTRIES-1:0]       high_valid;
  seq_t       [     ENTRIES-1:0]       high_first;
  seq_t       [     ENTRIES-1:0]       high_last;
  rcv_meta_t  [     ENTRIES-1:0]       high_meta;
  logic       [     ENTRIES-1:0]       level_due;
  logic       [     ENTRIES-1:0]       level_waiting;
  logic       [     ENTRIES-1:0]       lost_pending;
  logic       [     ENTRIES-1:0]       merge_valid;
  seq_t       [     ENTRIES-1:0]       merge_last;
  rcv_meta_t  [     ENTRIES-1:0]       merge_meta;
  logic       [     ENTRIES-1:0][15:0] age;
  logic                                next_held;
  logic                                next_due;
  server_t                             next_server;
  logic       [  EntryWidth-1:0]       next_owner;
  logic                                own_valid;
  seq_range_t                          own_range;
  rcv_meta_t                           own_meta;
  logic                                move;
  logic       [  EntryWidth-1:0]       move_slot;
  logic                                split;
  logic       [    EntryWidth:0]       in_flight_count;
  logic       [    EntryWidth:0]       free_count;
  logic                                free_exists;
  logic       [  EntryWidth-1:0]       free_index;

  // Deadlines and timeouts
  logic       [     ENTRIES-1:0]       covers_next;
  logic       [     ENTRIES-1:0]       passed;
  logic       [     ENTRIES-1:0]       fill_hit;
  logic       [     ENTRIES-1:0]       due;
  logic       [     ENTRIES-1:0]       timeout_due;
  logic       [     ENTRIES-1:0]       refused_time;
  logic       [     ENTRIES-1:0]       timeout;
  logic       [     ENTRIES-1:0]       timeout_lost;
  rcv_meta_t  [     ENTRIES-1:0]       timeout_meta;
  logic       [     ENTRIES-1:0][31:0] timeout_backoff;
  logic                                timeout_event;
  logic                                failover;

  // Queries
  logic                                expand;
  logic                                expand_fresh;
  logic                                expand_level;
  seq_range_t                          expand_range;
  logic                                result_valid;
  logic                                result_any;
  logic                                result_multi;
  seq_range_t                          result_first;
  seq_range_t                          result_last;
  logic                                query_busy;
  logic       [  EntryWidth-1:0]       query_slot;
  logic                                query_tag;
  logic                                query_clean;
  logic                                lost_done;
  logic                                dirty_take;
  logic       [  EntryWidth-1:0]       dirty_slot;
  logic                                scan;
  seq_range_t                          scan_range;
  logic                                scan_taken;
  logic                                scan_end;
  logic                                scan_valid;

  // Issue pipeline
  logic       [ReserveWidth-1:0]       admission;
  logic       [  CELL_WIDTH-1:0]       reach;
  logic       [  EntryWidth-1:0]       write_slot;
  logic                                from_fresh;
  logic                                asks_again;
  logic                                from_bottom;
  logic                                from_level;
  logic                                borrow;
  seq_t                                write_first;
  rcv_meta_t                           write_meta;
  logic                                finish;
  seq_t                                finish_last;
  logic                                finish_spent;
  seq_t                                rest_first;
  seq_t                                rest_last;
  logic                                no_parts;
  logic                                blocked;
  logic                                park;
  seq_range_t                          park_range;
  rcv_meta_t                           park_meta;
  logic       [     ENTRIES-1:0]       issue_owns;
  logic                                issue_bottom;
  logic       [  EntryWidth-1:0]       hold_slot;

  gfh_rcv_deadline #(
      .ENTRIES   (ENTRIES),
      .CELL_WIDTH(CELL_WIDTH)
  ) u_deadline (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cancel_i           (cancel),
      .request_timeout_i  (pacing_q.request_timeout),
      .next_i             (next_q),
      .hold_free_cells_i  (hold_free_cells_i),
      .refusing_i         (refusing_i),
      .replay_refused_i   (replay_refused_i),
      .refuse_seq_i       (refuse_seq_i),
      .output_stalled_i   (output_stalled_i),
      .replay_fill_valid_i(replay_fill_valid_i),
      .replay_fill_seq_i  (replay_fill_seq_i),
      .replay_split_valid_i(replay_split_valid_i),
      .replay_split_seq_i (replay_split_seq_i),
      .in_flight_i        (in_flight),
      .req_first_i        (req_first),
      .req_count_i        (req_count),
      .req_meta_i         (req_meta),
      .write_i            (allocate),
      .write_slot_i       (write_slot),
      .write_server_i     (write_meta.server),
      .covers_next_o      (covers_next),
      .passed_o           (passed),
      .fill_hit_o         (fill_hit),
      .due_o              (due),
      .refused_time_o     (refused_time)
  );

  gfh_rcv_timeout #(
      .ENTRIES(ENTRIES)
  ) u_timeout (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cancel_i             (cancel),
      .join_i               (cmd_q.join_session),
      .join_servers_i       (cmd_q.servers),
      .enabled_i            (pacing_q.enabled),
      .usable_servers_i     (usable_servers),
      .attempts_i           (pacing_q.attempts),
      .backoff_i            (pacing_q.backoff),
      .in_flight_i          (in_flight),
      .due_i                (due),
      .level_i              (level_waiting),
      .refused_time_i       (refused_time),
      .req_meta_i           (req_meta),
      .write_i              (allocate),
      .write_slot_i         (write_slot),
      .connection_failed_i  (connection_failed_i),
      .connection_moved_i   (connection_moved_i),
      .server_exhausted_i   (server_exhausted_i),
      .connection_server_i  (connection_server_i),
      .replay_down_i        (replay_down_i),
      .due_o                (timeout_due),
      .timeout_o            (timeout),
      .timeout_lost_o       (timeout_lost),
      .timeout_meta_o       (timeout_meta),
      .timeout_backoff_o    (timeout_backoff),
      .timeout_event_o      (timeout_event),
      .failover_o           (failover),
      .connection_timeouts_o(connection_timeouts_o),
      .server_o             (current_server)
  );

  gfh_rcv_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cancel_i         (cancel),
      .next_i           (next_q),
      .covers_next_i    (covers_next),
      .fill_hit_i       (fill_hit),
      .due_i            (timeout_due),
      .passed_i         (passed),
      .timeout_i        (timeout),
      .timeout_lost_i   (timeout_lost),
      .timeout_meta_i   (timeout_meta),
      .timeout_backoff_i(timeout_backoff),
      .query_busy_i     (query_busy),
      .query_slot_i     (query_slot),
      .query_tag_i      (query_tag),
      .query_clean_i    (query_clean),
      .lost_done_i      (lost_done),
      .dirty_take_i     (dirty_take),
      .dirty_slot_i     (dirty_slot),
      .issue_owns_i     (issue_owns),
      .issue_bottom_i   (issue_bottom),
      .claim_valid_i    (issue_busy),
      .claim_slot_i     (write_slot),
      .hold_slot_i      (hold_slot),
      .write_i          (allocate),
      .write_slot_i     (write_slot),
      .from_fresh_i     (from_fresh),
      .from_bottom_i    (from_bottom),
      .from_level_i     (from_level),
      .borrow_i         (borrow),
      .write_first_i    (write_first),
      .write_count_i    (count),
      .write_meta_i     (write_meta),
      .finish_i         (finish),
      .finish_last_i    (finish_last),
      .finish_spent_i   (finish_spent),
      .rest_first_i     (rest_first),
      .rest_last_i      (rest_last),
      .no_parts_i       (no_parts),
      .blocked_i        (blocked),
      .park_i           (park),
      .asks_again_o     (asks_again),
      .move_i           (move),
      .move_slot_i      (move_slot),
      .park_range_i     (park_range),
      .park_meta_i      (park_meta),
      .valid_o          (valid),
      .in_flight_o      (in_flight),
      .req_tag_o        (req_tag),
      .dirty_o          (dirty),
      .req_first_o      (req_first),
      .req_last_o       (req_last),
      .req_count_o      (req_count),
      .req_meta_o       (req_meta),
      .pending_o        (pending),
      .req_end_o        (req_end),
      .low_valid_o      (low_valid),
      .low_first_o      (low_first),
      .low_last_o       (low_last),
      .meta_o           (meta),
      .high_valid_o     (high_valid),
      .high_first_o     (high_first),
      .high_last_o      (high_last),
      .high_meta_o      (high_meta),
      .level_due_o      (level_due),
      .level_o          (level_waiting),
      .lost_pending_o   (lost_pending),
      .merge_valid_o    (merge_valid),
      .merge_last_o     (merge_last),
      .merge_meta_o     (merge_meta),
      .age_o            (age),
      .next_held_o      (next_held),
      .next_due_o       (next_due),
      .next_server_o    (next_server),
      .next_owner_o     (next_owner),
      .own_valid_o      (own_valid),
      .own_range_o      (own_range),
      .own_meta_o       (own_meta),
      .split_o          (split),
      .in_flight_count_o(in_flight_count),
      .free_count_o     (free_count),
      .free_exists_o    (free_exists),
      .free_index_o     (free_index),
      .empty_o          (table_empty)
  );

  gfh_rcv_reserve #(
      .ENTRIES   (ENTRIES),
      .CELL_WIDTH(CELL_WIDTH)
  ) u_reserve (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cancel_i         (cancel),
      .hold_free_cells_i(hold_free_cells_i),
      .seen_valid_i     (seen_valid_i),
      .seen_len_i       (seen_len_i),
      .in_flight_i      (in_flight),
      .fill_hit_i       (fill_hit),
      .req_end_i        (req_end),
      .pending_i        (pending),
      .reserve_valid_i  (allocate),
      .reserve_count_i  (count),
      .admission_o      (admission),
      .reach_o          (reach)
  );

  gfh_rcv_query #(
      .ENTRIES(ENTRIES)
  ) u_query (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cancel_i      (cancel),
      .valid_i       (valid),
      .in_flight_i   (in_flight),
      .dirty_i       (dirty),
      .lost_pending_i(lost_pending),
      .req_tag_i     (req_tag),
      .req_first_i   (req_first),
      .req_last_i    (req_last),
      .low_first_i   (low_first),
      .low_last_i    (low_last),
      .high_first_i  (high_first),
      .high_last_i   (high_last),
      .expand_i      (expand),
      .expand_slot_i (hold_slot),
      .expand_fresh_i(expand_fresh),
      .expand_level_i(expand_level),
      .expand_range_i(expand_range),
      .scan_i        (scan),
      .scan_range_i  (scan_range),
      .scan_taken_o  (scan_taken),
      .scan_end_o    (scan_end),
      .scan_valid_o  (scan_valid),
      .query_valid_o (query_valid_o),
      .query_ready_i (query_ready_i),
      .query_o       (query_o),
      .answer_valid_i(answer_valid_i),
      .answer_ready_o(answer_ready_o),
      .answer_part_i (answer_part_i),
      .answer_i      (answer_i),
      .answer_end_i  (answer_end_i),
      .lost_valid_o  (lost_valid_o),
      .lost_ready_i  (lost_ready_i),
      .lost_o        (lost_o),
      .result_valid_o(result_valid),
      .result_any_o  (result_any),
      .result_multi_o(result_multi),
      .result_first_o(result_first),
      .result_last_o (result_last),
      .busy_o        (query_busy),
      .slot_o        (query_slot),
      .tag_o         (query_tag),
      .clean_o       (query_clean),
      .lost_done_o   (lost_done),
      .dirty_take_o  (dirty_take),
      .dirty_slot_o  (dirty_slot)
  );

  // Take offers in catch-up and live unless the cycle cancels. A learn is taken only while the
  // unit waits for the live feed, so its cancel is left out, which keeps the learn input, late by
  // its share of the period, off the offer handshake.
  logic taking_offers;

  assign taking_offers = (state_q == RCV_CATCHUP || state_q == RCV_LIVE) &&
      !cmd_q.join_session && !cmd_q.leave_session && !adopt_take && !session_end;

  gfh_rcv_issue #(
      .ENTRIES      (ENTRIES),
      .WINDOW       (WINDOW),
      .TOKEN_WIDTH  (TokenWidth),
      .RESERVE_WIDTH(ReserveWidth)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cancel_i          (cancel),
      .recovering_i      (recovering),
      .taking_offers_i   (taking_offers),
      .pace_outstanding_i(pacing_q.pace_outstanding),
      .pace_burst_i      (pacing_q.pace_burst),
      .tokens_i          (tokens),
      .admission_i       (admission),
      .reach_i           (reach),
      .next_i            (next_i),
      .server_i          (current_server),
      .session_i         (session_q),
      .epoch_i           (epoch_q),
      .gap_wait_i        (cfg_i.gap_wait),
      .output_stalled_i  (output_stalled_i),
      .offer_valid_i     (offer_valid_i),
      .offer_ready_o     (offer_ready_o),
      .offer_i           (offer_i),
      .valid_i           (valid),
      .in_flight_i       (in_flight),
      .req_first_i       (req_first),
      .req_count_i       (req_count),
      .low_valid_i       (low_valid),
      .lost_pending_i    (lost_pending),
      .req_last_i        (req_last),
      .high_valid_i      (high_valid),
      .high_first_i      (high_first),
      .high_last_i       (high_last),
      .high_meta_i       (high_meta),
      .level_due_i       (level_due),
      .meta_i            (meta),
      .merge_valid_i     (merge_valid),
      .merge_last_i      (merge_last),
      .merge_meta_i      (merge_meta),
      .low_first_i       (low_first),
      .low_last_i        (low_last),
      .age_i             (age),
      .covers_next_i     (covers_next),
      .next_held_i       (next_held),
      .next_due_i        (next_due),
      .next_server_i     (next_server),
      .next_owner_i      (next_owner),
      .own_valid_i       (own_valid),
      .own_range_i       (own_range),
      .own_meta_i        (own_meta),
      .split_i           (split),
      .in_flight_count_i (in_flight_count),
      .free_count_i      (free_count),
      .free_exists_i     (free_exists),
      .free_index_i      (free_index),
      .expand_o          (expand),
      .expand_fresh_o    (expand_fresh),
      .expand_level_o    (expand_level),
      .expand_range_o    (expand_range),
      .result_valid_i    (result_valid),
      .result_any_i      (result_any),
      .result_multi_i    (result_multi),
      .result_first_i    (result_first),
      .result_last_i     (result_last),
      .scan_o            (scan),
      .scan_range_o      (scan_range),
      .scan_taken_i      (scan_taken),
      .scan_end_i        (scan_end),
      .scan_valid_i      (scan_valid),
      .req_valid_o       (req_valid_o),
      .req_ready_i       (req_ready_i),
      .req_o             (req_o),
      .allocate_o        (allocate),
      .write_slot_o      (write_slot),
      .from_fresh_o      (from_fresh),
      .from_bottom_o     (from_bottom),
      .from_level_o      (from_level),
      .borrow_o          (borrow),
      .write_first_o     (write_first),
      .count_o           (count),
      .write_meta_o      (write_meta),
      .finish_o          (finish),
      .finish_last_o     (finish_last),
      .finish_spent_o    (finish_spent),
      .rest_first_o      (rest_first),
      .rest_last_o       (rest_last),
      .no_parts_o        (no_parts),
      .blocked_o         (blocked),
      .park_o            (park),
      .park_range_o      (park_range),
      .park_meta_o       (park_meta),
      .move_o            (move),
      .move_slot_o       (move_slot),
      .owns_o            (issue_owns),
      .bottom_o          (issue_bottom),
      .hold_slot_o       (hold_slot),
      .idle_o            (issue_idle),
      .busy_o            (issue_busy)
  );

  // Counters and events
  logic [31:0] requests_q;
  logic [31:0] retries_q;
  logic        request_taken_q;
  logic        retry_taken_q;

  // Count a request in the cycle after it is taken, so that req_ready_i stops at a flop on its
  // way to the counters. A request taken in the cycle of a join is not counted, as before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_taken_q <= 1'b0;
      retry_taken_q   <= 1'b0;
    end else begin
      request_taken_q <= allocate && !cmd_q.join_session;
      retry_taken_q   <= allocate && !from_fresh && asks_again && !cmd_q.join_session;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
      retries_q  <= '0;
      events_o   <= '0;
    end else begin
      events_o <= '0;
      if (request_taken_q) requests_q <= requests_q + 32'd1;
      if (retry_taken_q) retries_q <= retries_q + 32'd1;
      events_o.request <= allocate;
      events_o.retry   <= allocate && !from_fresh && asks_again;
      if (cmd_q.join_session) begin
        requests_q <= '0;
        retries_q  <= '0;
      end
      events_o.timeout  <= timeout_event;
      events_o.failover <= failover;
      if (lost_valid_o && lost_ready_i) events_o.loss <= 1'b1;
    end
  end

  // Status
  assign requests_o  = requests_q;
  assign retries_o   = retries_q;
  assign tokens_o    = tokens[COUNT_WIDTH-1:0];
  assign in_flight_o = in_flight_count;
  assign server_o    = current_server;

  // Fields for the SESSION record
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{learn_i.ingress_time, learn_i.source, adopt_i.ingress_time,
      adopt_i.source, cfg_i, tick_q};

  // Assertions
  `GFH_ASSERT(InitOnlyJoined, init_valid_o |-> state_q == RCV_CATCHUP)
  `GFH_ASSERT(NoRequestIdle, req_valid_o |-> state_q == RCV_CATCHUP || state_q == RCV_LIVE)
  `GFH_ASSERT(IdleAtLearn, learn_take |-> table_empty && issue_idle)

endmodule
