// Request deadlines

module gfh_rcv_deadline
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned CELL_WIDTH = $clog2(HOLD_CELLS + 1),
    parameter int unsigned ENTRY_WIDTH = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cancel_i,
    input logic [31:0] request_timeout_i,

    // Block state
    input seq_t                  next_i,
    input logic [CELL_WIDTH-1:0] hold_free_cells_i,
    input logic                  refusing_i,
    input logic                  replay_refused_i,
    input seq_t                  refuse_seq_i,
    input logic                  output_stalled_i,

    // Replay fills from a register of gfh_arb, and replay copies dropped as splits of a full gap
    // table, each a cycle after its classification
    input logic replay_fill_valid_i,
    input seq_t replay_fill_seq_i,
    input logic replay_split_valid_i,
    input seq_t replay_split_seq_i,

    // Request table
    input logic      [    ENTRIES-1:0] in_flight_i,
    input seq_t      [    ENTRIES-1:0] req_first_i,
    input count_t    [    ENTRIES-1:0] req_count_i,
    input rcv_meta_t [    ENTRIES-1:0] req_meta_i,
    input logic                        write_i,
    input logic      [ENTRY_WIDTH-1:0] write_slot_i,
    input server_t                     write_server_i,

    output logic [ENTRIES-1:0] covers_next_o,
    output logic [ENTRIES-1:0] passed_o,
    output logic [ENTRIES-1:0] fill_hit_o,
    output logic [ENTRIES-1:0] due_o,
    output logic [ENTRIES-1:0] refused_time_o
);

  `include "gfh_assert.svh"

  // Requests and fills lie within a window and a burst of next, so 24-bit offsets from next
  // cannot alias
  localparam int unsigned OffsetWidth = 24;

  // Hold a refusal by the stores until hold frees a cell, while a request in flight covers next.
  // A refused message is not sent again, so deadlines would otherwise run on while hold stays
  // full. With no request at next, hold frees no cell, so the deadlines run to free an entry.
  logic                  refused_q;
  logic [CELL_WIDTH-1:0] refused_free_q;
  logic                  refusing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q      <= 1'b0;
      refused_free_q <= '0;
    end else if (cancel_i) begin
      refused_q <= 1'b0;
    end else if (replay_refused_i) begin
      refused_q      <= 1'b1;
      refused_free_q <= hold_free_cells_i;
    end else if (hold_free_cells_i > refused_free_q) begin
      refused_q <= 1'b0;
    end
  end

  // Offsets from each request. A replay answer is a fill or a copy dropped as a split, and both
  // show that the server has sent the message.
  logic                   answer_valid_qq;
  logic                   answer_split_qq;
  logic [OffsetWidth-1:0] next_offset_q  [ENTRIES];
  logic [OffsetWidth-1:0] answer_offset_q[ENTRIES];
  logic [    ENTRIES-1:0] settled_q;
  logic [    ENTRIES-1:0] covers_next_q;
  logic [    ENTRIES-1:0] passed_q;
  logic [    ENTRIES-1:0] fill_hit_q;
  logic [    ENTRIES-1:0] answer_hit_q;
  logic                   refuse_valid_q;
  logic                   refuse_valid_qq;
  logic [OffsetWidth-1:0] refuse_low_q;
  logic [OffsetWidth-1:0] refuse_offset_q[ENTRIES];
  logic [    ENTRIES-1:0] refuse_hit_q;
  logic [    ENTRIES-1:0] refused_inside_q;
  logic [OffsetWidth-1:0] refused_low_q  [ENTRIES];
  logic [    ENTRIES-1:0] reached_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_qq <= 1'b0;
      answer_split_qq <= 1'b0;
      refuse_valid_q  <= 1'b0;
      refuse_valid_qq <= 1'b0;
    end else begin
      answer_valid_qq <= replay_fill_valid_i || replay_split_valid_i;
      answer_split_qq <= replay_split_valid_i;
      refuse_valid_q  <= replay_refused_i;
      refuse_valid_qq <= refuse_valid_q;
    end
  end

  // A fill and a split each come a cycle after their classification
  logic [OffsetWidth-1:0] answer_low;

  assign answer_low = replay_split_valid_i ? replay_split_seq_i[OffsetWidth-1:0] :
                                             replay_fill_seq_i[OffsetWidth-1:0];

  always_ff @(posedge clk_i) begin
    refuse_low_q <= refuse_seq_i[OffsetWidth-1:0];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      next_offset_q[entry]   <= next_i[OffsetWidth-1:0] - req_first_i[entry][OffsetWidth-1:0];
      answer_offset_q[entry] <= answer_low - req_first_i[entry][OffsetWidth-1:0];
      refuse_offset_q[entry] <= refuse_low_q - req_first_i[entry][OffsetWidth-1:0];
    end
  end

  // The offsets of a request are stale in the cycle after it is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        settled_q[entry] <= !(write_i && write_slot_i == ENTRY_WIDTH'(entry));
      end
    end
  end

  // Compare the offsets with the count a cycle later. A request written in this cycle takes
  // no result from the request it replaces.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      covers_next_q    <= '0;
      passed_q         <= '0;
      fill_hit_q       <= '0;
      answer_hit_q     <= '0;
      refuse_hit_q     <= '0;
      refused_inside_q <= '0;
      reached_q        <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) refused_low_q[entry] <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic                   fresh;
        logic                   covers;
        logic                   answered;
        logic                   stored_refused;
        logic                   split_refused;
        logic                   refused;
        logic [OffsetWidth-1:0] refused_offset;
        fresh  = settled_q[entry] && !(write_i && write_slot_i == ENTRY_WIDTH'(entry));
        covers = next_offset_q[entry] < OffsetWidth'(req_count_i[entry]);
        answered = fresh && answer_valid_qq &&
            answer_offset_q[entry] < OffsetWidth'(req_count_i[entry]);
        stored_refused = fresh && refuse_valid_qq &&
            refuse_offset_q[entry] < OffsetWidth'(req_count_i[entry]);
        split_refused = answered && answer_split_qq;
        refused = stored_refused || split_refused;
        refused_offset = stored_refused &&
            !(split_refused && answer_offset_q[entry] < refuse_offset_q[entry]) ?
            refuse_offset_q[entry] : answer_offset_q[entry];
        covers_next_q[entry] <= fresh && covers;
        passed_q[entry] <= fresh && !next_offset_q[entry][OffsetWidth-1] && !covers;
        fill_hit_q[entry] <= answered && !answer_split_qq;
        answer_hit_q[entry] <= answered;
        refuse_hit_q[entry] <= refused;

        // Keep the lowest refused sequence of each request
        if (refused && in_flight_i[entry] &&
            (!refused_inside_q[entry] || refused_offset < refused_low_q[entry])) begin
          refused_inside_q[entry] <= 1'b1;
          refused_low_q[entry]    <= refused_offset;
        end
        if (!fresh || !in_flight_i[entry]) refused_inside_q[entry] <= 1'b0;

        // Next has reached a sequence that a store refused from the request's own answer
        reached_q[entry] <= fresh && in_flight_i[entry] && covers && refused_inside_q[entry] &&
            next_offset_q[entry] >= refused_low_q[entry];
      end
    end
  end

  // Requests sent earlier. A server answers in order, so a replay answer inside one of them shows
  // that the server has reached it and pushes the deadlines of those behind it to the same server.
  // Every answer also reaches the block on the one replay port, so the answer pushes the request
  // at next too, whatever its server, since its own answer can wait behind this one. The push
  // lands a cycle after the answer, which keeps the compare off the timeout path.
  logic [ENTRIES-1:0] earlier_q[ENTRIES];
  logic [ENTRIES-1:0] earlier_same_q[ENTRIES];
  logic [ENTRIES-1:0] pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        earlier_q[entry]      <= '0;
        earlier_same_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        pushed_q[entry] <= ((covers_next_q[entry] ? earlier_q[entry] : earlier_same_q[entry]) &
            answer_hit_q & in_flight_i) != '0;
      end
      if (write_i) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          earlier_q[entry][write_slot_i]      <= 1'b0;
          earlier_same_q[entry][write_slot_i] <= 1'b0;
          earlier_q[write_slot_i][entry] <= in_flight_i[entry] &&
              ENTRY_WIDTH'(entry) != write_slot_i;
          earlier_same_q[write_slot_i][entry] <= in_flight_i[entry] &&
              ENTRY_WIDTH'(entry) != write_slot_i && req_meta_i[entry].server == write_server_i;
        end
      end
    end
  end

  assign refusing = refusing_i ||
      ((replay_refused_i || refused_q) && (covers_next_q & in_flight_i) != '0);

  // Hold has no cell and no request in flight covers next, so the deadlines run on the block's
  // own refusal, and a timeout that such time led to is no attempt. Whether a request covers next
  // is known only from the third cycle after it is written, so those cycles never count.
  logic [1:0] written_q;
  logic       hold_full_alone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= '0;
    else written_q <= {written_q[0], write_i};
  end

  assign hold_full_alone = (replay_refused_i || refused_q) && (covers_next_q & in_flight_i) == '0 &&
      !write_i && written_q == '0;

  // Mark a request whose answer a store refused, or the gap table dropped as a split, while the
  // request lay above next. Its server has sent that part, and only the block's own refusal leaves
  // it listed, so the timeout is no attempt, also once next has reached the request. A refusal
  // inside the request at next leaves no mark, so a sequence that no server has is not asked for
  // without end.
  logic [ENTRIES-1:0] refused_answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_answer_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (refuse_hit_q[entry] && in_flight_i[entry] && !covers_next_q[entry]) begin
          refused_answer_q[entry] <= 1'b1;
        end
      end
      if (write_i) refused_answer_q[write_slot_i] <= 1'b0;
    end
  end

  // Mark the request at next once next reaches a sequence refused from its answer.
  // Its server has sent that message and sends it again only when asked, so the timeout is no
  // attempt, and the request ends REQUEST_TIMEOUT after it was sent however often fills pushed
  // its deadline. A sequence that no server has stops next below every refused one, so it is
  // still given up.
  logic [ENTRIES-1:0] refused_reached_q;
  logic [ENTRIES-1:0] unpushed_spent_q;
  logic [31:0] unpushed_q[ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_reached_q <= '0;
      unpushed_spent_q  <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) unpushed_q[entry] <= '0;
    end else begin
      refused_reached_q <= (refused_reached_q | reached_q) & in_flight_i;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (unpushed_q[entry] != '0 && !output_stalled_i) begin
          unpushed_q[entry] <= unpushed_q[entry] - 32'd1;
        end
        unpushed_spent_q[entry] <= unpushed_q[entry] == '0;
      end
      if (write_i) begin
        refused_reached_q[write_slot_i] <= 1'b0;
        unpushed_q[write_slot_i]        <= request_timeout_i;
        unpushed_spent_q[write_slot_i]  <= 1'b0;
      end
    end
  end

  // Count each deadline down. A local refusal freezes it, except for the request that next
  // waits on.
  logic [31:0] remaining_q[ENTRIES];
  logic [ENTRIES-1:0] refused_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < ENTRIES; entry++) remaining_q[entry] <= '0;
      refused_time_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (in_flight_i[entry]) begin
          if (answer_hit_q[entry] || pushed_q[entry]) begin
            remaining_q[entry]    <= request_timeout_i;
            refused_time_q[entry] <= 1'b0;
          end else if (remaining_q[entry] != '0 && !output_stalled_i &&
                       (!refusing || covers_next_q[entry])) begin
            remaining_q[entry] <= remaining_q[entry] - 32'd1;
            if (hold_full_alone) refused_time_q[entry] <= 1'b1;
          end
        end
      end
      if (write_i) begin
        remaining_q[write_slot_i]    <= request_timeout_i;
        refused_time_q[write_slot_i] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      due_o[entry] = settled_q[entry] && !answer_hit_q[entry] && !pushed_q[entry] &&
          (remaining_q[entry] == '0 || (refused_reached_q[entry] && unpushed_spent_q[entry]));
    end
  end

  assign covers_next_o = covers_next_q;
  assign passed_o      = passed_q;
  assign fill_hit_o    = fill_hit_q;
  assign refused_time_o = refused_time_q | refused_answer_q | refused_reached_q;

  // Low parts compared only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_high;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_high = ^{next_i[SEQ_WIDTH-1:OffsetWidth], replay_fill_seq_i[SEQ_WIDTH-1:OffsetWidth],
      replay_split_seq_i[SEQ_WIDTH-1:OffsetWidth], refuse_seq_i[SEQ_WIDTH-1:OffsetWidth]};

  // Assertions
  `GFH_ASSERT(CoversOrPassed, (covers_next_q & passed_q) == '0)
  `GFH_ASSERT(FillHitAfterFill, fill_hit_q != '0 |-> $past(answer_valid_qq && !answer_split_qq))
  `GFH_ASSERT(SplitApartFromFill, !(replay_fill_valid_i && replay_split_valid_i))

endmodule
