`verilator_config

// the start flag has an initial value so that the proof begins in reset
lint_off -rule PROCASSINIT -file "*dv/formal/*"

// the properties sample rst_ni in disable iff
lint_off -rule SYNCASYNCNET -file "*dv/formal/*"

// outputs that no property reads are left open
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/*"

// page numbers keep their full width in pools of a few pages
lint_off -rule WIDTHTRUNC -file "*rtl/gdr_pool_alloc.sv"
lint_off -rule WIDTHEXPAND -file "*rtl/gdr_pool_alloc.sv"

// the properties read some fields of a record only
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/*"

// the package is read without the units that use these widths
lint_off -rule UNUSEDPARAM -file "*rtl/gdr_pool_pkg.sv"
