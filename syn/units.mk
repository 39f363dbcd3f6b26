# Guadalupe-FH units for synthesis and layout

# Sources of each unit, besides the package and the common modules
UNIT_FILES_gfh_rx := rtl/gfh_rx.sv
UNIT_FILES_gfh_dgram := rtl/gfh_dgram_parse.sv rtl/gfh_dgram_queue.sv rtl/gfh_dgram_buffer.sv \
  rtl/gfh_dgram.sv
UNIT_FILES_gfh_arb := rtl/gfh_arb_slots.sv rtl/gfh_arb_intake.sv rtl/gfh_arb_buffer.sv \
  rtl/gfh_arb_claims.sv rtl/gfh_arb_release.sv rtl/gfh_arb_beats.sv rtl/gfh_arb_skew.sv \
  rtl/gfh_arb_answer.sv rtl/gfh_arb_line.sv rtl/gfh_arb_replay.sv rtl/gfh_arb.sv
UNIT_FILES_gfh_seq := rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_entries.sv rtl/gfh_seq_table_compare.sv \
  rtl/gfh_seq_table_steps.sv rtl/gfh_seq_table_query.sv rtl/gfh_seq_table.sv \
  rtl/gfh_seq_compare.sv rtl/gfh_seq_decide.sv rtl/gfh_seq.sv
UNIT_FILES_gfh_seq_lost := rtl/gfh_seq_pkg.sv rtl/gfh_seq_lost.sv
UNIT_FILES_gfh_seq_table := rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_entries.sv \
  rtl/gfh_seq_table_compare.sv rtl/gfh_seq_table_steps.sv rtl/gfh_seq_table_query.sv \
  rtl/gfh_seq_table.sv
UNIT_FILES_gfh_seq_table_compare := rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_compare.sv
UNIT_FILES_gfh_seq_compare := rtl/gfh_seq_pkg.sv rtl/gfh_seq_compare.sv
UNIT_FILES_gfh_seq_offer := rtl/gfh_seq_offer.sv
UNIT_FILES_gfh_hold := rtl/gfh_hold_banks.sv rtl/gfh_hold_discard.sv rtl/gfh_hold_drain.sv \
  rtl/gfh_hold_free.sv rtl/gfh_hold_write.sv rtl/gfh_hold.sv
UNIT_FILES_gfh_merge := rtl/gfh_merge_drain.sv rtl/gfh_merge_lane.sv rtl/gfh_merge_next.sv \
  rtl/gfh_merge_output.sv rtl/gfh_merge_record.sv rtl/gfh_merge_steer.sv \
  rtl/gfh_merge_store.sv rtl/gfh_merge.sv
UNIT_FILES_gfh_out := rtl/gfh_out.sv
UNIT_FILES_gfh_spill := rtl/gfh_axi.sv rtl/gfh_spill_entry.sv rtl/gfh_spill_front.sv \
  rtl/gfh_spill_pack.sv rtl/gfh_spill_span.sv rtl/gfh_spill_read.sv rtl/gfh_spill_unpack.sv \
  rtl/gfh_spill_write.sv rtl/gfh_spill.sv
UNIT_FILES_gfh_rcv := rtl/gfh_rcv_tokens.sv rtl/gfh_rcv_deadline.sv rtl/gfh_rcv_timeout.sv \
  rtl/gfh_rcv_table.sv rtl/gfh_rcv_reserve.sv rtl/gfh_rcv_query.sv rtl/gfh_rcv_issue.sv \
  rtl/gfh_rcv.sv
UNIT_FILES_gfh_rply_release := rtl/gfh_rply_release.sv
UNIT_FILES_gfh_rply_u := rtl/gfh_rply_release.sv rtl/gfh_rply_u.sv
UNIT_FILES_gfh_rply_t := $(UNIT_FILES_gfh_dgram) rtl/gfh_rply_release.sv rtl/gfh_rply_t_rx.sv \
  rtl/gfh_rply_t.sv
UNIT_FILES_gfh_csr := rtl/gfh_csr.sv
UNIT_FILES_gfh_control := rtl/gfh_control.sv
UNIT_FILES_gfh_seq_relist := rtl/gfh_seq_relist.sv

# Units that make pnr lays out
# Together they hold every module of both builds except the wrappers that only
# connect units (gfh_core, gfh_arb_seq, gfh_merge_store and the two tops).
PNR_UNITS := gfh_rx gfh_dgram gfh_arb gfh_seq gfh_seq_lost gfh_seq_offer gfh_seq_relist gfh_hold \
  gfh_merge gfh_out gfh_spill gfh_rcv gfh_rply_u gfh_rply_t gfh_csr gfh_control

# Layout settings of each unit
# A unit past 40,000 cells is laid out at the reduced sizes of GFH_REDUCED in
# rtl/gfh_pkg.sv, or of its own top parameters, which keep every width and stage.
PNR_SETTINGS_gfh_dgram := HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_merge := HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_rply_u := HOLD_SLACK_MARGIN=25
# The large RAM macros of gfh_hold share a clock leaf two at a time. Four to a
# leaf, they sat up to 300 um down their clock wires, about 160 ps of hold later
# than the flops that write them, more than the hold repair could buffer.
PNR_SETTINGS_gfh_hold := UNIT_DEFINES="-D GFH_REDUCED" VERILOG_TOP_PARAMS="BANKS 2 DRAIN_ENTRIES 4" \
  HOLD_SLACK_MARGIN=25 CTS_ARGS="-sink_clustering_enable -repair_clock_nets -macro_clustering_size 2"
# gfh_seq_offer has 5,966 ports, which M4 and M5 alone only place around a die
# that its cells fill to under a tenth, so its pins also use M6 and M7.
PNR_SETTINGS_gfh_seq_offer := CORE_UTILIZATION=20 HOLD_SLACK_MARGIN=10 \
  IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
PNR_SETTINGS_gfh_rply_t := HOLD_SLACK_MARGIN=25 \
  VERILOG_TOP_PARAMS="DATAGRAMS 2 DECODER_RECENT_BEATS 2 DECODER_QUEUE_FRONT 4"
PNR_SETTINGS_gfh_rcv := UNIT_DEFINES="-D GFH_REDUCED" VERILOG_TOP_PARAMS="ENTRIES 2" HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_arb := UNIT_DEFINES="-D GFH_REDUCED" HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_spill := UNIT_DEFINES="-D GFH_REDUCED" \
  VERILOG_TOP_PARAMS="BUFFER_WORDS 128 DATA_DEPTH 64 INDEX_READS 2" HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_seq := UNIT_DEFINES="-D GFH_REDUCED" HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_seq_lost := HOLD_SLACK_MARGIN=25
PNR_SETTINGS_gfh_seq_relist := HOLD_SLACK_MARGIN=25
# gfh_control has 1,973 ports, more than M4 and M5 place around its die, so its
# pins also use M6 and M7.
PNR_SETTINGS_gfh_control := HOLD_SLACK_MARGIN=25 IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"

# Units that whole-block synthesis maps in runs of their own
# Each is instantiated once in a build, with its default parameters, and the
# block keeps the hierarchy of every large module, so a separate run gives up
# no optimization. gfh_rply names the build's own replay unit. gfh_rx and
# gfh_dgram are instantiated once per source with different parameters and
# stay in the glue. The compare blocks of gfh_seq and of its table are parts
# as well, because ABC maps each of them for about as long as the rest of
# gfh_seq. The runs start in this order, the longest first, after the glue.
SYNTH_PARTS := gfh_seq_compare gfh_rcv gfh_arb gfh_seq_table gfh_spill gfh_seq_lost gfh_hold \
  gfh_seq_table_compare gfh_seq gfh_merge gfh_seq_offer gfh_rply gfh_out
SYNTH_PARTS_gfh_top_u := $(patsubst gfh_rply,gfh_rply_u,$(SYNTH_PARTS))
SYNTH_PARTS_gfh_top_t := $(patsubst gfh_rply,gfh_rply_t,$(SYNTH_PARTS))
