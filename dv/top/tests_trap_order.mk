# ==============================================================================
# tests_trap_order.mk: trap order and training after a removed jump
# ==============================================================================

# ------------------------------------------------------------------------------
# Exception at a younger micro-op, then an interrupt at an older one
# ------------------------------------------------------------------------------

# Every U-mode ecall of the sixteen rounds is taken as an exception at the
# micro-op behind it and, 1 to 7 cycles later, as an interrupt at the ecall,
# both into the M handler. The interrupt decides the path, so the handler
# starts with the taint map at the ecall plus the registers of gztaintarg,
# as for any trap from U into M. Every round must reach the case.
TRAP_ORDER_KNOBS   := +trap_order=gz_order_start:gz_order_end +trap_order_min=16
TRAP_ORDER_COVERS  := trap_older_after_younger$(comma)trap_order_handler_checked$(comma)trap_arg_taint_m

$(eval $(call gz_top_test,top_trap_order_taint_1,trap_order_taint,1,$(TRAP_ORDER_KNOBS) \
  +require=$(TRAP_ORDER_COVERS)$(comma)fence_noalloc_m))
$(eval $(call gz_top_test,top_trap_order_taint_2,trap_order_taint,2,$(TRAP_ORDER_KNOBS) \
  +uop_ready=100 +commit_max=4 +resolve_max=4 +require=$(TRAP_ORDER_COVERS)$(comma)fence_noalloc_m))
# The handler loads through a0 first, so its first micro-op is the
# serializing fence of M.
$(eval $(call gz_top_test,top_trap_order_fence_1,trap_order_fence,3,$(TRAP_ORDER_KNOBS) \
  +uop_ready=40 +commit_max=20 +require=$(TRAP_ORDER_COVERS)$(comma)fence_serial_m))
$(eval $(call gz_top_test,top_trap_order_fence_2,trap_order_fence,4,$(TRAP_ORDER_KNOBS) \
  +uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 +require=$(TRAP_ORDER_COVERS)$(comma)fence_serial_m))

# ------------------------------------------------------------------------------
# Jump removed after a resolution to a target that no commit reaches
# ------------------------------------------------------------------------------

# The first instance of the jump at gz_jump in each of the 48 passes resolves
# as a mispredict to gz_target_t1, stays uncommitted and is removed by an
# interrupt 0 to 15 cycles after it is the oldest micro-op held. The handler
# is one mret, which returns to the jump. Only committed jumps train, so no
# later instance of the jump may be predicted to gz_target_t1.
REMOVED_JUMP_KNOBS := +removed_jump=gz_jump +removed_target=gz_target_t1 +removed_handler=gz_removal_handler \
  +removed_min=48 +require=jump_removed_by_trap$(comma)removal_handler_matched$(comma)jump_after_removal_checked

$(eval $(call gz_top_test,top_removed_jump_1,removed_jump,1,$(REMOVED_JUMP_KNOBS)))
$(eval $(call gz_top_test,top_removed_jump_2,removed_jump,2,$(REMOVED_JUMP_KNOBS) +uop_ready=100 +commit_max=4 +resolve_max=4))
$(eval $(call gz_top_test,top_removed_jump_3,removed_jump,3,$(REMOVED_JUMP_KNOBS) +uop_ready=60 +resolve_max=60))
