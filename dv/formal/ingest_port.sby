[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 24

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -G OUTCOME_FRAMES=4 --top dsc_formal_ingest_port dsc_ingest_port.v dsc_ingest_sts.v dsc_formal_ingest_port.sv
prep -top dsc_formal_ingest_port

[files]
rtl/dsc_widths.vh
rtl/dsc_defs.vh
rtl/dsc_ingest_port.v
rtl/dsc_ingest_sts.v
dv/formal/dsc_formal_ingest_port.sv
