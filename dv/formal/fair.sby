[tasks]
alloc
eb
arb
arb_order

[options]
mode prove

[engines]
abc pdr

[script]
alloc: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=0
eb: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=1
arb: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=2
arb_order: read_slang rtl/common/sbk_pkg.sv rtl/common/sbk_queue_if.sv rtl/common/sbk_bank_req_if.sv rtl/port/sbk_bank_arb.sv rtl/bank/sbk_bank_rsv.sv fair_formal.sv --top fair_formal -G TASK=3
prep -top fair_formal

[files]
rtl rtl
fair_formal.sv dv/formal/fair_formal.sv
