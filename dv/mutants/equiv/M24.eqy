# M24 against the design, gfh_hold_drain from reset

# Every register with a reset starts in its reset value (reset_state.v), and memories are
# mapped to registers. Every slot of the fetch ring is taken relative to head_q, which only
# ever increments, and a flush leaves it where it is. Starting head_q at 7 rather than 0 runs
# the same ring turned by one slot, so the gate copy's slots are renamed one up to line up
# with the gold copy's. head_q, the slot pointers and the per-slot flags are left unmatched,
# and the partitions that hold them are proved from reset by PDR. The same holds for the
# views of map_pending_q and entry_loaded_q that the registered flush clears. A cut at
# map_pending would let a load land in slot 0 at reset while the two heads differ.

[gold]
read_slang -D SYNTHESIS -I gold gold/gfh_pkg.sv gold/gfh_hold_drain.sv --top gfh_hold_drain
hierarchy -top gfh_hold_drain
proc
flatten
techmap -autoproc -map reset_state.v t:$aldff
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gfh_pkg.sv rtl/gfh_hold_drain.sv --top gfh_hold_drain
hierarchy -top gfh_hold_drain
proc
flatten
techmap -autoproc -map reset_state.v t:$aldff
memory_map
opt_clean
cd gfh_hold_drain
rename entry_q[7] rotated_entry_q
rename entry_q[6] entry_q[7]
rename entry_q[5] entry_q[6]
rename entry_q[4] entry_q[5]
rename entry_q[3] entry_q[4]
rename entry_q[2] entry_q[3]
rename entry_q[1] entry_q[2]
rename entry_q[0] entry_q[1]
rename rotated_entry_q entry_q[0]
rename entry_idx_q[7] rotated_entry_idx_q
rename entry_idx_q[6] entry_idx_q[7]
rename entry_idx_q[5] entry_idx_q[6]
rename entry_idx_q[4] entry_idx_q[5]
rename entry_idx_q[3] entry_idx_q[4]
rename entry_idx_q[2] entry_idx_q[3]
rename entry_idx_q[1] entry_idx_q[2]
rename entry_idx_q[0] entry_idx_q[1]
rename rotated_entry_idx_q entry_idx_q[0]
cd ..

[match *]
gold-nomatch head_q
gate-nomatch head_q
gold-nomatch map_slot_q
gate-nomatch map_slot_q
gold-nomatch entry_spec_q
gate-nomatch entry_spec_q
gold-nomatch entry_loaded_q
gate-nomatch entry_loaded_q
gold-nomatch read_slot
gate-nomatch read_slot
gold-nomatch map_pending_q
gate-nomatch map_pending_q
gold-nomatch map_pending
gate-nomatch map_pending
gold-nomatch entry_loaded
gate-nomatch entry_loaded

[strategy simple]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
