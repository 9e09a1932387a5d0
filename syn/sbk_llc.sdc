# clock, 96 MHz
set clock_period 10.417
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_transition 0.15 [get_clocks clk]

# Setup uncertainty covers the SoC clock's jitter and, before the tree is built, its skew.
# Hold keeps a small share of it, because layout adds its own hold margin on top.
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# port groups
# A group takes the ports that exist, so that the same file constrains the top and each unit
# laid out alone. Unit wrappers keep the top's names for the ports that reach the top.
proc sbk_ports {names} {
  set ports {}
  foreach name $names {
    lappend ports {*}[get_ports -quiet $name]
  }
  return $ports
}

# a delay on a group that is absent from this design is skipped
proc sbk_delay {kind max min ports {reference {}}} {
  if {[llength $ports] == 0} {
    return
  }
  set options {}
  if {[llength $reference] > 0} {
    set options [list -reference_pin $reference]
  }
  set_${kind}_delay -max $max -clock clk {*}$options $ports
  set_${kind}_delay -min $min -clock clk {*}$options $ports
}

proc sbk_without {ports excluded} {
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $excluded $port] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

set axi_slave_inputs [sbk_ports {
  s_awvalid s_awid s_awaddr s_awlen s_awsize s_awburst s_awlock s_awcache s_awprot s_awqos s_awuser
  s_wvalid s_wdata s_wstrb s_wlast
  s_bready
  s_arvalid s_arid s_araddr s_arlen s_arsize s_arburst s_arlock s_arcache s_arprot s_arqos s_aruser
  s_rready
}]
set axi_slave_outputs [sbk_ports {
  s_awready s_wready s_bvalid s_bid s_bresp s_arready s_rvalid s_rid s_rdata s_rresp s_rlast
}]
set master_inputs [sbk_ports {
  m_awready m_wready m_bvalid m_bid m_bresp m_arready m_rvalid m_rid m_rdata m_rresp m_rlast
}]
set master_outputs [sbk_ports {
  m_awvalid m_awid m_awaddr m_awlen m_awsize m_awburst m_awlock m_awcache m_awprot m_awqos
  m_wvalid m_wdata m_wstrb m_wlast
  m_bready
  m_arvalid m_arid m_araddr m_arlen m_arsize m_arburst m_arlock m_arcache m_arprot m_arqos
  m_rready
}]
set apb_inputs [sbk_ports {paddr psel penable pwrite pwdata pstrb pprot}]
set apb_outputs [sbk_ports {pready prdata pslverr}]
set interrupt_outputs [sbk_ports {irq_err irq_epoch irq_done}]
set reset_input [sbk_ports {rst_n}]

# AXI slave inputs: the SoC interconnect decodes and routes them across the die after its register
sbk_delay input [expr {0.4 * $clock_period}] 0.4 $axi_slave_inputs

# AXI slave outputs: the interconnect arbitrates on them before its own register
sbk_delay output [expr {0.4 * $clock_period}] -0.2 $axi_slave_outputs

# master side: a register slice of the memory interconnect sits beside the block
sbk_delay input [expr {0.3 * $clock_period}] 0.4 $master_inputs
sbk_delay output [expr {0.3 * $clock_period}] -0.2 $master_outputs

# APB: the bridge registers its outputs but reaches the block over a long route
sbk_delay input [expr {0.4 * $clock_period}] 0.4 $apb_inputs
sbk_delay output [expr {0.4 * $clock_period}] -0.2 $apb_outputs

# interrupts: the interrupt controller registers them near the block
sbk_delay output [expr {0.3 * $clock_period}] -0.2 $interrupt_outputs

# reset: the SoC drives rst_n straight from the last register of its reset synchronizer
sbk_delay input 1.0 0.3 $reset_input

# Paths from rst_n are left untimed until layout has buffered the reset net. Before that one
# driver feeds every register, and the report would be the unbuffered net, not the design. The
# layout lifts this exception once the resizer has built the tree, so reset paths, the gating of
# the ready and valid outputs included, are timed from then on.
if {[llength $reset_input] > 0} {
  set_false_path -from $reset_input
}

# unit boundaries
# Ports between units are split at half the cycle. The driving unit has until the middle of the
# cycle to present a signal, and the receiving unit has the second half, including the wire
# between them, to capture it. A unit laid out alone is then given the half its neighbour leaves.
# For hold, every unit input is credited a minimum delay of 0.2 ns, and every unit output is held
# to change no earlier than 0.2 ns after the edge (a minimum output delay of -0.2 ns), so that the
# driving unit guarantees what the receiving unit assumes.
set top_ports [concat $axi_slave_inputs $axi_slave_outputs $master_inputs $master_outputs \
    $apb_inputs $apb_outputs $interrupt_outputs $reset_input $clock_port]
set unit_inputs [sbk_without [all_inputs] $top_ports]
set unit_outputs [sbk_without [all_outputs] $top_ports]

# unit clock reference
# The block's clock tree is balanced to the SRAM macros' clock pins, which puts every register of
# the block about 2 ns after the clock port at the slow corner. A unit laid out alone builds its
# own tree, whose insertion delay differs from unit to unit, so the port delays of every unit
# count from the clock's arrival at one of its own registers (UNIT_CLOCK_REFERENCE names the cell)
# at each corner. Both ends of a boundary then refer to the same edge, the one that reaches the
# registers of the block. Before the tree is built the reference is the ideal edge.
set unit_reference {}
if {[info exists ::env(UNIT_CLOCK_REFERENCE)] && $::env(UNIT_CLOCK_REFERENCE) ne ""} {
  set candidates {}
  foreach cell [get_cells -quiet $::env(UNIT_CLOCK_REFERENCE)] {
    set pins [get_pins -quiet -of_objects $cell -filter "name == CLK"]
    if {[llength $pins] == 1} {
      lappend candidates [list [get_full_name $cell] $pins]
    }
  }
  if {[llength $candidates] == 0} {
    error "no register matches UNIT_CLOCK_REFERENCE $::env(UNIT_CLOCK_REFERENCE)"
  }
  # the first match by name, so that every stage takes the same register
  set unit_reference [lindex [lsort -index 0 $candidates] 0 1]
}

set unit_share 0.5
set unit_hold 0.2
sbk_delay input [expr {$unit_share * $clock_period}] $unit_hold $unit_inputs $unit_reference
sbk_delay output [expr {$unit_share * $clock_period}] [expr {-$unit_hold}] $unit_outputs $unit_reference

# In a unit laid out alone, rst_n arrives through the upper levels of the block's reset tree,
# which are given 1.5 ns on top of the block's own input delay.
if {[llength $unit_inputs] + [llength $unit_outputs] > 0} {
  sbk_delay input 2.5 0.3 $reset_input $unit_reference
}

# Unit ports whose split differs, as name patterns with the input and the output share. Each
# pair of shares adds up to one cycle, so the two ends of a boundary still meet together, but for
# init_done, whose two ends leave a share to the AND between them.
set unit_budgets {
  {evt_perf* 0.25 0.75}
  {evt_err* 0.25 0.75}
  {evt_part_err* 0.45 0.55}
  {err_valid 0.2 0.8}
  {err_line* 0.2 0.8}
  {perf* 0.25 0.75}
  {umon_read_slot* 0.53 0.47}
  {umon_read_index* 0.53 0.47}
  {umon_read_data* 0.81 0.19}
  {umon_bind_write* 0.55 0.45}
  {ctl_* 0.25 0.75}
  {ctl_lock_cmd* 0.55 0.45}
  {ctl_lock_part* 0.55 0.45}
  {ctl_maint_cmd_valid 0.55 0.45}
  {ctl_maint_op* 0.55 0.45}
  {ctl_maint_scope* 0.55 0.45}
  {ctl_maint_part* 0.55 0.45}
  {ctl_maint_bank* 0.55 0.45}
  {ctl_maint_set* 0.55 0.45}
  {ctl_maint_way* 0.55 0.45}
  {init_done 0.25 0.85}
  {stat_init_done 0.25 0.85}
  {init_flag* 0.15 0.85}
  {init_all 0.25 0.75}
  {evt 0.25 0.75}
  {umon_epoch_len* 0.25 0.75}
  {umon_alloc* 0.25 0.75}
  {umon_epoch_irq 0.25 0.75}
  {rsp_valid 0.2 0.8}
  {rsp_rsp* 0.2 0.8}
  {bank_rsp_valid 0.2 0.8}
  {bank_rsp_rsp* 0.2 0.8}
  {wdone_valid 0.22 0.78}
  {wdone_rsp* 0.22 0.78}
  {eb_rsp_valid 0.22 0.78}
  {eb_rsp_rsp* 0.22 0.78}
  {xmon_valid 0.25 0.75}
  {xmon_write 0.25 0.75}
  {xmon_excl 0.25 0.75}
  {xmon_port* 0.2 0.8}
  {xmon_axi_id* 0.2 0.8}
  {xmon_line* 0.2 0.8}
  {xmon_c_port* 0.2 0.8}
  {xmon_c_axi_id* 0.2 0.8}
  {xmon_c_line* 0.2 0.8}
  {xmon_hold 0.5 0.5}
  {xmon_hit* 0.2 0.8}
  {xmon_commit* 0.55 0.45}
  {eb_grant_ready* 0.2 0.8}
  {stat_wake* 0.3 0.7}
  {stat_dres* 0.55 0.45}
  {eb_alloc* 0.63 0.37}
  {eb_done* 0.63 0.37}
  {dres* 0.55 0.45}
  {wake* 0.3 0.7}
  {req_valid 0.67 0.33}
  {req_src* 0.71 0.29}
  {req_req* 0.71 0.29}
  {bank_req_valid* 0.67 0.33}
  {bank_req_src* 0.71 0.29}
  {bank_req_req* 0.71 0.29}
  {queue_issue* 0.75 0.25}
  {engine_q_issue* 0.75 0.25}
  {fill_q_issue* 0.75 0.25}
  {correct_q_issue* 0.75 0.25}
  {pf_q_issue* 0.75 0.25}
  {eb_lookup_line* 0.25 0.75}
  {eb_lookup_hit* 0.6 0.4}
  {eb_lookup_idx* 0.6 0.4}
  {eb_lookup_full* 0.6 0.4}
  {eb_claim* 0.75 0.25}
  {fill_ar_valid* 0.35 0.65}
  {fill_ar_line* 0.35 0.65}
  {fill_ar_mshr* 0.35 0.65}
  {fill_ar_ready* 0.7 0.3}
  {eb_fwd* 0.4 0.6}
  {eb_data* 0.3 0.7}
  {eb_data_ready* 0.65 0.35}
  {cfg_mask* 0.25 0.75}
  {cfg_quota* 0.25 0.75}
  {cfg_pf_* 0.25 0.75}
  {pfctl_* 0.25 0.75}
  {pfctl_cnt_clear 0.55 0.45}
  {pfctl_read_index* 0.53 0.47}
  {pfctl_read_data* 0.81 0.19}
  {wbuf_data* 0.2 0.8}
  {wbuf_strb* 0.2 0.8}
  {wbuf_rd_port* 0.2 0.8}
  {wbuf_rd_slot* 0.2 0.8}
  {wbuf_rd_data* 0.8 0.2}
  {wbuf_rd_strb* 0.8 0.2}
}
# evt_perf, evt_err, perf, evt, umon_epoch_len, umon_alloc_busy, umon_alloc_err and
# umon_epoch_irq: the banks, the slices, the master, the allocation engine and the register block
# drive them from registers, so the receiving unit sees them a clock-to-output, a wire and one gate
# after the edge. The status levels among them reach prdata in the access phase.
# init_done and stat_init_done: each slice and bank drives its flag from a register by 0.15 of the
# cycle, the AND of the eight flags in the front end's shared logic and its wires take the next
# 0.1, and the ports, the eviction buffer, the register block, the engines and the counter block
# receive the result by 0.25, as for the other registered status levels. It gates every slave and
# master ready.
# init_flag: the front end's inputs of the AND, which the slices and banks drive by 0.15.
# init_all: the front end's AND, which the receivers take by 0.25 as init_done.
# err_valid and err_line: a port drives its partition error request from registers through one
# gate (an OR and a 2:1 select), so it leaves by 0.2. The front end picks one port's request
# without a register and sends it as evt_part_err, its event toward the register block, by 0.45.
# The register block has the rest of the cycle for it, its lowest-priority error source, through
# the first-found choice into the log registers and the event counts.
# umon_read_slot, umon_read_index and umon_read_data: an APB counter read crosses three units in
# one cycle. The register block looks the slot and counter up from paddr by 0.53 of the cycle, the
# counter block selects the counter by 0.81, and the register block captures it in the rest.
# umon_bind_write and the engine command fields: the register block forms slot clears and
# commands from the APB access in the same cycle, by 0.55 of it. The other engine settings and
# the engines' status are registers, so they take the split of registered events.
# The front end passes responses, exclusive checks and arbitration through without a register.
# A bank drives its response (rsp_* in the bank, bank_rsp_* in the front end), the line, port and
# ID of its exclusive check and those of its request at C (xmon_c_*) straight from registers, so
# they take 0.2. The check's valid, write and exclusive flags are one gate past a register, so
# they take 0.25. The eviction buffer's write response (wdone_*, eb_rsp_*) takes 0.22, because
# the router and the port's response handling need the rest of the cycle, although its pick
# over the targets needs about a third of it. Synthesis estimates the pick short of that
# share, and it meets in the buffer's layout, whose ports count from the clock at its own
# registers. The monitor drives its hit from a register, so it takes 0.2 as well. The hold of D
# leaves the bank with its ready, by half of the cycle, and only selects the lookup that the
# monitor registers. The bank's commit comes from the same decision as dres and takes its split,
# which leaves the monitor 0.45 to update its entries and the registered answers.
# The wake levels are registers but for the eviction buffer's free flag, one gate past its
# registered grant, so wake and stat_wake take 0.3. A port's queue heads then settle by the
# middle of the cycle, the arbiter's choice leaves the front end by 0.71 and the issue strobes
# reach their queues by 0.75. The front end's request outputs carry the hold delay of the
# queue fields that pass the arbiter's select without a register, so its share is 0.01 more
# than the bank's setup into its tag RAM address needs. The request's valid is the OR of the
# offers, ahead of the choice, and leaves by 0.67, because it enables every tag RAM macro of
# the bank, whose clock the bank's tree may bring earlier than its registers' clock.
# eb_grant_ready takes 0.2, because the eviction buffer drives it straight from its promise
# register, and the bank passes it to the free flag of stat_wake with one gate.
# stat_dres and dres: the bank forms its decision from its own registers and from inputs that
# arrive by a quarter of the cycle (the monitor's registered hit, the buffer's promise, the active
# masks and the quotas), and drives the result without a register. The latest of them are the
# masks and quotas, which are selected by partition before the decision. The ports' and engines'
# queues compare the source and register the result, and the port's write collector frees its
# slot from it, in the last 0.45 of the cycle.
# eb_alloc: the same decision, past the buffer's promise, allocates the victim's entry without a
# register, and the buffer writes the record into that entry's registers in the last 0.37 of the
# cycle. This split was set while the decision still waited for the monitor's hit.
# eb_done: the decision of the bank's first waiter for a buffer entry, taken from the same D stage
# outcome as eb_alloc, and registered by the buffer as the end of the bank's ownership with one
# gate before its register, so it takes the split of eb_alloc.
# eb_lookup and eb_claim: a miss looks its line up in the eviction buffer and claims the entry in
# the same cycle. The bank drives the line from its D stage register, the buffer compares it with
# every entry by 0.6 of the cycle, the bank forms the claim by 0.75, and the buffer registers it.
# fill_ar: the buffer's master grants one bank's fill read in the cycle that the bank offers it.
# The miss entries offer it from their state registers by 0.35 of the cycle, the master answers
# by 0.7, and the bank's miss entries register the answer.
# eb_fwd: the buffer registers a forwarded line after its data array's read and drives it from
# that register through the select of the claiming bank, which its layout met with 5.55 ns to
# spare at 0.76. It takes 0.4, more than the 0.2 of a bare register because the line fans out to
# every bank, and the bank writes the line into the claiming miss entry's register in the rest.
# eb_data: the bank offers a victim line from its own registers, and the buffer picks one bank,
# writes the line into its data array and answers in the same cycle.
# cfg_mask and cfg_quota: the mask table drives each partition's active mask from a register, the
# register block drives the quota from a register through a clamp, and the bank decides on a
# request with them in the same cycle. The prefetch limits (cfg_pf_*) and the prefetcher's
# settings and levels (pfctl_*) are registers at both ends and take the same split.
# pfctl_cnt_clear is formed from the APB access like the engine commands. A PF_ISSUED or
# PF_USEFUL read crosses to the prefetcher and back in one cycle with the split of the monitor
# counter read. pf_q_issue takes the split of the other issue strobes.
# wbuf_*: a bank reads a port's write buffer slot in the cycle that it asks for it. The bank's
# C stage register drives the port and slot, and the ports' slot registers drive their lines, by
# 0.2 of the cycle. The multiplexer and its wires take the next 0.6, and the bank's D stage
# registers capture the selected line and strobes in the last 0.2.
# A later entry overrides an earlier one for the same port.
# The unit ports are looked up by name in an array. A search of the lists for every port of a
# pattern ran out of the steps that synthesis allows an SDC file on the 23,040 slot inputs of
# the write buffer multiplexer.
array set unit_direction {}
foreach port $unit_outputs {
  set unit_direction($port) output
}
foreach port $unit_inputs {
  set unit_direction($port) input
}
foreach budget $unit_budgets {
  lassign $budget pattern input_share output_share
  set ports [get_ports -quiet $pattern]
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {![info exists unit_direction($port)]} {
      continue
    }
    if {$unit_direction($port) eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  sbk_delay input [expr {$input_share * $clock_period}] $unit_hold $inputs $unit_reference
  sbk_delay output [expr {$output_share * $clock_period}] [expr {-$unit_hold}] $outputs $unit_reference
}

# The macros' address, data and mask pins allow 0.6 ns of slew. The same limit and a fan-out
# limit of 16 hold for every net, so that synthesis and layout buffer wide nets alike.
set_max_transition 0.6 [current_design]
set_max_fanout 16 [current_design]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [sbk_without [all_inputs] [list $clock_port]]
set_load 0.02 [all_outputs]
