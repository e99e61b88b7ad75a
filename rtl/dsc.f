+incdir+rtl
rtl/dsc_ram_1p_macro.v
rtl/dsc_ram_1p_tiles.v
rtl/dsc_ram_1p.v
rtl/dsc_ram_1r1w_macro.v
rtl/dsc_ram_1r1w_tiles.v
rtl/dsc_ram_1r1w.v
rtl/dsc_fifo.v
rtl/dsc_reg_slice.v
rtl/dsc_mult.v
rtl/dsc_divider.v
rtl/dsc_timebase_convert.v
rtl/dsc_timebase_frame.v
rtl/dsc_timebase_sequencer.v
rtl/dsc_timebase.v
