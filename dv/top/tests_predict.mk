# ==============================================================================
# tests_predict.mk: top-level prediction and micro-op cache tests of gz_ifu
# ==============================================================================

PREDICT_RANDOM := $(foreach profile,predict uopc hotloop,$(foreach seed,1 2 3,rand_$(profile)_$(seed)))

# kernel and marker symbols are read by the testbench
.SECONDARY: $(foreach name,$(PREDICT_RANDOM) flush_hotloop_2,$(addprefix $(TOP_PROGS)/$(name)/,prog.S prog.elf spike.log symbols.txt))

# ------------------------------------------------------------------------------
# Branch-dense random programs
# ------------------------------------------------------------------------------

# Loops, nested and indirect calls, and jump tables whose target changes on
# every pass. The mispredict rates are figures without a target.
PREDICT_KNOBS_1 := +interrupt_rate=5 +csr_rate=5
PREDICT_KNOBS_2 := +uop_ready=40 +l2_ready=40 +walk_ready=40 +l2_rsp=50 +pair_resolve=1
PREDICT_KNOBS_3 := +snoop_rate=20 +switch_rate=10 +resolve_max=60

$(foreach seed,1 2 3,$(eval $(call gz_top_test,top_pred_rand_$(seed),rand_predict_$(seed),$(seed),\
  $(PREDICT_KNOBS_$(seed)) +figure=branch_accuracy +require=ret_predicted$(comma)btb_hit$(comma)mispredict_correct_path)))

# ------------------------------------------------------------------------------
# Directed prediction cases
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_pred_dr1_line_end,dr1_line_end,1,+require=fetch_exception_12$(comma)walk_sv39$(comma)page_cross_translated$(comma)sfence_vma$(comma)btb_hit))
# The 32-entry return stack of U-mode survives the ecall, so each of the four
# recursions must predict at least 28 of its 32 innermost returns, leaving
# room for the returns met before the BTB knows them.
$(eval $(call gz_top_test,top_pred_ras_overflow_trap,ras_overflow_trap,1,+figure=ret_predicted +ret_predicted_min=112 +require=ret_predicted$(comma)btb_hit))
$(eval $(call gz_top_test,top_pred_ras_underflow,ras_underflow,1,+ret_empty=gz_empty_start:gz_empty_end +require=ret_empty_checked$(comma)ret_predicted))
$(eval $(call gz_top_test,top_pred_r2_4_domain_ras,domain_switch_ras,1,+ret_empty=gz_empty_start:gz_empty_end +require=ret_empty_checked$(comma)ret_predicted$(comma)csr_write))
# No probe shows the micro-BTB contents, so this case checks the delivered
# micro-ops only.
$(eval $(call gz_top_test,top_pred_r2_6_squashed_override,squashed_override,1,+require=mispredict_wrong_path$(comma)btb_hit))
$(eval $(call gz_top_test,top_pred_domain_switch,domain_switch_flush,1,+figure=foreign_match +flushed_range=gz_flushed_start:gz_flushed_end +require=flushed_no_foreign$(comma)btb_foreign_match$(comma)btb_hit$(comma)csr_write))

# ------------------------------------------------------------------------------
# Micro-op cache figures (back end always ready)
# ------------------------------------------------------------------------------

# Kernels of 24 to 256 micro-ops carry the 7.2 target, those of 8 to 23
# micro-ops are reported only.
$(eval $(call gz_top_test,top_uopc_ipc_hot_1,rand_hotloop_1,1,$(TOP_FIGURE) +figure=uopc_ipc +require=uopc_kernels_measured))
$(eval $(call gz_top_test,top_uopc_ipc_hot_3,rand_hotloop_3,3,$(TOP_FIGURE) +figure=uopc_ipc +require=uopc_kernels_measured))
# Small kernels carry no bound target, but none may run slower from the cache
# than the same kernel of a second build that flushes the micro-op cache in
# every pass, whose run gives the floor.
$(eval $(call gz_top_test,top_uopc_ipc_small_flushed,flush_hotloop_2,2,$(TOP_FIGURE) +figure=uopc_ipc_figures \
  +uopc_flush_build=1 +uopc_passes_min=32 +require=uopc_kernels_measured))
$(eval $(call gz_top_test,top_uopc_ipc_small,rand_hotloop_2,2,$(TOP_FIGURE) +figure=uopc_ipc_figures \
  +uopc_passes_min=32 +uopc_floor=$(ROOT)/$(TEST_DIR)/top_uopc_ipc_small_flushed/log +require=uopc_kernels_measured))
$(TEST_DIR)/top_uopc_ipc_small/result: $(TEST_DIR)/top_uopc_ipc_small_flushed/result
# The same small kernels must each run a whole pass from the cache by pass
# ceil(24 / L) + 4 and stay on the cache path.
$(eval $(call gz_top_test,top_uopc_ipc_small_reach,rand_hotloop_2,2,$(TOP_FIGURE) +figure=uopc_ipc_figures \
  +uopc_reach_check=1 +uopc_passes_min=32 +require=uopc_kernels_measured))
# Cycles in which the FTQ inside gz_nextpc is full, with the fast-committing
# back end of the throughput runs.
$(eval $(call gz_top_test,top_uopc_ftq_full_stall,rand_hotloop_1,1,$(TOP_FIGURE) +figure=ftq_full_stall +require=uopc_hit_block))
$(eval $(call gz_top_test,top_uopc_mispredict_latency,uopc_mispredict,1,$(TOP_FIGURE) +figure=uopc_latency +require=uopc_hit_block))

# ------------------------------------------------------------------------------
# Directed micro-op cache cases
# ------------------------------------------------------------------------------

# The written line address may be physical, and these programs run code at a
# VA that maps to another physical page, so the committed-code check of writes
# is off for them.
$(eval $(call gz_top_test,top_uopc_dr3_two_spaces,dr3_two_spaces,1,+uopc_write_check=0 +require=uopc_hit_block$(comma)satp_write$(comma)walk_sv39))
$(eval $(call gz_top_test,top_uopc_dr7_fold_alias,dr7_fold_alias,1,+uopc_write_check=0 +require=uopc_hit_block$(comma)btb_hit$(comma)walk_sv39))
$(eval $(call gz_top_test,top_uopc_dr7_btb_alias,dr7_btb_alias,1,+require=uopc_hit_block$(comma)fence_i$(comma)snoop_store$(comma)btb_hit))
$(eval $(call gz_top_test,top_uopc_dr8_cross_loop,dr8_cross_loop,1,$(TOP_FIGURE) +figure=uopc_ipc_figures +require=uopc_kernels_measured$(comma)line_cross))
# The loop of dr8_cross_loop runs 600 times behind a back end that commits
# within 4 cycles. With the default commit delays its lines are seldom written
# into the micro-op cache, so the snoops never meet it streaming.
$(eval $(call gz_top_test,top_uopc_dr8_evict_second,dr8_evict_second,2,+uop_ready=100 +commit_max=4 +resolve_max=4 \
  +snoop_lines=gz_dr8_second:gz_dr8_second+40 +snoop_every=307 +require=snoop_while_streaming$(comma)uopc_hit_block$(comma)line_cross$(comma)periodic_snoop_refetch))
$(eval $(call gz_top_test,top_uopc_r2_1_fused_boundary,fused_boundary,1,+require=uopc_hit_block$(comma)fused))
$(eval $(call gz_top_test,top_uopc_r2_5_cut_block,cut_block,1,+require=uopc_hit_block$(comma)uopc_write_checked$(comma)mispredict_correct_path$(comma)line_cross))
$(eval $(call gz_top_test,top_uopc_icache_evict,icache_evict,1,+require=uopc_hit_block$(comma)uopc_write))
$(eval $(call gz_top_test,top_uopc_snoop_streaming,icache_evict,2,+snoop_lines=gz_evict_loop:gz_evict_loop+40 +snoop_every=251 +require=snoop_while_streaming$(comma)uopc_hit_block$(comma)periodic_snoop_refetch))

# ------------------------------------------------------------------------------
# Micro-op cache random programs
# ------------------------------------------------------------------------------

# Hot loops between cold code, so blocks hit, miss and switch between the two
# paths. Seed 1 adds interrupts and CSR reads, seed 2 a heavy backpressure,
# and seed 3 snoops, slow L2 responses and domain switches.
UOPC_KNOBS_1 := +interrupt_rate=5 +csr_rate=5 +snoop_rate=5
UOPC_KNOBS_2 := +uop_ready=40 +l2_ready=40 +walk_ready=40 +l2_rsp=50 +pair_resolve=1
UOPC_KNOBS_3 := +snoop_rate=40 +l2_lat_max=100 +switch_rate=10

$(foreach seed,1 2 3,$(eval $(call gz_top_test,top_uopc_rand_$(seed),rand_uopc_$(seed),$(seed),\
  $(UOPC_KNOBS_$(seed)) +require=uopc_hit_block$(comma)uopc_write$(comma)mispredict_correct_path)))

# ------------------------------------------------------------------------------
# Reset with patched code in the micro-op cache
# ------------------------------------------------------------------------------

# The reset comes while the patched loop of dr7_btb_alias runs. The memory
# image returns to the unpatched code, so a micro-op cache line kept over the
# reset would deliver the patched micro-ops.
$(eval $(call gz_top_test,top_uopc_reset_after_patch,dr7_btb_alias,1,+reset_pc=hot_loop +reset_count=65 +require=reset_in_traffic$(comma)uopc_hit_block$(comma)fence_i))

# ------------------------------------------------------------------------------
# Block ends and returns on an empty stack
# ------------------------------------------------------------------------------

# These runs also bind the probes of the block end at a second conditional
# and of micro-ops queued past a return predicted on an empty stack, which
# must count none.
TOP_PRED_TB := dv/top/tb_gz_ifu_pred.f

# gz_pred_test: test name, program, seed, knobs
define gz_pred_test
$(call gz_sim_test,$(1),$(TOP_PRED_TB),tb_gz_ifu,$(3),+seed=$(3) +prog=$(ROOT)/$(TOP_PROGS)/$(2) $(4))
$(TEST_DIR)/$(1)/result: $(TOP_PROGS)/$(2)/trace.txt $(TOP_PROGS)/$(2)/image.hex
endef

# The steady loop runs 200 passes after the one that trains the BTB, and at
# most 20 of them may go to the cold start of TAGE.
$(eval $(call gz_pred_test,top_pred_dr6_second_not_taken,dr6_second_not_taken,1,\
  +block_end=gz_dr6_line:gz_dr6_second +block_next=gz_dr6_after +block_min=180 \
  +require=btb_hit$(comma)branch_taken$(comma)mispredict_correct_path$(comma)block_end_checked))
# Of 600 returns on an empty stack, many follow an indirect mispredict in a
# block that the micro-BTB has lost.
$(eval $(call gz_pred_test,top_pred_ras_empty_restart,ras_empty_restart,1,\
  +ret_empty=gz_ret_blocks:gz_ret_blocks_end \
  +require=ret_empty_queued$(comma)ret_empty_first_block$(comma)ret_empty_checked$(comma)mispredict_correct_path))
# Three and four conditionals in a line, with the branch accuracy as a figure.
$(eval $(call gz_top_test,top_pred_cond_dense,pred_cond_dense,1,+figure=branch_accuracy +require=btb_hit$(comma)branch_taken))
