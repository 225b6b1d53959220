# ==============================================================================
# tests_length.mk: call links, empty return stacks and dense conditionals
# ==============================================================================

# ------------------------------------------------------------------------------
# Call links by length
# ------------------------------------------------------------------------------

# A return that is predicted taken while its call's link is on the stack
# must not be mispredicted once it has run twice. The back end counts such
# mispredicts at resolution, by the length of the call that pushed the link,
# and the minimum counts of predicted returns make sure that the calls of
# each length were reached.
LINK_KNOBS := +link_check=1 +figure=branch_accuracy

# c.jalr calls link pc plus 2: 8 such returns and one after a jalr a pass
$(eval $(call gz_top_test,top_len_rvc_calls,len_rvc_calls,1,$(LINK_KNOBS) +link_min_len2=300 +link_min_len4=30 \
  +require=compressed$(comma)ret_predicted))
# fused auipc and jalr calls link pc plus 8, and a pair split by the line
# end links four bytes past its jalr
$(eval $(call gz_top_test,top_len_fused_calls,len_fused_calls,1,$(LINK_KNOBS) +link_min_len8=220 +link_min_len4=35 \
  +require=fused$(comma)ret_predicted))
# 48 cold call sites of each length, which the back end reports
$(eval $(call gz_top_test,top_len_backend_calls,len_backend_calls,1,$(LINK_KNOBS) +link_min_len2=48 +link_min_len4=48 \
  +link_min_len8=48 +require=fused$(comma)compressed$(comma)mispredict_correct_path))
# an auipc ra and a c.jalr ra fuse into a 6-byte call, which links pc plus 6
$(eval $(call gz_top_test,top_len_fused6_call,len_fused6_call,1,$(LINK_KNOBS) +link_min_len6=30 \
  +require=fused$(comma)ret_predicted))
# 96 cold jal calls, which decode corrects
$(eval $(call gz_top_test,top_len_corr_calls,len_corr_calls,1,$(LINK_KNOBS) +link_min_len4=90 \
  +require=direct_jump_checked$(comma)ret_predicted))

# ------------------------------------------------------------------------------
# Returns on an empty stack
# ------------------------------------------------------------------------------

# Every return of the program meets an empty stack, in the first block after
# a mispredict, a trap, a decode correction or a P2 override. Once it has run
# three times (the BTB knows it in both domains of the trap section), it must
# be delivered predicted to its own PC, with nothing younger before the
# redirect.
$(eval $(call gz_top_test,top_empty_ret_restarts,empty_stack_restarts,1,+empty_check=1 +empty_warm=3 +empty_min=400 \
  +require=csr_write$(comma)mispredict_correct_path$(comma)direct_jump_checked))

# Both restart targets of a mispredicted branch open a block whose return on
# an empty stack is a 32-bit jr in the last halfword of its line, so its
# second half is fetched with the next entry. The run must not hang.
$(eval $(call gz_top_test,top_empty_ret_cross,empty_ret_cross,1,+empty_check=1 +empty_warm=3 +empty_min=100 \
  +require=mispredict_correct_path))

# ------------------------------------------------------------------------------
# Dense conditionals
# ------------------------------------------------------------------------------

# Lines of three, four and five conditionals. The accuracy is printed by the
# conditional's place in its line, and a conditional that always goes one way
# must not be mispredicted after eight runs.
$(eval $(call gz_top_test,top_cond_dense,cond_dense,1,+figure=branch_accuracy +cond_slots=1 \
  +require=branch_taken$(comma)compressed))

# ------------------------------------------------------------------------------
# Restart latency into a return on an empty stack
# ------------------------------------------------------------------------------

# R3-5: after each domain switch a chain of returns runs on the empty stack,
# and every mispredict restarts into a block that holds the next return. Its
# first micro-op must come within 12 cycles on decode and 8 from the
# micro-op cache, with 16 restarts of each, and the returns are checked as
# in top_empty_ret_restarts.
$(eval $(call gz_top_test,top_pred_r3_5_empty_switch,r3_5_empty_switch,1,$(TOP_FIGURE) +figure=restart_latency +class_samples_min=16 \
  +empty_check=1 +empty_warm=3 +empty_min=100 +require=csr_write$(comma)mispredict_correct_path))

# As top_pred_r3_5_empty_switch with the domain switched on every eighth pass,
# so that between two switches the chain's blocks are held by the BTB and the
# micro-op cache, and restarts into them are also measured from the cache.
$(eval $(call gz_top_test,top_pred_r3_5_empty_switch_8,r3_5_empty_switch_8,1,$(TOP_FIGURE) +figure=restart_latency +class_samples_min=16 \
  +empty_check=1 +empty_warm=3 +empty_min=100 +require=csr_write$(comma)mispredict_correct_path))

# A line of the micro-op cache built below a call holds a return that falls
# through to the next instruction. After a predictor flush and two domain
# writes the line is hit on an empty stack, and the micro-op cache must stop
# at the return as decode does. Every return on the empty stack is checked.
$(eval $(call gz_top_test,top_empty_ret_uopc_line,uopc_empty_ret,1,+empty_check=1 +empty_warm=0 +empty_min=20 \
  +require=uopc_empty_ret_line$(comma)csr_write))

# Forty compressed returns in the last halfword of their lines, which the BTB
# learns with a length of 2, are rewritten as 4-byte returns that cross into
# the next line. The run must not hang.
$(eval $(call gz_top_test,top_cut_stale_ret_short,stale_ret_short,1,+empty_check=1 +empty_warm=3 +empty_min=40 \
  +require=fence_i))
