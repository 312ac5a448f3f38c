TOP_CPP := $(sort $(wildcard dv/top/*.cpp dv/harness/*.cpp))
TOP_SV := dv/top/rrm_top_backdoor.sv
TOP_DEPS := $(wildcard dv/top/*.h dv/harness/*.h)

TOP_TESTS := quiet:1 main_path:1 four_page_types:2 four_page_types:7 back_to_back_hits:3 hit_worse:4 \
	erase_race:5 untrusted_clamp:6 trust_miscorrection:1 trust_miscorrection:2 random:11 random:12 random:14 random:15 \
	invalidate_outstanding:1 invalidate_outstanding:2 faults:21 faults:22 faults_plan:25 \
	late_decodes:31 late_decodes:32 stuck_channel:41 stuck_channel:42 abort_deadline:51 abort_deadline:52 deadlines:53 deadlines:54 \
	table_commit:61 registers:71 reset_traffic:81 reset_traffic:82 reset_traffic:84 first_cycle:91 \
	restore:95 restore_both_banks:96 latency:101 latency_quiet:103 throughput:111
TOP_LEAN_TESTS := --lean quiet:2 main_path:1 random:13 invalidate_outstanding:3 faults:23 registers:72 reset_traffic:83 first_cycle:92 \
	latency:102 latency_quiet:104 throughput:112 random_valley:17 valley_paths:1 valley_paths:2 valley_clamp:1 valley_interrupts:1 \
	valley_hit_worse:1 valley_steering:1 valley_steering_timeout:1 valley_steering_interrupts:1 \
	valley_steering_reset:1 valley_start:1 valley_start_timeout:1 known:recovery_short:1 valley_accuracy_short:1 \
	valley_accuracy_whole_short:1 warm_cache_short:1
TOP_MEASURE_TESTS := latency_full:201 throughput:202
TOP_TESTS += soft_one_cw:1 soft_two_cw:2 soft_four_cw:3 soft_slots:4 soft_op_timeout:5 soft_op_timeout:6 \
	soft_bad_packets:7 soft_late_decode:8 soft_missed_deadline:9 soft_abort_wait:10 soft_abort_sense:11 \
	soft_abort_readout:12 soft_abort_refine:13 soft_deadline_wait:14 soft_deadline_sense:15 \
	soft_deadline_readout:16 soft_deadline_refine:17 soft_backpressure:18 soft_reset:19 soft_ingress:20 \
	llr_bound:21 llr_bound:22 xor_rebuild:31 xor_slverr:32 xor_decerr:33 xor_engines:34 xor_abort:35 \
	xor_deadline:36 xor_erase:37 xor_no_stripe:38 xor_reset:39 health_depth:41 health_confidence:42 \
	health_overflow:43 health_irq:44 health_reload:45 registers_soft:46 soft_lost_senses:121 \
	soft_refine_timeout:122 soft_refine_order:123 soft_xor_axi:124
TOP_TESTS += soft_sense_repeat:1 soft_sense_repeat:8 soft_sense_repeat:17 soft_sense_repeat:37 soft_sense_repeat:112 \
	soft_sense_lost_first:1 soft_sense_lost_first:30 soft_sense_order:2 soft_sense_order:5 soft_sense_index_high:3 \
	soft_sense_index_high:5 soft_sense_index_high:10 health_die_unknown:1 xor_member_lookups:1 \
	xor_member_lookups:6 xor_slow_member:1 xor_slow_member:6 xor_member_deadline:1 xor_member_deadline:6 \
	health_parity:1 health_parity:2 soft_release_race:1 soft_release_race:3 \
	soft_release_race:4 soft_release_race:12 soft_abort_sense_race:1 soft_abort_sense_race:3 \
	soft_abort_sense_race:12 soft_deadline_sense_race:1 soft_deadline_sense_race:3 soft_deadline_sense_race:5 \
	soft_deadline_sense_race:8 soft_deadline_sense_race:12 soft_deadline_split_readout:1 \
	soft_deadline_split_readout:2 soft_deadline_split_readout:3 xor_late_member:1 xor_late_member:2 \
	soft_lost_second_slot:1 soft_lost_second_slot:2 soft_drain_span:1 soft_drain_span:2 soft_drain_span_twice:3 \
	soft_drain_span_twice:4 soft_drain_span_raise:4 soft_drain_span_raise:7 soft_drain_span_after:6 \
	soft_drain_span_after:9 soft_abort_hard_end:1 soft_abort_hard_end:2
TOP_LEAN_TESTS += lean_ladder:51 registers_soft:52 health_die_unknown:2 health_parity:3
TOP_TESTS += decode_foreign_context:1
TOP_LEAN_TESTS += decode_foreign_context:2
TOP_TESTS += decode_before_status:1 decode_before_status:2 decode_before_status:3
TOP_LEAN_TESTS += decode_before_status:4 decode_before_status:5 decode_before_status:6
TOP_TESTS += interp_offsets:3 interp_zones:1 interp_writes:1 interp_review:1 interp_two_zones:1 interp_stale:1 \
	interp_reset:1 interp_latency:1 interp_parity:1
TOP_LEAN_TESTS += interp_offsets:2 interp_zones:2 interp_writes:4 interp_review:2 interp_two_zones:2 \
	interp_stale:2 interp_reset:2 interp_latency:2 interp_parity:2
TOP_TESTS += edge_offsets:1 edge_clamp:1 edge_confirm:1 edge_eligible_die:1 edge_writes:1 edge_reset:1 \
	edge_latency:1 edge_clamp_inverted:1
TOP_LEAN_TESTS += edge_offsets:2 edge_clamp:2 edge_confirm:2 edge_eligible_die:2 edge_writes:2 edge_reset:2 \
	edge_latency:2 edge_clamp_inverted:2
TOP_TESTS += temp_offsets:1 temp_term_extremes:1 temp_writes:1 temp_bank_commit:1 temp_relearn:1 \
	temp_hot_clamp:1 temp_confirm:1 temp_mid_traffic:1 temp_eligible_die:1 temp_latency:1
TOP_LEAN_TESTS += temp_offsets:2 temp_term_extremes:2 temp_writes:2 temp_bank_commit:2 temp_relearn:2 \
	temp_hot_clamp:2 temp_confirm:2 temp_mid_traffic:2 temp_eligible_die:2 temp_latency:2
TOP_TESTS += temp_invalidate:1 temp_xor_members:1
TOP_LEAN_TESTS += temp_invalidate:2
TOP_TESTS += soft_stale_wrong_length:1 soft_stale_wrong_length:2 soft_stale_wrong_length:5
TOP_TESTS += soft_senses_write:1 soft_senses_write:2 soft_senses_write:3
TOP_TESTS += soft_invalidate:1 soft_invalidate:2 soft_error_drain:1 soft_error_drain:2 \
	soft_read_count_lost_status:1 soft_read_count_lost_status:2
TOP_TESTS += faults_plan:1011
TOP_LEAN_TESTS += random_valley:1026
TOP_LEAN_TESTS += warm_cache_profile_short:1
TOP_LEAN_TESTS += warm_cache_temp_short:1
# The dispatcher model's random packets. dispatch_faults asks for 100 reads that end OK, which
# four times the plan's fault rates do not leave (see the known-issues list).
TOP_TESTS += dispatch_wide:1 dispatch_random:1 known:dispatch_faults:1
TOP_LEAN_TESTS += dispatch_wide:2 dispatch_random:2
TOP_MEASURE_TESTS += soft_ingress_full:1
# The recovery, valley and warm-cache figures count passes before soft read and XOR
# recovery, which the lean build leaves out.
TOP_MEASURE_LEAN_TESTS := --lean recovery:1 valley_accuracy:1 valley_first_pass:1 warm_cache:1 table_recovery:1 \
	warm_cache_profile:1 warm_cache_profile_flat:1 warm_cache_profile_spread:1 warm_cache_profile_spread_flat:1 \
	warm_cache_temp:1 warm_cache_temp_flat:1
TOP_TESTS += plane_groups:1 plane_groups:2 plane_singles:1 plane_commit:1 plane_config:1 plane_open_leave:1 \
	plane_abort_reuse:1 plane_invalidate:1 plane_member_bound:1 plane_slots:1 plane_restore:1 plane_two_groups:1 \
	plane_group_faults:1 plane_reset:1 plane_soft_member:1 plane_xor_member:1 plane_random:1 plane_random:2 \
	plane_random:3 plane_random_faults:1 plane_random_faults:2 plane_latency:1 plane_throughput:1
TOP_LEAN_TESTS += plane_groups:3 plane_singles:2 plane_commit:2 plane_config:2 plane_open_leave:2 plane_abort_reuse:2 \
	plane_invalidate:2 plane_member_bound:2 plane_slots:2 plane_restore:2 plane_two_groups:2 plane_group_faults:2 \
	plane_reset:2 plane_random:4 plane_random_faults:3 plane_latency:2 plane_throughput:2 warm_cache_planes_short:1
TOP_MEASURE_TESTS += plane_latency_full:1 plane_throughput:3
TOP_MEASURE_LEAN_TESTS += warm_cache_planes:1 warm_cache_planes_wide:1

TOP_TESTS += syndrome_first_pass:1
TOP_LEAN_TESTS += syndrome_first_pass:2
TOP_TESTS += latency_behind_first:1 latency_behind_first:2 latency_behind_first_low:1 latency_behind_host:1 \
	latency_behind_host_low:1
TOP_LEAN_TESTS += latency_behind_first:3 latency_behind_first:4 latency_behind_first_low:2 latency_behind_host:2 \
	latency_behind_host_low:2
TOP_TESTS += soft_refine_slverr:1
TOP_LEAN_TESTS += valley_repeat:1 valley_repeat:2 valley_repeat_interrupts:1
TOP_TESTS += valley_repeat_soft:1 valley_repeat_interrupts:2
TOP_LEAN_TESTS += valley_repeat_invalidate_data:1
TOP_TESTS += valley_repeat_invalidate_data:2
TOP_LEAN_TESTS += valley_after_pass:1 valley_after_pass:2 valley_pass_in_search:1 valley_after_pass_faults:1
TOP_TESTS += valley_after_pass:3 valley_pass_in_search:2 valley_after_pass_faults:2
TOP_TESTS += abort_burst:1
TOP_LEAN_TESTS += abort_burst:2

$(eval $(call sim_build,top,rrm_top,$(TOP_CPP),$(TOP_SV)))
$(eval $(call sim_build,top-lean,rrm_top,$(TOP_CPP),$(TOP_SV) $(LEAN_PARAMS)))

$(BUILD)/top/Vrrm_top $(BUILD)/top-lean/Vrrm_top: $(TOP_DEPS)

# PARALLEL TOP-LEVEL RUNS
# Each list above runs in groups of tests, each group a process of its own on the same
# binary, so the suites spread over the machine's cores. test-top and test-top-lean run
# every group of their list, in parallel under make -j.
TOP_GROUPS := 6
top_group = $(foreach i,$(shell seq $(1) $(TOP_GROUPS) $(words $(2))),$(word $(i),$(2)))

define top_group_rule
.PHONY: test-$(1)-$(2)
test-$(1)-$(2): $(BUILD)/$(1)/Vrrm_top
	$(BUILD)/$(1)/Vrrm_top $(3) $(call top_group,$(2),$(4))
TOP_GROUP_TARGETS += test-$(1)-$(2)
test-$(1): test-$(1)-$(2)
endef

.PHONY: test-top test-top-lean
$(foreach g,$(shell seq 1 $(TOP_GROUPS)),$(eval $(call top_group_rule,top,$(g),,$(TOP_TESTS))))
$(foreach g,$(shell seq 1 $(TOP_GROUPS)),$(eval $(call top_group_rule,top-lean,$(g),--lean,$(filter-out --lean,$(TOP_LEAN_TESTS)))))

# LEAN TIE-OFFS OF THE TOP
# A line of the top that only the lean build elaborates shows only in the lean binary, so a
# planted fault there needs it. test-top also runs the lean build's register tests, which
# read every counter and IRQ_STATUS.
.PHONY: test-top-lean-registers
test-top-lean-registers: $(BUILD)/top-lean/Vrrm_top
	$(BUILD)/top-lean/Vrrm_top --lean registers:72 registers_soft:52
test-top: test-top-lean-registers

.PHONY: measure
measure: $(BUILD)/top/Vrrm_top $(BUILD)/top-lean/Vrrm_top
	$(BUILD)/top/Vrrm_top $(TOP_MEASURE_TESTS)
	$(BUILD)/top-lean/Vrrm_top $(TOP_MEASURE_LEAN_TESTS)
