[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 40

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang --top dsc_formal_emitter_port dsc_fifo.v dsc_ram_1p_macro.v dsc_ram_1p_tiles.v dsc_ram_1p.v dsc_emitter_buffers.v dsc_emitter_list.v dsc_emitter_records.v dsc_emitter_stream.v dsc_emitter_reports.v dsc_emitter.v dsc_formal_emitter_port.sv
prep -top dsc_formal_emitter_port
memory_map

[files]
rtl/dsc_defs.vh
rtl/dsc_widths.vh
rtl/dsc_ram_best_macro.vh
rtl/dsc_emitter_fields.vh
rtl/dsc_fifo.v
rtl/dsc_ram_1p_macro.v
rtl/dsc_ram_1p_tiles.v
rtl/dsc_ram_1p.v
rtl/dsc_emitter_buffers.v
rtl/dsc_emitter_list.v
rtl/dsc_emitter_records.v
rtl/dsc_emitter_stream.v
rtl/dsc_emitter_reports.v
rtl/dsc_emitter.v
dv/formal/dsc_formal_emitter_port.sv
