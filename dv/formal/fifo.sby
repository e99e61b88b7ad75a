[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G WIDTH=4 -G DEPTH=3 --top dsc_formal_fifo dsc_fifo.v dsc_formal_token.sv dsc_formal_fifo.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 --top dsc_formal_fifo dsc_fifo.v dsc_formal_token.sv dsc_formal_fifo.sv
prep -top dsc_formal_fifo

[files]
rtl/dsc_widths.vh
rtl/dsc_defs.vh
rtl/dsc_fifo.v
dv/formal/dsc_formal_token.sv
dv/formal/dsc_formal_fifo.sv
