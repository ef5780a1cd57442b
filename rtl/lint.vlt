`verilator_config
// package sizes are shared by every unit, and not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*/fau_pkg.sv"
// the synchronizer output is both a shifted data bit and the reset of every unit, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/fau_reset_sync.sv"
// the line slicing helpers take a whole line address and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/fau_pkg.sv" -match "*function variable*"
// the home package's sizes and line slicing helpers, as for the FAU's package
lint_off -rule UNUSEDPARAM -file "*/fau_home_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/fau_home_pkg.sv" -match "*function variable*"
