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
ci: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv port_formal.sv --top port_formal --no-proc
full: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv port_formal.sv --top port_formal --no-proc
progress: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv port_formal.sv --top port_formal --no-proc -G PROGRESS=1
# Data is not part of the proof, so the return buffer lines, the line register of the R channel
# and the write buffer are cut. The registers are cut before the first optimization, which spent
# most of the front end's time on the write buffer's byte lanes.
proc -noopt
select -assert-count 3 w:u_port.u_wcol.slot_data w:u_port.u_wcol.slot_strb w:u_port.u_r.line_q
cutpoint w:u_port.u_wcol.slot_data w:u_port.u_wcol.slot_strb w:u_port.u_r.line_q
opt_clean
prep -top port_formal
select -assert-count 16 t:$mem_v2 port_formal/u_port.u_rrb.u_lines.* %i
cutpoint t:$mem_v2 port_formal/u_port.u_rrb.u_lines.* %i

[files]
rtl rtl
port_formal.sv dv/formal/port_formal.sv
