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
$(eval $(call formal_job,bank,k-induction,12, \
  p3_bank_no_overflow p3_bank_bound))
$(eval $(call formal_job,tags,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/tags.sby), \
  p2_live_tag_owned p2_issue_free_tag))
$(eval $(call formal_job,space,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/space.sby), \
  p3_write_in_read p3_progress_falls))

# The writer and banks follow one byte, with helper invariants that close the induction. The
# proof counts only if the reach job shows that the byte can land at all under its assumptions.
FORMAL_WRITER := p3_writer_byte_place p3_writer_byte_once p3_writer_byte_lands \
  writer_stage_kept writer_queue_kept writer_map_kept writer_blocks_owned writer_open_kept \
  writer_follow_kept writer_carry_kept
$(eval $(call formal_job,writer,k-induction,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/writer.sby),$(FORMAL_WRITER)))
$(eval $(call formal_job,reach_write,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_write.sby),reach_write))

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

$(eval $(call formal_job,release_wait,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/release_wait.sby), \
  p5_head_grant_bound))

# Bounded checks of the whole top, and how deep their stages lie. The checks on tag links, space
# and ownership count only if a read request is reached.
FORMAL_TOP_DEPTH := $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/top.sby)
FORMAL_INNER := p3_cpl_ready_held p3_bank_writer_rate p3_space_progress_held p4_pool_release_owned \
  p5_release_zero_first \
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

# Bounded checks of the splitter's cuts and reservations. The first descriptor of two reads ends
# at step 18, and the checks count only if the reach job finds it within the depth.
FORMAL_SPLIT := p1_cut_owned p1_cut_in_order p1_cut_framed p1_cut_bounds p1_cut_queue_fit \
  p3_reserve_beats p3_reserve_covers p3_reserve_kept
$(eval $(call formal_job,split,bounded,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/split.sby),$(FORMAL_SPLIT)))
$(eval $(call formal_job,reach_cut,reach,$(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_cut.sby),reach_cut))

.PHONY: formal
formal:
	@rm -f $(addprefix $(RESULTS)/,$(FORMAL_CHECKS))
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_PARALLEL) $(FORMAL_JOBS) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_request $(FORMAL_INNER) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_cut $(FORMAL_SPLIT) || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_write $(FORMAL_WRITER) || true
	@$(SUMMARIZE) formal $(RESULTS) $(KNOWN_FAILURES) $(FORMAL_CHECKS)

# Checks outside CI, which take far longer than make formal is given. The splitter's full request
# address is checked as deep as its other properties, and its first reissue is sent at step 25. The
# byte check runs from the start after the enables, which rests on the init job, and again from
# reset, where the byte first leaves at step 52.
# The splitter's reservations, reissues and cut bounds are proved by k-induction over invariants
# of its state. Each group of invariants is proved in one job and assumed in the jobs that need
# it, so the six jobs count only together. The front job does not finish within the time of
# make formal, so the proof runs here and make formal keeps the bounded check.
FORMAL_SPLIT_INDUCT := split_inv_order split_inv_front split_inv_cut p3_reserve_beats \
  p3_reserve_covers p3_reserve_kept p3_reissue_same p1_cut_bounds
FORMAL_SPLIT_JOBS := split_order:split_inv_order split_front:split_inv_front split_cut:split_inv_cut \
  split_reserve:p3_reserve_beats,p3_reserve_covers,p3_reserve_kept split_reissue:p3_reissue_same \
  split_bounds:p1_cut_bounds

FORMAL_FULL_TIMEOUT ?= 5400
FORMAL_OUTER := p1_byte_once
FORMAL_FULL_CHECKS := formal_reach_cut formal_p1_cut_address formal_reach_reissue \
  formal_init_state_planted formal_reach_output formal_p1_byte_once formal_reach_deep formal_byte_deep \
  $(addprefix formal_,$(FORMAL_SPLIT_INDUCT))

.PHONY: formal-full
formal-full:
	@rm -f $(addprefix $(RESULTS)/,$(FORMAL_FULL_CHECKS))
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory formal-reach_cut formal-init || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/split_address.sby $(FORMAL_WORK)/split_address $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) bounded $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/split_address.sby) \
	  p1_cut_address || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_cut p1_cut_address || true
	@for job in $(FORMAL_SPLIT_JOBS); do \
	  $(FORMAL_RUN) $(FORMAL_DIR)/$${job%%:*}.sby $(FORMAL_WORK)/$${job%%:*} $(RESULTS) \
	    $(FORMAL_FULL_TIMEOUT) k-induction 1 $$(echo $${job#*:} | tr , ' ') || true; \
	done
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_order $(filter-out split_inv_order,$(FORMAL_SPLIT_INDUCT)) || true
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_front $(filter-out split_inv_order split_inv_front \
	  p3_reissue_same,$(FORMAL_SPLIT_INDUCT)) || true
	@$(FORMAL_RUN) --needs $(RESULTS) split_inv_cut p3_reserve_beats p3_reserve_covers p3_reserve_kept \
	  p1_cut_bounds || true
	@$(FORMAL_RUN) --needs $(RESULTS) p3_reserve_beats p1_cut_bounds || true
	@$(FORMAL_RUN) --needs $(RESULTS) p3_reissue_same p1_cut_bounds || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/reach_reissue.sby $(FORMAL_WORK)/reach_reissue $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) reach $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_reissue.sby) \
	  reach_reissue || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/reach_deep.sby $(FORMAL_WORK)/reach_deep $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) reach $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_deep.sby) \
	  reach_output || true
	@sed 's/formal_reach_output/formal_reach_deep/' $(RESULTS)/formal_reach_output \
	  > $(RESULTS)/formal_reach_deep 2>/dev/null || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/byte_deep.sby $(FORMAL_WORK)/byte_deep $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) bounded $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/byte_deep.sby) \
	  $(FORMAL_OUTER) || true
	@sed 's/formal_p1_byte_once/formal_byte_deep/' $(RESULTS)/formal_p1_byte_once \
	  > $(RESULTS)/formal_byte_deep 2>/dev/null || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_deep byte_deep || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/reach_output.sby $(FORMAL_WORK)/reach_output $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) reach $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/reach_output.sby) \
	  reach_output || true
	@$(FORMAL_RUN) $(FORMAL_DIR)/byte.sby $(FORMAL_WORK)/byte $(RESULTS) \
	  $(FORMAL_FULL_TIMEOUT) bounded $(shell sed -n 's/^depth //p' $(FORMAL_DIR)/byte.sby) \
	  $(FORMAL_OUTER) || true
	@$(FORMAL_RUN) --needs $(RESULTS) init_state_planted $(FORMAL_OUTER) reach_output || true
	@$(FORMAL_RUN) --needs $(RESULTS) reach_output $(FORMAL_OUTER) || true
	@$(SUMMARIZE) formal-full $(RESULTS) $(KNOWN_FAILURES) $(FORMAL_FULL_CHECKS)
