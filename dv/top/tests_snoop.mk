# ==============================================================================
# tests_snoop.mk: code rewritten by another agent under a hot loop
# ==============================================================================

# The back end is always ready and commits within 4 cycles, as in the
# throughput runs, so the loop runs from the micro-op cache between the
# mispredicts that restart it at the rewritten line.
SNOOP_BACKEND := +uop_ready=100 +commit_max=4 +resolve_max=4
SNOOP_COVERS  := rewrite$(comma)rewrite_new_delivered$(comma)rewrite_checked_cache$(comma)snoop_at_decode_fetch

# ------------------------------------------------------------------------------
# Snoop in the cycle that fetch takes a block of the line
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_snoop_accept_timed,snoop_accept,1,$(SNOOP_BACKEND) +rewrite_site=gz_rewrite_site \
  +rewrite_timed=1 +rewrite_decode=1 +rewrite_gap_min=300 +rewrite_gap_max=900 +require=$(SNOOP_COVERS)))

# ------------------------------------------------------------------------------
# Rewrites at drawn gaps, untimed
# ------------------------------------------------------------------------------

$(foreach seed,1 2 3,$(eval $(call gz_top_test,top_snoop_accept_sweep_$(seed),snoop_accept,$(seed),$(SNOOP_BACKEND) \
  +rewrite_site=gz_rewrite_site +rewrite_gap_min=150 +rewrite_gap_max=900 +require=$(SNOOP_COVERS))))
