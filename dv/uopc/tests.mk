# ==============================================================================
# tests.mk: micro-op cache and merge stage tests
# ==============================================================================

UOPC_TB := dv/uopc/tb_gz_uopc.f

# ------------------------------------------------------------------------------
# Lookups, builds and handover
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,uopc_basic,$(UOPC_TB),tb_gz_uopc,1,+test=basic +seed=1 +blocks=3000))
$(eval $(call gz_sim_test,uopc_backpressure,$(UOPC_TB),tb_gz_uopc,2,+test=backpressure +seed=2 +blocks=3000 +ready_pct=40 +fetch_ready_pct=60 +late_pct=20))
# Lines built at the full decode rate while a lookup starts in most cycles.
$(eval $(call gz_sim_test,uopc_write_rate,$(UOPC_TB),tb_gz_uopc,14,+test=write_rate +seed=14 +blocks=4000 +write_check +commit_delay=20 +inval_permille=30 +ready_pct=100 +fetch_ready_pct=100))
# A line whose I-cache line is dropped while it waits in the write stage.
$(eval $(call gz_sim_test,uopc_write_rate_6,$(UOPC_TB),tb_gz_uopc,6,+test=write_rate +seed=6 +blocks=4000 +write_check +commit_delay=20 +inval_permille=30 +ready_pct=100 +fetch_ready_pct=100))
$(eval $(call gz_sim_test,uopc_hot_loop,$(UOPC_TB),tb_gz_uopc,3,+test=hot_loop +seed=3 +blocks=600 +hot_loop +ready_pct=100 +fetch_ready_pct=100))

# ------------------------------------------------------------------------------
# Squashes, truncation and corrections
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,uopc_flush_kill,$(UOPC_TB),tb_gz_uopc,4,+test=flush_kill +seed=4 +blocks=3000 +flush_permille=10 +kill_permille=20))
$(eval $(call gz_sim_test,uopc_truncate,$(UOPC_TB),tb_gz_uopc,5,+test=truncate +seed=5 +blocks=3000 +flush_permille=40 +clear_permille=20))
# A second flush in the cycle after the first, while the open line waits for
# its cut, at seeds that reach it.
$(eval $(call gz_sim_test,uopc_truncate_4,$(UOPC_TB),tb_gz_uopc,4,+test=truncate +seed=4 +blocks=3000 +flush_permille=40 +clear_permille=20))
$(eval $(call gz_sim_test,uopc_dr3_remap_4,$(UOPC_TB),tb_gz_uopc,4,+test=dr3 +seed=4 +blocks=3000 +remap_permille=30 +fill_pct=5))
$(eval $(call gz_sim_test,uopc_dr3_remap_12,$(UOPC_TB),tb_gz_uopc,12,+test=dr3 +seed=12 +blocks=3000 +remap_permille=30 +fill_pct=5))
$(eval $(call gz_sim_test,uopc_dr3_remap_18,$(UOPC_TB),tb_gz_uopc,18,+test=dr3 +seed=18 +blocks=3000 +remap_permille=30 +fill_pct=5))
$(eval $(call gz_sim_test,uopc_dr7_stale_slot,$(UOPC_TB),tb_gz_uopc,6,+test=dr7 +seed=6 +blocks=3000 +stale_pct=4))
# A block also built by decode commits only after its decoded copy is dropped.
$(eval $(call gz_sim_test,uopc_dual_commit,$(UOPC_TB),tb_gz_uopc,15,+test=dual_commit +seed=15 +blocks=3000 +fast_commit +flush_permille=20 +ready_pct=100 +fetch_ready_pct=100))
$(eval $(call gz_sim_test,uopc_lookup_jump_target,dv/uopc/tb_gz_uopc_lookup.f,tb_gz_uopc_lookup,13,))
# Lines whose upper addresses differ only in bits that fold alike.
$(eval $(call gz_sim_test,uopc_store_identity,dv/uopc/tb_gz_uopc_store.f,tb_gz_uopc_store,16,))

# ------------------------------------------------------------------------------
# Inclusion, flushes and reset
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,uopc_inclusion,$(UOPC_TB),tb_gz_uopc,7,+test=inclusion +seed=7 +blocks=3000 +inval_permille=20 +remap_permille=30 +fill_pct=5))
# The last instruction of the page is 32 bits long and crosses into the next.
$(eval $(call gz_sim_test,uopc_page_cross,$(UOPC_TB),tb_gz_uopc,17,+test=page_cross +seed=17 +blocks=4000 +page_cross +write_check +commit_delay=10 +inval_permille=10))
# A loop of one block that hits on the decode path, whose decoded copies fall
# behind until the FTQ model holds its head.
$(eval $(call gz_sim_test,uopc_page_cross_14,$(UOPC_TB),tb_gz_uopc,14,+test=page_cross +seed=14 +blocks=4000 +page_cross +write_check +commit_delay=10 +inval_permille=10))
$(eval $(call gz_sim_test,uopc_dr3_remap,$(UOPC_TB),tb_gz_uopc,10,+test=dr3 +seed=7 +blocks=3000 +remap_permille=30 +fill_pct=5))
$(eval $(call gz_sim_test,uopc_clear,$(UOPC_TB),tb_gz_uopc,8,+test=clear +seed=8 +blocks=3000 +clear_permille=5 +flush_permille=5))
$(eval $(call gz_sim_test,uopc_reset,$(UOPC_TB),tb_gz_uopc,9,+test=reset +seed=9 +blocks=3000 +resets=3 +flush_permille=5))
$(eval $(call gz_sim_test,uopc_random_s1,$(UOPC_TB),tb_gz_uopc,11,+test=random +seed=11 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +remap_permille=2 +clear_permille=1 +stale_pct=2 +fill_pct=3 +late_pct=10))
$(eval $(call gz_sim_test,uopc_random_s2,$(UOPC_TB),tb_gz_uopc,12,+test=random +seed=12 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +remap_permille=2 +clear_permille=1 +stale_pct=2 +fill_pct=3 +late_pct=10))

# ------------------------------------------------------------------------------
# Merge stage
# ------------------------------------------------------------------------------

# Cuts at a return on an empty stack, from the block order push to the cycle
# the first packet or lane of the block is taken.
$(eval $(call gz_sim_test,uopc_merge_cut,dv/uopc/tb_gz_merge.f,tb_gz_merge,16,+seed=16 +cycles=20000 +cut_permille=40))

# ------------------------------------------------------------------------------
# Block ends from stale BTB entries
# ------------------------------------------------------------------------------

# A block behind an instruction that crosses into its line and predicted to
# end inside that instruction, a block stopped at a branch predicted not taken
# with a wrong length or at an instruction that is no branch, and both in
# random traffic.
# Every line of the ghost test but the last ends with an instruction that
# crosses into the next. The ghost block loops in cache mode here, and its
# decode path is reached by uopc_stale_end_random and the aligner tests.
$(eval $(call gz_sim_test,uopc_stale_end_ghost,$(UOPC_TB),tb_gz_uopc,24,+test=stale_end +seed=24 +blocks=4000 +ghost_pct=60 +ghost_decode_min=0 +cross_lines))
# A ghost block behind a block that hit on the decode path and ends with a
# crossing instruction, whose correction comes as that block's micro-ops
# are all delivered. The back-end model keeps the commit pointer on the
# block until the next one delivers a micro-op.
$(eval $(call gz_sim_test,uopc_stale_end_ghost_18,$(UOPC_TB),tb_gz_uopc,18,+test=stale_end +seed=18 +blocks=4000 +ghost_pct=60 +ghost_decode_min=0 +cross_lines))
$(eval $(call gz_sim_test,uopc_stale_end_stop,$(UOPC_TB),tb_gz_uopc,20,+test=stale_end +seed=20 +blocks=4000 +stop_pct=10))
$(eval $(call gz_sim_test,uopc_stale_end_random,$(UOPC_TB),tb_gz_uopc,19,+test=random +seed=19 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +ghost_pct=48 +stop_pct=8 +late_pct=10))
# The random traffic of uopc_stale_end_random in a program whose lines all
# end with a crossing instruction, at seeds where the same race is reached.
$(eval $(call gz_sim_test,uopc_stale_end_random_cross_4,$(UOPC_TB),tb_gz_uopc,4,+test=random +seed=4 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +ghost_pct=48 +stop_pct=8 +late_pct=10 +cross_lines))
$(eval $(call gz_sim_test,uopc_stale_end_random_cross_15,$(UOPC_TB),tb_gz_uopc,15,+test=random +seed=15 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +ghost_pct=48 +stop_pct=8 +late_pct=10 +cross_lines))
$(eval $(call gz_sim_test,uopc_stale_end_random_cross_19,$(UOPC_TB),tb_gz_uopc,19,+test=random +seed=19 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +ghost_pct=48 +stop_pct=8 +late_pct=10 +cross_lines))

# ------------------------------------------------------------------------------
# Snoops and drops in the cycle a block is taken
# ------------------------------------------------------------------------------

# A snoop, or a drop of every I-cache line, in the cycle that a decode block
# of the named line is taken, after which the code of that line changes.
$(eval $(call gz_sim_test,uopc_snoop_accept,$(UOPC_TB),tb_gz_uopc,21,+test=snoop_accept +seed=21 +blocks=4000 +hazard=snoop +hazard_gap=40 +require=uopc_snoop_same_cycle))
$(eval $(call gz_sim_test,uopc_drop_accept,$(UOPC_TB),tb_gz_uopc,22,+test=drop_accept +seed=22 +blocks=4000 +hazard=drop +hazard_gap=40 +require=uopc_drop_same_cycle))
# Random traffic with snoops and drops of random lines, half of them of the
# line of the block taken in the same cycle.
$(eval $(call gz_sim_test,uopc_snoop_random_23,$(UOPC_TB),tb_gz_uopc,23,+test=random +seed=23 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +late_pct=10 +snoop_permille=10 +drop_permille=3 +require=uopc_snoop_same_cycle$(comma)uopc_drop_same_cycle))
$(eval $(call gz_sim_test,uopc_snoop_random_25,$(UOPC_TB),tb_gz_uopc,25,+test=random +seed=25 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +late_pct=10 +snoop_permille=10 +drop_permille=3 +require=uopc_snoop_same_cycle$(comma)uopc_drop_same_cycle))
$(eval $(call gz_sim_test,uopc_snoop_random_26,$(UOPC_TB),tb_gz_uopc,26,+test=random +seed=26 +blocks=4000 +ready_pct=70 +flush_permille=8 +kill_permille=10 +inval_permille=8 +stale_pct=2 +late_pct=10 +snoop_permille=10 +drop_permille=3 +require=uopc_snoop_same_cycle$(comma)uopc_drop_same_cycle))
