// Datagram beat buffer

module gfh_dgram_buffer
  import gfh_pkg::*;
#(
    parameter int unsigned BEATS        = 512,
    parameter int unsigned RECENT       = 16,
    parameter int unsigned NUMBER_WIDTH = DGRAM_ADDR_WIDTH - 3,
    parameter int unsigned FETCHES      = 3
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Arriving beat and its number
    input logic                    beat_valid_i,
    input logic [  LINE_WIDTH-1:0] beat_data_i,
    input logic [NUMBER_WIDTH-1:0] write_beat_i,

    // Candidates for the first of the three beats the next cycle will read, and the one picked
    input logic [NUMBER_WIDTH-1:0] fetch_beat_i[FETCHES],
    input logic [     FETCHES-1:0] fetch_pick_i,

    // Three beats from the first one of this cycle
    input  logic [NUMBER_WIDTH-1:0] read_beat_i,
    output logic [  LINE_WIDTH-1:0] window_o   [3],
    output logic                    ready_o,
    output logic                    overrun_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Banks = 4;
  localparam int unsigned BankDepth = BEATS / Banks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned RecentWidth = $clog2(RECENT);

  typedef logic [NUMBER_WIDTH-1:0] number_t;

  logic    [   LINE_WIDTH-1:0] recent_q        [ RECENT];
  logic    [BankAddrWidth-1:0] bank_address    [  Banks];
  logic    [BankAddrWidth-1:0] fetch_address   [FETCHES] [Banks];
  number_t                     fetch;
  logic    [   LINE_WIDTH-1:0] bank_data       [  Banks];
  number_t                     fetched_q;
  logic                        fetched_valid_q;
  number_t                     distance        [      3];
  logic    [              2:0] old;

  // Keep the last beats in flops for messages that leave at once
  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      recent_q[write_beat_i[RecentWidth-1:0]] <= beat_data_i;
    end
  end

  // Write every beat to the bank of its number
  // Any three consecutive beats lie in three banks, so one read of each bank gives the window.
  // The bank addresses of every candidate are formed first, because the pick comes late.
  always_comb begin
    for (int f = 0; f < FETCHES; f++) begin
      for (int b = 0; b < Banks; b++) begin
        logic [BankAddrWidth-1:0] row;
        row = fetch_beat_i[f][BankAddrWidth+1:2];
        fetch_address[f][b] = (2'(b) < fetch_beat_i[f][1:0]) ? row + 1'b1 : row;
      end
    end
  end

  always_comb begin
    fetch = '0;
    for (int b = 0; b < Banks; b++) begin
      bank_address[b] = '0;
    end
    for (int f = 0; f < FETCHES; f++) begin
      if (fetch_pick_i[f]) begin
        fetch = fetch | fetch_beat_i[f];
        for (int b = 0; b < Banks; b++) begin
          bank_address[b] = bank_address[b] | fetch_address[f][b];
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    gfh_ram_1r1w #(
        .WIDTH(LINE_WIDTH),
        .DEPTH(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (beat_valid_i && (write_beat_i[1:0] == 2'(b))),
        .waddr_i(write_beat_i[BankAddrWidth+1:2]),
        .wdata_i(beat_data_i),
        .re_i   (1'b1),
        .raddr_i(bank_address[b]),
        .rdata_o(bank_data[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q       <= '0;
      fetched_valid_q <= 1'b0;
    end else begin
      fetched_q       <= fetch;
      fetched_valid_q <= 1'b1;
    end
  end

  // Take each beat from the line, the recent flops or the banks
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      number_t number;
      number = read_beat_i + number_t'(i);
      distance[i] = write_beat_i - number;
      old[i] = !distance[i][NUMBER_WIDTH-1] && (distance[i] > number_t'(RECENT));
      if (beat_valid_i && (distance[i] == '0)) begin
        window_o[i] = beat_data_i;
      end else if (old[i]) begin
        window_o[i] = bank_data[number[1:0]];
      end else begin
        window_o[i] = recent_q[number[RecentWidth-1:0]];
      end
    end
  end

  `GFH_ASSERT(one_fetch, $onehot(fetch_pick_i))

  // Wait a cycle for the banks when the fetch went elsewhere
  assign ready_o   = !old[0] || (fetched_valid_q && (fetched_q == read_beat_i));

  // Flag a first beat about to be written over, with a margin for the read a cycle earlier
  // The distance grows by one beat a cycle at most, so the flag rises before it wraps.
  assign overrun_o = old[0] && (distance[0] >= number_t'(BEATS - 2));

  if ((1 << $clog2(
          BEATS
      )) != BEATS || BEATS < 4 * RECENT || (1 << NUMBER_WIDTH) < 2 * BEATS) begin : g_size_check
    $error(
        "gfh_dgram_buffer: BEATS must be a power of two, above the recent beats and half the numbers"
    );
  end

endmodule
