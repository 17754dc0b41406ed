// Lint waivers

`verilator_config

// Open outputs of an instance are written as empty connections on purpose
lint_off -rule PINCONNECTEMPTY

// The last stage of the synchronizer resets the design asynchronously while
// the stages before it are data, and Verilator judges the vector as one net.
lint_off -rule SYNCASYNCNET -file "*/lhj_rst_sync.sv" -match "*sync_q*"

// The engine uses only part of the partitioner's package
lint_off -rule UNUSEDPARAM -file "*/lhj_pkg.sv"
