`verilator_config

// Every waiver names its file and gives its reason.

// The last macro column of a slot entry is only partly used, so its upper
// read bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/fer_ram_1r1w.sv" -match "*bank_rd_data*"
