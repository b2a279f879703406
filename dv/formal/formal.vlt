`verilator_config

// The property modules keep helper signals that only the formal form reads,
// and they see every port of their unit whether a property uses it or not.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/*_props.sv"

// gec_pkg holds sizes of the whole block, most of which a single unit never reads.
lint_off -rule UNUSEDPARAM -file "*rtl/gec_pkg.sv"

// The formal form starts from an initial value to hold reset in the first cycle.
lint_off -rule PROCASSINIT -file "*dv/formal/*_props.sv"

// A proof wrapper leaves the unit outputs that no property reads unconnected.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/*_formal.sv"

// A proof task that leaves out the progress properties leaves their bounds unused.
lint_off -rule UNUSEDPARAM -file "*dv/formal/*_props.sv"
