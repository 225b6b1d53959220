# ==============================================================================
# tests_policy.mk: top-level taint, fence and fill-policy tests of gz_ifu
# ==============================================================================

# gzpolicy values keep DEFERRED_FILL (bit 16) at its reset value.
POLICY_SERIAL  := +policy=1002a
POLICY_NOALLOC := +policy=10015
POLICY_MIXED   := +policy=10019
POLICY_OFF     := +policy=10000
POLICY_TAINT   := +policy=1032a

# ------------------------------------------------------------------------------
# Bounds-check bypass gadget
# ------------------------------------------------------------------------------

# The index data is untrusted, the bounds check of the out-of-bounds call
# resolves late, and a wrong-path jump through the table is steered to the
# secret target unless a fence holds it. That target must never be fetched.
GADGET_KNOBS := +untrusted=gz_indices:gz_array_size +slow_resolve=gz_bounds:gz_bounds+4 \
                +slow_len=150 +steer=gz_gadget:gz_steer_end +secret=gz_secret_target \
                +forbid=gz_secret_target:gz_secret_end
GADGET_COVERS := replayed_load_m$(comma)replayed_load_s$(comma)replayed_load_u$(comma)slow_resolve$(comma)secret_jump_seen$(comma)secret_jump_held

$(eval $(call gz_top_test,top_gadget_serial,bounds_gadget,1,$(POLICY_SERIAL) $(GADGET_KNOBS) \
  +require=$(GADGET_COVERS)$(comma)fence_serial_m$(comma)fence_serial_s$(comma)fence_serial_u$(comma)serial_fence_hold))
$(eval $(call gz_top_test,top_gadget_noalloc,bounds_gadget,2,$(POLICY_NOALLOC) $(GADGET_KNOBS) \
  +require=$(GADGET_COVERS)$(comma)fence_noalloc_m$(comma)fence_noalloc_s$(comma)fence_noalloc_u$(comma)fence_serial_m$(comma)no_alloc_load))
$(eval $(call gz_top_test,top_gadget_mixed,bounds_gadget,3,$(POLICY_MIXED) $(GADGET_KNOBS) +uop_ready=50 \
  +require=$(GADGET_COVERS)$(comma)fence_noalloc_m$(comma)fence_serial_s$(comma)fence_noalloc_u))
$(eval $(call gz_top_test,top_gadget_off,bounds_gadget,1,$(POLICY_OFF) +untrusted=gz_indices:gz_array_size \
  +require=replayed_load_m$(comma)replayed_load_u$(comma)taint_matched))

# ------------------------------------------------------------------------------
# Trap arguments
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_trap_args,trap_args,1,+require=trap_arg_taint_s$(comma)trap_arg_taint_m$(comma)fence_noalloc_s$(comma)fence_serial_m$(comma)taint_matched))
$(eval $(call gz_top_test,top_trap_args_interrupt,trap_args,2,+interrupt_rate=20 +uop_ready=60 \
  +require=trap_arg_taint_s$(comma)trap_arg_taint_m$(comma)interrupt_at_head))

# ------------------------------------------------------------------------------
# Landing pads
# ------------------------------------------------------------------------------

# Pads on in M-mode. Jumps resolve within 3 cycles and L2 latencies spread
# from 20 to 200 cycles, so the cold target line after fence.i often returns
# well after the line of its jump, and the target reaches the guard after the
# jump has resolved. Micro-ops commit 150 to 200 cycles after delivery, so
# the jump is still held when its target is released.
$(eval $(call gz_top_test,top_lpad_m,landing_pads,1,+lpad=4 +resolve_max=3 +l2_lat_min=20 +l2_lat_max=200 \
  +commit_min=150 +commit_max=200 +require=lpad_present$(comma)lpad_missing_released$(comma)lpad_released_late$(comma)fence_i))

# ------------------------------------------------------------------------------
# ITLB entries that overlap
# ------------------------------------------------------------------------------

# The first remote page may come through either of its two mappings, which
# hold the same code, so only its physical line is left unchecked.
$(eval $(call gz_top_test,top_itlb_superpage_over_4k,itlb_superpage,1,+sfence_addr=40003000 +stale_ok=40002000:40003000 \
  +require=stale_mapping_code$(comma)sfence_vma_addr$(comma)walk_sv39))
$(eval $(call gz_top_test,top_itlb_global_asid,itlb_global,1,+stale_ok=40002000:40003000 \
  +require=stale_mapping_code$(comma)satp_write$(comma)walk_sv39))

# ------------------------------------------------------------------------------
# Random programs with the policy on
# ------------------------------------------------------------------------------

POLICY_RANDOM := $(POLICY_TAINT) +untrusted_lo=80000000 +untrusted_hi=90000000

$(eval $(call gz_top_test,top_policy_rand_trap_1,rand_trap_1,1,$(POLICY_RANDOM) +require=trap_arg_taint_m$(comma)taint_matched$(comma)replayed_load))
$(eval $(call gz_top_test,top_policy_rand_mixed_2,rand_mixed_2,2,$(POLICY_RANDOM) +uop_ready=40 +pair_resolve=1 +require=taint_matched$(comma)replayed_load))
# The policy writes that come with the random domain switches keep the taint
# sources, so that traps into M-mode still taint their arguments.
$(eval $(call gz_top_test,top_policy_rand_trap_3,rand_trap_3,3,$(POLICY_RANDOM) $(TOP_RANDOM_KNOBS_3) +switch_keep_taint=1 \
  +require=taint_matched$(comma)trap_arg_taint_m))

# The policy profile runs in S-mode with ecalls into M, and gztaintarg adds
# s0 and s1, the bases of its table loads and data loads, to a0 to a7.
POLICY_PROFILE := $(POLICY_RANDOM) +taintarg=3ff00

.SECONDARY: $(foreach seed,1 2,$(addprefix $(TOP_PROGS)/rand_policy_$(seed)/,prog.S prog.elf spike.log symbols.txt))

$(foreach seed,1 2,$(eval $(call gz_top_test,top_policy_rand_policy_$(seed),rand_policy_$(seed),$(seed),\
  $(POLICY_PROFILE) $(TOP_RANDOM_KNOBS_$(seed)) +require=trap_arg_taint_m$(comma)fence_serial_s$(comma)taint_matched)))

# ------------------------------------------------------------------------------
# Throughput with the taint policy on against off
# ------------------------------------------------------------------------------

# gz_taint_ratio: test name, program, figure knobs, and the figure to compare,
# or none for the marked region. Both runs use the figure back end with keyed
# draws and write gzpolicy before the start trap, the first with its reset
# value, so they see the same timing.
define gz_taint_ratio
$(call gz_cmd_test,top_taint_ratio_$(1),\
  $(call gz_sim_cmd,$(ROOT)/$(TOP_TB),tb_gz_ifu,1,+seed=1 +prog=$(ROOT)/$(TOP_PROGS)/$(2) $(TOP_FIGURE) $(3) $(POLICY_OFF)) > off.log 2>&1 ; \
  $(call gz_sim_cmd,$(ROOT)/$(TOP_TB),tb_gz_ifu,1,+seed=1 +prog=$(ROOT)/$(TOP_PROGS)/$(2) $(TOP_FIGURE) $(3) $(POLICY_TAINT)) > on.log 2>&1 ; \
  bash $(ROOT)/dv/top/taint_ratio.sh $(1) off.log on.log $(4))
$(TEST_DIR)/top_taint_ratio_$(1)/result: $(TOP_PROGS)/$(2)/trace.txt $(TOP_PROGS)/$(2)/image.hex
endef

$(eval $(call gz_taint_ratio,straight_line,straight_line,+figure=legacy_ipc +ipc_target=0 +keyed_draws=1,))
$(eval $(call gz_taint_ratio,taint_loop,taint_loop,+figure=legacy_ipc +ipc_target=0 +keyed_draws=1,))

# ------------------------------------------------------------------------------
# Deferred fill
# ------------------------------------------------------------------------------

# These runs bind a probe to the I-cache install port of gz_ifetch, and every
# install must name a line that a committed micro-op came from.
TOP_FILL_TB := dv/top/tb_gz_ifu_fill.f

# gz_fill_test: test name, program, seed, knobs
define gz_fill_test
$(call gz_sim_test,$(1),$(TOP_FILL_TB),tb_gz_ifu,$(3),+seed=$(3) +prog=$(ROOT)/$(TOP_PROGS)/$(2) $(4))
$(TEST_DIR)/$(1)/result: $(TOP_PROGS)/$(2)/trace.txt $(TOP_PROGS)/$(2)/image.hex
endef

FILL_COVERS := icache_install$(comma)deferred_install_checked

$(eval $(call gz_fill_test,top_fill_wrong_path,fill_wrong_path,1,+slow_resolve=gz_wrong_branch:gz_wrong_branch+4 \
  +slow_len=300 +watch_line=gz_cut_next \
  +require=$(FILL_COVERS)$(comma)wrong_path_over_fill_buffer$(comma)watched_line_requested$(comma)mispredict_correct_path))
$(eval $(call gz_fill_test,top_fill_cold_stall,fill_cold_stall,1,+stall_at=gz_cold_start +stall_len=40 \
  +require=$(FILL_COVERS)$(comma)commit_stall))
$(eval $(call gz_fill_test,top_fill_domain_switch,fill_domain_switch,1,+stall_at=gz_switch +stall_len=150 \
  +l2_lat_min=100 +l2_lat_max=140 +require=$(FILL_COVERS)$(comma)commit_stall$(comma)domain_switch_fills_pending))
$(eval $(call gz_fill_test,top_fill_random,rand_mixed_3,3,$(TOP_RANDOM_KNOBS_3) +require=$(FILL_COVERS)))

# P2 overrides on a path that is squashed, from the prediction tests
$(eval $(call gz_fill_test,top_fill_override,squashed_override,1,+require=$(FILL_COVERS)$(comma)mispredict_wrong_path$(comma)btb_train_checked))

# The long wrong path of fill_wrong_path against a run that resolves the same
# branch at the usual delay. The forced run may install no line that the
# other does not.
$(eval $(call gz_cmd_test,top_fill_compare,\
  $(call gz_sim_cmd,$(ROOT)/$(TOP_FILL_TB),tb_gz_ifu,1,+seed=1 +prog=$(ROOT)/$(TOP_PROGS)/fill_wrong_path +slow_resolve=gz_wrong_branch:gz_wrong_branch+4 +slow_len=300 +require=slow_resolve) > forced.log 2>&1 ; \
  $(call gz_sim_cmd,$(ROOT)/$(TOP_FILL_TB),tb_gz_ifu,1,+seed=1 +prog=$(ROOT)/$(TOP_PROGS)/fill_wrong_path) > plain.log 2>&1 ; \
  bash $(ROOT)/dv/top/fill_compare.sh forced.log plain.log))
$(TEST_DIR)/top_fill_compare/result: $(TOP_PROGS)/fill_wrong_path/trace.txt $(TOP_PROGS)/fill_wrong_path/image.hex

# ------------------------------------------------------------------------------
# Fused pair split by a decode correction
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_pair_split_stale,pair_split_stale,1,+require=pair_split_at_block$(comma)fence_i$(comma)snoop_store))

# ------------------------------------------------------------------------------
# Kills past stage T
# ------------------------------------------------------------------------------

# Every top-level run asserts that no front-end kill covers a micro-op past
# stage T. These runs hold micro-ops in the guard and the queue with a slow
# back end while P2 overrides, landing-pad holds, decode corrections and
# micro-op cache rewinds kill younger blocks, and the probe counts the kills
# checked.
$(eval $(call gz_top_test,top_kill_past_taint_override,squashed_override,2,+uop_ready=30 \
  +require=kill_past_taint$(comma)kill_past_taint_correction$(comma)mispredict_wrong_path))
$(eval $(call gz_top_test,top_kill_past_taint_lpad,landing_pads,2,+lpad=4 +resolve_max=3 +uop_ready=40 \
  +require=kill_past_taint$(comma)lpad_present$(comma)lpad_missing_released))
$(eval $(call gz_top_test,top_kill_past_taint_uopc,kill_corr_pair,2,+uop_ready=30 \
  +require=kill_past_taint$(comma)kill_past_taint_correction$(comma)uopc_hit_block))
