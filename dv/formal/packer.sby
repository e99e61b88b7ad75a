[tasks]
bmc
deep
wavelengths
reach

[options]
bmc: mode bmc
bmc: depth 23
deep: mode bmc
deep: depth 40
wavelengths: mode bmc
wavelengths: depth 22
reach: mode cover
reach: depth 40

[engines]
smtbmc yices

[script]
bmc: read_slang --top dsc_formal_packer dsc_fifo.v dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_packer_head.v dsc_packer_spill.v dsc_packer_cache.v dsc_packer_occupancy.v dsc_packer_terms.v dsc_packer_engine.v dsc_packer_pinned.v dsc_packer_readout.v dsc_packer_lookup.v dsc_packer_records.v dsc_packer_fill.v dsc_packer_blackout.v dsc_packer.v dsc_formal_packer.sv
deep: read_slang -G FH_ALLOCS=1 -G MAX_SPLITS=1 -G MAX_RECORDS=4 -G FRAME_LIMIT=16 --top dsc_formal_packer dsc_fifo.v dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_packer_head.v dsc_packer_spill.v dsc_packer_cache.v dsc_packer_occupancy.v dsc_packer_terms.v dsc_packer_engine.v dsc_packer_pinned.v dsc_packer_readout.v dsc_packer_lookup.v dsc_packer_records.v dsc_packer_fill.v dsc_packer_blackout.v dsc_packer.v dsc_formal_packer.sv
reach: read_slang -G FH_ALLOCS=1 -G MAX_SPLITS=1 -G MAX_RECORDS=4 -G FRAME_LIMIT=16 --top dsc_formal_packer dsc_fifo.v dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_packer_head.v dsc_packer_spill.v dsc_packer_cache.v dsc_packer_occupancy.v dsc_packer_terms.v dsc_packer_engine.v dsc_packer_pinned.v dsc_packer_readout.v dsc_packer_lookup.v dsc_packer_records.v dsc_packer_fill.v dsc_packer_blackout.v dsc_packer.v dsc_formal_packer.sv
wavelengths: read_slang -G WAVELENGTHS=2 --top dsc_formal_packer dsc_fifo.v dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_packer_head.v dsc_packer_spill.v dsc_packer_cache.v dsc_packer_occupancy.v dsc_packer_terms.v dsc_packer_engine.v dsc_packer_pinned.v dsc_packer_readout.v dsc_packer_lookup.v dsc_packer_records.v dsc_packer_fill.v dsc_packer_blackout.v dsc_packer.v dsc_formal_packer.sv
prep -top dsc_formal_packer
memory_map

[files]
rtl/dsc_defs.vh
rtl/dsc_widths.vh
rtl/dsc_ram_best_macro.vh
rtl/dsc_packer_widths.vh
rtl/dsc_packer_fields.vh
rtl/dsc_fifo.v
rtl/dsc_ram_1r1w.v
rtl/dsc_ram_1r1w_tiles.v
rtl/dsc_ram_1r1w_macro.v
rtl/dsc_packer_head.v
rtl/dsc_packer_spill.v
rtl/dsc_packer_cache.v
rtl/dsc_packer_occupancy.v
rtl/dsc_packer_terms.v
rtl/dsc_packer_engine.v
rtl/dsc_packer_pinned.v
rtl/dsc_packer_readout.v
rtl/dsc_packer_lookup.v
rtl/dsc_packer_records.v
rtl/dsc_packer_fill.v
rtl/dsc_packer_blackout.v
rtl/dsc_packer.v
dv/formal/dsc_formal_packer.sv
