# ==============================================================================
# tests_probe2.mk: failing seeds of the top-level seed sweep
# ==============================================================================

# ------------------------------------------------------------------------------
# L2 error on a line that fails every response
# ------------------------------------------------------------------------------

# The knobs of top_dr5_l2_error at seed 7. The line at prefetch_run fails its
# first beat in a prefetch on the wrong path, and the demand fetch after the
# redirect must still deliver that window with an access fault.
$(eval $(call gz_top_test,top_probe_l2_error_window_7,l2_error_lines,7,+l2_err_first=gz_err_start:gz_err_end \
  +l2_err_first2=gz_prefetch_start:gz_prefetch_end +l2_err_line=prefetch_run \
  +require=l2_error_first_request$(comma)l2_error_fault$(comma)l2_error_retry))
