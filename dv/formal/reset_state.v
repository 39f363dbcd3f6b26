// Reset state as initial state

// Replace each asynchronous reset register with a clocked one that starts in its reset value,
// so a proof runs from reset. Outputs still follow the reset level at once, as in async2sync.
(* techmap_celltype = "$aldff" *)
module reset_state_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;
  parameter _TECHMAP_CONSTVAL_AD_ = 0;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  reg [WIDTH-1:0] state = _TECHMAP_CONSTVAL_AD_;
  wire load = ALOAD == ALOAD_POLARITY;

  always @(posedge CLK) state <= load ? AD : D;
  assign Q = load ? AD : state;
endmodule
