// Property checks bound into the units

`include "sva/gfh_sva_pacing.svh"

bind gfh_rcv gfh_sva_pacing #(
    .ENTRIES(ENTRIES)
) u_sva_pacing (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .req_valid_i(req_valid_o),
    .req_ready_i(req_ready_i),
    .req_i      (req_o),
    .tick_i     (tick_q),
    .in_flight_i(in_flight_o)
);
