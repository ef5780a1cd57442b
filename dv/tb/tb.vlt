`verilator_config

// constructor arguments carry the names of the members they set
lint_off -rule VARHIDDEN -file "*dv/tb/*"

// class members and interface signals are set and read through handles, which the per-file analysis does not follow
lint_off -rule UNDRIVEN -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
