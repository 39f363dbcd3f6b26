// Sequence tracker stand-in built on the reference model

module tb_gfh_seq_stub
  import gfh_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic        [2:0] query_valid_i,
    input  seq_query_t  [2:0] query_i,
    output seq_result_t [2:0] result_o,
    input  logic              init_valid_i,
    input  seq_t              init_next_i,
    input  seq_t              init_head_i,
    input  seq_t              next_i,
    output seq_t              head_o,
    output logic              gaps_empty_o
);

  `include "unit/gfh_seq/gfh_seq_model.svh"

  gfh_seq_model       model = new(GAP_ENTRIES);

  seq_result_t  [2:0] result_q;
  logic         [2:0] valid_q;

  assign result_o = result_q;
  assign head_o = model.head;
  assign gaps_empty_o = model.gaps.size() == 0;

  // Apply one operation to the model
  function automatic seq_result_t apply(int port, seq_query_t query);
    seq_result_t result;
    bit          range;
    result = '0;
    unique case (query.op)
      SEQ_OP_MESSAGE: begin
        result.cls = model.message(port, query.seq, query.last, query.speculative,
                                   int'(query.frame), query.stamp, range);
        result.committed = range;
      end
      SEQ_OP_HEARTBEAT: begin
        result.cls =
            model.heartbeat(port, query.seq, query.speculative, int'(query.frame), query.stamp);
      end
      SEQ_OP_COMMIT: model.resolve(port, 1'b1, query.stamp);
      SEQ_OP_FAIL: model.resolve(port, 1'b0, query.stamp);
      default: result.retry = 1'b1;
    endcase
    return result;
  endfunction

  // Take the operations of a cycle in arrival order, the replay port last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      valid_q  <= '0;
      model.reset();
    end else begin
      seq_result_t [2:0] result;
      logic        [2:0] live;
      result = '0;
      for (int port = 0; port < 3; port++) begin
        live[port] = query_valid_i[port] && !(valid_q[port] &&
            (result_q[port].retry || result_q[port].cls == CLS_PENDING));
        result[port].retry = 1'b1;
      end
      if (init_valid_i) begin
        model.init(init_next_i, init_head_i);
        live = '0;
      end
      // The ports are taken in order, line A first
      if (live[0]) result[0] = apply(0, query_i[0]);
      if (live[1]) result[1] = apply(1, query_i[1]);
      if (live[2]) result[2] = apply(2, query_i[2]);
      result[0].first = 1'b1;
      result[1].first = 1'b0;
      model.advance(next_i);
      result_q <= result;
      valid_q  <= live;
    end
  end

endmodule
