[tasks]
wait
cover

[options]
wait: mode prove
cover: mode cover
cover: depth 32

[engines]
wait: abc pdr
cover: smtbmc bitwuzla

[script]
wait: read_slang --top cit_gbuf_xbar_formal cit_pkg.sv cit_gbuf_xbar.sv cit_gbuf_xbar_formal.sv
cover: read_slang --top cit_gbuf_xbar_formal -D FORMAL_COVER cit_pkg.sv cit_gbuf_xbar.sv cit_gbuf_xbar_formal.sv
prep -top cit_gbuf_xbar_formal

[files]
cit_pkg.sv
cit_gbuf_xbar.sv
cit_gbuf_xbar_formal.sv
