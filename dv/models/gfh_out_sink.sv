// Output record sink

module gfh_out_sink
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  u64_t                           cycle_i,
    input  logic      [     MSG_WIDTH-1:0] tdata_i,
    input  logic      [MSG_KEEP_WIDTH-1:0] tkeep_i,
    input  logic                           tvalid_i,
    input  logic                           tlast_i,
    input  out_user_t                      tuser_i,
    output logic                           tready_o
);

  gfh_record records[$];

  // Back-pressure: a ready chance per cycle, occasional long stalls, or held off
  int unsigned ready_percent = 100;
  int unsigned stall_per_mille = 0;
  int unsigned stall_max = 0;
  bit hold_off = 1'b0;

  int unsigned protocol_errors = 0;
  int unsigned records_received = 0;
  int unsigned beats_received = 0;
  u64_t stalled_cycles = 0;

  gfh_random rng = new(SEED);
  gfh_record partial;
  int stall_left;
  logic waiting_q;
  u64_t valid_since;
  logic [MSG_WIDTH-1:0] data_q;
  logic [MSG_KEEP_WIDTH-1:0] keep_q;
  logic last_q;
  out_user_t user_q;

  function automatic void error(string text);
    protocol_errors++;
    if (protocol_errors <= 20) $display("%m: ERROR %s at cycle %0d", text, cycle_i);
  endfunction

  function automatic void check_keep();
    bit gap = 1'b0;
    bit broken = 1'b0;
    for (int i = 0; i < MSG_KEEP_WIDTH; i++)
    if (!tkeep_i[i]) gap = 1'b1;
    else if (gap) broken = 1'b1;
    if (broken) error($sformatf("tkeep %h not contiguous", tkeep_i));
    if (!tlast_i && tkeep_i != '1) error($sformatf("partial beat %h before tlast", tkeep_i));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_o <= 1'b0;
      partial = null;
      waiting_q <= 1'b0;
      stall_left = 0;
    end else begin
      if ($isunknown(tvalid_i)) error("tvalid unknown");
      if (waiting_q && !(tvalid_i && tdata_i == data_q && tkeep_i == keep_q && tlast_i == last_q
                         && tuser_i == user_q))
        error("beat changed or withdrawn before tready");
      if (tvalid_i && !waiting_q) valid_since = cycle_i;
      waiting_q <= tvalid_i && !tready_o;
      data_q <= tdata_i;
      keep_q <= tkeep_i;
      last_q <= tlast_i;
      user_q <= tuser_i;
      if (tvalid_i && !tready_o) stalled_cycles++;

      // Collect a taken beat
      if (tvalid_i && tready_o) begin
        if ($isunknown({tkeep_i, tlast_i, tuser_i})) error("unknown tkeep, tlast or tuser");
        for (int i = 0; i < MSG_KEEP_WIDTH; i++)
        if (tkeep_i[i] && $isunknown(tdata_i[8*i+:8])) error("unknown byte in tdata");
        check_keep();
        if (partial == null) begin
          partial = new();
          partial.user = tuser_i;
        end else if (tuser_i != partial.user) begin
          // The beat that closes a record cut short by its frame may add flags.aborted
          automatic out_user_t closing = tuser_i;
          closing.flags.aborted = partial.user.flags.aborted;
          if (tlast_i && tuser_i.flags.aborted && closing == partial.user)
            partial.user.flags.aborted = 1'b1;
          else error("tuser changed within a record");
        end
        partial.data.push_back(tdata_i);
        partial.keep.push_back(tkeep_i);
        partial.valid_cycles.push_back(valid_since);
        beats_received++;
        if (tlast_i) begin
          partial.taken_cycle = cycle_i;
          partial.index = records_received++;
          records.push_back(partial);
          partial = null;
        end
      end

      // Draw ready for the next cycle
      if (hold_off) tready_o <= 1'b0;
      else if (stall_left > 0) begin
        stall_left--;
        tready_o <= 1'b0;
      end else if (stall_per_mille != 0 && rng.chance_per_mille(stall_per_mille)) begin
        stall_left = rng.range(1, stall_max);
        tready_o <= 1'b0;
      end else tready_o <= rng.chance(ready_percent);
    end
  end

endmodule
