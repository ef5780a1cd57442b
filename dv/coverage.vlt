`verilator_config

// measure the shipped rtl only
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"

// The answer code is two bits wide and every value has an arm, so the default arm of the
// response case cannot be reached. Check this line number whenever fau_sync.sv changes.
coverage_off -file "*rtl/fau_sync.sv" -lines 626
