// One-port RAM wrapper

module gfh_ram_1p
  import gfh_pkg::*;
#(
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned DEPTH      = 256,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk_i,
    input  logic                  req_i,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] addr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    output logic [     WIDTH-1:0] rdata_o
);

  `include "gfh_assert.svh"

`ifdef GFH_ASAP7
  localparam bit UseMacro = (WIDTH * DEPTH) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Tile 256-bit columns and 256-word rows, and close with a 64-word row where that fits
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned RowDepth = 256;
    localparam int unsigned SmallDepth = 64;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned FullRows = DEPTH / RowDepth;
    localparam int unsigned Remainder = DEPTH % RowDepth;
    localparam bit SmallRow = (Remainder != 0) && (Remainder <= SmallDepth);
    localparam int unsigned Rows = FullRows + ((Remainder != 0) ? 1 : 0);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Columns * MacroWidth;

    logic [PadWidth-1:0] wdata_pad;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    /* verilator lint_off UNUSED */
    // Padding bits above WIDTH are written as zero and never read
    logic [PadWidth-1:0] rdata_row  [Rows];
    /* verilator lint_on UNUSED */

    assign wdata_pad = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign row = addr_i[ADDR_WIDTH-1:8];
    end else begin : g_one_row
      assign row = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;

      assign enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_col
        if (SmallRow && (r == Rows - 1)) begin : g_small
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(6'(addr_i)),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_large
          logic [7:0] macro_addr;

          assign macro_addr = 8'(addr_i);

          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign rdata_o = rdata_row[read_row_q][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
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

  `GFH_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < DEPTH), clk_i, checks_on)
  `GFH_ASSERT_KNOWN(req_known, req_i, clk_i, checks_on)
  `GFH_ASSERT(access_known, req_i |-> !$isunknown({we_i, addr_i}), clk_i, checks_on)

  if (DEPTH < 2) begin : g_depth_check
    $error("gfh_ram_1p: DEPTH must be at least 2");
  end

endmodule
