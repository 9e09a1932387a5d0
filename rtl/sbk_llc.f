common/sbk_pkg.sv
common/sbk_ecc_pkg.sv
common/sbk_regs_pkg.sv
common/sbk_apb_if.sv
common/sbk_axi_if.sv
common/sbk_bank_req_if.sv
common/sbk_bank_stat_if.sv
common/sbk_cfg_if.sv
common/sbk_eb_if.sv
common/sbk_evt_if.sv
common/sbk_fill_if.sv
common/sbk_queue_if.sv
common/sbk_rsp_if.sv
common/sbk_wbuf_if.sv
common/sbk_xmon_if.sv
common/sbk_mask_if.sv
common/sbk_eng_if.sv
common/sbk_umon_if.sv
common/sbk_engctl_if.sv
common/sbk_pfctl_if.sv
common/sbk_secded64_enc.sv
common/sbk_secded64_dec.sv
common/sbk_secded_tag_enc.sv
common/sbk_secded_tag_dec.sv
common/sbk_sram_1p.sv
common/sbk_sram_2p.sv
common/sbk_fifo.sv
regs/sbk_mask.sv
regs/sbk_perf.sv
regs/sbk_regs_pf.sv
regs/sbk_regs.sv
alloc/sbk_alloc_pkg.sv
alloc/sbk_alloc_search.sv
alloc/sbk_alloc_rank_node.sv
alloc/sbk_alloc_rank.sv
alloc/sbk_alloc.sv
port/sbk_port_pkg.sv
port/sbk_port_pick.sv
port/sbk_port_skid.sv
port/sbk_port_queue.sv
port/sbk_port_ar.sv
port/sbk_port_rrb.sv
port/sbk_port_r.sv
port/sbk_port_wcol.sv
port/sbk_port_b.sv
port/sbk_port.sv
port/sbk_bank_arb.sv
port/sbk_rsp_router.sv
port/sbk_wbuf_mux.sv
port/sbk_xmon.sv
port/sbk_frontend_shared.sv
port/sbk_frontend.sv
pf/sbk_pf_pkg.sv
pf/sbk_pf_fifo.sv
pf/sbk_pf_stream.sv
pf/sbk_pf_queue.sv
pf/sbk_pf_throttle.sv
pf/sbk_pf.sv
bank/sbk_bank_pkg.sv
bank/sbk_repl.sv
bank/sbk_mshr_entry.sv
bank/sbk_mshr.sv
bank/sbk_bank_init.sv
bank/sbk_bank_corr.sv
bank/sbk_bank_eng.sv
bank/sbk_bank_data.sv
bank/sbk_bank_evt.sv
bank/sbk_bank_rsp.sv
bank/sbk_bank_rsv.sv
bank/sbk_bank_pf.sv
bank/sbk_bank_ctl.sv
bank/sbk_bank_pipe.sv
bank/sbk_bank.sv
evict/sbk_wb_if.sv
evict/sbk_evict.sv
evict/sbk_dnm.sv
umon/sbk_umon_pkg.sv
umon/sbk_umon_atd.sv
umon/sbk_umon_ctr.sv
engine/sbk_eng_walk.sv
engine/sbk_eng_track.sv
engine/sbk_eng_queue.sv
engine/sbk_lock.sv
engine/sbk_maint.sv
engine/sbk_scrub.sv
top/sbk_llc.sv
