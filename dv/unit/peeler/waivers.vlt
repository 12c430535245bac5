`verilator_config

// At SL_DEPTH = 4 the queue limit (6) fits its field, and only the 32-bit
// expression width is reported.
lint_off -rule WIDTHTRUNC -file "*rtl/mq_peeler.v" -match "*QUEUE_LIMIT*"

// The testbench ports are as wide as the mem build needs, so the lsx build
// leaves their top bits unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/peeler/peeler_tb.sv"
