# flat wrappers of the units for layout, after the design's own list
sbk_alloc_layout.sv
sbk_regs_layout.sv
sbk_umon_ctr_layout.sv
sbk_engines_layout.sv
sbk_frontend_shared_layout.sv
sbk_port_layout.sv
sbk_wbuf_layout.sv
sbk_evict_layout.sv
sbk_bank_layout.sv
sbk_pf_layout.sv
