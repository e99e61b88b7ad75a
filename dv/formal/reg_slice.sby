[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G WIDTH=4 --top dsc_formal_reg_slice dsc_reg_slice.v dsc_formal_token.sv dsc_formal_reg_slice.sv
prep -top dsc_formal_reg_slice

[files]
rtl/dsc_widths.vh
rtl/dsc_defs.vh
rtl/dsc_reg_slice.v
dv/formal/dsc_formal_token.sv
dv/formal/dsc_formal_reg_slice.sv
