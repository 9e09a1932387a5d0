[tasks]
ci

[options]
ci: mode bmc
ci: depth 8

[engines]
ci: abc bmc3

[script]
read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv pipe_formal.sv order_formal.sv --top pipe_formal
prep -top pipe_formal
# The pipeline's own properties are proved by pipe.ci, so only the order is asserted here. The
# front end flattens the bound checker into the harness, so the harness's own are told apart by
# their source file.
chformal -assert -remove pipe_formal/a:src=*pipe_formal.sv*

[files]
rtl rtl
pipe_formal.sv dv/formal/pipe_formal.sv
order_formal.sv dv/formal/order_formal.sv
