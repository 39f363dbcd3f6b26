// Datagram message queue

module gfh_dgram_queue
  import gfh_pkg::*;
#(
    parameter int unsigned WIDTH      = 64,
    parameter int unsigned FRONT      = 8,
    parameter int unsigned BACK       = 512,
    parameter int unsigned PUSHES     = 4,
    parameter int unsigned ROOM_WIDTH = $clog2(PUSHES + 1)
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Messages found in one line beat, in order, and how many of them to keep
    input logic                  push_valid_i,
    input logic [ROOM_WIDTH-1:0] push_count_i,
    input logic [     WIDTH-1:0] push_i      [PUSHES],

    // Slots the next push may fill
    output logic [ROOM_WIDTH-1:0] room_o,

    // Oldest two messages
    input  logic             pop_i,
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_o,
    output logic             next_valid_o,
    output logic [WIDTH-1:0] next_o,

    // Head of the next cycle
    output logic [WIDTH-1:0] head_coming_o,

    // Nothing queued, or exactly one message
    output logic empty_o,
    output logic single_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Banks = PUSHES;
  localparam int unsigned BankDepth = BACK / Banks;
  localparam int unsigned BankIndexWidth = $clog2(Banks);
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned FrontWidth = $clog2(FRONT);
  localparam int unsigned FrontCountWidth = $clog2(FRONT + 1);
  localparam int unsigned BackWidth = $clog2(BACK);
  localparam int unsigned BackCountWidth = $clog2(BACK + 1);
  localparam int unsigned TotalWidth = $clog2(FRONT + BACK + 2);

  typedef logic [BackWidth-1:0] back_index_t;

  // Front entries in flops
  logic        [          WIDTH-1:0] front_q           [FRONT];
  logic        [     FrontWidth-1:0] front_read_q;
  logic        [     FrontWidth-1:0] front_write_q;
  logic        [FrontCountWidth-1:0] front_count_q;
  logic        [FrontCountWidth-1:0] front_free;
  logic                              to_front;

  // Back entries in RAM banks, one push slot to a bank
  back_index_t                       back_read_q;
  back_index_t                       back_write_q;
  logic        [ BackCountWidth-1:0] back_count_q;
  logic        [ BackCountWidth-1:0] back_free;
  logic                              refill;
  logic                              refill_q;
  logic        [ BankIndexWidth-1:0] refill_bank_q;
  logic                              bank_write        [Banks];
  logic        [  BankAddrWidth-1:0] bank_write_address[Banks];
  logic        [          WIDTH-1:0] bank_write_data   [Banks];
  logic        [  BankAddrWidth-1:0] bank_read_address;
  logic        [          WIDTH-1:0] bank_read_data    [Banks];
  logic        [          WIDTH-1:0] refill_data;

  // Bank writes, one register stage ahead of the RAM
  logic                              stage_write_q     [Banks];
  logic        [  BankAddrWidth-1:0] stage_address_q   [Banks];
  logic        [          WIDTH-1:0] stage_data_q      [Banks];
  logic        [ BankIndexWidth-1:0] read_bank;
  logic                              forward;
  logic                              forward_q;
  logic        [          WIDTH-1:0] forward_data_q;

  logic        [     TotalWidth-1:0] total_q;

  // Pushes of the last cycle, added to the pointers and counts a cycle late
  logic        [     ROOM_WIDTH-1:0] pushed;
  logic        [     ROOM_WIDTH-1:0] front_pending_q;
  logic        [     ROOM_WIDTH-1:0] back_pending_q;
  logic        [     ROOM_WIDTH-1:0] total_pending_q;
  logic        [     FrontWidth-1:0] front_write;
  logic        [FrontCountWidth-1:0] front_count;
  back_index_t                       back_write;
  logic        [ BackCountWidth-1:0] back_count;
  logic        [     TotalWidth-1:0] total;
  logic        [FrontCountWidth-1:0] front_count_d;
  logic        [     TotalWidth-1:0] total_d;

  // Entries written into the front
  logic                              front_fill        [FRONT];
  logic        [          WIDTH-1:0] front_data        [FRONT];

  // Oldest two entries, copied into flops of their own
  logic        [          WIDTH-1:0] head_q;
  logic        [          WIDTH-1:0] next_q;
  logic        [          WIDTH-1:0] arriving          [    3];
  logic        [          WIDTH-1:0] place             [    3];

  // Send pushes to the front while the back is empty and nothing is on its way from it
  // The choice uses registers only, because the push count settles late in the cycle.
  assign front_free = FrontCountWidth'(FRONT) - front_count;
  assign back_free  = BackCountWidth'(BACK) - back_count;
  assign to_front   = (back_count == '0) && !refill_q && (front_free >= FrontCountWidth'(PUSHES));

  always_comb begin
    if (to_front) begin
      room_o = ROOM_WIDTH'(PUSHES);
    end else if (back_free >= BackCountWidth'(PUSHES)) begin
      room_o = ROOM_WIDTH'(PUSHES);
    end else begin
      room_o = ROOM_WIDTH'(back_free);
    end
  end

  // Move one entry a cycle from the back while the front has room for it
  assign refill = (back_count != '0) &&
      ((front_count + FrontCountWidth'(refill_q)) < FrontCountWidth'(FRONT));
  assign bank_read_address = back_read_q[BackWidth-1:BankIndexWidth];
  assign read_bank = back_read_q[BankIndexWidth-1:0];

  // Write every push slot, so the late push count only moves the pointers
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [BankIndexWidth-1:0] k;
      logic [ BankAddrWidth-1:0] row;
      k = BankIndexWidth'(b) - back_write[BankIndexWidth-1:0];
      row = back_write[BackWidth-1:BankIndexWidth];
      bank_write[b] = push_valid_i && !to_front && (BackCountWidth'(k) < back_free);
      bank_write_address[b] = (BankIndexWidth'(b) < back_write[BankIndexWidth-1:0]) ? row + 1'b1 : row;
      bank_write_data[b] = push_i[k];
    end
  end

  // Stage the bank writes
  // The macros take their write data from registers, because the parsed entries settle late and
  // the macro clock arrives after the flop clock while the macro adds its own setup time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < Banks; b++) begin
        stage_write_q[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        stage_write_q[b] <= bank_write[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      stage_address_q[b] <= bank_write_address[b];
      stage_data_q[b]    <= bank_write_data[b];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    gfh_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (stage_write_q[b]),
        .waddr_i(stage_address_q[b]),
        .wdata_i(stage_data_q[b]),
        .re_i   (refill && (read_bank == BankIndexWidth'(b))),
        .raddr_i(bank_read_address),
        .rdata_o(bank_read_data[b])
    );
  end

  // Forward an entry that a refill reads while its write is still in the stage
  // Pushes are counted a cycle late, so a refill reads an entry one cycle after its push at the
  // earliest, which is the cycle the stage writes it. The match is registered, so the stage
  // reaches the refill data through flops only.
  assign forward = refill && stage_write_q[read_bank] &&
      (stage_address_q[read_bank] == bank_read_address);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward) begin
      forward_data_q <= stage_data_q[read_bank];
    end
  end

  assign refill_data = forward_q ? forward_data_q : bank_read_data[refill_bank_q];

  // Count the pushes of each cycle in the next one
  // The push count settles late in the cycle, so it is only registered, and every pointer and
  // count is formed from flops. The entries themselves enter the write stage at once.
  assign pushed = push_valid_i ? push_count_i : '0;
  assign front_write = front_write_q + FrontWidth'(front_pending_q);
  assign front_count = front_count_q + FrontCountWidth'(front_pending_q);
  assign back_write = back_write_q + back_index_t'(back_pending_q);
  assign back_count = back_count_q + BackCountWidth'(back_pending_q);
  assign total = total_q + TotalWidth'(total_pending_q);

  // Let the late pop only select
  assign front_count_d = pop_i ? front_count + FrontCountWidth'(refill_q) - 1'b1 :
      front_count + FrontCountWidth'(refill_q);
  assign total_d = pop_i ? total - 1'b1 : total;

  // Track the pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_read_q    <= '0;
      front_write_q   <= '0;
      front_count_q   <= '0;
      back_read_q     <= '0;
      back_write_q    <= '0;
      back_count_q    <= '0;
      front_pending_q <= '0;
      back_pending_q  <= '0;
      total_pending_q <= '0;
      refill_q        <= 1'b0;
      refill_bank_q   <= '0;
      total_q         <= '0;
    end else begin
      front_write_q   <= front_write + FrontWidth'(refill_q);
      front_count_q   <= front_count_d;
      front_pending_q <= to_front ? pushed : '0;
      if (pop_i) begin
        front_read_q <= front_read_q + 1'b1;
      end

      back_write_q    <= back_write;
      back_count_q    <= back_count - BackCountWidth'(refill);
      back_pending_q  <= to_front ? '0 : pushed;
      total_pending_q <= pushed;
      if (refill) begin
        back_read_q   <= back_read_q + 1'b1;
        refill_bank_q <= back_read_q[BankIndexWidth-1:0];
      end
      refill_q <= refill;

      total_q  <= total_d;
    end
  end

  // Fill the front from the pushes or from the back
  // Each entry picks its slot by its offset from the write pointer, which comes from flops, so
  // the late entries of the parser pass one AND-OR stage only.
  always_comb begin
    for (int j = 0; j < FRONT; j++) begin
      logic [FrontWidth-1:0] offset;
      offset = FrontWidth'(j) - front_write;
      front_fill[j] = (refill_q && (offset == '0)) ||
          (push_valid_i && to_front && (32'(offset) < PUSHES));
      front_data[j] = '0;
      for (int k = 0; k < PUSHES; k++) begin
        if (offset == FrontWidth'(k)) begin
          front_data[j] = front_data[j] | ((k == 0) ? arriving[0] : push_i[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < FRONT; j++) begin
      if (front_fill[j]) begin
        front_q[j] <= front_data[j];
      end
    end
  end

  // Load the head and next flops with the entries the front will hold first in the next cycle
  // Both choices, with and without a pop, are formed from registers and the arriving entries, and
  // the late pop only selects one. The front read pointer then reaches no output of the queue.
  assign arriving[0] = refill_q ? refill_data : push_i[0];
  assign arriving[1] = push_i[1];
  assign arriving[2] = push_i[2];

  always_comb begin
    place[0] = (front_count != '0) ? head_q : arriving[0];
    if (front_count > FrontCountWidth'(1)) begin
      place[1] = next_q;
    end else if (front_count == FrontCountWidth'(1)) begin
      place[1] = arriving[0];
    end else begin
      place[1] = arriving[1];
    end
    if (front_count > FrontCountWidth'(2)) begin
      place[2] = front_q[front_read_q+FrontWidth'(2)];
    end else if (front_count == FrontCountWidth'(2)) begin
      place[2] = arriving[0];
    end else if (front_count == FrontCountWidth'(1)) begin
      place[2] = arriving[1];
    end else begin
      place[2] = arriving[2];
    end
  end

  assign head_coming_o = pop_i ? place[1] : place[0];

  always_ff @(posedge clk_i) begin
    head_q <= head_coming_o;
    next_q <= pop_i ? place[2] : place[1];
  end

  assign head_valid_o = front_count != '0;
  assign head_o       = head_q;
  assign next_valid_o = front_count > FrontCountWidth'(1);
  assign next_o       = next_q;
  assign empty_o      = total == '0;
  assign single_o     = total == TotalWidth'(1);

  // Checks
  `GFH_ASSERT(pop_when_queued, pop_i |-> head_valid_o)
  `GFH_ASSERT(push_fits, push_valid_i |-> push_count_i <= room_o)
  `GFH_ASSERT(front_bound, front_count <= FrontCountWidth'(FRONT))
  `GFH_ASSERT(back_bound, back_count <= BackCountWidth'(BACK))
  `GFH_ASSERT(front_exclusive, refill_q |-> !(push_valid_i && to_front))
  `GFH_ASSERT(total_matches, 32'(total) == 32'(front_count) + 32'(back_count) + 32'(refill_q))
  `GFH_ASSERT(head_copied, head_valid_o |-> head_q == front_q[front_read_q])
  `GFH_ASSERT(next_copied, next_valid_o |-> next_q == front_q[front_read_q+1'b1])
  `GFH_ASSERT(
      refill_after_push,
      refill && bank_write[read_bank] |-> bank_write_address[read_bank] != bank_read_address)
  `GFH_ASSERT(order_kept, front_count == '0 && !refill_q |-> back_count == '0 || refill)

  if (PUSHES < 3 || BACK % PUSHES != 0 || (1 << BackWidth) != BACK || (1 << FrontWidth) != FRONT) begin : g_size_check
    $error(
        "gfh_dgram_queue: FRONT and BACK must be powers of two, PUSHES 3 or more and dividing BACK"
    );
  end

endmodule
