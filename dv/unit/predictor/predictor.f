+incdir+rtl
rtl/dsc_ram_1p_macro.v
rtl/dsc_ram_1p_tiles.v
rtl/dsc_ram_1p.v
rtl/dsc_ram_1r1w_macro.v
rtl/dsc_ram_1r1w_tiles.v
rtl/dsc_ram_1r1w.v
rtl/dsc_fifo.v
rtl/dsc_predictor_store.v
rtl/dsc_predictor_starts.v
rtl/dsc_predictor_slots.v
rtl/dsc_predictor_carry.v
rtl/dsc_predictor.v
