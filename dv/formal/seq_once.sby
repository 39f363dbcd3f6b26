# Every message claimed once or dropped as a copy, on gfh_seq at the formal sizes

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D GFH_FORMAL -I rtl rtl/gfh_pkg.sv rtl/common/gfh_lowest_index.sv rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_entries.sv rtl/gfh_seq_table_compare.sv rtl/gfh_seq_table_steps.sv rtl/gfh_seq_table_query.sv rtl/gfh_seq_table.sv rtl/gfh_seq_compare.sv rtl/gfh_seq_decide.sv rtl/gfh_seq.sv gfh_seq_once.sv --top gfh_seq_once
hierarchy -top gfh_seq_once
proc
memory
flatten
techmap -autoproc -map reset_state.v t:$aldff
opt_clean

[files]
rtl
gfh_seq_once.sv
reset_state.v
