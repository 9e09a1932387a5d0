checkers/sbk_fifo_sva.sv
checkers/sbk_sram_1p_sva.sv
checkers/sbk_sram_2p_sva.sv
checkers/sbk_common_bind.sv
checkers/sbk_regs_sva.sv
