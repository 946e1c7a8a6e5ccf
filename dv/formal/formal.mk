# Formal proofs of the formal build
#
# Included by the top Makefile. Each job is one SymbiYosys run, and every property it checks gets
# its own verdict in $(RESULTS). Four jobs run at once.

FORMAL_DIR := dv/formal
FORMAL_WORK := $(WORK)/formal
# Run up to four jobs at once, but no more than there are cores. A job's limit is wall time, so it
# leaves room for a machine shared with the tests.
FORMAL_TIMEOUT ?= 900
FORMAL_PARALLEL ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
FORMAL_RUN := $(FORMAL_DIR)/run_proof.sh
FORMAL_SOURCES := $(wildcard $(FORMAL_DIR)/*.sv $(FORMAL_DIR)/*.sby) $(FORMAL_RUN)

# $(call formal_job,JOB,KIND,DEPTH,PROPERTIES[,TIMEOUT])
define formal_job
.PHONY: formal-$(1)
formal-$(1):
	@$(FORMAL_RUN) $(FORMAL_DIR)/$(1).sby $(FORMAL_WORK)/$(1) $(RESULTS) $(or $(5),$(FORMAL_TIMEOUT)) \
	  $(2) $(3) $(4)

FORMAL_JOBS += formal-$(1)
FORMAL_CHECKS += $(addprefix formal_,$(4))
endef

FORMAL_JOBS :=
FORMAL_CHECKS :=

# Unit proofs
$(eval $(call formal_job,pool,k-induction,8, \
  p4_pool_owned_once p4_pool_queue_bound p4_pool_take_unowned))
# The block pool's owner map, with users that free only what their reads hold. It takes the free
# pool's invariants from the pool job.
$(eval $(call formal_job,blocks,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/blocks.sby), \
  p4_block_free_owned p4_pool_release_owned blocks_held_owned blocks_in_use_held))
$(eval $(call formal_job,bank,k-induction,12, \
  p3_bank_no_overflow p3_bank_bound))
$(eval $(call formal_job,tags,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/tags.sby), \
  p2_live_tag_owned p2_issue_free_tag))
$(eval $(call formal_job,space,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/space.sby), \
  p3_write_in_read p3_progress_falls))

# The writer and banks follow one byte, with helper invariants that close the induction. The
# proof counts only if the reach jobs show that the byte can land at all under its assumptions,
# both from a bank's queue and through its bypass. It takes from the writer_free job that no
# write is left for a freed block, so it counts only if that job passes.
FORMAL_WRITER := p3_writer_byte_place p3_writer_byte_once p3_writer_byte_lands \
  writer_stage_kept writer_queue_kept writer_map_kept writer_blocks_owned writer_open_kept \
  writer_follow_kept writer_carry_kept
FORMAL_WRITER_FREE := p3_writer_free_clean p3_writer_report_written p3_writer_report_lanes \
  writer_report_kept writer_track_kept writer_release_kept
$(eval $(call formal_job,writer,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/writer.sby),$(FORMAL_WRITER)))
# It needs about 290 s of CPU, which a loaded machine stretches past the common limit.
FORMAL_WRITER_FREE_TIMEOUT ?= 1800
$(eval $(call formal_job,writer_free,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/writer_free.sby),$(FORMAL_WRITER_FREE),$(FORMAL_WRITER_FREE_TIMEOUT)))
$(eval $(call formal_job,reach_write,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_write.sby),reach_write))
$(eval $(call formal_job,reach_write_bypass,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_write_bypass.sby),reach_write_bypass))

# The completion ready is proved on the whole top, whose induction needs only the units'
# initialization flags
$(eval $(call formal_job,ready,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/ready.sby), \
  p3_cpl_ready_kept ready_units_done))

# The release order is proved by induction over a shadow of the stream lists, whose ties to the
# list registers, the link RAM and the fetch pipeline are proved in the same job. The grant bound
# is checked to a fixed depth instead.
FORMAL_RELEASE_ORDER := p1_read_beats_once p1_read_order p1_grant_queue_order \
  release_list_counted release_list_window release_list_fetch release_list_links release_list_tail \
  release_list_apart release_list_head release_list_append release_list_pop release_turn_onehot \
  release_track_first release_track_second release_track_order release_queue_placed
$(eval $(call formal_job,release_order,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/release_order.sby), \
  $(FORMAL_RELEASE_ORDER)))

# The egress is proved by induction over its grant intake, job queue, token stages and output
# queue, against the beats that every stream is owed
FORMAL_EGRESS := p1_eg_beat_granted p1_eg_grant_framed eg_info_kept_a eg_reads_kept_a \
  eg_ends_kept_a eg_jobs_kept_a eg_lookup_kept_a eg_next_kept_a eg_out_counted_a \
  eg_owed_counted_a eg_follow_placed_a
# It needs about 150 s of CPU, which a loaded machine stretches well past the common limit.
FORMAL_EGRESS_TIMEOUT ?= 1800
$(eval $(call formal_job,egress,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/egress.sby), \
  $(FORMAL_EGRESS),$(FORMAL_EGRESS_TIMEOUT)))

# The bytes in the egress's beats are followed by a bounded check, which counts only if its reach
# job finds a followed byte on the output within the same depth
$(eval $(call formal_job,egress_byte,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/egress_byte.sby), \
  p1_eg_byte_placed,$(FORMAL_EGRESS_TIMEOUT)))
$(eval $(call formal_job,reach_egress_byte,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_egress_byte.sby), \
  reach_eg_byte))

$(eval $(call formal_job,release_wait,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/release_wait.sby), \
  p5_head_grant_bound))

# Bounded checks of the whole top, and how deep their stages lie. The checks on tag links, space
# and ownership count only if a read request is reached.
FORMAL_TOP_DEPTH := $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/top.sby)
FORMAL_INNER := p3_cpl_ready_held p3_bank_writer_rate p3_space_progress_held p4_pool_release_owned \
  p4_pool_release_read p3_writer_end_idle p3_writer_free_reported p5_release_zero_first \
  p2_tags_release_linked p2_tags_free_linked p2_tags_quar_linked p2_tags_quar_end_linked \
  p2_tags_quar_waiting p2_tags_issue_taken p2_tags_slot_free_done p2_tags_slot_free_owner \
  p2_tags_reset_drained p2_tags_reset_doom_soon p2_tags_reset_issue_doomed p2_reset_tags_doomed

$(eval $(call formal_job,top,bounded,$(FORMAL_TOP_DEPTH),$(FORMAL_INNER)))
$(eval $(call formal_job,reach_request,reach,$(FORMAL_TOP_DEPTH),reach_request))

# The byte check follows the symbolic byte to the output, which takes far longer than make formal
# is given, so it runs in make formal-full only. Its start state after initialization and the
# enables is proved here, with the ports closed during initialization. Credit returns during
# initialization are checked from reset in a job of their own, so that a failure there cannot
# leave the state check undecided.
$(eval $(call formal_job,init,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/init.sby), \
  init_state_planted init_ports_closed))
$(eval $(call formal_job,init_credits,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/init_credits.sby), \
  init_credits_ignored))

# The byte check of make formal starts once the harness has sent the read of one fixed descriptor,
# a state that init_read proves. It counts only if that state holds and its reach job finds the
# byte on the output within the same depth. Each of the two byte jobs needs up to about 180 s of
# CPU, which a loaded machine stretches well past the common limit.
FORMAL_BYTE_TIMEOUT ?= 1800
$(eval $(call formal_job,init_read,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/init_read.sby), \
  init_read_planted))
$(eval $(call formal_job,reach_read,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_read.sby), \
  reach_read,$(FORMAL_BYTE_TIMEOUT)))
$(eval $(call formal_job,byte_read,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/byte_read.sby), \
  p1_byte_once,$(FORMAL_BYTE_TIMEOUT)))

# Bounded checks of the splitter's cut order. The first descriptor of two reads ends at step 18,
# and the checks count only if the reach job finds it within the depth.
FORMAL_SPLIT := p1_cut_owned p1_cut_in_order p1_cut_framed p1_cut_queue_fit p1_cut_desc_off
$(eval $(call formal_job,split,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/split.sby),$(FORMAL_SPLIT)))
$(eval $(call formal_job,reach_cut,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_cut.sby),reach_cut))

# The splitter's reservations, read lanes, reissues and cut bounds are proved by k-induction over
# invariants of its state. Each group of invariants is proved in one job and assumed in the jobs
# that rest on it, so a check passes only when every group under it has passed.
FORMAL_SPLIT_ORDER := split_inv_order
FORMAL_SPLIT_TRACK := split_inv_track
FORMAL_SPLIT_FRONT := split_inv_front split_inv_front_lanes
FORMAL_SPLIT_CUT := split_inv_cut split_inv_cut_lanes
FORMAL_SPLIT_QUEUES := p3_reserve_beats p3_reserve_covers p3_reserve_kept p3_reserve_issued \
  p1_cut_start_lane p1_cut_end_beat split_inv_queues split_inv_collect split_inv_ready split_inv_copy \
  split_inv_queue_lanes split_inv_issued
FORMAL_SPLIT_SLOTS := p3_reissue_same split_inv_slots split_inv_flight split_inv_reissue
FORMAL_SPLIT_BOUNDS := p1_cut_bounds split_inv_bounds
$(eval $(call formal_job,split_order,k-induction,2,$(FORMAL_SPLIT_ORDER)))
$(eval $(call formal_job,split_track,k-induction,2,$(FORMAL_SPLIT_TRACK)))
$(eval $(call formal_job,split_front,k-induction,2,$(FORMAL_SPLIT_FRONT)))
$(eval $(call formal_job,split_cut,k-induction,2,$(FORMAL_SPLIT_CUT)))
$(eval $(call formal_job,split_reserve,k-induction,2,$(FORMAL_SPLIT_QUEUES)))
$(eval $(call formal_job,split_reissue,k-induction,2,$(FORMAL_SPLIT_SLOTS)))
$(eval $(call formal_job,split_bounds,k-induction,2,$(FORMAL_SPLIT_BOUNDS)))

# The first reissue is sent at step 25, and the reissue rule counts only if it is reached
$(eval $(call formal_job,reach_reissue,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_reissue.sby),reach_reissue))

.PHONY: formal
formal:
	@rm -f $(addprefix $(RESULTS)/,$(FORMAL_CHECKS))
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_PARALLEL) $(FORMAL_JOBS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_request $(FORMAL_INNER) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_cut $(FORMAL_SPLIT) || true
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_order $(FORMAL_SPLIT_TRACK) $(FORMAL_SPLIT_FRONT) \
	  $(FORMAL_SPLIT_CUT) $(FORMAL_SPLIT_QUEUES) $(FORMAL_SPLIT_SLOTS) $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_track $(FORMAL_SPLIT_FRONT) $(FORMAL_SPLIT_CUT) \
	  $(FORMAL_SPLIT_QUEUES) $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_front $(FORMAL_SPLIT_CUT) $(FORMAL_SPLIT_QUEUES) \
	  $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_cut $(FORMAL_SPLIT_QUEUES) $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) p3_reissue_same $(FORMAL_SPLIT_QUEUES) $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) p3_reserve_beats $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_cut $(FORMAL_SPLIT_ORDER) $(FORMAL_SPLIT_TRACK) \
	  $(FORMAL_SPLIT_FRONT) $(FORMAL_SPLIT_CUT) $(FORMAL_SPLIT_QUEUES) $(FORMAL_SPLIT_BOUNDS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_reissue $(FORMAL_SPLIT_SLOTS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_write $(FORMAL_WRITER) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_write_bypass $(FORMAL_WRITER) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_write $(FORMAL_WRITER_FREE) || true
	@$(FORMAL_RUN) --needs $(RESULTS) p3_writer_free_clean $(FORMAL_WRITER) || true
	@$(FORMAL_RUN) --needs $(RESULTS) init_read_planted p1_byte_once reach_read || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_read p1_byte_once || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_eg_byte p1_eg_byte_placed || true
	@$(SUMMARIZE) formal $(RESULTS) $(KNOWN_FAILURES) $(FORMAL_CHECKS)

# Checks outside CI, which take far longer than make formal is given. The splitter's full request
# address is checked as deep as its other properties. The byte check runs from the start after the
# enables, which rests on the init job, and again from reset, where the byte first leaves at step
# 52. Both jobs report p1_byte_once, so each verdict is moved to the name of its job, which leaves
# the name p1_byte_once to make formal.
# The egress byte check runs one step deeper, where a byte carried in the residue first leaves,
# and by induction over helper invariants that assume the egress job's.
FORMAL_FULL_TIMEOUT ?= 5400
# The splitter's cut order is proved by k-induction over a mark that every read carries from its
# pick to the issue port. The lengths job proves the order group again with its own group, each
# part of the walk rests on the lengths and on every part as it was one cycle earlier, and the
# cut properties rest on all of them, so these jobs count only together. The parts that compare
# addresses run a second time with the full request address, for p1_cut_address.
FORMAL_CUT_PARTS := split_lengths:split_inv_lengths split_links:split_inv_links \
  split_count:split_inv_count split_held:split_inv_held split_stages:split_inv_stages \
  split_queued:split_inv_queued split_backend:split_inv_backend \
  split_held_address:split_inv_held_address split_stages_address:split_inv_stages_address \
  split_queued_address:split_inv_queued_address split_backend_address:split_inv_backend_address
FORMAL_CUT_WALK := split_inv_links split_inv_count split_inv_held split_inv_stages \
  split_inv_queued split_inv_backend
FORMAL_CUT_WALK_ADDRESS := split_inv_links split_inv_count split_inv_held_address \
  split_inv_stages_address split_inv_queued_address split_inv_backend_address
FORMAL_CUT_ORDER := p1_cut_owned p1_cut_in_order p1_cut_framed p1_cut_queue_fit
FORMAL_CUT_CHECKS := $(foreach job,$(FORMAL_CUT_PARTS),$(lastword $(subst :, ,$(job)))) \
  $(FORMAL_CUT_ORDER)

FORMAL_OUTER := p1_byte_once
FORMAL_EGRESS_BYTE_INDUCT := eg_byte_read_kept_a eg_byte_jobs_kept_a eg_byte_placed_a \
  eg_byte_out_kept_a eg_byte_residue_kept_a eg_byte_fetch_kept_a eg_byte_token_kept_a \
  eg_byte_order_kept_a eg_byte_intake_kept_a
FORMAL_FULL_CHECKS := formal_reach_cut formal_p1_cut_address \
  formal_reach_eg_byte_across formal_egress_byte_across formal_egress_byte_induct \
  formal_init_state_planted formal_reach_enable formal_byte_enable formal_reach_deep formal_byte_deep \
  $(addprefix formal_,$(FORMAL_CUT_CHECKS))
# $(call formal_rename,LABEL,NAME)
formal_rename = sed 's/formal_$(1)/formal_$(2)/' $(RESULTS)/formal_$(1) > $(RESULTS)/formal_$(2) 2>/dev/null; \
  rm -f $(RESULTS)/formal_$(1)

.PHONY: formal-full
formal-full:
	@rm -f $(addprefix $(RESULTS)/,$(FORMAL_FULL_CHECKS))
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory formal-reach_cut formal-init formal-egress || true
	@for job in $(FORMAL_CUT_PARTS); do \
	  $(FORMAL_RUN) $(FORMAL_DIR)/$${job%%:*}.sby $(FORMAL_WORK)/$${job%%:*} $(RESULTS) \
	    $(FORMAL_FULL_TIMEOUT) k-induction 2 $${job#*:} || true; \
	done
	@$(FORMAL_RUN) $(FORMAL_DIR)/split_tiling.sby $(FORMAL_WORK)/split_tiling $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) k-induction 2 $(FORMAL_CUT_ORDER) || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/split_tiling_address.sby $(FORMAL_WORK)/split_tiling_address \
	  $(RESULTS) $(FORMAL_FULL_TIMEOUT) k-induction 2 p1_cut_address || true
	@for part in split_inv_lengths $(FORMAL_CUT_WALK); do \
	  $(FORMAL_RUN) --needs $(RESULTS) $$part $(FORMAL_CUT_WALK) $(FORMAL_CUT_ORDER) || true; \
	done
	@for part in split_inv_lengths $(FORMAL_CUT_WALK_ADDRESS); do \
	  $(FORMAL_RUN) --needs $(RESULTS) $$part $(FORMAL_CUT_WALK_ADDRESS) p1_cut_address || true; \
	done
	@$(FORMAL_RUN) --needs $(RESULTS) reach_cut $(FORMAL_CUT_ORDER) p1_cut_address || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/reach_egress_across.sby $(FORMAL_WORK)/reach_egress_across $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) reach $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_egress_across.sby) \
	  reach_eg_byte_across || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/egress_byte_across.sby $(FORMAL_WORK)/egress_byte_across $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) bounded $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/egress_byte_across.sby) \
	  p1_eg_byte_placed || true
	@$(call formal_rename,p1_eg_byte_placed,egress_byte_across) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_eg_byte_across egress_byte_across || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/egress_byte_induct.sby $(FORMAL_WORK)/egress_byte_induct $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) k-induction $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/egress_byte_induct.sby) \
	  p1_eg_byte_placed $(FORMAL_EGRESS_BYTE_INDUCT) || true
	@$(call formal_rename,p1_eg_byte_placed,egress_byte_induct) || true
	@$(FORMAL_RUN) --needs $(RESULTS) eg_follow_placed_a egress_byte_induct \
	  $(FORMAL_EGRESS_BYTE_INDUCT) || true
	@$(FORMAL_RUN) --needs $(RESULTS) p1_eg_grant_framed egress_byte_induct \
	  $(FORMAL_EGRESS_BYTE_INDUCT) || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/reach_deep.sby $(FORMAL_WORK)/reach_deep $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) reach $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_deep.sby) \
	  reach_output || true
	@$(call formal_rename,reach_output,reach_deep) || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/byte_deep.sby $(FORMAL_WORK)/byte_deep $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) bounded $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/byte_deep.sby) \
	  $(FORMAL_OUTER) || true
	@$(call formal_rename,p1_byte_once,byte_deep) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_deep byte_deep || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/reach_enable.sby $(FORMAL_WORK)/reach_enable $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) reach $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_enable.sby) \
	  reach_output || true
	@$(call formal_rename,reach_output,reach_enable) || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/byte_enable.sby $(FORMAL_WORK)/byte_enable $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) bounded $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/byte_enable.sby) \
	  $(FORMAL_OUTER) || true
	@$(call formal_rename,p1_byte_once,byte_enable) || true
	@$(FORMAL_RUN) --needs $(RESULTS) init_state_planted byte_enable reach_enable || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_enable byte_enable || true
	@$(SUMMARIZE) formal-full $(RESULTS) $(KNOWN_FAILURES) $(FORMAL_FULL_CHECKS)
