`verilator_config

// Each waiver has its reason on the line above it.

// Padded RAM addresses are wider than every field read from them
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ram_1r1w.v" -match "*_addr_full*"

// The pad bits of the last macro column are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ram_1r1w.v" -match "*line_rd_data*"
