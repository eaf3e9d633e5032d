BUILD_DIR ?= build
FORMAL_BUILD ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(shell nproc)
FORMAL_SRC := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_SBY := $(sort $(wildcard $(FORMAL_SRC)/*.sby))

# Planted faults: each edit is made in a copy of one RTL file in the build
# folder, and the fault task of its proof must then fail.
FORMAL_FAULTS := live_owner pending_delete_visible write_in_lookup_slot drain_cut_short \
	commit_early owner_is_generation root_pending_any_generation root_flip_drops_pending \
	policy_pending_any_generation policy_discard_keeps_dirty acl_owner_at_compare acl_stash_always_committed \
	buddy_no_merge buddy_split_drops_half buddy_largest_first buddy_count_picked_order

live_owner_SBY := em_flags
live_owner_FILE := rtl/dmt_em_engine.sv
live_owner_EDIT := s/lookup_committed_s2 <= lookup_committed_s1;/lookup_committed_s2 <= lookup_parity_s1;/; \
	s/(lookup_committed_s3),/(lookup_committed_s3 == bundle_em_flag_parity),/

pending_delete_visible_SBY := em_flags
pending_delete_visible_FILE := rtl/dmt_pkg.sv
pending_delete_visible_EDIT := s/FLAGS_PENDING_DELETE: return !lookup_committed;/FLAGS_PENDING_DELETE: return lookup_committed;/

write_in_lookup_slot_SBY := em_flags
write_in_lookup_slot_FILE := rtl/dmt_slot_arbiter.sv
write_in_lookup_slot_EDIT := s/assign arb_maint_ready = !lookup_grant;/assign arb_maint_ready = 1'b1;/

drain_cut_short_SBY := bundle_gen
drain_cut_short_FILE := rtl/dmt_bundle_ctrl.sv
drain_cut_short_EDIT := s/drain_count_q <= DRAIN_COUNT_W'(DRAIN_CYCLES - 1);/drain_count_q <= DRAIN_COUNT_W'(DRAIN_CYCLES - 11);/

commit_early_SBY := bundle_gen
commit_early_FILE := rtl/dmt_bundle_ctrl.sv
commit_early_EDIT := s/assign commit_point = commit_stage_q.COMMIT_DELAY-1.;/assign commit_point = commit_stage_q[COMMIT_DELAY-2];/

owner_is_generation_SBY := bundle_gen
owner_is_generation_FILE := rtl/dmt_bundle_ctrl.sv
owner_is_generation_EDIT := s/owner_parity_q <= !generation_q.0.;/owner_parity_q <= generation_q[0];/

root_pending_any_generation_SBY := lpm_roots
root_pending_any_generation_FILE := rtl/dmt_lpm_root_table.sv
root_pending_any_generation_EDIT := s/^      (lookup_parity_s1 == bundle_lpm_flag_parity);/      1'b1;/

root_flip_drops_pending_SBY := lpm_roots
root_flip_drops_pending_FILE := rtl/dmt_lpm_root_table.sv
root_flip_drops_pending_EDIT := s/root_lane_q.root.  <= !root_lane_q.root.;/root_lane_q[root]  <= root_lane_q[root];/

policy_pending_any_generation_SBY := miss_policy
policy_pending_any_generation_FILE := rtl/dmt_seq_slot.sv
policy_pending_any_generation_EDIT := s/generation_stage.ENGINE_STAGE..0. == bundle_seq_flag_parity) ?/1'b1) ?/

policy_discard_keeps_dirty_SBY := miss_policy
policy_discard_keeps_dirty_FILE := rtl/dmt_bundle_ctrl.sv
policy_discard_keeps_dirty_EDIT := s/end else if (table_write || walk_done) begin/end else if (table_write || sweep_end) begin/

acl_owner_at_compare_SBY := acl_flags
acl_owner_at_compare_FILE := rtl/dmt_acl_control.sv
acl_owner_at_compare_EDIT := s/assign lookup_memory_committed_s4 = lookup_committed_s4;/assign lookup_memory_committed_s4 = lookup_parity_s2 == bundle_acl_flag_parity;/

acl_stash_always_committed_SBY := acl_flags
acl_stash_always_committed_FILE := rtl/dmt_acl_control.sv
acl_stash_always_committed_EDIT := s/assign lookup_stash_committed_s2  = lookup_committed_s2;/assign lookup_stash_committed_s2  = 1'b1;/

buddy_no_merge_SBY := buddy_blocks
buddy_no_merge_FILE := rtl/dmt_buddy_alloc.sv
buddy_no_merge_EDIT := s/reach = reach \&\& (lpm_order_t'(j) < compute_order || compute_buddy_free.j.);/reach = reach \&\& lpm_order_t'(j) < compute_order;/

buddy_split_drops_half_SBY := buddy_blocks
buddy_split_drops_half_FILE := rtl/dmt_buddy_alloc.sv
buddy_split_drops_half_EDIT := s/alloc_split_q.m. <= lpm_order_t'(m) >= alloc_order_q \&\& lpm_order_t'(m) < alloc_pick_q;/alloc_split_q[m] <= 1'b0;/

buddy_largest_first_SBY := buddy_blocks
buddy_largest_first_FILE := rtl/dmt_buddy_alloc.sv
buddy_largest_first_EDIT := s/for (int m = ORDERS - 1; m >= 0; m--) begin/for (int m = 0; m < ORDERS; m++) begin/

buddy_count_picked_order_SBY := buddy_blocks
buddy_count_picked_order_FILE := rtl/dmt_buddy_alloc.sv
buddy_count_picked_order_EDIT := s/LPM_FREE_COUNT_W'(1) << alloc_order_q :/LPM_FREE_COUNT_W'(1) << alloc_pick_q :/

# A proof may have a limit of its own, which takes the place of FORMAL_TIMEOUT
# for its tasks. The allocator's prove task takes 2 to 8 minutes on the shared
# machine, by its load.
buddy_blocks_TIMEOUT := 1200

formal_timeout = $(or $($(1)_TIMEOUT),$(FORMAL_TIMEOUT))

# one sby task: $(1) file, $(2) task, $(3) work folder, $(4) limit; sets result and seconds
define formal_run
	start=$$(date +%s); rc=0; \
	timeout --kill-after=30 $(4) sby -f -d $(3) $(1) $(2) > $(3).log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	  result=TIMEOUT; \
	else \
	  result=$$(awk '{ print $$1; exit }' $(3)/status 2>/dev/null || true); \
	  result=$${result:-ERROR}; \
	fi
endef

.PHONY: formal formal-faults $(addprefix formal-fault-,$(FORMAL_FAULTS))

# Every task of every proof but the fault tasks, FORMAL_JOBS at a time.
# Anything but PASS fails, and so does a task that leaves no result.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; targets=""; \
	for file in $(FORMAL_SBY); do \
	  name=$$(basename $$file .sby); \
	  tasks=$$(sby --dumptasks $$file | grep -v '^fault$$' || true); \
	  if [ -z "$$tasks" ]; then echo "formal: $$file has no task"; status=1; fi; \
	  for task in $$tasks; do \
	    rm -f $(FORMAL_BUILD)/$$name-$$task.result; \
	    targets="$$targets formal-task-$$name--$$task"; \
	  done; \
	done; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $$targets || true; \
	for target in $$targets; do \
	  id=$${target#formal-task-}; id=$${id/--/-}; \
	  if [ ! -f $(FORMAL_BUILD)/$$id.result ]; then \
	    echo "formal: $$id left no result"; status=1; continue; \
	  fi; \
	  read -r result seconds < $(FORMAL_BUILD)/$$id.result; \
	  echo "formal: $${id/-/ } $$result in $$seconds s"; \
	  if [ "$$result" != PASS ]; then \
	    grep -h -E 'failed assertion|unreached cover|ERROR' $(FORMAL_BUILD)/$$id.log | head -5 || true; \
	    status=1; \
	  fi; \
	done; \
	echo "formal: wall time $$(( $$(date +%s) - start )) s with $(FORMAL_JOBS) jobs"; \
	if [ $$status -ne 0 ]; then echo "formal: failed, logs in $(FORMAL_BUILD)" >&2; exit 1; fi; \
	echo "formal: passed"

# one task, named proof--task
formal-task-%:
	@id=$*; name=$${id%%--*}; task=$${id#*--}; dir=$(FORMAL_BUILD)/$$name-$$task; \
	$(call formal_run,$(FORMAL_SRC)/$$name.sby,$$task,$$dir,$(call formal_timeout,$(firstword $(subst --, ,$*)))); \
	echo "$$result $$seconds" > $$dir.result

formal-faults: $(addprefix formal-fault-,$(FORMAL_FAULTS))

$(addprefix formal-fault-,$(FORMAL_FAULTS)): formal-fault-%:
	@mkdir -p $(FORMAL_BUILD)/fault-$*
	@dir=$(FORMAL_BUILD)/fault-$*; copy=$$dir/$(notdir $($*_FILE)); \
	sed -e "$($*_EDIT)" $($*_FILE) > $$copy; \
	if cmp -s $$copy $($*_FILE); then echo "fault $*: the edit matched nothing"; exit 1; fi; \
	sed -e 's#^$($*_FILE)$$#'"$$copy"'#' $(FORMAL_SRC)/$($*_SBY).sby > $$dir/check.sby; \
	$(call formal_run,$$dir/check.sby,fault,$$dir/run,$(call formal_timeout,$($*_SBY))); \
	if [ "$$result" = FAIL ]; then \
	  echo "fault $*: caught in $$seconds s," \
	    "$$(grep -h -o 'failed assertion.*' $$dir/run.log | head -1 | sed -e 's/ at [^ ]*//')"; \
	else \
	  echo "fault $*: $$result, not caught (see $$dir/run.log)"; exit 1; \
	fi
