[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -USYNTHESIS fau_pkg.sv fau_ram_1r1w.sv fau_fifo.sv fau_agent_queue.sv fau_agent.sv fau_agent_mutant.sv fau_agent_equiv.sv --top fau_agent_equiv
prep -top fau_agent_equiv
memory_map

[files]
fau_pkg.sv
fau_ram_1r1w.sv
fau_fifo.sv
fau_agent_queue.sv
fau_agent.sv
fau_agent_mutant.sv
fau_agent_equiv.sv
