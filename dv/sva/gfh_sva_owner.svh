// One owner for each requested range

module gfh_sva_owner
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic   [ENTRIES-1:0] valid_i,
    input logic   [ENTRIES-1:0] in_flight_i,
    input seq_t   [ENTRIES-1:0] req_first_i,
    input seq_t   [ENTRIES-1:0] req_last_i,
    input count_t [ENTRIES-1:0] req_count_i,
    input logic   [ENTRIES-1:0] low_valid_i,
    input seq_t   [ENTRIES-1:0] low_first_i,
    input seq_t   [ENTRIES-1:0] low_last_i,
    input logic   [ENTRIES-1:0] high_valid_i,
    input seq_t   [ENTRIES-1:0] high_first_i,
    input seq_t   [ENTRIES-1:0] high_last_i,
    input logic   [ENTRIES-1:0] lost_pending_i,
    input logic   [ENTRIES-1:0] issue_owns_i
);

  `include "gfh_assert.svh"

  // Ranges of an entry: its request in flight, its retry work, its next level and a range being
  // declared lost
  localparam int unsigned Kinds = 4;

  logic       [ENTRIES-1:0][Kinds-1:0] held;
  seq_range_t [ENTRIES-1:0][Kinds-1:0] range;

  // Gather each entry's ranges. The retry work of the entry that the issue pipeline holds is
  // left out, because its bounds follow a part sent from another entry two cycles late.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      held[entry][0]  = in_flight_i[entry];
      range[entry][0] = '{req_first_i[entry], req_first_i[entry] + seq_t'(req_count_i[entry]) -
                          seq_t'(1)};
      held[entry][1]  = valid_i[entry] && low_valid_i[entry] && !issue_owns_i[entry] &&
          low_first_i[entry] <= low_last_i[entry];
      range[entry][1] = '{low_first_i[entry], low_last_i[entry]};
      held[entry][2]  = valid_i[entry] && high_valid_i[entry];
      range[entry][2] = '{high_first_i[entry], high_last_i[entry]};
      held[entry][3]  = valid_i[entry] && lost_pending_i[entry];
      range[entry][3] = '{req_first_i[entry], req_last_i[entry]};
    end
  end

  // Compare every range with those of the other entries
  logic [ENTRIES-1:0] shared;

  always_comb begin
    shared = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if (other == entry) continue;
        for (int kind = 0; kind < Kinds; kind++) begin
          for (int other_kind = 0; other_kind < Kinds; other_kind++) begin
            if (held[entry][kind] && held[other][other_kind] &&
                range[entry][kind].first <= range[other][other_kind].last &&
                range[other][other_kind].first <= range[entry][kind].last) begin
              shared[entry] = 1'b1;
            end
          end
        end
      end
    end
  end

  `GFH_ASSERT(OneOwner, shared == '0)

endmodule
