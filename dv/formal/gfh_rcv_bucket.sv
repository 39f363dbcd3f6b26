// Request pacing proof

module gfh_rcv_bucket
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = 2,
    parameter bit CHECK_PACING = 1'b1,
    parameter bit CHECK_FLIGHT = 1'b1
) (
    input logic             clk_i,
    input gfh_cfg_t         cfg_i,
    input gfh_cmd_t         cmd_i,
    input logic             learn_valid_i,
    input learn_t           learn_i,
    input logic             adopt_valid_i,
    input learn_t           adopt_i,
    input logic             session_end_i,
    input seq_t             next_i,
    input mode_e            mode_i,
    input logic       [3:0] hold_free_cells_i,
    input logic             refusing_i,
    input logic             replay_refused_i,
    input seq_t             refuse_seq_i,
    input logic             output_stalled_i,
    input logic             offer_valid_i,
    input seq_range_t       offer_i,
    input logic             query_ready_i,
    input logic             answer_valid_i,
    input logic             answer_part_i,
    input seq_range_t       answer_i,
    input logic             answer_end_i,
    input logic             replay_fill_valid_i,
    input seq_t             replay_fill_seq_i,
    input logic             req_ready_i,
    input logic             connection_failed_i,
    input logic             server_exhausted_i,
    input server_t          connection_server_i,
    input logic             replay_down_i,
    input logic             lost_ready_i
);

  localparam int unsigned LevelWidth = $clog2(ENTRIES) + 1;

  // Unit under proof, which starts in its reset state
  logic                      req_valid;
  request_t                  req;
  logic     [LevelWidth-1:0] in_flight;

  /* verilator lint_off PINCONNECTEMPTY */
  gfh_rcv #(
      .ENTRIES   (ENTRIES),
      .WINDOW    (8),
      .CELL_WIDTH(4)
  ) u_rcv (
      .clk_i              (clk_i),
      .rst_ni             (1'b1),
      .cfg_i              (cfg_i),
      .cmd_i              (cmd_i),
      .learning_o         (),
      .join_session_o     (),
      .join_any_o         (),
      .learn_valid_i      (learn_valid_i),
      .learn_i            (learn_i),
      .adopt_valid_i      (adopt_valid_i),
      .adopt_i            (adopt_i),
      .init_valid_o       (),
      .init_next_o        (),
      .init_head_o        (),
      .leave_o            (),
      .session_o          (),
      .epoch_o            (),
      .session_end_i      (session_end_i),
      .next_i             (next_i),
      .mode_i             (mode_i),
      .hold_free_cells_i  (hold_free_cells_i),
      .refusing_i         (refusing_i),
      .replay_refused_i   (replay_refused_i),
      .refuse_seq_i       (refuse_seq_i),
      .output_stalled_i   (output_stalled_i),
      .offer_valid_i      (offer_valid_i),
      .offer_ready_o      (),
      .offer_i            (offer_i),
      .query_valid_o      (),
      .query_ready_i      (query_ready_i),
      .query_o            (),
      .answer_valid_i     (answer_valid_i),
      .answer_ready_o     (),
      .answer_part_i      (answer_part_i),
      .answer_i           (answer_i),
      .answer_end_i       (answer_end_i),
      .replay_fill_valid_i(replay_fill_valid_i),
      .replay_fill_seq_i  (replay_fill_seq_i),
      .req_valid_o        (req_valid),
      .req_ready_i        (req_ready_i),
      .req_o              (req),
      .connection_failed_i(connection_failed_i),
      .server_exhausted_i (server_exhausted_i),
      .connection_server_i(connection_server_i),
      .replay_down_i      (replay_down_i),
      .lost_valid_o       (),
      .lost_ready_i       (lost_ready_i),
      .lost_o             (),
      .state_o            (),
      .usable_servers_o   (),
      .requests_o         (),
      .retries_o          (),
      .events_o           (),
      .tokens_o           (),
      .in_flight_o        (in_flight),
      .server_o           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hold the pacing registers after the first cycle
  logic     first_q = 1'b1;
  gfh_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    cfg_q   <= cfg_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (cfg_i.tick_cycles == cfg_q.tick_cycles);
      assume (cfg_i.pace_rate == cfg_q.pace_rate);
      assume (cfg_i.pace_burst == cfg_q.pace_burst);
      assume (cfg_i.pace_outstanding == cfg_q.pace_outstanding);
    end
  end

  // Count the bucket as the specification defines it, debiting each request as it is taken
  logic        send;
  logic        tick;
  logic [16:0] bucket_q = '0;
  logic [17:0] bucket_sum;
  logic [16:0] bucket_d;

  assign send = req_valid && req_ready_i;
  assign tick = u_rcv.u_tokens.tick_q;

  always_comb begin
    bucket_sum = 18'(bucket_q) + (tick ? 18'(cfg_i.pace_rate) : '0) - (send ? 18'(req.count) : '0);
    bucket_d   = (bucket_sum > 18'(cfg_i.pace_burst)) ? 17'(cfg_i.pace_burst) : bucket_sum[16:0];
  end

  always_ff @(posedge clk_i) begin
    bucket_q <= bucket_d;
  end

  // Measure the tick period from reset and between ticks
  logic [16:0] since_tick_q = '0;
  logic        ticked_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (tick) begin
      since_tick_q <= '0;
      ticked_q     <= 1'b1;
    end else if (since_tick_q != '1) begin
      since_tick_q <= since_tick_q + 17'd1;
    end
  end

  // Follow the first cycles after reset, before the unit has registered its pacing
  logic [1:0] age_q = '0;

  always_ff @(posedge clk_i) begin
    if (age_q != 2'd3) age_q <= age_q + 2'd1;
  end

  // Requests in flight at most, as PACE_OUTSTANDING gives it
  logic [3:0] limit;

  assign limit = (cfg_i.pace_outstanding > 4'(ENTRIES)) ? 4'(ENTRIES) : cfg_i.pace_outstanding;

  always_comb begin
    if (!first_q && CHECK_PACING) begin
      // Check every request against the bucket and the burst
      if (send) begin
        assert (req.count != '0);
        assert (req.count <= cfg_i.pace_burst);
        assert (17'(req.count) <= bucket_q);
      end

      // Check ticks exactly TICK_CYCLES apart, the first within two cycles of the registers
      if (tick) begin
        assert (cfg_i.tick_cycles != '0);
        if (ticked_q)
          assert (since_tick_q + 17'd1 == 17'(cfg_i.tick_cycles));
          else assert (since_tick_q + 17'd1 >= 17'(cfg_i.tick_cycles));
      end
      if (cfg_i.tick_cycles != '0) begin
        assert (since_tick_q < 17'(cfg_i.tick_cycles) + 17'd2);
      end

    end
  end

  // Check the requests in flight against the limit, in a task of its own
  always_comb begin
    if (!first_q && CHECK_FLIGHT) begin
      assert (4'(in_flight) <= limit);
      if (send) assert (4'(in_flight) < limit);
    end
  end

  // Relate the bucket and the tick period to the unit's own counters, so that induction closes.
  // These are proved like the properties above.
  logic [16:0] tokens;
  logic [16:0] debit;
  logic [16:0] tick_count;

  assign tokens = 17'(u_rcv.u_tokens.tokens_q);
  assign debit = 17'(u_rcv.u_tokens.debit_q);
  assign tick_count = 17'(u_rcv.u_tokens.tick_count_q);

  // Yosys reads no enum constant through the hierarchy, so the issue states are given by value
  localparam logic [3:0] IssueIdle = 4'd0;
  localparam logic [3:0] IssueClamp = 4'd5;
  localparam logic [3:0] IssueTopLow = 4'd6;
  localparam logic [3:0] IssueTopHigh = 4'd7;
  localparam logic [3:0] IssueSend = 4'd8;
  localparam logic [3:0] IssueLow = 4'd9;

  logic [3:0] issue;

  assign issue = u_rcv.u_issue.issue_q;

  always_comb begin
    if (!first_q && CHECK_PACING) begin
      // Registered pacing
      assert (u_rcv.pacing_q.tick_cycles == cfg_i.tick_cycles);
      assert (u_rcv.pacing_q.pace_rate == cfg_i.pace_rate);
      assert (u_rcv.pacing_q.pace_burst == cfg_i.pace_burst);

      // Bucket against the count of the unit, whose debit lands a cycle late
      assert (tokens <= 17'(cfg_i.pace_burst));
      assert (bucket_q <= 17'(cfg_i.pace_burst));
      assert (debit <= tokens);
      assert (tokens - debit <= bucket_q);
      if (debit != '0) assert (issue inside {IssueLow, IssueIdle});

      // Issue pipeline from the count to the send
      if (issue == IssueClamp) begin
        assert (17'(u_rcv.u_issue.limit_pace_q) <= tokens - debit);
        if (!u_rcv.u_issue.count_zero_q) begin
          assert (u_rcv.u_issue.limit_part_q != '0);
          assert (u_rcv.u_issue.limit_pace_q != '0);
          assert (u_rcv.u_issue.limit_cells_q != '0);
        end
      end
      if (issue inside {IssueTopLow, IssueTopHigh, IssueSend}) begin
        assert (17'(u_rcv.u_issue.count_q) <= tokens - debit);
        assert (u_rcv.u_issue.count_q != '0);
      end
    end

    // Tick counter of the unit against the measured period
    if (age_q == 2'd3 && CHECK_PACING) begin
      if (cfg_i.tick_cycles == '0) begin
        assert (!tick && !ticked_q && tick_count == '0);
      end else begin
        assert (tick_count < 17'(cfg_i.tick_cycles));
        assert (tick == (tick_count + 17'd1 >= 17'(cfg_i.tick_cycles)));
        if (ticked_q)
          assert (since_tick_q == tick_count);
          else assert (since_tick_q == tick_count + 17'd1);
      end
    end
  end

endmodule
