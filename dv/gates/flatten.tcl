yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros {fakeram_256x128 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64}

# cell functions from the typical-corner Liberty files
foreach group {AO INVBUF OA SIMPLE SEQ} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*] {
    read_liberty -ignore_miss_func $lib
  }
}

# macros stay instances, their simulation models are compiled beside the netlist
foreach macro $macros {
  read_verilog -sv -lib [file dirname [info script]]/$macro.sv
}

read_verilog $::env(GATES_NETLIST)
hierarchy -check -top fau_top
setattr -mod -unset keep_hierarchy
flatten
write_verilog -noattr $::env(GATES_FLAT)
