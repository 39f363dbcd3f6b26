// Counter prediction of build T

// Client bytes of unfinished messages, taken and offered, as the close sees them
bytes_t      client_taken;
bytes_t      client_offered;
u64_t        close_cycles   [$];
int unsigned close_requests [$];

// Count the requests among the unfinished client messages. A message whose type byte never
// reached the port is not counted.
function automatic int unsigned unfinished_requests();
  bytes_t stream = {client_taken, client_offered};
  int unsigned count = 0;
  int at = 0;
  while (at + 3 <= stream.size()) begin
    if (stream[at+2] == MSG_REQUEST) count++;
    at += int'(stream[at]) * 256 + int'(stream[at+1]) + 2;
  end
  return count;
endfunction

// Follow the client stream and record the requests that each close cuts short
always @(posedge clk) begin
  if (!rst_n) begin
    client_taken.delete();
    client_offered.delete();
  end else begin
    if (tcp_tx_tvalid && tcp_tx_tready)
      for (int i = 0; i < LINE_KEEP_WIDTH; i++) begin
        if (!tcp_tx_tkeep[i]) continue;
        client_taken.push_back(tcp_tx_tdata[8*i+:8]);
        if (client_taken.size() >= 3 && client_taken.size() == int'(get_bytes(
                client_taken, 0, 2
            )) + 2)
          client_taken.delete();
      end
    if (tcp_close) begin
      close_cycles.push_back(cycle);
      close_requests.push_back(unfinished_requests());
    end
    client_offered.delete();
    if (tcp_close || (tcp_open_valid && tcp_open_ready)) client_taken.delete();
    else if (tcp_tx_tvalid && !tcp_tx_tready)
      for (int i = 0; i < LINE_KEEP_WIDTH; i++)
      if (tcp_tx_tkeep[i]) client_offered.push_back(tcp_tx_tdata[8*i+:8]);
  end
end

class gfh_counter_model_t extends gfh_counter_model;

  // A request whose last fill ended this close to a connection failure may or may not have
  // retired before it
  localparam u64_t RETIRE_MARGIN = 64;

  // Requests timed out by each connection failure, as the model could bound them
  int unsigned failure_low [$];
  int unsigned failure_high[$];

  // Count replay as the Data messages of the TCP stream
  function new(gfh_refmodel model);
    super.new(model);
    tcp_replay = 1'b1;
  endfunction

  // Whether every sequence of a request had a good copy that ended before a cycle
  function bit filled_before(gfh_request_t entry, u64_t at);
    for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++) begin
      bit filled = 1'b0;
      if (model.copies.exists(entry.session) && model.copies[entry.session].exists(seq))
        foreach (model.copies[entry.session][seq][k])
        if (model.copies[entry.session][seq][k].frame.good()
              && model.copies[entry.session][seq][k].frame.ended()
              && model.copies[entry.session][seq][k].frame.last_cycle < at)
          filled = 1'b1;
      if (!filled) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Whether a later request asked again for part of a request before a cycle
  function bit asked_again_before(int index, u64_t at);
    for (int j = index + 1; j < model.farm.log.size(); j++)
    if (model.farm.log[j].valid && model.farm.log[j].cycle < at && overlap(
            model.farm.log[index], model.farm.log[j]
        ))
      return 1'b1;
    return 1'b0;
  endfunction

  function bit opened_between(u64_t from, u64_t to);
    foreach (tcp.open_cycles[i])
    if (tcp.open_cycles[i] > from && tcp.open_cycles[i] < to) return 1'b1;
    return 1'b0;
  endfunction

  // TIMEOUTS counts a request once, when a later request asks again for its range, when its
  // range is declared lost, or when the connection it went out on fails while it is in flight.
  // The failures are bounded from both sides, and TIMEOUTS itself is checked against the bounds.
  function void timeout_bounds(const ref u64_t failures[$], input u64_t timeout, output u64_t low,
                               output u64_t high);
    low  = 0;
    high = 0;
    failure_low.delete();
    failure_high.delete();
    foreach (failures[f]) begin
      failure_low.push_back(0);
      failure_high.push_back(0);
    end
    foreach (model.farm.log[i]) begin
      gfh_request_t entry = model.farm.log[i];
      bit sure = 1'b0, maybe = 1'b0, later = 1'b0, lost = 1'b0;
      if (!entry.valid || entry.cycle < count_from) continue;
      for (int j = i + 1; j < model.farm.log.size(); j++)
      if (model.farm.log[j].valid && overlap(entry, model.farm.log[j])) later = 1'b1;
      for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++)
      if (model.lost_seq.exists(seq)) lost = 1'b1;

      // The first failure after the request ends its connection, unless the block closed the
      // connection itself before it
      foreach (failures[f]) begin
        if (failures[f] <= entry.cycle) continue;
        if (opened_between(entry.cycle, failures[f])) break;
        if (!asked_again_before(i, failures[f])) begin
          if (!filled_before(entry, failures[f] + 1) && entry.cycle + timeout > failures[f]) begin
            sure = 1'b1;
            failure_low[f]++;
          end
          if (!filled_before(
                  entry, failures[f] > RETIRE_MARGIN ? failures[f] - RETIRE_MARGIN : 0
              )) begin
            maybe = 1'b1;
            failure_high[f]++;
          end
        end
        break;
      end
      if (later || lost || sure) low++;
      if (later || lost || maybe) high++;
    end
  endfunction

  // FAILOVERS counts each open of the connection to another server than the open before it
  function u64_t connection_moves(u64_t from);
    u64_t moves = 0;
    int   previous = -1;
    foreach (port_log[i]) begin
      if (port_log[i].kind != PORT_OPEN || port_log[i].cycle < from) continue;
      if (previous >= 0 && port_log[i].server != previous) moves++;
      previous = port_log[i].server;
    end
    return moves;
  endfunction

  // Requests cut short by a close. The specification drops such a message with its connection
  // and does not say whether REQUESTS counted it, so the tests accept either. A request whose
  // first beat the engine never took is cut as well, because the block decided it before the
  // close.
  function u64_t cut_requests(u64_t from);
    u64_t count = 0;
    foreach (close_cycles[i]) if (close_cycles[i] >= from) count += u64_t'(close_requests[i]);
    return count;
  endfunction

  // FAILOVERS follows the connection exactly, so the bound of build U does not apply
  virtual function void bound_random(u64_t timeout, ref recovery_counts_t low,
                                     ref recovery_counts_t high,
                                     ref string reason[RECOVERY_COUNTERS]);
    u64_t moves = low[RC_FAILOVERS];
    super.bound_random(timeout, low, high, reason);
    reason[RC_FAILOVERS] = "";
    low[RC_FAILOVERS] = moves;
    high[RC_FAILOVERS] = moves;
  endfunction

  // TIMEOUTS is bounded by the test, and FAILOVERS follows the connection
  virtual function void predict_recovery(int unsigned dram_errors, output recovery_counts_t counts);
    u64_t low, high;
    super.predict_recovery(dram_errors, counts);
    timeout_bounds(tcp.failure_cycles, u64_t'(timeout_cycles), low, high);
    counts[RC_TIMEOUTS]  = low;
    counts[RC_FAILOVERS] = connection_moves(reset_release_cycle);
  endfunction

endclass

// Counter model of build T for the shared checks
function automatic gfh_counter_model new_counter_model();
  gfh_counter_model_t model = new(refmodel);
  return model;
endfunction
