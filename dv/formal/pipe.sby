[tasks]
ci
full
relocation

[options]
mode bmc
ci: depth 7
full: depth 8
relocation: depth 7

[engines]
abc bmc3

[script]
ci: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv pipe_formal.sv --top pipe_formal
full: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv pipe_formal.sv --top pipe_formal -G FILL_MISSES=1
relocation: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv pipe_formal.sv --top pipe_formal -G RELOCATION=1
prep -top pipe_formal

[files]
rtl rtl
pipe_formal.sv dv/formal/pipe_formal.sv
