// First-word fall-through FIFO

module gfh_fifo
  import gfh_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  `include "gfh_assert.svh"

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit UseRam = (WIDTH * DEPTH) > 4096;
  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(DEPTH - 1);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic                  in_ready_q;

  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign in_ready_o = in_ready_q;
  assign count_o    = count_q;

  // Count every stored word
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // Register ready so that it stays low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      in_ready_q <= 1'b0;
    end else begin
      count_q    <= count_d;
      in_ready_q <= count_d != Full;
    end
  end

  if (!UseRam) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;

    assign out_valid_o = count_q != '0;
    assign out_data_o  = mem_q[read_ptr_q];

    // Advance pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end

    // Store word
    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[write_ptr_q] <= in_data_i;
      end
    end

  end else begin : g_ram
    // A RAM read takes a cycle, so a two-word output buffer is prefetched to keep one word per cycle
    logic [CountWidth-1:0] ram_count_q;
    logic [  PtrWidth-1:0] write_ptr_q;
    logic [  PtrWidth-1:0] read_ptr_q;
    logic                  inflight_q;
    logic [     WIDTH-1:0] buffer_q       [2];
    logic [           1:0] buffer_count_q;
    logic                  head_q;
    logic                  buffer_room;
    logic                  bypass;
    logic                  ram_write;
    logic                  ram_read;
    logic                  fill;
    logic                  tail;
    logic [     WIDTH-1:0] fill_data;
    logic [     WIDTH-1:0] ram_rdata;

    // Send a word straight to the buffer while nothing older is in the RAM
    assign buffer_room = (buffer_count_q != 2'd2) || pop;
    assign bypass = push && (ram_count_q == '0) && !inflight_q && buffer_room;
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count_q != '0) &&
        ((buffer_count_q + {1'b0, inflight_q} - {1'b0, pop}) < 2'd2);

    // Fill buffer from the RAM or the bypass
    assign fill = inflight_q || bypass;
    assign fill_data = inflight_q ? ram_rdata : in_data_i;
    assign tail = head_q ^ buffer_count_q[0];

    assign out_valid_o = buffer_count_q != 2'd0;
    assign out_data_o = buffer_q[head_q];

    gfh_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(write_ptr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_read),
        .raddr_i(read_ptr_q),
        .rdata_o(ram_rdata)
    );

    // Track RAM contents and the buffer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_count_q    <= '0;
        write_ptr_q    <= '0;
        read_ptr_q     <= '0;
        inflight_q     <= 1'b0;
        buffer_count_q <= '0;
        head_q         <= 1'b0;
      end else begin
        if (ram_write != ram_read) begin
          ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        if (ram_write) begin
          write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
        end
        if (ram_read) begin
          read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
        end
        inflight_q <= ram_read;
        if (fill != pop) begin
          buffer_count_q <= fill ? buffer_count_q + 1'b1 : buffer_count_q - 1'b1;
        end
        if (pop) begin
          head_q <= !head_q;
        end
      end
    end

    // Store buffered word
    always_ff @(posedge clk_i) begin
      if (fill) begin
        buffer_q[tail] <= fill_data;
      end
    end

    // Checks
    `GFH_ASSERT(buffer_bound, buffer_count_q <= 2'd2)
    `GFH_ASSERT(buffer_no_overflow, fill |-> buffer_room)
    `GFH_ASSERT(ram_no_overflow, 32'(ram_count_q) <= DEPTH)
    `GFH_ASSERT(count_matches,
                32'(count_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(buffer_count_q))
    `GFH_ASSERT(order_kept, bypass |-> (ram_count_q == '0) && !inflight_q)
  end

  // Checks
  `GFH_ASSERT(no_overflow, 32'(count_q) <= DEPTH)
  `GFH_ASSERT(push_has_room, in_ready_o |-> (count_q < Full))
  `GFH_ASSERT(no_underflow, out_valid_o |-> (count_q != '0))
  `GFH_ASSERT(drains, (count_q != '0) |-> ##[0:2] out_valid_o)
  `GFH_ASSERT_HANDSHAKE(in_stable, in_valid_i, in_ready_o, in_data_i)
  `GFH_ASSERT_HANDSHAKE(out_stable, out_valid_o, out_ready_i, out_data_o)
  `GFH_ASSERT_KNOWN(valid_known, {in_ready_o, out_valid_o})

  if (DEPTH < 1) begin : g_depth_check
    $error("gfh_fifo: DEPTH must be at least 1");
  end

endmodule
