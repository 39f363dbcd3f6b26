// Output records and buffer

module gfh_out
  import gfh_pkg::*;
(
    input  logic                           clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           in_valid_i,
    input  out_item_t                      in_i,
    output logic                           pop_o,
    output logic      [     MSG_WIDTH-1:0] out_tdata_o,
    output logic      [MSG_KEEP_WIDTH-1:0] out_tkeep_o,
    output logic                           out_tvalid_o,
    output logic                           out_tlast_o,
    output logic      [OUT_USER_WIDTH-1:0] out_tuser_o,
    input  logic                           out_tready_i
);

  `include "gfh_assert.svh"

  localparam int unsigned CountWidth = $clog2(OUT_FIFO_DEPTH + 1);

  out_beat_t                  beat;
  out_beat_t                  fifo_beat;
  out_beat_t                  out_q;
  logic                       out_valid_q;
  logic                       out_free;
  logic                       bypass;
  out_beat_t                  stage_q;
  logic                       stage_valid_q;
  logic                       stage_load;
  logic                       stage_out;
  logic                       fifo_empty;
  logic                       fifo_push;
  logic                       fifo_ready;
  logic                       fifo_valid;
  logic                       fifo_pop;
  logic      [CountWidth-1:0] fifo_count;

  // Format the beat
  always_comb begin
    beat                   = '0;
    beat.user.seq          = in_i.desc.seq;
    beat.user.ingress_time = in_i.desc.ingress_time;
    beat.user.source       = in_i.desc.source;
    beat.user.kind         = in_i.kind;
    beat.user.epoch        = in_i.desc.epoch;
    beat.last              = 1'b1;
    beat.keep              = '1;
    unique case (in_i.kind)
      REC_MESSAGE: begin
        beat.data       = in_i.data;
        beat.keep       = in_i.keep;
        beat.last       = in_i.last;
        beat.user.flags = in_i.desc.flags;
      end
      REC_COMMIT, REC_RETRACT, REC_LOSS: begin
        beat.data        = MSG_WIDTH'(in_i.range_last);
        beat.keep        = MSG_KEEP_WIDTH'(16'h00ff);
        beat.user.commit = in_i.kind == REC_COMMIT;
      end
      default: begin
        // Session bytes in wire order, byte 0 being the top byte of session_t
        for (int i = 0; i < SESSION_WIDTH / 8; i++) begin
          beat.data[8*i+:8] = in_i.data[SESSION_WIDTH-8-8*i+:8];
        end
        beat.keep = MSG_KEEP_WIDTH'((1 << (SESSION_WIDTH / 8)) - 1);
      end
    endcase
  end

  // Pass straight to the output register while nothing waits
  assign out_free   = !out_valid_q || out_tready_i;
  assign fifo_empty = fifo_count == '0;
  assign stage_out  = stage_valid_q && fifo_empty && out_free;
  assign bypass     = in_valid_i && fifo_empty && !stage_valid_q && out_free;
  assign stage_load = in_valid_i && !bypass;
  assign fifo_push  = stage_valid_q && !stage_out;
  assign fifo_pop   = fifo_valid && out_free;

  // Stage a beat bound for the FIFO
  // The RAM is written from registers because the macro holds its data 50 ps
  // past the clock, which would take a chain of hold buffers on every input bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      stage_q <= beat;
    end
  end

  gfh_fifo #(
      .WIDTH(OUT_BEAT_WIDTH),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (stage_q),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_beat),
      .count_o    (fifo_count)
  );

  // Load the output register, oldest beat first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= fifo_valid || stage_out || bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (fifo_valid) begin
        out_q <= fifo_beat;
      end else if (stage_out) begin
        out_q <= stage_q;
      end else begin
        out_q <= beat;
      end
    end
  end

  assign pop_o        = out_valid_q && out_tready_i;
  assign out_tdata_o  = out_q.data;
  assign out_tkeep_o  = out_q.keep;
  assign out_tvalid_o = out_valid_q;
  assign out_tlast_o  = out_q.last;
  assign out_tuser_o  = out_q.user;

  // Checks
  `GFH_ASSERT(no_overflow, fifo_push |-> fifo_ready)
  `GFH_ASSERT(order_kept, bypass |-> !fifo_valid && !stage_valid_q)
  `GFH_ASSERT(stage_order, stage_out |-> !fifo_valid)
  `GFH_ASSERT_HANDSHAKE(out_stable, out_tvalid_o, out_tready_i, {out_tdata_o, out_tkeep_o,
                                                                 out_tlast_o, out_tuser_o})
  `GFH_ASSERT_KNOWN(valid_known, out_tvalid_o)
  `GFH_ASSERT(user_known, out_tvalid_o |-> !$isunknown({out_tuser_o, out_tlast_o, out_tkeep_o}))

endmodule
