`verilator_config

// Unused outputs of common modules (such as a FIFO's count) are left open on purpose
lint_off -rule PINCONNECTEMPTY

// The package carries the constants of every build and of the formal sizes
lint_off -rule UNUSEDPARAM -file "*rtl/gfh_pkg.sv"

// Each unit reads only its own fields of the shared configuration struct
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'cfg_i'*"

// The assertion macros sample rst_ni in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q*"
