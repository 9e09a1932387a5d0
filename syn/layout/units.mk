# units laid out apart, each from its flat wrapper but the directory slice, which has flat ports of
# its own, with the parameters of its build
LAYOUT_UNITS := regs alloc umon_ctr engines umon_atd frontend port wbuf evict bank pf

LAYOUT_TOP_regs := sbk_regs_layout
LAYOUT_TOP_alloc := sbk_alloc_layout
LAYOUT_TOP_umon_ctr := sbk_umon_ctr_layout
LAYOUT_TOP_engines := sbk_engines_layout
LAYOUT_TOP_umon_atd := sbk_umon_atd
LAYOUT_TOP_frontend := sbk_frontend_shared_layout
LAYOUT_TOP_port := sbk_port_layout
LAYOUT_TOP_wbuf := sbk_wbuf_layout
LAYOUT_TOP_evict := sbk_evict_layout
LAYOUT_TOP_bank := sbk_bank_layout
LAYOUT_TOP_pf := sbk_pf_layout

# The bank is laid out at its default 16 ways and miss entries with 8 sets, the fewest sets for
# which its tag array (8 rows of 688 bits) passes the wrappers' flop limit of 4,096 bits and maps
# to SRAM macros, as its data array (128 rows of 576 bits) does. At 4 sets the tag array would be
# flops. The default build of 256 sets does not fit the time.
LAYOUT_BUILD_NAME_bank := w16s8
LAYOUT_PARAMS_bank := NUM_WAYS=16 SETS_PER_BANK=8 MSHRS_PER_BANK=16 NUM_PARTITIONS=16
