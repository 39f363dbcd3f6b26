// Counter prediction of build T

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
  // and does not say whether REQUESTS counted it, so the tests accept either.
  function u64_t cut_requests(u64_t from);
    u64_t count = 0;
    foreach (port_log[i])
    if (port_log[i].kind == PORT_CLOSE && port_log[i].cycle >= from
          && port_log[i].pending_type == MSG_REQUEST)
      count++;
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
