# Top-level tests of write line requests whose strobes are all clear: fill passes that bypass
# allocation, every miss path with the line's write-back by a clean, a hit, a bypass write, and
# random traffic.
# This fragment sorts after tb.mk, so it registers its tests with tb_register.
$(call tb_register, \
  top_zero_strobe_bypass_commit:default:701 \
  top_zero_strobe_bypass_commit_b2s4:b2s4:702:top_zero_strobe_bypass_commit \
  top_zero_strobe_bypass_locked:default:703 \
  top_zero_strobe_bypass_locked_b2s4:b2s4:704:top_zero_strobe_bypass_locked \
  top_zero_strobe_bypass_read:default:705 \
  top_zero_strobe_bypass_read_b2s4:b2s4:706:top_zero_strobe_bypass_read \
  top_zero_strobe_miss:default:707 \
  top_zero_strobe_miss_b2s4:b2s4:708:top_zero_strobe_miss \
  top_zero_strobe_miss_read:default:709 \
  top_zero_strobe_miss_read_b2s4:b2s4:710:top_zero_strobe_miss_read \
  top_zero_strobe_miss_preload:default:711 \
  top_zero_strobe_miss_preload_b2s4:b2s4:712:top_zero_strobe_miss_preload \
  top_zero_strobe_miss_forward:default:713 \
  top_zero_strobe_miss_forward_b2s4:b2s4:714:top_zero_strobe_miss_forward \
  top_zero_strobe_hit:default:715 \
  top_zero_strobe_hit_b2s4:b2s4:716:top_zero_strobe_hit \
  top_zero_strobe_direct_bypass:default:719 \
  top_zero_strobe_direct_bypass_b2s4:b2s4:720:top_zero_strobe_direct_bypass \
  top_zero_strobe_bypass_merged_write:default:721 \
  top_zero_strobe_bypass_merged_write_b2s4:b2s4:722:top_zero_strobe_bypass_merged_write \
  top_zero_strobe_random:default:717 \
  top_zero_strobe_random_b2s4:b2s4:718:top_zero_strobe_random)
