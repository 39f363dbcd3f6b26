// fakeram7_64x256 simulation model

module fakeram7_64x256 (
  clk,
  ce_in,
  we_in,
  addr_in,
  wd_in,
  rd_out
);

  parameter BITS = 256;
  parameter WORD_DEPTH = 64;
  parameter ADDR_WIDTH = 6;

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_WIDTH-1:0] addr_in;
  input [BITS-1:0] wd_in;
  output reg [BITS-1:0] rd_out;

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  integer i;

  // The output changes only on a read and holds through writes and idle cycles.
  // An unknown enable or address corrupts what it could have touched.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (i = 0; i < WORD_DEPTH; i = i + 1) mem[i] <= {BITS{1'bx}};
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem[addr_in] <= wd_in;
        end else begin
          mem[addr_in] <= {BITS{1'bx}};
        end
      end
      if (we_in !== 1'b1) begin
        if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
          rd_out <= mem[addr_in];
        end else begin
          rd_out <= {BITS{1'bx}};
        end
      end
    end
  end

endmodule
