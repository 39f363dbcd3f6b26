// Output order checks

module gfh_sva_order
  import gfh_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [     MSG_WIDTH-1:0] out_tdata_i,
    input logic                      out_tvalid_i,
    input logic                      out_tlast_i,
    input logic [OUT_USER_WIDTH-1:0] out_tuser_i,
    input logic                      out_tready_i
);

  out_user_t user;
  logic      take;
  logic      opens;
  seq_t      last_seq;

  assign user = out_user_t'(out_tuser_i);
  assign take = out_tvalid_i && out_tready_i;
  assign last_seq = out_tdata_i[SEQ_WIDTH-1:0];

  // Follow N, the sequence the output expects next, from the first SESSION record
  logic in_record_q;
  logic known_q;
  seq_t expect_q;

  assign opens = take && !in_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      known_q     <= 1'b0;
      expect_q    <= '0;
    end else if (take) begin
      in_record_q <= !out_tlast_i;
      if (opens) begin
        unique case (user.kind)
          REC_MESSAGE: expect_q <= user.seq + 1'b1;
          REC_LOSS: expect_q <= last_seq + 1'b1;
          REC_RETRACT: expect_q <= user.seq;
          REC_SESSION: begin
            expect_q <= user.seq;
            known_q  <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // MESSAGE, LOSS and END_OF_SESSION start at N, and a record keeps its kind to its end
  MessageAtNext :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opens && known_q && user.kind inside {REC_MESSAGE, REC_LOSS, REC_END_OF_SESSION}
      |-> user.seq == expect_q);
  LossNotEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opens && user.kind == REC_LOSS |-> last_seq >= user.seq);
  FirstRecordSession :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opens && !known_q |-> user.kind == REC_SESSION);
  OneBeatRecords :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opens && user.kind != REC_MESSAGE |-> out_tlast_i);

endmodule
