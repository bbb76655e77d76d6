[tasks]
depth2
depth3
depth4
depth6
ram_depth2
ram_depth3
ram_depth4
ram_depth5
ram_depth6

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top cit_fifo_formal -G DEPTH=2 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
depth3: read_slang --top cit_fifo_formal -G DEPTH=3 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
depth4: read_slang --top cit_fifo_formal -G DEPTH=4 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
depth6: read_slang --top cit_fifo_formal -G DEPTH=6 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
ram_depth2: read_slang --top cit_fifo_formal -G DEPTH=2 -G RAM_BACKED=1 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
ram_depth3: read_slang --top cit_fifo_formal -G DEPTH=3 -G RAM_BACKED=1 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
ram_depth4: read_slang --top cit_fifo_formal -G DEPTH=4 -G RAM_BACKED=1 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
ram_depth5: read_slang --top cit_fifo_formal -G DEPTH=5 -G RAM_BACKED=1 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
ram_depth6: read_slang --top cit_fifo_formal -G DEPTH=6 -G RAM_BACKED=1 cit_ram_1r1w.sv cit_fifo.sv cit_fifo_ram.sv cit_fifo_formal.sv
prep -top cit_fifo_formal

[files]
cit_ram_1r1w.sv
cit_fifo.sv
cit_fifo_ram.sv
cit_fifo_formal.sv
