`verilator_config

// Every waiver names its file and gives its reason.

// The last macro column of a slot entry is only partly used, so its upper
// read bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/fer_ram_1r1w.sv" -match "*bank_rd_data*"

// The unpacker reads only the delivery flag, sequence and slot fields of the
// verdict; the rest goes to containment, reconfiguration and the registers.
lint_off -rule UNUSEDSIGNAL -file "*/fer_rx_unpack.sv" -match "*verdict_i*"

// The assertion macros disable on reset, which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// Containment needs only the type of each flit sent.
lint_off -rule UNUSEDSIGNAL -file "*/fer_contain.sv" -match "*tx_flit_hdr_i*"

// The intake takes the block's whole parameter set, like its neighbours, but
// the flush queue reports its own space.
lint_off -rule UNUSEDPARAM -file "*/fer_pdc_intake.sv" -match "*FLUSHES*"

// Each unit of the controller reads only its own fields of the register
// controls.
lint_off -rule UNUSEDSIGNAL -file "*/fer_pdc_pfail.sv" -match "*config_i*"
