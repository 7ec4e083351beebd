`verilator_config

// Assertions read the asynchronous reset in their disable iff clause, which Verilator counts as a
// synchronous use of the reset net.
lint_off -rule SYNCASYNCNET -file "*" -match "*async: '*rst_n*'"

// The reset synchronizer's first flop takes the asynchronous reset and feeds the second, which is
// the point of the circuit.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/kls_rst_sync.sv" -match "*sync_q*"

// Width helpers take the whole configuration struct and read one or two fields of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kls_pkg.sv" -match "*function variable*'cfg'*"

// Each build top uses one of the two configuration constants.
lint_off -rule UNUSEDPARAM -file "*rtl/kls_pkg.sv" -match "*KlsCfg*"

// Status outputs of the shared FIFO that a user does not need are left open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*" -match "*push_ready_o*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*pop_valid_o*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*full_o*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty_o*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*count_o*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/kls_slice.sv" -match "*error_row_o*"

// The tracker links a new request by the index of the tail it finds, so the one-hot output of that
// priority encoder is left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/kls_tracker.sv" -match "*onehot_o*"
