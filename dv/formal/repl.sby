[tasks]
ways4
ways8

[options]
mode prove
depth 1

[engines]
abc pdr

[script]
ways4: read_slang rtl/common/sbk_pkg.sv rtl/bank/sbk_bank_pkg.sv rtl/bank/sbk_repl.sv repl_formal.sv --top repl_formal -G NUM_WAYS=4
ways8: read_slang rtl/common/sbk_pkg.sv rtl/bank/sbk_bank_pkg.sv rtl/bank/sbk_repl.sv repl_formal.sv --top repl_formal -G NUM_WAYS=8
prep -top repl_formal

[files]
rtl rtl
repl_formal.sv dv/formal/repl_formal.sv
