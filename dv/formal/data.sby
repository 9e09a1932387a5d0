[tasks]
ci
codec

[options]
ci: mode bmc
ci: depth 9
codec: mode prove

[engines]
ci: smtbmc bitwuzla
codec: abc pdr

[script]
ci: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv --top data_formal
codec: read_slang -F rtl/sbk_llc.f codec_formal.sv --top codec_formal
ci: prep -top data_formal
codec: prep -top codec_formal

[files]
rtl rtl
data_formal.sv dv/formal/data_formal.sv
codec_formal.sv dv/formal/codec_formal.sv
