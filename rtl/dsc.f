+incdir+rtl
rtl/dsc_ram_1p_macro.v
rtl/dsc_ram_1p_tiles.v
rtl/dsc_ram_1p.v
rtl/dsc_ram_1r1w_macro.v
rtl/dsc_ram_1r1w_tiles.v
rtl/dsc_ram_1r1w.v
rtl/dsc_fifo.v
rtl/dsc_reg_slice.v
rtl/dsc_sync.v
rtl/dsc_mult.v
rtl/dsc_divider.v
rtl/dsc_regs_shadow.v
rtl/dsc_regs_config.v
rtl/dsc_regs_tuning.v
rtl/dsc_regs_check.v
rtl/dsc_regs_alloc.v
rtl/dsc_regs_control.v
rtl/dsc_regs_apb.v
rtl/dsc_regs_switch.v
rtl/dsc_regs_protect.v
rtl/dsc_regs.v
rtl/dsc_timebase_convert.v
rtl/dsc_timebase_frame.v
rtl/dsc_timebase_sequencer.v
rtl/dsc_timebase.v
rtl/dsc_ingest_adv.v
rtl/dsc_ingest_port.v
rtl/dsc_ingest_sts.v
rtl/dsc_ingest.v
rtl/dsc_predictor_store.v
rtl/dsc_predictor_starts.v
rtl/dsc_predictor_slots.v
rtl/dsc_predictor_carry.v
rtl/dsc_predictor.v
rtl/dsc_merge_node.v
rtl/dsc_splitter_output.v
rtl/dsc_splitter.v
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
rtl/dsc_emitter_buffers.v
rtl/dsc_emitter_list.v
rtl/dsc_emitter_records.v
rtl/dsc_emitter_stream.v
rtl/dsc_emitter_reports.v
rtl/dsc_emitter.v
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
rtl/dsc_stats_bank.v
rtl/dsc_stats.v
rtl/dsc_top.v
