# ==============================================================================
# tests.mk: aligner unit testbench tests
# ==============================================================================

ALIGN_TB_F := dv/align/tb_gz_align.f

# random code, redirects, partial kills, faults and resets under backpressure
$(eval $(call gz_sim_test,align_random_s1,$(ALIGN_TB_F),tb_gz_align,1,+mode=random))
$(eval $(call gz_sim_test,align_random_s2,$(ALIGN_TB_F),tb_gz_align,2,+mode=random))
$(eval $(call gz_sim_test,align_random_s3,$(ALIGN_TB_F),tb_gz_align,3,+mode=random))
$(eval $(call gz_sim_test,align_random_high_base,$(ALIGN_TB_F),tb_gz_align,4,+mode=random +base=1))
$(eval $(call gz_sim_test,align_random_stall,$(ALIGN_TB_F),tb_gz_align,5,+mode=random +ready=30 +gap=50 +resets=4))
$(eval $(call gz_sim_test,align_random_redirects,$(ALIGN_TB_F),tb_gz_align,6,+mode=random +flush=30 +kill=30 +access=40))

# instructions that straddle a page with a fault on either half
$(eval $(call gz_sim_test,align_page_cross_fault_second_half,$(ALIGN_TB_F),tb_gz_align,7,+mode=pagecross))
$(eval $(call gz_sim_test,align_page_cross_fault_stall,$(ALIGN_TB_F),tb_gz_align,8,+mode=pagecross +ready=40 +gap=40))

# throughput with no backpressure
$(eval $(call gz_sim_test,align_ipc_rv32,$(ALIGN_TB_F),tb_gz_align,9,+mode=ipc32))
$(eval $(call gz_sim_test,align_ipc_rvc,$(ALIGN_TB_F),tb_gz_align,10,+mode=ipcrvc))

# the FTQ head passes blocks whose windows are still on their way, as after a
# micro-op cache delivery, and later kills cover them by age
$(eval $(call gz_sim_test,align_passed_blocks,$(ALIGN_TB_F),tb_gz_align,16,+mode=random +pass=100 +kill=30))
$(eval $(call gz_sim_test,align_passed_blocks_stall,$(ALIGN_TB_F),tb_gz_align,17,+mode=random +pass=100 +kill=30 +ready=30 +gap=40))

# a new block takes the FTQ index of a passed block whose copy is still on its
# way, with fetch up to 40 windows ahead of straight-line code
$(eval $(call gz_sim_test,align_passed_index_reuse,$(ALIGN_TB_F),tb_gz_align,19,+mode=straight +pass=300 +kill=20 +ready=30 +gap=0 +flush=1 +fault_pages=0 +access=0 +ahead=40 +reuses=100))

# partial kills that name the block of a fetch fault after the aligner stops
$(eval $(call gz_sim_test,align_fault_stop_kill,$(ALIGN_TB_F),tb_gz_align,18,+mode=random +stop_kill=200 +access=60 +cycles=60000))

# cuts after a return on an empty stack, inside a line and across its end
$(eval $(call gz_sim_test,align_cut,$(ALIGN_TB_F),tb_gz_align,21,+mode=random +cut=300))
$(eval $(call gz_sim_test,align_cut_stall,$(ALIGN_TB_F),tb_gz_align,22,+mode=random +cut=300 +ready=30 +gap=40))

# a rewind kills an entry that the micro-op cache delivered while a younger
# decode-path block leaves the first half of a divw at the aligner; the
# entry is fetched again from halfword 0 and from halfword 3 of its line
$(eval $(call gz_sim_test,align_skip_kill_carry,$(ALIGN_TB_F),tb_gz_align,23,+mode=skip_carry +skip_half=0))
$(eval $(call gz_sim_test,align_skip_kill_carry_mid,$(ALIGN_TB_F),tb_gz_align,24,+mode=skip_carry +skip_half=3))

# fetch changes between the decode path and the micro-op cache at random,
# and partial kills name blocks that the aligner never received
$(eval $(call gz_sim_test,align_skip_random,$(ALIGN_TB_F),tb_gz_align,25,+mode=random +skip=300 +kill=60 +skip_kills=50))
$(eval $(call gz_sim_test,align_skip_random_stall,$(ALIGN_TB_F),tb_gz_align,26,+mode=random +skip=300 +kill=60 +ready=30 +gap=40 +skip_kills=50))
$(eval $(call gz_sim_test,align_skip_fault_stop_kill,$(ALIGN_TB_F),tb_gz_align,27,+mode=random +skip=300 +stop_kill=200 +access=60 +cycles=60000 +skip_kills=30))
$(eval $(call gz_sim_test,align_skip_cut,$(ALIGN_TB_F),tb_gz_align,28,+mode=random +skip=300 +cut=300 +kill=30 +skip_kills=20))

# block ends from stale BTB entries: inside the instruction begun in the block
# before, and at a branch predicted not taken with a wrong kind, length or offset
$(eval $(call gz_sim_test,align_stale_end,$(ALIGN_TB_F),tb_gz_align,23,+mode=random +stale_end=30))
$(eval $(call gz_sim_test,align_stale_end_stall,$(ALIGN_TB_F),tb_gz_align,24,+mode=random +stale_end=30 +ready=30 +gap=40 +kill=30 +pass=100))

# a partial kill refetches the block behind a crossing instruction that A1 has
# already picked, and the new prediction ends that block at its first halfword
$(eval $(call gz_sim_test,align_stale_end_refetch,$(ALIGN_TB_F),tb_gz_align,25,+mode=random +stale_end=30 +ready=30 +gap=40 +kill=30 +pass=100 +late_cross=1))

# the block behind a crossing instruction that has gone out is killed and
# predicted again before its first window reaches A0, at least 10 times with
# an end inside that instruction
$(eval $(call gz_sim_test,align_stale_end_rekill,$(ALIGN_TB_F),tb_gz_align,41,+mode=random +stale_end=30 +kill=30 +rekill=100 +cycles=200000 +late_cross=10))
$(eval $(call gz_sim_test,align_stale_end_rekill_passed,$(ALIGN_TB_F),tb_gz_align,30,+mode=random +stale_end=30 +kill=30 +rekill=100 +pass=100 +pass_corr +ready=30 +gap=40 +cycles=200000 +late_cross=10))

# lanes of a passed block leave after the head frees its index, and a new
# block at that index then starts again at offset 0
$(eval $(call gz_sim_test,align_passed_index_reuse_order,$(ALIGN_TB_F),tb_gz_align,16,+mode=straight +pass=300 +kill=20 +ready=30 +gap=0 +flush=1 +fault_pages=0 +access=0 +ahead=40 +reuses=100))

# the head passes blocks whose correction has not been raised or is being
# sent, so that the corrected instruction is picked in the cycle the head
# passes its block or the one before; at least 50 corrected instructions of
# passed blocks go out and 20 blocks are passed as their correction is sent,
# and no such correction may be sent
$(eval $(call gz_sim_test,align_passed_correction,$(ALIGN_TB_F),tb_gz_align,31,+mode=random +pass=100 +pass_corr +kill=30 +passed_corrs=50 +sent_corrs=20))
$(eval $(call gz_sim_test,align_passed_correction_stale,$(ALIGN_TB_F),tb_gz_align,32,+mode=random +pass=100 +pass_corr +kill=30 +stale_end=30 +ready=30 +gap=40 +passed_corrs=50 +sent_corrs=20))
