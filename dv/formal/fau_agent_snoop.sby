[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_ram_1r1w.sv fau_fifo.sv fau_agent_queue.sv fau_agent.sv fau_agent_snoop.sv --top fau_agent_snoop
prep -top fau_agent_snoop
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_ram_1r1w.sv
../../rtl/fau_fifo.sv
../../rtl/fau_agent_queue.sv
../../rtl/fau_agent.sv
fau_agent_snoop.sv
