+incdir+rtl
rtl/dsc_ram_1r1w_macro.v
rtl/dsc_ram_1r1w_tiles.v
rtl/dsc_ram_1r1w.v
rtl/dsc_fifo.v
rtl/dsc_mult.v
rtl/dsc_divider.v
rtl/dsc_dba_share.v
rtl/dsc_dba_sums.v
rtl/dsc_dba_walk.v
rtl/dsc_dba_prep.v
rtl/dsc_dba_status.v
rtl/dsc_dba_placed.v
rtl/dsc_dba_list.v
rtl/dsc_dba_load.v
rtl/dsc_dba_control.v
rtl/dsc_dba.v
