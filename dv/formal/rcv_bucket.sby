# Token bucket, tick period and requests in flight, on gfh_rcv

# The unit does not elaborate at the 8-bit formal sequence, so it runs at full width with two
# request entries, a hold window of 8 and 15 hold cells. Registers with a reset start in their
# reset value (reset_state.v), and the others start unknown.

[tasks]
pacing
flight

[options]
mode prove
pacing: depth 6

[engines]
pacing: smtbmc yices
flight: abc pdr

[script]
pacing: read_slang -D SYNTHESIS -I rtl rtl/gfh_pkg.sv rtl/gfh_rcv_tokens.sv rtl/gfh_rcv_deadline.sv rtl/gfh_rcv_timeout.sv rtl/gfh_rcv_table.sv rtl/gfh_rcv_reserve.sv rtl/gfh_rcv_query.sv rtl/gfh_rcv_issue.sv rtl/gfh_rcv.sv gfh_rcv_bucket.sv --top gfh_rcv_bucket -G CHECK_FLIGHT=0
flight: read_slang -D SYNTHESIS -I rtl rtl/gfh_pkg.sv rtl/gfh_rcv_tokens.sv rtl/gfh_rcv_deadline.sv rtl/gfh_rcv_timeout.sv rtl/gfh_rcv_table.sv rtl/gfh_rcv_reserve.sv rtl/gfh_rcv_query.sv rtl/gfh_rcv_issue.sv rtl/gfh_rcv.sv gfh_rcv_bucket.sv --top gfh_rcv_bucket -G CHECK_PACING=0
hierarchy -top gfh_rcv_bucket
proc
memory
flatten
techmap -autoproc -map reset_state.v t:$aldff
opt_clean

[files]
rtl
gfh_rcv_bucket.sv
reset_state.v
