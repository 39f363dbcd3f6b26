// Switch to cut-through checks

module gfh_sva_switch
  import gfh_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input mode_e     mode_i,
    input seq_t      next_i,
    input logic      live_valid_i,
    input logic      live_ready_i,
    input msg_beat_t live_i,
    input logic      gaps_empty_i,
    input logic      hold_empty_i,
    input logic      spill_held_i,
    input logic      out_valid_i,
    input out_item_t out_i
);

  mode_e mode_q;
  seq_t  next_q;
  logic  live_start_q;
  logic  settled_q;
  logic  switched;

  // Remember the cycle before each mode change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= MODE_CUT_THROUGH;
      next_q       <= '0;
      live_start_q <= 1'b0;
      settled_q    <= 1'b0;
    end else begin
      mode_q       <= mode_i;
      next_q       <= next_i;
      live_start_q <= live_valid_i && live_ready_i && live_i.first && (live_i.desc.seq == next_i);
      settled_q    <= gaps_empty_i && hold_empty_i && !spill_held_i;
    end
  end

  assign switched = (mode_i == MODE_CUT_THROUGH) && (mode_q != MODE_CUT_THROUGH);

  // The switch is made from holding, at the start of the live message at N, with no gap listed
  // and nothing in hold or in the spill ring
  SwitchFromHolding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) switched |-> mode_q == MODE_HOLDING);
  SwitchAtLiveNext :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switched |-> live_start_q && out_valid_i && (out_i.kind == REC_MESSAGE) &&
      (out_i.desc.seq == next_q) && (out_i.desc.source != SRC_REPLAY) &&
      !out_i.desc.flags.stored);
  SwitchWhenSettled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) switched |-> settled_q);

  // The live stream carries line messages only, which the switch proof assumes
  LiveFromLines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_valid_i |-> (live_i.desc.source != SRC_REPLAY) && !live_i.desc.flags.stored);

endmodule
