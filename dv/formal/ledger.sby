[tasks]
conservation
deep
credit
reach

[options]
conservation: mode bmc
conservation: depth 8
deep: mode bmc
deep: depth 18
credit: mode bmc
credit: depth 22
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
conservation: read_slang -D NO_CREDIT -G FH_ALLOCS=1 -G MAX_SPLITS=1 -G CONTEXTS=2 -G QUEUE_DEPTH=2 --top dsc_formal_ledger dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_ledger_queue.v dsc_ledger_lookup.v dsc_ledger_builds.v dsc_ledger_exposure.v dsc_ledger_intake.v dsc_ledger_control.v dsc_ledger_copy.v dsc_ledger_timeouts.v dsc_ledger_accounts.v dsc_ledger_readout.v dsc_ledger.v dsc_formal_ledger.sv
deep: read_slang -D NO_CREDIT -G FH_ALLOCS=1 -G MAX_SPLITS=1 -G CONTEXTS=2 -G QUEUE_DEPTH=2 --top dsc_formal_ledger dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_ledger_queue.v dsc_ledger_lookup.v dsc_ledger_builds.v dsc_ledger_exposure.v dsc_ledger_intake.v dsc_ledger_control.v dsc_ledger_copy.v dsc_ledger_timeouts.v dsc_ledger_accounts.v dsc_ledger_readout.v dsc_ledger.v dsc_formal_ledger.sv
credit: read_slang -D NO_CONSERVATION -G FH_ALLOCS=1 -G MAX_SPLITS=1 -G CONTEXTS=2 -G QUEUE_DEPTH=2 --top dsc_formal_ledger dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_ledger_queue.v dsc_ledger_lookup.v dsc_ledger_builds.v dsc_ledger_exposure.v dsc_ledger_intake.v dsc_ledger_control.v dsc_ledger_copy.v dsc_ledger_timeouts.v dsc_ledger_accounts.v dsc_ledger_readout.v dsc_ledger.v dsc_formal_ledger.sv
reach: read_slang -D NO_CONSERVATION -D NO_CREDIT -G FH_ALLOCS=1 -G MAX_SPLITS=1 -G CONTEXTS=2 -G QUEUE_DEPTH=2 --top dsc_formal_ledger dsc_ram_1r1w.v dsc_ram_1r1w_tiles.v dsc_ram_1r1w_macro.v dsc_ledger_queue.v dsc_ledger_lookup.v dsc_ledger_builds.v dsc_ledger_exposure.v dsc_ledger_intake.v dsc_ledger_control.v dsc_ledger_copy.v dsc_ledger_timeouts.v dsc_ledger_accounts.v dsc_ledger_readout.v dsc_ledger.v dsc_formal_ledger.sv
prep -top dsc_formal_ledger
memory_map

[files]
rtl/dsc_defs.vh
rtl/dsc_widths.vh
rtl/dsc_ram_best_macro.vh
rtl/dsc_ledger_widths.vh
rtl/dsc_ram_1r1w.v
rtl/dsc_ram_1r1w_tiles.v
rtl/dsc_ram_1r1w_macro.v
rtl/dsc_ledger_queue.v
rtl/dsc_ledger_lookup.v
rtl/dsc_ledger_builds.v
rtl/dsc_ledger_exposure.v
rtl/dsc_ledger_intake.v
rtl/dsc_ledger_control.v
rtl/dsc_ledger_copy.v
rtl/dsc_ledger_timeouts.v
rtl/dsc_ledger_accounts.v
rtl/dsc_ledger_readout.v
rtl/dsc_ledger.v
dv/formal/dsc_formal_ledger.sv
