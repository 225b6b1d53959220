# ==============================================================================
# tests_xlate.mk: top-level translation tests of gz_ifu
# ==============================================================================

# ------------------------------------------------------------------------------
# Walks
# ------------------------------------------------------------------------------

# Four-level walks to 4 KiB leaves and to a 512 GiB leaf, and a page fault on
# an address that is not canonical in Sv48.
$(eval $(call gz_top_test,top_sv48_fetch,sv48_fetch,1,+require=walk_sv48$(comma)walk_level_0$(comma)walk_level_3$(comma)fetch_exception_12))

# Both walks read a second-level entry outside memory.
$(eval $(call gz_top_test,top_walk_access_fault,walk_access_fault,1,+require=walk_access_fault$(comma)fetch_exception_1$(comma)walk_sv39))
