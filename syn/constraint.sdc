set clock_period 2500
set input_max 1300
set input_min 40
set output_max 1300
set output_min -40

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are taken from the clock pin of one of the design's own flops, because in the block
# every port is driven and captured by flops of the same clock tree. Counted from the ideal edge,
# the tree's insertion delay would appear as a hold violation on every port once the clock is
# propagated. Before clock tree synthesis the reference pin has no latency.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

proc input_delay { max ports } {
  if { [llength $ports] } {
    set_input_delay -max $max -clock clk -reference_pin $::port_reference $ports
    set_input_delay -min $::input_min -clock clk -reference_pin $::port_reference $ports
  }
}

proc output_delay { max ports } {
  if { [llength $ports] } {
    set_output_delay -max $max -clock clk -reference_pin $::port_reference $ports
    set_output_delay -min $::output_min -clock clk -reference_pin $::port_reference $ports
  }
}

proc ports { direction patterns } {
  return [get_ports -quiet -filter "direction == $direction" $patterns]
}

# unit to unit: 1200 ps in the driving unit, 100 ps of wire, 1200 ps in the receiving unit
input_delay $input_max [all_inputs -no_clocks]
output_delay $output_max [all_outputs]

# A bank request and its grant pass the arbiter of the banks in the same cycle, so the path has
# three parts: 800 ps in the requester, 700 ps in the arbiter and 800 ps in the requester again,
# with 100 ps of wire each way.
set bank_requests {alu_rd_valid alu_rd_addr* alu_wr_valid alu_wr_addr* snp_req* fill_req* fold_req*
  wb_req* bank_req* alu_store_rd_valid alu_store_rd_addr* alu_store_wr_valid alu_store_wr*}
set bank_grants {alu_rd_gnt snp_gnt* fill_gnt* fold_gnt* wb_gnt* bank_gnt* store_alu_rd_gnt}
output_delay 1700 [ports output $bank_requests]
input_delay 900 [ports input $bank_requests]
output_delay 900 [ports output $bank_grants]
input_delay 1700 [ports input $bank_grants]

# APB4 answers in the access phase, so a transfer is timed like a bank request: 800 ps in the
# bridge, 100 ps of wire, 700 ps in the register file, 100 ps of wire and 800 ps in the bridge
input_delay 900 [ports input {apb_fau_*}]
output_delay 900 [ports output {fau_apb_*}]

# ready comes from one flop at the top level, which leaves it 300 ps for its fan-out
input_delay 400 [ports input {ready}]

# rst_n is asserted asynchronously and released through the reset synchronizer, so its path
# into the synchronizer needs no timing
set_false_path -from [get_ports rst_n]
