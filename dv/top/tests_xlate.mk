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

# ------------------------------------------------------------------------------
# satp written while the next page is walked
# ------------------------------------------------------------------------------

# Walks take 120 to 160 cycles, so the walk of the page after each satp write
# is still outstanding when the write reaches the head. The back end then
# changes satp at once and sends the refetch 1 to 4 (or 1 to 40) cycles
# later. Four of the eight writes leave the next block waiting in F0, and
# four a crossing window.
SATP_KNOBS := +walk_lat_min=120 +walk_lat_max=160 +satp_walk_min=8

$(eval $(call gz_top_test,top_satp_held_1,satp_held,1,$(SATP_KNOBS) +satp_lead=4 +require=satp_write$(comma)walk_sv39$(comma)sfence_vma))
$(eval $(call gz_top_test,top_satp_held_2,satp_held,2,$(SATP_KNOBS) +satp_lead=40 +require=satp_write$(comma)walk_sv39$(comma)sfence_vma))
