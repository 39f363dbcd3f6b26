// Lowest set bit

module gfh_lowest_index #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned INDEX_WIDTH = WIDTH > 1 ? $clog2(WIDTH) : 1
) (
    input  logic [      WIDTH-1:0] bits_i,
    output logic [INDEX_WIDTH-1:0] index_o
);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  logic   [WIDTH-1:0] found;
  index_t             index [WIDTH];

  // Join pairs, then pairs of pairs
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      found[slot] = bits_i[slot];
      index[slot] = index_t'(slot);
    end
    for (int span = 1; span < WIDTH; span *= 2) begin
      for (int node = 0; node + span < WIDTH; node += 2 * span) begin
        if (!found[node]) index[node] = index[node+span];
        found[node] = found[node] || found[node+span];
      end
    end
    index_o = index[0];

`ifndef SYNTHESIS
    // Check the lowest set bit
    if (bits_i != '0) begin
      lowest_set :
      assert (bits_i[index_o] && (bits_i & ~({WIDTH{1'b1}} << index_o)) == '0)
      else $error("%m: assertion lowest_set failed");
    end
`endif
  end

endmodule
