# ==============================================================================
# tests_review.mk: review cases of page crossing, empty stacks and FTQ reuse
# ==============================================================================

# ------------------------------------------------------------------------------
# FTQ index reuse behind a cached block
# ------------------------------------------------------------------------------

# A mispredict restarts into a block of one micro-op that hits in the micro-op
# cache, and 32 more such blocks follow, each a jump across a line end. The
# back end commits every micro-op one cycle after it takes it, so an index
# comes round while the decode path still holds its copy of the block.
$(eval $(call gz_top_test,top_reuse_passed_copy,reuse_chain,1,+uop_ready=100 +commit_min=1 +commit_max=1 +resolve_max=2 \
  +require=ftq_index_reused_in_flight$(comma)uopc_hit_block$(comma)mispredict_correct_path$(comma)line_cross))

# ------------------------------------------------------------------------------
# Returns on an empty stack
# ------------------------------------------------------------------------------

# Branch-dense sites commit one after another, so BTB training reads meet the
# lookups of blocks whose return on the empty stack P0 predicts. In the first
# run branches resolve within 2 cycles and commits trail by 12 to 20, so
# restarts predict new returns while older blocks still train. The probe of
# micro-ops queued past such a return must count none, as in every test.
$(eval $(call gz_top_test,top_empty_ret_btb_train,btb_train_empty,1,+uop_ready=100 +commit_min=12 +commit_max=20 +resolve_max=2 \
  +require=ret_empty_queued$(comma)ret_empty_beside_training$(comma)mispredict_correct_path))
$(eval $(call gz_top_test,top_empty_ret_btb_train_2,btb_train_empty,2,\
  +require=ret_empty_queued$(comma)ret_empty_beside_training$(comma)mispredict_correct_path))

# Every pass restarts into a block whose 4-byte return on the empty stack
# crosses the line end, and the run must not hang.
$(eval $(call gz_top_test,top_empty_ret_cross_restart,ret_cross_restart,1,\
  +require=ret_empty_queued$(comma)mispredict_correct_path$(comma)line_cross))
$(eval $(call gz_top_test,top_empty_ret_cross_restart_fast,ret_cross_restart,2,$(TOP_FIGURE) \
  +require=ret_empty_queued$(comma)mispredict_correct_path$(comma)line_cross))

# ------------------------------------------------------------------------------
# Blocks whose line crosses a page
# ------------------------------------------------------------------------------

# The kernel of xpage_loop holds a 32-bit instruction across a page boundary,
# and its figure is held to 7.2 where its bound allows.
$(eval $(call gz_top_test,top_xpage_hot_loop,xpage_loop,1,$(TOP_FIGURE) +uopc_write_check=0 +figure=uopc_ipc \
  +require=uopc_kernels_measured$(comma)page_cross_translated))
# Between the runs of the loop satp changes to another ASID whose tables map
# the second page to other code, without sfence.vma. The reference model
# translates every delivered instruction through the satp of its trace line.
$(eval $(call gz_top_test,top_xpage_remap,xpage_loop,2,+uopc_write_check=0 \
  +require=satp_write$(comma)uopc_hit_block$(comma)page_cross_translated))
$(eval $(call gz_top_test,top_xpage_remap_fast,xpage_loop,3,$(TOP_FIGURE) +uopc_write_check=0 \
  +require=satp_write$(comma)uopc_hit_block$(comma)page_cross_translated))
# Every mispredict restarts into the last line of a page, whose block ends in
# a 32-bit instruction across the boundary. A restart served from the micro-op
# cache must deliver within 8 cycles.
$(eval $(call gz_top_test,top_xpage_restart_latency,xpage_restart,1,$(TOP_FIGURE) +figure=uopc_latency \
  +require=uopc_hit_block$(comma)page_cross_translated$(comma)mispredict_correct_path))
