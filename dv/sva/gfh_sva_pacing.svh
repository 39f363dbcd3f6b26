// Request pacing checks

module gfh_sva_pacing
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned LEVEL_WIDTH = $clog2(ENTRIES) + 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input gfh_cfg_t                   cfg_i,
    input logic                       req_valid_i,
    input logic                       req_ready_i,
    input request_t                   req_i,
    input logic                       tick_i,
    input logic     [LEVEL_WIDTH-1:0] in_flight_i
);

  // Registers in effect, one cycle after the register file
  logic [15:0] tick_cycles_q;
  logic [15:0] rate_q;
  logic [15:0] burst_q;
  logic [ 3:0] limit_q;
  logic [ 4:0] settle_q;
  logic        changed;

  assign changed = cfg_i.tick_cycles != tick_cycles_q || cfg_i.pace_rate != rate_q ||
      cfg_i.pace_burst != burst_q ||
      ((cfg_i.pace_outstanding > 4'(ENTRIES)) ? 4'(ENTRIES) : cfg_i.pace_outstanding) != limit_q;

  // Skip the checks of a request decided before a register write, which the old values govern
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cycles_q <= '0;
      rate_q        <= '0;
      burst_q       <= '0;
      limit_q       <= '0;
      settle_q      <= '1;
    end else begin
      tick_cycles_q <= cfg_i.tick_cycles;
      rate_q <= cfg_i.pace_rate;
      burst_q <= cfg_i.pace_burst;
      limit_q <= (cfg_i.pace_outstanding > 4'(ENTRIES)) ? 4'(ENTRIES) : cfg_i.pace_outstanding;
      if (changed) settle_q <= '1;
      else if (settle_q != '0) settle_q <= settle_q - 5'd1;
    end
  end

  // Count the bucket as the specification defines it, debiting each request as it is taken
  logic        send;
  logic [16:0] bucket_q;
  logic [17:0] bucket_sum;

  assign send = req_valid_i && req_ready_i;
  assign bucket_sum = 18'(bucket_q) + (tick_i ? 18'(rate_q) : '0) - (send ? 18'(req_i.count) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bucket_q <= '0;
    else bucket_q <= (bucket_sum > 18'(burst_q)) ? 17'(burst_q) : bucket_sum[16:0];
  end

  // Measure the tick period, from the last register write or the last tick
  logic [16:0] since_tick_q;
  logic        ticked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q <= '0;
      ticked_q     <= 1'b0;
    end else if (changed) begin
      since_tick_q <= '0;
      ticked_q     <= 1'b0;
    end else if (tick_i) begin
      since_tick_q <= '0;
      ticked_q     <= 1'b1;
    end else if (since_tick_q != '1) begin
      since_tick_q <= since_tick_q + 17'd1;
    end
  end

  // Requests obey the bucket, the burst and the outstanding limit
  RequestNotEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> req_i.count != '0);
  RequestWithinBurst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send && settle_q == '0 |-> req_i.count <= burst_q);
  RequestWithinBucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send && settle_q == '0 |-> 17'(req_i.count) <= bucket_q);
  RequestWithinOutstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send && settle_q == '0 |-> 4'(in_flight_i) < limit_q);
  // Requests sent before a lower limit complete, so in flight may stand above the limit but never
  // grows past it
  InFlightWithinOutstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      settle_q == '0 |-> 4'(in_flight_i) <= limit_q || in_flight_i <= $past(in_flight_i));

  // Ticks come exactly TICK_CYCLES apart
  TickPeriod :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_i && ticked_q && !changed |-> since_tick_q + 17'd1 == 17'(tick_cycles_q));
  TickNotLate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_cycles_q != '0 && !changed |-> since_tick_q < 17'(tick_cycles_q) + 17'd2);
  TickStopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_cycles_q == '0 && ticked_q |-> !tick_i);

endmodule
