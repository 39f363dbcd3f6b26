// Frame sink on a 64-bit stream

module gfh_stream_sink
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  u64_t                       cycle_i,
    input  logic [     LINE_WIDTH-1:0] tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] tkeep_i,
    input  logic                       tvalid_i,
    input  logic                       tlast_i,
    output logic                       tready_o
);

  typedef struct {
    bytes_t bytes;
    u64_t   first_cycle;
    u64_t   last_cycle;
    int     beats;
  } received_t;

  received_t received[$];
  int unsigned ready_percent = 100;
  int unsigned first_beat_delay = 0;
  int unsigned protocol_errors = 0;
  int unsigned frames_received = 0;

  gfh_random rng = new(SEED);
  bytes_t partial;
  u64_t partial_first;
  int partial_beats;
  int unsigned held_cycles;
  logic waiting_q;
  logic [LINE_WIDTH-1:0] data_q;
  logic [LINE_KEEP_WIDTH-1:0] keep_q;
  logic last_q;

  function automatic void error(string text);
    protocol_errors++;
    if (protocol_errors <= 20) $display("%m: ERROR %s at cycle %0d", text, cycle_i);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_o <= 1'b0;
      partial.delete();
      partial_beats = 0;
      held_cycles = 0;
      waiting_q <= 1'b0;
    end else begin
      if ($isunknown(tvalid_i)) error("tvalid unknown");
      if (waiting_q && !(tvalid_i && tdata_i == data_q && tkeep_i == keep_q && tlast_i == last_q))
        error("beat changed or withdrawn before tready");
      waiting_q <= tvalid_i && !tready_o;
      data_q <= tdata_i;
      keep_q <= tkeep_i;
      last_q <= tlast_i;

      // Count the cycles that the first beat of a frame has waited
      if (tvalid_i && !tready_o && partial.size() == 0) held_cycles++;

      // Collect a taken beat
      if (tvalid_i && tready_o) begin
        bit gap;
        bit broken;
        gap = 1'b0;
        broken = 1'b0;
        if ($isunknown({tdata_i, tkeep_i, tlast_i})) error("unknown payload");
        if (partial.size() == 0) begin
          partial_first = cycle_i;
          held_cycles   = 0;
        end
        for (int i = 0; i < LINE_KEEP_WIDTH; i++)
        if (tkeep_i[i]) begin
          if (gap && !broken) error($sformatf("tkeep %b not contiguous", tkeep_i));
          if (gap) broken = 1'b1;
          partial.push_back(tdata_i[8*i+:8]);
        end else gap = 1'b1;
        if (!tlast_i && tkeep_i != '1) error($sformatf("partial beat %b before tlast", tkeep_i));
        if (tkeep_i == '0) error("empty beat");
        partial_beats++;
        if (tlast_i) begin
          received_t frame;
          frame.bytes = partial;
          frame.first_cycle = partial_first;
          frame.last_cycle = cycle_i;
          frame.beats = partial_beats;
          received.push_back(frame);
          frames_received++;
          partial.delete();
          partial_beats = 0;
        end
      end

      // Hold each frame's first beat back for first_beat_delay cycles
      tready_o <= rng.chance(ready_percent) && !(partial.size() == 0
          && held_cycles < first_beat_delay);
    end
  end

endmodule
