# ==============================================================================
# tests.mk: top-level tests of gz_ifu
# ==============================================================================

TOP_TB    := dv/top/tb_gz_ifu.f
TOP_PROGS := $(BUILD)/progs

# gz_top_test: test name, program, seed, knobs
define gz_top_test
$(call gz_sim_test,$(1),$(TOP_TB),tb_gz_ifu,$(3),+seed=$(3) +prog=$(ROOT)/$(TOP_PROGS)/$(2) $(4))
$(TEST_DIR)/$(1)/result: $(TOP_PROGS)/$(2)/trace.txt $(TOP_PROGS)/$(2)/image.hex
endef

# ------------------------------------------------------------------------------
# Figures (back end always ready)
# ------------------------------------------------------------------------------

TOP_FIGURE := +uop_ready=100 +commit_max=4 +resolve_max=4

$(eval $(call gz_top_test,top_legacy_ipc,straight_line,1,$(TOP_FIGURE) +figure=legacy_ipc))
# The loop of mispredict_decode flushes the micro-op cache ahead of its back
# branch, so its restarts are served by the decode path.
$(eval $(call gz_top_test,top_mispredict_latency,mispredict_decode,1,$(TOP_FIGURE) +figure=mispredict_latency))

# ------------------------------------------------------------------------------
# Directed
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_page_cross_itlb_miss,page_cross_itlb,1,+require=page_cross_translated$(comma)walk_sv39))
$(eval $(call gz_top_test,top_page_cross_fault,page_cross_fault,1,+require=fetch_exception_12))
$(eval $(call gz_top_test,top_page_faults,page_faults,1,+require=fetch_exception_12$(comma)fetch_exception_1))
$(eval $(call gz_top_test,top_fence_i_smc,fence_i_smc,1,+require=fence_i$(comma)snoop_store))
$(eval $(call gz_top_test,top_sfence_remap,sfence_remap,1,+sfence_addr=window +require=sfence_vma$(comma)sfence_vma_addr$(comma)walk_sv39))
$(eval $(call gz_top_test,top_ecall_roundtrip,ecall_roundtrip,1,))
$(eval $(call gz_top_test,top_fusion_pairs,fusion_pairs,1,+require=fused))
$(eval $(call gz_top_test,top_policy_csr,policy_csr,1,+require=csr_write))
$(eval $(call gz_top_test,top_dr5_l2_error,l2_error_lines,1,+l2_err_first=gz_err_start:gz_err_end +l2_err_first2=gz_prefetch_start:gz_prefetch_end +l2_err_line=prefetch_run +require=l2_error_first_request$(comma)l2_error_fault$(comma)l2_error_retry))
$(eval $(call gz_top_test,top_l2_error_second_beat,straight_line,1,+l2_err_line=body+169e +l2_err_beats=2 +require=l2_error_fault$(comma)l2_error_retry))
# Commit is held for 1000 cycles from the start of the chain and branches
# resolve within 10 cycles, so the FTQ fills up in every pass.
$(eval $(call gz_top_test,top_dr2_full_ftq,ftq_full,1,+stall_at=chain +stall_len=1000 +resolve_max=10 +uop_ready=100 +require=redirect_full_ftq))
# Branches resolve one cycle after they are accepted, so the two snoops sent
# when a mispredicted branch is accepted still wait at its redirect.
$(eval $(call gz_top_test,top_dr11_fills_at_redirect,redirect_fills,1,+snoop_range=gz_snoop_start:gz_snoop_end +l2_lat_max=120 +resolve_max=1 +require=redirect_fills_snoops$(comma)snoop_pending_miss))
$(eval $(call gz_top_test,top_two_lanes,rand_branch_1,1,+pair_resolve=1 +require=two_lanes$(comma)two_lanes_mispredict))
# Every mistaint comes with a younger mispredict on lane 1 where a wrong-path
# branch is held, and at least four such pairs must reach the ports.
$(eval $(call gz_top_test,top_mistaint_mispredict,rand_mixed_1,1,+untrusted_lo=80000000 +untrusted_hi=90000000 +pair_mistaint=1 +pair_mistaint_min=4 +require=mistaint_with_younger_mispredict$(comma)replayed_load))
$(eval $(call gz_top_test,top_mistaint_interrupt,ecall_roundtrip,92,+untrusted_lo=80000000 +untrusted_hi=90000000 +interrupt_rate=5 +require=replayed_load$(comma)interrupt_at_head))
# Interrupts come while hot loops stream from the micro-op cache into a back
# end that is always ready, so traps meet a full bundle on the port, and the
# cycle after each trap must present none.
$(eval $(call gz_top_test,top_trap_full_bundle,rand_hotloop_1,1,$(TOP_FIGURE) +interrupt_rate=20 \
  +require=trap_with_full_bundle$(comma)interrupt_at_head$(comma)uopc_hit_block))
$(eval $(call gz_top_test,top_reset_mid_traffic,rand_mixed_2,1,+reset_at=800 +require=reset_in_traffic))
$(eval $(call gz_top_test,top_first_cycle,ecall_roundtrip,1,+first_cycle=1 +reset_at=300 +require=start_trap_first_cycle$(comma)csr_first_cycle$(comma)snoop_first_cycle))

# ------------------------------------------------------------------------------
# Random programs
# ------------------------------------------------------------------------------

# Seed 1 runs the default backpressure with interrupts and CSR reads, seed 2
# a heavy backpressure, and seed 3 L2 errors, snoops and domain switches.
TOP_RANDOM_KNOBS_1 := +snoop_rate=10 +interrupt_rate=5 +csr_rate=5
TOP_RANDOM_KNOBS_2 := +uop_ready=40 +l2_ready=40 +walk_ready=40 +l2_rsp=50 +pair_resolve=1
TOP_RANDOM_KNOBS_3 := +l2_err_rate=30 +snoop_rate=40 +l2_lat_max=100 +switch_rate=10

$(foreach profile,branch mixed fusion cross trap illegal,$(foreach seed,1 2 3,$(eval \
  $(call gz_top_test,top_rand_$(profile)_$(seed),rand_$(profile)_$(seed),$(seed),$(TOP_RANDOM_KNOBS_$(seed))))))

# ------------------------------------------------------------------------------
# Random start state of every flop in the unit before reset
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_random_init_1,rand_mixed_1,1,$(call gz_random_init,1,gz_ifu)))
$(eval $(call gz_top_test,top_random_init_2,ecall_roundtrip,2,$(call gz_random_init,2,gz_ifu)))

# ------------------------------------------------------------------------------
# Prediction, micro-op cache and policy tests
# ------------------------------------------------------------------------------

include $(ROOT)/dv/top/tests_predict.mk
include $(ROOT)/dv/top/tests_policy.mk
include $(ROOT)/dv/top/tests_weak.mk
include $(ROOT)/dv/top/tests_hot.mk
include $(ROOT)/dv/top/tests_length.mk
include $(ROOT)/dv/top/tests_replay.mk
include $(ROOT)/dv/top/tests_xlate.mk
include $(ROOT)/dv/top/tests_kill.mk
include $(ROOT)/dv/top/tests_review.mk
include $(ROOT)/dv/top/tests_release.mk
include $(ROOT)/dv/top/tests_trap_order.mk
include $(ROOT)/dv/top/tests_stale_code.mk
include $(ROOT)/dv/top/tests_cond_target.mk
include $(ROOT)/dv/top/tests_snoop.mk
include $(ROOT)/dv/top/tests_probe.mk
include $(ROOT)/dv/top/tests_probe2.mk
