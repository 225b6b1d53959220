# ==============================================================================
# tests_replay.mk: replayed loads across a second redirect
# ==============================================================================

# The load at gz_replay_load reads the untrusted word, and every clear-taint
# load on a wrong path is reported as well. Fences are serializing in M-mode,
# so the load through the replayed value needs one.
REPLAY_KNOBS := +policy=1032a +untrusted=gz_replay_secret:gz_replay_secret_end

# ------------------------------------------------------------------------------
# Second redirect between the mistaint and the replayed load
# ------------------------------------------------------------------------------

# An interrupt, an exception that retries the head, or a refetch after the
# head comes 1 to 6 cycles after the mistaint of a correct-path load, and the
# load must still be delivered tainted when it is fetched again.
$(eval $(call gz_top_test,top_replay_interrupt,replay_redirect,1,$(REPLAY_KNOBS) +replay_redirect=interrupt \
  +require=replayed_load$(comma)fence_serial_m))
$(eval $(call gz_top_test,top_replay_retry,replay_redirect,2,$(REPLAY_KNOBS) +replay_redirect=retry \
  +require=replayed_load$(comma)fence_serial_m))
$(eval $(call gz_top_test,top_replay_refetch,replay_redirect,3,$(REPLAY_KNOBS) +replay_redirect=refetch \
  +require=replayed_load$(comma)fence_serial_m))

# The branch resolves late, so the load on its taken path is reported first,
# and the mispredict follows the mistaint by 1 to 6 cycles. The correct path
# fetches the load into the same position again.
$(eval $(call gz_top_test,top_replay_mispredict,replay_redirect,4,$(REPLAY_KNOBS) +replay_redirect=mispredict \
  +slow_resolve=gz_replay_branch:gz_replay_branch+4 +slow_len=150 +require=mispredict_correct_path$(comma)slow_resolve))

# Micro-ops commit 20 to 60 cycles after delivery, so the trusted load of the
# pass is still held when the untrusted one is reported, and it is reported
# 1 to 6 cycles later.
$(eval $(call gz_top_test,top_replay_mistaint,replay_redirect,5,$(REPLAY_KNOBS) +replay_redirect=mistaint \
  +commit_min=20 +commit_max=60 +require=replayed_load$(comma)fence_serial_m))

# ------------------------------------------------------------------------------
# Loads into x0
# ------------------------------------------------------------------------------

# Both loads of each pass read the untrusted word into x0. Their replays must
# be tainted, or the loads are reported again on every fetch and never commit.
$(eval $(call gz_top_test,top_mistaint_x0,mistaint_x0,1,+untrusted=gz_x0_secret:gz_x0_secret_end \
  +replay_x0_min=8 +require=replayed_load))
$(eval $(call gz_top_test,top_mistaint_x0_interrupt,mistaint_x0,2,+untrusted=gz_x0_secret:gz_x0_secret_end \
  +interrupt_rate=20 +replay_x0_min=8 +require=replayed_load$(comma)interrupt_at_head))
