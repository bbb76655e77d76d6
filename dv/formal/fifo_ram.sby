[tasks]
depth2
depth3
depth4
depth5
depth6

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top cit_fifo_ram_formal -G DEPTH=2 cit_ram_1r1w.sv cit_fifo_ram.sv cit_fifo_ram_formal.sv
depth3: read_slang --top cit_fifo_ram_formal -G DEPTH=3 cit_ram_1r1w.sv cit_fifo_ram.sv cit_fifo_ram_formal.sv
depth4: read_slang --top cit_fifo_ram_formal -G DEPTH=4 cit_ram_1r1w.sv cit_fifo_ram.sv cit_fifo_ram_formal.sv
depth5: read_slang --top cit_fifo_ram_formal -G DEPTH=5 cit_ram_1r1w.sv cit_fifo_ram.sv cit_fifo_ram_formal.sv
depth6: read_slang --top cit_fifo_ram_formal -G DEPTH=6 cit_ram_1r1w.sv cit_fifo_ram.sv cit_fifo_ram_formal.sv
prep -top cit_fifo_ram_formal

[files]
cit_ram_1r1w.sv
cit_fifo_ram.sv
cit_fifo_ram_formal.sv
