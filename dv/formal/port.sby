[tasks]
ci
full
progress

[options]
mode bmc
ci: depth 8
full: depth 9
progress: depth 14

[engines]
abc bmc3

[script]
ci: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv port_formal.sv --top port_formal
full: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv port_formal.sv --top port_formal
progress: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv port_formal.sv --top port_formal -G PROGRESS=1
prep -top port_formal
# data is not part of the proof, so the return buffer lines and the write buffer are cut
cutpoint t:$mem_v2 port_formal/u_port.u_rrb.u_lines.* %i
cutpoint w:u_port.u_wcol.slot_data w:u_port.u_wcol.slot_strb

[files]
rtl rtl
port_formal.sv dv/formal/port_formal.sv
