# Gap offered within its bound, on gfh_seq_offer and on gfh_seq with it, at the formal sizes

# The offer task proves the bound of the offer unit with the gap table as assumptions and quiet.
# The table task proves the bound on the whole sequencer for every reachable state, where
# classified messages, failed frames, joins, relists and trims may edit the table while a gap is
# due. It runs inside the claim-once harness of property 2, whose reachable states the induction
# relies on. Its count pauses while a lower gap is due, since gaps are requested lowest first.

[tasks]
offer
table

[options]
offer: mode prove
offer: depth 10
table: mode prove
table: depth 6

[engines]
offer: smtbmc yices
table: smtbmc bitwuzla

[script]
offer: read_slang -D SYNTHESIS -D GFH_FORMAL -I rtl rtl/gfh_pkg.sv rtl/common/gfh_lowest_index.sv rtl/gfh_seq_offer.sv gfh_seq_offer_bound.sv --top gfh_seq_offer_bound
table: read_slang -D SYNTHESIS -D GFH_FORMAL -I rtl rtl/gfh_pkg.sv rtl/common/gfh_lowest_index.sv rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_entries.sv rtl/gfh_seq_table_compare.sv rtl/gfh_seq_table_steps.sv rtl/gfh_seq_table_query.sv rtl/gfh_seq_table.sv rtl/gfh_seq_offer.sv rtl/gfh_seq_lost.sv rtl/gfh_seq_compare.sv rtl/gfh_seq_decide.sv rtl/gfh_seq.sv gfh_seq_once.sv gfh_seq_request.sv --top gfh_seq_request
offer: hierarchy -top gfh_seq_offer_bound
table: hierarchy -top gfh_seq_request
proc
memory
flatten
techmap -autoproc -map reset_state.v t:$aldff
opt_clean

[files]
rtl
gfh_seq_offer_bound.sv
gfh_seq_once.sv
gfh_seq_request.sv
reset_state.v
