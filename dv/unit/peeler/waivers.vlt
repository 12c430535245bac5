`verilator_config

// The testbench ports are as wide as the mem build needs, so the lsx build
// leaves their top bits unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/peeler/peeler_tb.sv"
