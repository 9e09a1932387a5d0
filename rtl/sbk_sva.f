checkers/sbk_bank_arb_sva.sv
checkers/sbk_bank_sva.sv
checkers/sbk_bank_corr_sva.sv
checkers/sbk_bank_rsv_sva.sv
checkers/sbk_bank_pf_sva.sv
checkers/sbk_bank_data_sva.sv
checkers/sbk_bank_eng_sva.sv
checkers/sbk_dnm_sva.sv
checkers/sbk_evict_sva.sv
checkers/sbk_fifo_sva.sv
checkers/sbk_handshake_sva.sv
checkers/sbk_mshr_sva.sv
checkers/sbk_mshr_write_sva.sv
checkers/sbk_port_b_sva.sv
checkers/sbk_port_queue_sva.sv
checkers/sbk_port_rrb_sva.sv
checkers/sbk_port_sva.sv
checkers/sbk_perf_sva.sv
checkers/sbk_regs_sva.sv
checkers/sbk_rsp_router_sva.sv
checkers/sbk_sram_1p_sva.sv
checkers/sbk_sram_2p_sva.sv
checkers/sbk_umon_ctr_sva.sv
checkers/sbk_umon_sva.sv
checkers/sbk_xmon_sva.sv
checkers/sbk_tag_array_sva.sv
checkers/sbk_port_order_sva.sv
checkers/sbk_progress_sva.sv
checkers/sbk_bank_req_sva.sv
checkers/sbk_port_rsp_sva.sv
checkers/sbk_bank_way_sva.sv
checkers/sbk_engine_sva.sv
checkers/sbk_alloc_sva.sv
checkers/sbk_pf_sva.sv
checkers/sbk_pf_stream_sva.sv
checkers/sbk_pf_queue_sva.sv
checkers/sbk_bank_bind.sv
checkers/sbk_bank_eng_bind.sv
checkers/sbk_common_bind.sv
checkers/sbk_evict_bind.sv
checkers/sbk_frontend_bind.sv
checkers/sbk_umon_bind.sv
checkers/sbk_engine_bind.sv
checkers/sbk_alloc_bind.sv
checkers/sbk_pf_bind.sv
checkers/sbk_cover_bank.sv
checkers/sbk_cover_bank_eng.sv
checkers/sbk_cover_lock.sv
checkers/sbk_cover_evict.sv
checkers/sbk_cover_dnm.sv
checkers/sbk_cover_regs.sv
checkers/sbk_cover_alloc.sv
checkers/sbk_cover_umon.sv
checkers/sbk_cover_arb.sv
checkers/sbk_cover_port.sv
checkers/sbk_cover_xmon.sv
checkers/sbk_cover_top.sv
checkers/sbk_cover_bind.sv
checkers/sbk_invariant_bind.sv
