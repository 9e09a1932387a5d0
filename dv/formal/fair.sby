[tasks]
alloc eb arb arb_order: model
fill

[options]
mode prove

[engines]
abc pdr

[script]
alloc: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=0
eb: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=1
arb: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=2
arb_order: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=3
model: prep -top fair_formal
# the fill source at D, which fair.alloc assumes, on the bank's own stages and decision. The
# pipeline's own properties are proved by pipe.ci.
fill: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv pipe_formal.sv fill_formal.sv --top pipe_formal
fill: prep -top pipe_formal
fill: chformal -assert -remove pipe_formal/a:src=*pipe_formal.sv*

[files]
rtl rtl
fair_formal.sv dv/formal/fair_formal.sv
pipe_formal.sv dv/formal/pipe_formal.sv
fill_formal.sv dv/formal/fill_formal.sv
