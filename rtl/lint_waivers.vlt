`verilator_config

// Package constants serve every unit, so one build need not read each of them.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The macro models leave the BIST pins unmodelled, because the wrappers tie BIST off.
lint_off -rule UNUSEDSIGNAL -file "*/macros/RM_IHPSG13_*.sv" -match "*A_BIST_*"
lint_off -rule UNUSEDSIGNAL -file "*/macros/RM_IHPSG13_*.sv" -match "*B_BIST_*"

// Flop builds of the RAM wrappers hold no control state, so they leave the reset unread.
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_sram_*.sv" -match "*'rst_n'*"

// Port A of a two-port macro only writes, and its read output is left open.
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_sram_2p.sv" -match "*'unread_data'*"

// The two-port model runs both ports on A_CLK, because every instance gives both one clock.
lint_off -rule UNUSEDSIGNAL -file "*/macros/sbk_macro_2p_model.sv" -match "*'b_clk'*"

// AxCACHE, AxPROT, AxQOS and WLAST are accepted and ignored, as the specification states, and the
// master instance of the AXI interface has no user signal.
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'awcache'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'arcache'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'arprot'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'awqos'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'arqos'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'wlast'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'awuser'*"
lint_off -rule UNUSEDSIGNAL -file "*/common/sbk_axi_if.sv" -match "*'aruser'*"

// Way indices are four bits in every record, and builds under 16 ways read only the low bits.
lint_off -rule UNUSEDSIGNAL -file "*/bank/sbk_bank_data.sv" -match "*'read_way'*"

// The AR lock bit is judged before the AR register (ar_excl), so the burst walk leaves it unread.
lint_off -rule UNUSEDSIGNAL -file "*/port/sbk_port_ar.sv" -match "*signal are not used: 'ar'*"

// Only the line field of the third beat address is compared, to find where a line ends.
lint_off -rule UNUSEDSIGNAL -file "*/port/sbk_port_ar.sv" -match "*'third_addr'*"

// The held copy of the R context supplies only its two line-end flags.
lint_off -rule UNUSEDSIGNAL -file "*/port/sbk_port_r.sv" -match "*'held_flags'*"

// A prefetch setting word is unpacked into its fields only, and the bits between them are unused.
lint_off -rule UNUSEDSIGNAL -file "*/regs/sbk_regs_pf.sv" -match "*function variable are not used: 'word'*"
