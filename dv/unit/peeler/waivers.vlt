`verilator_config

// The checker only looks at the marker bits of the written vertex word.
lint_off -rule UNUSEDSIGNAL -file "*dv/sva/mq_peeler_checker.sv" -match "*ra_wdata*"

// At SL_DEPTH = 4 the queue limit (6) fits its field, and only the 32-bit
// expression width is reported.
lint_off -rule WIDTHTRUNC -file "*rtl/mq_peeler.v" -match "*QUEUE_LIMIT*"
