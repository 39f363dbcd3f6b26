// Claim-once checks

module gfh_sva_once
  import gfh_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [            2:0] query_valid_i,
    input seq_query_t  [            2:0] query_in_i,
    input logic        [            2:0] held_i,
    input logic        [            2:0] kill_i,
    input seq_query_t  [            2:0] query_i,
    input seq_result_t [            2:0] result_i,
    input logic                          init_valid_i,
    input seq_t                          init_next_i,
    input logic                          leave_i,
    input seq_t                          next_i,
    input logic                          next_skip_i,
    input seq_t                          head_i,
    input seq_gap_t    [GAP_ENTRIES-1:0] gaps_i,
    input logic                          relist_i,
    input seq_range_t                    relist_range_i,
    input logic                          fail_i,
    input logic                          commit_i,
    input logic                          open_valid_i,
    input logic                          open_line_i
);

  localparam int unsigned BlockBits = SEQ_WIDTH >= 32 ? 12 : 3;

  // Sequences claimed in this epoch, those claimed by the open frame, and those relisted after a
  // store refused them, whose claim ends once the table lists them again
  bit   claimed     [seq_t];
  seq_t open_keys   [    $];
  seq_t relist_keys [    $];
  logic joined_q;
  logic left_q;
  seq_t wanted_q;
  seq_t next_q;
  seq_t next_qq;
  seq_t head_q;
  logic twice_q;
  logic lost_q;
  seq_t twice_seq_q;
  seq_t lost_seq_q;

  // Next as the merge moves it: the claims the last failed frame gave back, the cycles since it
  // failed, and the cycle after a join or change
  localparam int unsigned RetractCycles = 4;
  bit          returned    [seq_t];
  int unsigned retract_age_q;
  logic        init_q;
  seq_t        init_next_q;
  logic        next_known_q;
  logic        back_q;
  seq_t        back_from_q;
  seq_t        back_to_q;

  function automatic logic listed(seq_t value);
    for (int slot = 0; slot < GAP_ENTRIES; slot++) begin
      if (gaps_i[slot].valid && gaps_i[slot].gap.first <= value && value <= gaps_i[slot].gap.last)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic in_window(seq_t value);
    return joined_q && !left_q && (value[SEQ_WIDTH-1:BlockBits] == next_qq[SEQ_WIDTH-1:BlockBits] ||
        value[SEQ_WIDTH-1:BlockBits] == next_qq[SEQ_WIDTH-1:BlockBits] + 1'b1) &&
        value >= next_i && value >= next_q && !(next_skip_i && value == next_i) &&
        value >= wanted_q && value < head_q;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed.delete();
      open_keys.delete();
      relist_keys.delete();
      returned.delete();
      joined_q      <= 1'b0;
      left_q        <= 1'b0;
      wanted_q      <= '0;
      twice_q       <= 1'b0;
      lost_q        <= 1'b0;
      retract_age_q <= RetractCycles;
      init_q        <= 1'b0;
      next_known_q  <= 1'b0;
      back_q        <= 1'b0;
    end else begin
      logic [2:0] decided;
      logic [2:0] claims;
      logic       moved_back;
      twice_q <= 1'b0;
      lost_q  <= 1'b0;
      back_q  <= 1'b0;

      // Next goes back only to the first sequence of a join or change, or for a retract over the
      // claims of the last failed frame, once and soon after it failed
      moved_back = next_known_q && !init_q && next_i < next_q;
      if (init_q && next_i != init_next_q) begin
        back_q      <= 1'b1;
        back_from_q <= next_q;
        back_to_q   <= next_i;
      end
      if (moved_back) begin
        logic given;
        given = retract_age_q < RetractCycles && next_q - next_i <= seq_t'(4096);
        for (seq_t value = next_i; given && value != next_q; value++) begin
          given = returned.exists(value);
        end
        if (!given) begin
          back_q      <= 1'b1;
          back_from_q <= next_q;
          back_to_q   <= next_i;
        end
      end
      init_q       <= init_valid_i;
      init_next_q  <= init_next_i;
      next_known_q <= 1'b1;
      if (init_valid_i) begin
        retract_age_q <= RetractCycles;
        returned.delete();
      end else if (fail_i) begin
        retract_age_q <= 0;
      end else if (moved_back) begin
        retract_age_q <= RetractCycles;
        returned.delete();
      end else if (retract_age_q < RetractCycles) begin
        retract_age_q <= retract_age_q + 1;
      end
      for (int port = 0; port < 3; port++) begin
        decided[port] = held_i[port] && !kill_i[port] && !result_i[port].retry &&
            query_i[port].op == SEQ_OP_MESSAGE;
        claims[port] = decided[port] && result_i[port].cls inside {CLS_NEW, CLS_AHEAD, CLS_FILL};
      end

      // Claimed once, unless the table lists the sequence again
      for (int port = 0; port < 3; port++) begin
        if (claims[port]) begin
          for (int other = 0; other < port; other++) begin
            if (claims[other] && query_i[other].seq == query_i[port].seq) begin
              twice_q     <= 1'b1;
              twice_seq_q <= query_i[port].seq;
            end
          end
          if (claimed.exists(query_i[port].seq) && !listed(query_i[port].seq)) begin
            twice_q     <= 1'b1;
            twice_seq_q <= query_i[port].seq;
          end
        end
      end

      // Dropped only as a copy of a claimed message
      for (int port = 0; port < 3; port++) begin
        if (decided[port] && result_i[port].cls == CLS_DUPLICATE) begin
          seq_t last;
          last = result_i[port].committed ? query_i[port].last : query_i[port].seq;
          for (seq_t value = query_i[port].seq; value <= last; value++) begin
            logic now;
            now = 1'b0;
            for (int other = 0; other < 3; other++) begin
              now |= claims[other] && query_i[other].seq == value;
            end
            if (in_window(value) && !claimed.exists(value) && !now) begin
              lost_q     <= 1'b1;
              lost_seq_q <= value;
            end
            if (value == '1) break;
          end
        end
      end

      // A relisted claim ends once the table lists the sequence, a failed frame gives up its own
      begin
        automatic seq_t waiting[$];
        foreach (relist_keys[index]) begin
          if (claimed.exists(relist_keys[index])) begin
            if (listed(relist_keys[index])) claimed.delete(relist_keys[index]);
            else waiting.push_back(relist_keys[index]);
          end
        end
        relist_keys = waiting;
      end
      if (relist_i) begin
        seq_t key;
        key = relist_range_i.first;
        if (claimed.exists(key) || claimed.next(key)) begin
          while (key <= relist_range_i.last) begin
            relist_keys.push_back(key);
            if (!claimed.next(key)) break;
          end
        end
      end
      if (fail_i && !init_valid_i) begin
        returned.delete();
        foreach (open_keys[index]) begin
          claimed.delete(open_keys[index]);
          returned[open_keys[index]] = 1'b1;
        end
      end
      if (fail_i || commit_i) open_keys.delete();
      for (int port = 0; port < 3; port++) begin
        if (claims[port]) begin
          automatic seq_t waiting[$];
          claimed[query_i[port].seq] = 1'b1;
          if (query_i[port].speculative) open_keys.push_back(query_i[port].seq);
          foreach (relist_keys[index]) begin
            if (relist_keys[index] != query_i[port].seq) waiting.push_back(relist_keys[index]);
          end
          relist_keys = waiting;
        end
      end

      // Claims far below next no longer matter
      begin
        seq_t key;
        while (claimed.first(key) && key + seq_t'(16384) < next_i) claimed.delete(key);
      end

      // End the epoch at a leave, which discards the gap table, so that copies classified after
      // it are not taken for lost claims
      if (leave_i) begin
        claimed.delete();
        open_keys.delete();
        relist_keys.delete();
        left_q <= 1'b1;
      end

      // A join or session change starts a new epoch
      if (init_valid_i) begin
        claimed.delete();
        open_keys.delete();
        relist_keys.delete();
        joined_q <= 1'b1;
        left_q   <= 1'b0;
        wanted_q <= init_next_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    next_q  <= next_i;
    next_qq <= next_q;
    head_q  <= head_i;
  end

  // The neighbours of gfh_seq as the proof of property 2 assumes them
  for (genvar port = 0; port < 3; port++) begin : g_port
    QueryRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        query_valid_i[port] && query_in_i[port].op == SEQ_OP_MESSAGE |->
        query_in_i[port].last >= query_in_i[port].seq);
    if (port == 2) begin : g_replay
      ReplayMessages :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          query_valid_i[port] |->
          query_in_i[port].op == SEQ_OP_MESSAGE && !query_in_i[port].speculative);
    end
  end

  NextBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !back_q)
  else $error("%m: next moved back from %0d to %0d", back_from_q, back_to_q);

  // Nothing is asked before the first join
  QuietBeforeJoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !joined_q && !init_valid_i |-> query_valid_i == '0 && !relist_i);

  // A range listed again lies below the head
  RelistBelowHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      relist_i |-> relist_range_i.last < head_i);

  // The line with the open frame asks without the speculative mark only after that frame has
  // passed, so it never fails the frame afterwards
  logic passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= 1'b0;
    end else begin
      for (int line = 0; line < 2; line++) begin
        if (held_i[line] && open_valid_i && open_line_i == 1'(line) &&
            query_i[line].op inside {SEQ_OP_MESSAGE, SEQ_OP_HEARTBEAT} &&
            !query_i[line].speculative) begin
          passed_q <= 1'b1;
        end
      end
      if (commit_i || fail_i || init_valid_i) passed_q <= 1'b0;
    end
  end

  for (genvar line = 0; line < 2; line++) begin : g_line
    PassedFrameCommits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_i[line] && open_valid_i && open_line_i == 1'(line) &&
        query_i[line].op == SEQ_OP_FAIL |-> !passed_q)
    else $error("%m: line %0d failed its open frame after asking without the speculative mark",
                line);
  end

  ClaimedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !twice_q)
  else $error("%m: sequence %0d claimed twice", twice_seq_q);
  DroppedAsCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lost_q)
  else $error("%m: sequence %0d dropped without a claim", lost_seq_q);

endmodule
