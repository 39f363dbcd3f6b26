# Black-box parts of a whole block

# Keep every part as a module of its own, without parameters
# Each part is mapped in a run of its own and stands here as a black box, which
# keep_hierarchy cannot size. Marked as kept, a part adds nothing to the size of
# its parent, exactly as a kept part does in a run of the whole block. OpenSTA
# reads no parameter values on an instance, so they are dropped, and each part
# must be instantiated with the defaults its own run uses.
set boxes [split [string trim [tee -q -s result.string select -list =A:blackbox]] "\n"]
foreach part $::env(SYNTH_BLACKBOXES) {
  if { [lsearch -exact $boxes $part] < 0 } {
    continue
  }
  setattr -mod -set keep_hierarchy 1 =$part
  set unset {}
  foreach {- name} [regexp -all -inline -line {^\s*parameter \\(\S+)\s*$} \
      [tee -q -s result.string dump =$part]] {
    lappend unset -unset $name
  }
  if { [llength $unset] > 0 } {
    setparam {*}$unset t:$part
  }
}
