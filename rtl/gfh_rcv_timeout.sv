// Request timeouts and failover

module gfh_rcv_timeout
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned ENTRY_WIDTH = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cancel_i,

    // Join and configuration
    input logic               join_i,
    input logic [SERVERS-1:0] join_servers_i,
    input logic [SERVERS-1:0] enabled_i,
    input logic [SERVERS-1:0] usable_servers_i,
    input logic [        3:0] attempts_i,
    input logic [       31:0] backoff_i,

    // Request table
    input logic      [    ENTRIES-1:0] in_flight_i,
    input logic      [    ENTRIES-1:0] due_i,
    input logic      [    ENTRIES-1:0] level_i,
    input logic      [    ENTRIES-1:0] refused_time_i,
    input rcv_meta_t [    ENTRIES-1:0] req_meta_i,
    input logic                        write_i,
    input logic      [ENTRY_WIDTH-1:0] write_slot_i,

    // Connection events
    input logic    connection_failed_i,
    input logic    connection_moved_i,
    input logic    server_exhausted_i,
    input server_t connection_server_i,
    input logic    replay_down_i,

    output logic      [  ENTRIES-1:0]       due_o,
    output logic      [  ENTRIES-1:0]       timeout_o,
    output logic      [  ENTRIES-1:0]       timeout_lost_o,
    output rcv_meta_t [  ENTRIES-1:0]       timeout_meta_o,
    output logic      [  ENTRIES-1:0][31:0] timeout_backoff_o,
    output logic                            timeout_event_o,
    output logic                            failover_o,
    output logic      [ENTRY_WIDTH:0]       connection_timeouts_o,
    output server_t                         server_o
);

  `include "gfh_assert.svh"

  localparam int unsigned AttemptWidth = $bits(attempts_i);

  // Lowest server in a set
  function automatic server_t lowest_server(logic [SERVERS-1:0] set);
    server_t found;
    found = '0;
    for (int server = SERVERS - 1; server >= 0; server--) begin
      if (set[server]) found = server_t'(server);
    end
    return found;
  endfunction

  // Next server, wrapping around
  function automatic server_t server_after(server_t current, logic [SERVERS-1:0] set);
    server_t found;
    found = current;
    for (int step = SERVERS - 1; step >= 1; step--) begin
      if (set[(32'(current)+step)%SERVERS]) found = server_t'((32'(current) + step) % SERVERS);
    end
    return found;
  endfunction

  // Doubled, saturating backoff
  function automatic logic [31:0] scaled_backoff(logic [31:0] base,
                                                 logic [AttemptWidth-1:0] attempts);
    logic [AttemptWidth-1:0] shift;
    logic [47:0] wide;
    shift = (attempts > AttemptWidth'(1)) ? attempts - AttemptWidth'(1) : '0;
    wide  = 48'(base) << shift;
    return (wide[47:32] != '0) ? '1 : wide[31:0];
  endfunction

  // Retry, failover or loss
  logic [ENTRIES-1:0] timeout_due;
  logic [ENTRIES-1:0] timeout_armed_q;
  logic [ENTRIES-1:0] timeout_failover;
  logic [ENTRIES-1:0] expired_q;
  logic [ENTRIES-1:0] abandoned_q;
  logic [ENTRIES-1:0] failed_q;
  logic [ENTRIES-1:0] old_connection_q;
  logic [ENTRIES-1:0] on_connection;
  logic [ENTRIES-1:0] timeout;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [SERVERS-1:0] untried;
      logic               again;
      logic               spared;
      untried = usable_servers_i & ~req_meta_i[entry].tried;
      again = req_meta_i[entry].attempts < attempts_i;
      spared = refused_time_i[entry] && !expired_q[entry];
      timeout_due[entry] = in_flight_i[entry] && (expired_q[entry] || due_i[entry]);
      timeout_failover[entry] = !spared && !again && untried != '0 && !abandoned_q[entry];
      timeout_lost_o[entry] = (!spared && !again && untried == '0) || abandoned_q[entry];
      timeout_meta_o[entry] = req_meta_i[entry];
      timeout_backoff_o[entry] = '0;
      if (spared) begin
        // A deadline that ran while hold refused replay on its own is no attempt
        timeout_backoff_o[entry] = scaled_backoff(backoff_i, req_meta_i[entry].attempts);
      end else if (again) begin
        timeout_meta_o[entry].attempts = req_meta_i[entry].attempts + AttemptWidth'(1);
        timeout_backoff_o[entry] = scaled_backoff(backoff_i, req_meta_i[entry].attempts);
      end else begin
        // The last attempt on a server fails over at once, without a backoff
        timeout_meta_o[entry].server = server_after(req_meta_i[entry].server, untried);
        timeout_meta_o[entry].attempts = AttemptWidth'(1);
        timeout_meta_o[entry].tried = req_meta_i[entry].tried |
            (SERVERS'(1) << server_after(req_meta_i[entry].server, untried));
      end
    end
  end

  // Take one timeout a cycle, the lowest entry, so each is counted. The others wait at zero. The
  // timeout of an entry with a next level is taken a cycle after it is due, so that the table can
  // keep a free entry for a part whose count differs from the level's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) timeout_armed_q <= '0;
    else timeout_armed_q <= timeout_due;
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      timeout[entry] = timeout_due[entry] && (timeout_armed_q[entry] || !level_i[entry]);
      for (int lower = 0; lower < entry; lower++) begin
        if (timeout_due[lower] && (timeout_armed_q[lower] || !level_i[lower])) begin
          timeout[entry] = 1'b0;
        end
      end
    end
  end
  assign timeout_o = timeout;
  assign due_o = timeout_due;

  // Requests sent before the connection moved stay on the old one and keep their deadlines
  assign on_connection = in_flight_i & ~old_connection_q & ~expired_q & ~timeout;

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
        if (cancel_i || timeout[entry] || !in_flight_i[entry]) begin
          expired_q[entry]   <= 1'b0;
          abandoned_q[entry] <= 1'b0;
          failed_q[entry]    <= 1'b0;
        end
        if (!cancel_i && on_connection[entry] && connection_failed_i) begin
          expired_q[entry] <= 1'b1;
          failed_q[entry]  <= 1'b1;
        end
        if (!cancel_i && in_flight_i[entry] && !timeout[entry] && replay_down_i) begin
          expired_q[entry]   <= 1'b1;
          abandoned_q[entry] <= 1'b1;
        end
        if (connection_moved_i && in_flight_i[entry]) old_connection_q[entry] <= 1'b1;
      end
      if (write_i) old_connection_q[write_slot_i] <= 1'b0;
      if (cancel_i) old_connection_q <= '0;
    end
  end

  // Failed connection count
  logic [ENTRY_WIDTH:0] failed_count;

  always_comb begin
    failed_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      failed_count += (ENTRY_WIDTH + 1)'(on_connection[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) connection_timeouts_o <= '0;
    else connection_timeouts_o <= (connection_failed_i && !cancel_i) ? failed_count : '0;
  end

  // Requests of a failed connection were counted with the failure
  assign timeout_event_o = (timeout & ~failed_q) != '0;

  // Server for new requests
  logic                      failover_now;
  logic    [ENTRY_WIDTH-1:0] failover_slot;
  server_t                   server_q;

  always_comb begin
    failover_now  = 1'b0;
    failover_slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (timeout[entry] && timeout_failover[entry]) begin
        failover_now  = 1'b1;
        failover_slot = ENTRY_WIDTH'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      server_q <= '0;
    end else if (join_i) begin
      server_q <= lowest_server(join_servers_i & enabled_i);
    end else if (replay_down_i) begin
      server_q <= lowest_server(usable_servers_i);
    end else if (server_exhausted_i && connection_server_i == server_q) begin
      server_q <= server_after(server_q, usable_servers_i);
    end else if (failover_now) begin
      server_q <= timeout_meta_o[failover_slot].server;
    end
  end

  assign failover_o = failover_now;
  assign server_o   = server_q;

  // Assertions
  `GFH_ASSERT(AbandonedExpires, (abandoned_q & ~expired_q) == '0)
  `GFH_ASSERT_ONEHOT0(OneTimeout, timeout)
  `GFH_ASSERT(TimeoutInFlight, (timeout & ~in_flight_i) == '0)

endmodule
