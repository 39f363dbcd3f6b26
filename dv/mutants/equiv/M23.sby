# M23 in gfh_seq_table_steps, by induction from reset

# The mutant changes only the reset value of near_has_below_q, which is read in STEP_NEAR_APPLY
# alone. The proof shows, on the mutated copy, that every step from STEP_NEAR_LOW to STEP_NEAR_APPLY
# follows a write of near_has_below_q since reset, so no output depends on its reset value. Every
# register with a reset starts in its reset value (reset_state.v), and the others start unknown.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl rtl/gfh_pkg.sv rtl/common/gfh_lowest_index.sv rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_entries.sv rtl/gfh_seq_table_compare.sv rtl/gfh_seq_table_steps.sv rtl/gfh_seq_table_query.sv rtl/gfh_seq_table.sv M23_check.sv --top m23_check
hierarchy -top m23_check
proc
flatten
techmap -autoproc -map reset_state.v t:$aldff
opt_clean

[files]
rtl
M23_check.sv
reset_state.v
