## Layout

The whole block maps to about 740,000 cells, far more than the OpenROAD flow can route on a 24 GB host (about 60,000 ASAP7 cells), so layout is made unit by unit. Each unit is placed and routed with its own RAM macros from the same `syn/config.mk` and `syn/constraint.sdc` that synthesis uses, at 600 MHz with the slow (WC) and fast (BC) corners. Every port has its own minimum and maximum external delay. An input arrives at most 500 ps (30 percent of the period) and at least 333 ps after the clock edge. An output must leave 500 ps of the period to the logic outside, and its minimum delay is 0 ps.

You lay out one unit with `make pnr DESIGN_NAME=<unit> UNIT_FILES="<files>"`, for example:

```
make pnr DESIGN_NAME=gfh_out UNIT_FILES=rtl/gfh_out.sv
```

The target runs the flow to its final report, then `syn/signoff.tcl` on the routed design with extracted parasitics, then `syn/pnr_check.sh`, which reads the flow's reports and fails on any miss or on any report section it cannot find. A run passes when every net is routed, the router reports no DRC violation and no setup or hold slack is negative at either corner. The target refuses a run without `DESIGN_NAME` and `UNIT_FILES`, so the whole block is never started. `PNR_CORES` (default 2) and `PNR_LIMIT` (default 7,200 s) set the cores and the time limit of a run.

| unit | cells | area (um2) | macros | utilization | WC setup | WC hold | BC setup | BC hold | DRC | run time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| gfh_out | 6,050 | 2,198.0 | 5 | 41.5 % | +427.3 ps | +91.4 ps | +542.9 ps | +8.9 ps | 0 | 5,183 s | passed |
| gfh_rx | 4,836 | 631.1 | 0 | 44.0 % | +271.4 ps | +81.3 ps | +868.2 ps | +35.9 ps | 0 | 1,983 s | passed |

Slack is the worst slack over every timed path of the unit, ports included, after extraction. Cells leave out fillers, decaps and tap cells. Area is the standard cell and macro area, and utilization is that area over the core area. Run time is the flow's own elapsed time summed over its steps. Both runs shared the host with several other jobs (a load average of 20 to 40 on 8 cores), so their run times say little about the design. Detailed routing took 71 minutes of the gfh_out run and 23 minutes of the gfh_rx run, and pin access took about 4 to 6.5 minutes each time global and detailed routing started.

The other units that meet 600 MHz in unit synthesis have not been laid out yet. A first run of gfh_csr was stopped in global routing, where it had 25,382 placed instances (tap cells included) and the flow's estimate gave +272.8 ps of setup slack with no setup or hold violation. The runs are:

| unit | run |
|---|---|
| gfh_rply_release | `make pnr DESIGN_NAME=gfh_rply_release UNIT_FILES=rtl/gfh_rply_release.sv` |
| gfh_rply_u | `make pnr DESIGN_NAME=gfh_rply_u UNIT_FILES="rtl/gfh_rply_release.sv rtl/gfh_rply_u.sv"` |
| gfh_csr | `make pnr DESIGN_NAME=gfh_csr UNIT_FILES=rtl/gfh_csr.sv` |
| gfh_dgram | `make pnr DESIGN_NAME=gfh_dgram UNIT_FILES="rtl/gfh_dgram_parse.sv rtl/gfh_dgram.sv"` |
| gfh_rply_t | `make pnr DESIGN_NAME=gfh_rply_t UNIT_FILES="rtl/gfh_dgram_parse.sv rtl/gfh_dgram.sv rtl/gfh_rply_release.sv rtl/gfh_rply_t_rx.sv rtl/gfh_rply_t.sv"` |
| gfh_spill with gfh_axi | `make pnr DESIGN_NAME=gfh_spill UNIT_FILES="rtl/gfh_axi.sv rtl/gfh_spill_entry.sv rtl/gfh_spill_front.sv rtl/gfh_spill_pack.sv rtl/gfh_spill_span.sv rtl/gfh_spill_read.sv rtl/gfh_spill_unpack.sv rtl/gfh_spill_write.sv rtl/gfh_spill.sv"` |
| gfh_hold | `make pnr DESIGN_NAME=gfh_hold UNIT_FILES="rtl/gfh_hold_banks.sv rtl/gfh_hold_discard.sv rtl/gfh_hold_drain.sv rtl/gfh_hold_free.sv rtl/gfh_hold_write.sv rtl/gfh_hold.sv"` |

gfh_hold carries 64 macros at full size (8 of `fakeram7_256x256` and 56 of `fakeregfile_128x64`). The package gives `HOLD_WINDOW` and `HOLD_CELLS` reduced values only under `GFH_FORMAL`, so a layout of gfh_hold at reduced sizes would first need those two parameters to be settable on their own.
