// Hold data banks

module gfh_hold_banks
  import gfh_pkg::*;
#(
    parameter  int unsigned BANKS         = HOLD_BANKS,
    localparam int unsigned BankWidth     = $clog2(BANKS),
    localparam int unsigned BankDepth     = HOLD_CELLS * 2 / BANKS,
    localparam int unsigned BankAddrWidth = $clog2(BankDepth)
) (
    input  logic                                            clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // One write slot per bank for each of the two write ports
    input  logic [                1:0]                      push_i,
    input  logic [                1:0][      BankWidth-1:0] push_bank_i,
    input  logic [                1:0][  BankAddrWidth-1:0] push_addr_i,
    input  logic [                1:0][HOLD_WORD_WIDTH-1:0] push_data_i,
    output logic [                1:0][          BANKS-1:0] slot_free_o,
    output logic [                1:0][          BANKS-1:0] slot_valid_o,
    output logic [                1:0][          BANKS-1:0] slot_written_o,
    // Drain read, data the cycle after the grant
    input  logic                                            read_i,
    input  logic [      BankWidth-1:0]                      read_bank_i,
    input  logic [  BankAddrWidth-1:0]                      read_addr_i,
    output logic                                            read_grant_o,
    output logic [HOLD_WORD_WIDTH-1:0]                      read_data_o,
    output logic                                            idle_o
);

  `include "gfh_assert.svh"

  logic [          BANKS-1:0]                                 grant;
  logic [HOLD_WORD_WIDTH-1:0]                                 rdata        [BANKS];
  logic [      BankWidth-1:0]                                 read_bank_q;
  logic [                1:0][BANKS-1:0]                      slot_valid_q;
  logic [                1:0][BANKS-1:0][  BankAddrWidth-1:0] slot_addr_q;
  logic [                1:0][BANKS-1:0][HOLD_WORD_WIDTH-1:0] slot_data_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic       read_here;
    logic [1:0] hit;
    logic       write;
    logic       port;
    logic       turn_q;
    logic [1:0] push_here;

    // Read first unless it would pass a queued write to the same word
    assign read_here = read_i && (read_bank_i == BankWidth'(b));
    assign hit[0] = slot_valid_q[0][b] && (slot_addr_q[0][b] == read_addr_i);
    assign hit[1] = slot_valid_q[1][b] && (slot_addr_q[1][b] == read_addr_i);
    assign grant[b] = read_here && (hit == 2'b00);
    assign write = !grant[b] && (slot_valid_q[0][b] || slot_valid_q[1][b]);

    // Alternate the write ports, and serve a hit first
    always_comb begin
      if (read_here && (hit != 2'b00)) begin
        port = hit[1];
      end else if (slot_valid_q[0][b] && slot_valid_q[1][b]) begin
        port = turn_q;
      end else begin
        port = slot_valid_q[1][b];
      end
    end

    assign slot_written_o[0][b] = write && !port;
    assign slot_written_o[1][b] = write && port;
    // A slot is offered only once empty at the clock edge, so the write ports do not wait on the
    // drain read of the same cycle
    assign slot_free_o[0][b] = !slot_valid_q[0][b];
    assign slot_free_o[1][b] = !slot_valid_q[1][b];
    assign push_here[0] = push_i[0] && (push_bank_i[0] == BankWidth'(b));
    assign push_here[1] = push_i[1] && (push_bank_i[1] == BankWidth'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        turn_q <= 1'b0;
        slot_valid_q[0][b] <= 1'b0;
        slot_valid_q[1][b] <= 1'b0;
      end else begin
        if (write && slot_valid_q[0][b] && slot_valid_q[1][b]) begin
          turn_q <= !port;
        end
        for (int w = 0; w < 2; w++) begin
          if (push_here[w]) begin
            slot_valid_q[w][b] <= 1'b1;
          end else if (slot_written_o[w][b]) begin
            slot_valid_q[w][b] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int w = 0; w < 2; w++) begin
        if (push_here[w]) begin
          slot_addr_q[w][b] <= push_addr_i[w];
          slot_data_q[w][b] <= push_data_i[w];
        end
      end
    end

    gfh_ram_1p #(
        .WIDTH(HOLD_WORD_WIDTH),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (grant[b] || write),
        .we_i   (!grant[b]),
        .addr_i (grant[b] ? read_addr_i : slot_addr_q[port][b]),
        .wdata_i(slot_data_q[port][b]),
        .rdata_o(rdata[b])
    );

    // Checks
    `GFH_ASSERT(push_into_free_slot, push_here[0] |-> slot_free_o[0][b])
    `GFH_ASSERT(push_into_free_slot_replay, push_here[1] |-> slot_free_o[1][b])
    `GFH_ASSERT(
        no_twin_write,
        slot_valid_q[0][b] && slot_valid_q[1][b] |-> (slot_addr_q[0][b] != slot_addr_q[1][b]))
  end

  always_ff @(posedge clk_i) begin
    if (read_grant_o) begin
      read_bank_q <= read_bank_i;
    end
  end

  assign read_grant_o = |grant;
  assign read_data_o  = rdata[read_bank_q];
  assign slot_valid_o = slot_valid_q;
  assign idle_o       = slot_valid_q == '0;

endmodule
