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
common/sbk_secded64_enc.sv
common/sbk_secded64_dec.sv
common/sbk_secded_tag_enc.sv
common/sbk_secded_tag_dec.sv
common/sbk_sram_1p.sv
common/sbk_sram_2p.sv
common/sbk_fifo.sv
regs/sbk_mask.sv
regs/sbk_regs.sv
top/sbk_llc.sv
