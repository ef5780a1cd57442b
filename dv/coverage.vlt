`verilator_config

// measure the shipped rtl only, cover points of rtl/chk are counted apart
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
