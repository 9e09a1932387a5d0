# Resets in chosen states of the engines, the ports and the registers, each followed by accesses
# from the first cycle after it, the register reset values and a short run under the scoreboard.
# The epoch forms wait for three epoch ends of 65,536 cycles each.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_reset_engine_states:default:601 \
  top_reset_port_states:default:602 \
  top_reset_register_states:default:603 \
  top_reset_engine_states_b2s4:b2s4:604:top_reset_engine_states \
  top_reset_port_states_b2s4:b2s4:605:top_reset_port_states \
  top_reset_register_states_b2s4:b2s4:606:top_reset_register_states \
  top_reset_one_cycle_engines_b2s4:b2s4:607:top_reset_one_cycle_engines \
  top_reset_one_cycle_ports_b2s4:b2s4:608:top_reset_one_cycle_ports \
  top_reset_epoch:default:609 \
  top_reset_epoch_b2s4:b2s4:610:top_reset_epoch

TESTS_LONG += \
  top_reset_epoch \
  top_reset_epoch_b2s4
