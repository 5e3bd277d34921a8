`verilator_config

// The register-file model keeps a flag of unknown reads for testbenches only
lint_off -rule UNUSEDSIGNAL -file "*rtl/sim/fakeregfile_64x64.v" -match "*unknown_read_reg*"

// rst_n feeds the internal reset synchronizer and clears the port reset flop asynchronously
lint_off -rule SYNCASYNCNET -file "*rtl/top/tri_cluster.v" -match "*'rst_n'*"
