`verilator_config

// The register-file model keeps a flag of unknown reads for testbenches only
lint_off -rule UNUSEDSIGNAL -file "*rtl/sim/fakeregfile_64x64.v" -match "*unknown_read_reg*"
