// Session control and register view of the core

module gfh_control
  import gfh_pkg::*;
#(
    parameter bit          BUILD_T = 1'b0,
    // Nine units of the core and the three replay units of build U
    parameter int unsigned UNITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Reset branches of the other units
    output logic [UNITS-1:0] unit_rst_no,

    // Join and leave commands of the register file
    input logic cmd_join_i,
    input logic cmd_leave_i,

    // Recovery engine
    input  rcv_state_e                     rcv_state_i,
    input  logic                           init_valid_i,
    input  seq_t                           init_next_i,
    input  logic                           leave_i,
    input  session_t                       session_i,
    input  epoch_t                         epoch_i,
    input  rcv_events_t                    rcv_events_i,
    input  logic [$clog2(OUTSTANDING):0]   rcv_connection_timeouts_i,
    input  count_t                         rcv_tokens_i,
    input  logic [$clog2(OUTSTANDING):0]   rcv_in_flight_i,
    input  server_t                        rcv_server_i,
    output logic                           session_end_o,
    output logic [                    2:0] seen_valid_o,
    output logic                           output_stalled_o,

    // Gap offers, held back while the old session drains
    input  logic offer_valid_i,
    output logic offer_ready_o,
    output logic rcv_offer_valid_o,
    input  logic rcv_offer_ready_i,

    // Arbiter and sequence tracker
    input logic                          learn_valid_i,
    input time_t                         learn_time_i,
    input source_e                       learn_source_i,
    input logic                          adopt_valid_i,
    input time_t                         adopt_time_i,
    input source_e                       adopt_source_i,
    input logic                          end_valid_i,
    input seq_t                          end_seq_i,
    input time_t                         end_time_i,
    input source_e                       end_source_i,
    input seq_t                          head_i,
    input logic        [GAP_ENTRIES-1:0] gap_valid_i,
    input logic        [            1:0] line_up_i,
    input logic                          skew_valid_i,
    input source_e                       skew_line_i,
    input stamp_t                        skew_i,
    input arb_events_t                   arb_events_i,
    input seq_events_t                   seq_events_i,

    // Merge, hold and output
    input  logic                                merge_idle_i,
    input  logic                                end_sent_i,
    input  logic                                draining_i,
    input  seq_t                                next_i,
    input  mode_e                               mode_i,
    input  logic                                replay_drop_event_i,
    input  logic                                replay_refuse_event_i,
    input  logic                                replay_copy_event_i,
    input  logic                  [        1:0] lane_copy_event_i,
    output logic                                merge_join_o,
    output logic                                merge_change_o,
    output logic                                session_valid_o,
    input  logic                                session_ready_i,
    output session_event_t                      session_o,

    // Spill ring
    input logic         [31:0] spill_count_i,
    input logic                spill_discarding_i,
    input logic                spill_loss_valid_i,
    input seq_t                spill_loss_seq_i,
    input logic                spill_drop_i,
    input logic         [ 1:0] dram_resp_error_i,

    // Line front ends
    input logic         [1:0] rx_frame_i,
    input rx_drop_t     [1:0] rx_drop_i,
    input dgram_count_t [1:0] dgram_count_i,

    // First beats of line A, line B and the replay port, for the seen lengths
    input logic [2:0] beat_valid_i,
    input logic [2:0] beat_first_i,

    // Replay port of the build
    input count_t         replay_drops_i,
    input count_t         replay_refused_i,
    input csr_rx_events_t replay_rx_events_i,

    // Session client of build T
    output logic          rply_active_o,
    output logic          rply_session_known_o,
    input  server_t       rply_server_i,
    input  logic    [1:0] rply_tcp_state_i,
    input  logic          rply_moved_i,
    input  logic          rply_replay_down_i,
    input  logic          rply_request_sent_i,

    // Output port as records leave it
    input logic [OUT_USER_WIDTH-1:0] out_tuser_i,
    input seq_t                      out_last_seq_i,
    input logic                      out_tvalid_i,
    input logic                      out_tlast_i,
    input logic                      out_tready_i,

    // DRAM handshakes
    input logic dram_awvalid_i,
    input logic dram_awready_i,
    input logic dram_bvalid_i,
    input logic dram_bready_i,
    input logic dram_arvalid_i,
    input logic dram_arready_i,
    input logic dram_rvalid_i,
    input logic dram_rready_i,
    input logic dram_rlast_i,

    // Register file
    output csr_status_t status_o,
    output csr_events_t events_o
);

  `include "gfh_assert.svh"

  // Reset synchronizer with one branch per unit
  // rst_ni is the asynchronous reset of the block. Each unit takes its own branch, so no
  // single net drives every reset pin of the core. The last branch is this unit's own.
  logic control_rst_n;

  gfh_rst_sync #(
      .COUNT(UNITS + 1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no({control_rst_n, unit_rst_no})
  );

  // Gate the offers of the gap table
  // No gap is offered while the old session drains, since hold still belongs to it and a
  // response of the new session would only be refused.
  assign rcv_offer_valid_o = offer_valid_i && !draining_i;
  assign offer_ready_o     = rcv_offer_ready_i && !draining_i;

  // Recovery state for the session client of build T
  assign rply_active_o        = rcv_state_i != RCV_IDLE;
  assign rply_session_known_o = rcv_state_i == RCV_CATCHUP || rcv_state_i == RCV_LIVE;

  // Flag the first beats and a stalled output for the recovery engine
  assign seen_valid_o     = beat_valid_i & beat_first_i;
  assign output_stalled_o = out_tvalid_i && !out_tready_i;

  // Mark what has no consumer yet: two arbiter counters have no register and the record
  // counts are taken at the output port
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_signals = ^{arb_events_i.overflow, arb_events_i.frame_skipped, rcv_events_i.loss};

  // A session learned since the join makes the next adoption a session change
  logic session_known_q;

  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      session_known_q <= 1'b0;
    end else begin
      session_known_q <= init_valid_i ||
          (session_known_q && (rcv_state_i == RCV_CATCHUP || rcv_state_i == RCV_LIVE));
    end
  end

  assign merge_join_o   = init_valid_i && !session_known_q;
  assign merge_change_o = init_valid_i && session_known_q;

  // Session records: SESSION at each adoption, END_OF_SESSION when the end is known
  logic           session_pending_q;
  session_event_t session_pending_q_event;
  logic           end_pending_q;
  logic           end_known_q;
  logic           end_check_q;
  logic           end_high_greater_q;
  logic           end_high_equal_q;
  logic           end_low_greater_q;
  seq_t           end_head_q;
  seq_t           end_seq_q;
  time_t          end_time_q;
  source_e        end_source_q;
  logic           end_take;
  logic           ending_q;

  // Take only the first end of a session; an adoption or a leave forgets it
  assign end_take = end_valid_i && !end_known_q;

  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      session_pending_q <= 1'b0;
      end_pending_q     <= 1'b0;
      end_known_q       <= 1'b0;
      end_check_q       <= 1'b0;
    end else begin
      if (session_valid_o && session_ready_i) begin
        if (session_pending_q) session_pending_q <= 1'b0;
        else end_pending_q <= 1'b0;
      end
      end_check_q <= end_take;
      if (end_check_q) end_pending_q <= 1'b1;
      if (end_take) end_known_q <= 1'b1;
      if (init_valid_i) begin
        session_pending_q <= 1'b1;
        end_pending_q     <= 1'b0;
        end_known_q       <= 1'b0;
        end_check_q       <= 1'b0;
      end
      if (leave_i) begin
        session_pending_q <= 1'b0;
        end_pending_q     <= 1'b0;
        end_known_q       <= 1'b0;
        end_check_q       <= 1'b0;
      end
    end
  end

  // Remember the datagram each session was learned from
  time_t   learned_time_q;
  source_e learned_source_q;

  always_ff @(posedge clk_i) begin
    if (learn_valid_i) begin
      learned_time_q   <= learn_time_i;
      learned_source_q <= learn_source_i;
    end
    if (adopt_valid_i) begin
      learned_time_q   <= adopt_time_i;
      learned_source_q <= adopt_source_i;
    end
  end

  // Fix the end at the datagram's sequence, or at the head if that is higher. The halves are
  // compared in the first cycle and the end chosen in the second.
  always_ff @(posedge clk_i) begin
    if (init_valid_i) begin
      session_pending_q_event <= '{
          end_of_session: 1'b0,
          session: session_i,
          seq: init_next_i,
          epoch: epoch_i,
          ingress_time: learned_time_q,
          source: learned_source_q
      };
    end
    if (end_take) begin
      end_high_greater_q <= head_i[SEQ_WIDTH-1:SEQ_WIDTH/2] > end_seq_i[SEQ_WIDTH-1:SEQ_WIDTH/2];
      end_high_equal_q   <= head_i[SEQ_WIDTH-1:SEQ_WIDTH/2] == end_seq_i[SEQ_WIDTH-1:SEQ_WIDTH/2];
      end_low_greater_q  <= head_i[SEQ_WIDTH/2-1:0] > end_seq_i[SEQ_WIDTH/2-1:0];
      end_head_q         <= head_i;
      end_seq_q          <= end_seq_i;
      end_time_q         <= end_time_i;
      end_source_q       <= end_source_i;
    end
    if (end_check_q && (end_high_greater_q || (end_high_equal_q && end_low_greater_q))) begin
      end_seq_q <= end_head_q;
    end
  end

  assign session_valid_o = session_pending_q || end_pending_q;
  assign session_o = session_pending_q ? session_pending_q_event : '{
          end_of_session: 1'b1,
          session: session_i,
          seq: end_seq_q,
          epoch: epoch_i,
          ingress_time: end_time_q,
          source: end_source_q
      };

  // Return to IDLE once END_OF_SESSION has left and the merge has let go of the output and hold
  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      ending_q <= 1'b0;
    end else if (init_valid_i || leave_i || session_end_o) begin
      ending_q <= 1'b0;
    end else if (end_sent_i) begin
      ending_q <= 1'b1;
    end
  end

  assign session_end_o = ending_q && merge_idle_i;

  // Bursts open on the DRAM port, which a leave waits for
  localparam int unsigned BurstCountWidth = 8;

  logic       [BurstCountWidth-1:0] reads_open_q;
  logic       [BurstCountWidth-1:0] writes_open_q;
  logic                             read_start;
  logic                             read_end;
  logic                             write_start;
  logic                             write_end;
  logic                             leave_busy_q;
  logic                             leave_seen_q;
  logic                             leave_done;
  rcv_state_e                       leave_state_q;
  rcv_state_e                       shown_state;

  assign read_start  = dram_arvalid_i && dram_arready_i;
  assign read_end    = dram_rvalid_i && dram_rready_i && dram_rlast_i;
  assign write_start = dram_awvalid_i && dram_awready_i;
  assign write_end   = dram_bvalid_i && dram_bready_i;

  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q  <= reads_open_q + BurstCountWidth'(read_start) - BurstCountWidth'(read_end);
      writes_open_q <= writes_open_q + BurstCountWidth'(write_start) - BurstCountWidth'(write_end);
    end
  end

  // Keep STATE and LEAVING until the output is empty and the DRAM has answered. The leave must
  // first have reached the units, since the spill ring starts its discard a cycle after it.
  assign leave_done = leave_busy_q && leave_seen_q && !cmd_leave_i && !leave_i &&
      rcv_state_i == RCV_IDLE && !spill_discarding_i && merge_idle_i && !out_tvalid_i &&
      reads_open_q == '0 && writes_open_q == '0;

  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      leave_busy_q  <= 1'b0;
      leave_seen_q  <= 1'b0;
      leave_state_q <= RCV_IDLE;
    end else begin
      if (cmd_leave_i && !leave_busy_q) begin
        leave_state_q <= shown_state;
      end
      if (cmd_leave_i) begin
        leave_busy_q <= 1'b1;
        leave_seen_q <= 1'b0;
      end else if (leave_i) begin
        leave_seen_q <= 1'b1;
      end else if (leave_done) begin
        leave_busy_q <= 1'b0;
        leave_seen_q <= 1'b0;
      end
    end
  end

  // Show WAIT_LIVE from the cycle a join is issued, before the recovery engine has taken it
  logic join_busy_q;

  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      join_busy_q <= 1'b0;
    end else if (cmd_join_i) begin
      join_busy_q <= 1'b1;
    end else if (rcv_state_i != RCV_IDLE || cmd_leave_i) begin
      join_busy_q <= 1'b0;
    end
  end

  always_comb begin
    if (leave_busy_q) begin
      shown_state = leave_state_q;
    end else if (cmd_join_i || join_busy_q) begin
      shown_state = RCV_WAIT_LIVE;
    end else begin
      shown_state = rcv_state_i;
    end
  end

  // Registers
  rcv_state_e       shown_state_q;
  logic       [5:0] gap_count;
  logic       [5:0] gap_count_q;

  always_comb begin
    gap_count = '0;
    for (int entry = 0; entry < GAP_ENTRIES; entry++) gap_count += 6'(gap_valid_i[entry]);
  end

  // Register the gap count, since the sum of the gap table's valid bits and the status
  // path of gfh_csr do not fit one period between units. STATUS shows it a cycle late.
  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) begin
      shown_state_q <= RCV_IDLE;
      gap_count_q   <= '0;
    end else begin
      shown_state_q <= shown_state;
      gap_count_q   <= gap_count;
    end
  end

  always_comb begin
    status_o           = '0;
    status_o.state     = shown_state;
    status_o.mode      = mode_i;
    status_o.line_a_up = line_up_i[0];
    status_o.line_b_up = line_up_i[1];
    status_o.epoch     = epoch_i;
    status_o.leaving   = ending_q || spill_discarding_i || leave_busy_q || cmd_leave_i;
    status_o.draining  = draining_i;
    status_o.next      = next_i;
    status_o.head      = head_i;
    status_o.spilled   = spill_count_i;
    status_o.gaps      = gap_count_q;
    status_o.session   = session_i;
    status_o.server    = BUILD_T ? rply_server_i : rcv_server_i;
    status_o.in_flight = 4'(rcv_in_flight_i);
    status_o.tokens    = rcv_tokens_i;
    status_o.tcp_state = rply_tcp_state_i;
  end

  // Records as they leave the output port, of which only the kind and sequence are counted
  /* verilator lint_off UNUSEDSIGNAL */
  out_user_t out_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      record_sent;

  assign out_user    = out_user_t'(out_tuser_i);
  assign record_sent = out_tvalid_i && out_tready_i && out_tlast_i;

  // Keep whether the request that the session client is sending asks again. Build T counts a
  // request only once its last byte has gone, since a failed connection drops a request that is
  // still being sent. The client sends one message at a time, so one flag covers it.
  logic rply_retry_q;

  always_ff @(posedge clk_i or negedge control_rst_n) begin
    if (!control_rst_n) rply_retry_q <= 1'b0;
    else if (rcv_events_i.request) rply_retry_q <= rcv_events_i.retry;
  end

  always_comb begin
    events_o = '0;
    for (int line = 0; line < 2; line++) begin
      events_o.rx[line] = rx_events_of(
        rx_frame_i[line],
        rx_drop_i[line],
        dgram_count_i[line],
        arb_events_i.duplicate[line],
        arb_events_i.other_session[line],
        arb_events_i.buffer_full[line]
      );
    end
    for (int line = 0; line < 2; line++) begin
      events_o.skipped[line] = arb_events_i.skipped[line] +
          SKIP_COUNT_WIDTH'(lane_copy_event_i[line]);
    end
    events_o.skipped[2]        = SKIP_COUNT_WIDTH'(arb_events_i.replay_duplicate) +
        SKIP_COUNT_WIDTH'(replay_copy_event_i);
    events_o.rx[2] = replay_rx_events_i;
    events_o.gap_opened = seq_events_i.opened;
    events_o.gap_merge = seq_events_i.merged;
    events_o.gap_split_refused = seq_events_i.split_refused;
    events_o.request = BUILD_T ? rply_request_sent_i : rcv_events_i.request;
    events_o.retry = BUILD_T ? rply_request_sent_i && rply_retry_q : rcv_events_i.retry;
    events_o.timeouts = 4'(rcv_events_i.timeout) + 4'(rcv_connection_timeouts_i);
    events_o.failover = BUILD_T ? rply_moved_i : rcv_events_i.failover;
    events_o.loss = record_sent && out_user.kind == REC_LOSS;
    events_o.loss_first = out_user.seq;
    events_o.loss_last = out_last_seq_i;
    events_o.spill_drop = spill_drop_i;
    events_o.spill_loss = spill_loss_valid_i;
    events_o.spill_loss_seq = spill_loss_seq_i;
    events_o.retract = record_sent && out_user.kind == REC_RETRACT;
    events_o.frames_failed = 2'(arb_events_i.frame_failed);
    events_o.replay_drop = count_t'(replay_drop_event_i) + count_t'(arb_events_i.replay_drop) +
        replay_drops_i;
    events_o.replay_refusal = count_t'(replay_refuse_event_i) + replay_refused_i;
    events_o.dram_errors = 2'(dram_resp_error_i[0]) + 2'(dram_resp_error_i[1]);
    events_o.session_change = arb_events_i.session_change;
    events_o.line_a_down = arb_events_i.went_down[0];
    events_o.line_b_down = arb_events_i.went_down[1];
    events_o.entered_live = shown_state == RCV_LIVE && shown_state_q != RCV_LIVE;
    events_o.session_adopted = init_valid_i;
    events_o.end_of_session = record_sent && out_user.kind == REC_END_OF_SESSION;
    events_o.returned_idle = shown_state == RCV_IDLE && shown_state_q != RCV_IDLE;
    events_o.replay_down = rply_replay_down_i;
    events_o.skew_valid = skew_valid_i;
    events_o.skew_late_b = skew_line_i == SRC_LINE_B;
    events_o.skew = skew_i;
  end

  // Checks
  `GFH_ASSERT(reads_counted, !(read_end && !read_start && reads_open_q == '0), clk_i,
              control_rst_n)
  `GFH_ASSERT(writes_counted, !(write_end && !write_start && writes_open_q == '0), clk_i,
              control_rst_n)

endmodule
