`verilator_config

// Assertions disable on the reset that the same flops use asynchronously
// (disable iff (!rst_ni)), which Verilator reports on the reset net.
lint_off -rule SYNCASYNCNET

// The package holds constants of both builds and of units not yet present
lint_off -rule UNUSEDPARAM -file "*/uv_pkg.sv"

// Identifiers that are C++ words (queue) are renamed by the simulator
lint_off -rule SYMRSVDWORD

// The fill-level check in the FIFO is constant for power-of-two depths
// minus one, where the counter cannot exceed the depth at all.
lint_off -rule CMPCONST -file "*/common/uv_fifo.sv" -match "*CountW'(Depth)*"

// The strip geometry takes a whole traceback pass and reads only its
// rectangle and band fields
lint_off -rule UNUSEDSIGNAL -file "*/uv_pkg.sv" -match "*function variable*'pass'*"

// The reset synchronizer's simulation model starts a flag from a known value
// so that its output has a falling edge after a random initial state
lint_off -rule PROCASSINIT -file "*/common/uv_reset_sync.sv"
