// fakeregfile_128x64 simulation model

module fakeregfile_128x64 (
  rclk,
  wclk,
  ren_in,
  raddr_in,
  rdata_out,
  wen_in,
  waddr_in,
  wdata_in,
  wmask_in
);

  parameter BITS = 64;
  parameter WORD_DEPTH = 128;
  parameter ADDR_WIDTH = 7;

  input rclk;
  input wclk;
  input ren_in;
  input [ADDR_WIDTH-1:0] raddr_in;
  output reg [BITS-1:0] rdata_out;
  input wen_in;
  input [ADDR_WIDTH-1:0] waddr_in;
  input [BITS-1:0] wdata_in;
  input [BITS-1:0] wmask_in;

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  integer i;

  // Write masked bits
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (i = 0; i < WORD_DEPTH; i = i + 1) mem[i] <= {BITS{1'bx}};
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end else begin
        mem[waddr_in] <= {BITS{1'bx}};
      end
    end
  end

  // Read, holding the output while ren_in is low.
  // With rclk and wclk tied together, a read of the word written at the same edge returns X.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && ^raddr_in !== 1'bx &&
          (wen_in === 1'b0 || (^waddr_in !== 1'bx && waddr_in != raddr_in))) begin
        rdata_out <= mem[raddr_in];
      end else begin
        rdata_out <= {BITS{1'bx}};
      end
    end
  end

endmodule
