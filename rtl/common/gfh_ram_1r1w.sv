// Two-port RAM wrapper, one read and one write

module gfh_ram_1r1w
  import gfh_pkg::*;
#(
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned DEPTH      = 128,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk_i,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] waddr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    input  logic                  re_i,
    input  logic [ADDR_WIDTH-1:0] raddr_i,
    output logic [     WIDTH-1:0] rdata_o
);

  `include "gfh_assert.svh"

`ifdef GFH_ASAP7
  localparam bit UseMacro = (WIDTH * DEPTH) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Tile 64-bit columns and 128-word rows
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Columns * MacroWidth;

    logic [PadWidth-1:0] wdata_pad;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [         6:0] macro_waddr;
    logic [         6:0] macro_raddr;
    /* verilator lint_off UNUSED */
    // Padding bits above WIDTH are written as zero and never read
    logic [PadWidth-1:0] rdata_row   [Rows];
    /* verilator lint_on UNUSED */

    assign wdata_pad   = PadWidth'(wdata_i);
    assign macro_waddr = 7'(waddr_i);
    assign macro_raddr = 7'(raddr_i);

    if (Rows > 1) begin : g_rows
      assign write_row = waddr_i[ADDR_WIDTH-1:7];
      assign read_row  = raddr_i[ADDR_WIDTH-1:7];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(r));
      assign read_enable  = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_row[r][c*MacroWidth+:MacroWidth]),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    assign rdata_o = rdata_row[read_row_q][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write one word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read one word, undefined when it meets the write
    always_ff @(posedge clk_i) begin
      if (re_i) begin
`ifndef SYNTHESIS
        if (we_i && (waddr_i == raddr_i)) begin
          rdata_q <= 'x;
        end else begin
          rdata_q <= mem_q[raddr_i];
        end
`else
        rdata_q <= mem_q[raddr_i];
`endif
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks
`ifndef SYNTHESIS
  // The wrapper has no reset, so checks start after the first edge to skip the state before reset
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i) checks_on <= 1'b1;
`endif

  `GFH_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH), clk_i, checks_on)
  `GFH_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH), clk_i, checks_on)
  `GFH_ASSERT_KNOWN(enables_known, {we_i, re_i}, clk_i, checks_on)
  `GFH_ASSERT(waddr_known, we_i |-> !$isunknown(waddr_i), clk_i, checks_on)
  `GFH_ASSERT(raddr_known, re_i |-> !$isunknown(raddr_i), clk_i, checks_on)

  if (DEPTH < 2) begin : g_depth_check
    $error("gfh_ram_1r1w: DEPTH must be at least 2");
  end

endmodule
