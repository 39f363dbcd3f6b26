# Output order between recovery records, on gfh_merge at the formal sizes

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D GFH_FORMAL -I rtl -f merge.f gfh_merge_order.sv --top gfh_merge_order -G CHECK_SWITCH=0
hierarchy -top gfh_merge_order
proc
memory
flatten
techmap -autoproc -map reset_state.v t:$aldff
opt_clean

[files]
rtl
merge.f
gfh_merge_order.sv
reset_state.v
