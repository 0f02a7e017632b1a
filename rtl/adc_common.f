adc_pkg.sv
adc_rst_sync.sv
adc_fifo.sv
adc_rr_arb.sv
adc_ram_1r1w.sv
adc_inq.sv
adc_dsp_pool.sv
adc_dsp.sv
adc_trk_pkg.sv
adc_trk_qry.sv
adc_trk_cand.sv
adc_trk_tab.sv
adc_trk_dom_look.sv
adc_trk_dom_write.sv
adc_trk_dom.sv
adc_trk_cmp.sv
adc_trk_slot.sv
adc_trk_commit.sv
adc_trk_pick.sv
adc_trk_chain.sv
adc_trk_rel.sv
adc_trk_rtg.sv
adc_trk_turn.sv
adc_trk_flush.sv
adc_trk.sv
adc_sem_pkg.sv
adc_sem_pick.sv
adc_sem_table.sv
adc_sem_unlink.sv
adc_sem_grant.sv
adc_sem_log.sv
adc_sem_join.sv
adc_sem_state.sv
adc_sem_lookup.sv
adc_sem_release.sv
adc_sem.sv
adc_err_wdog.sv
adc_err_log.sv
adc_err.sv
adc_enq.sv
adc_regs.sv
adc_top.sv
