TOP_CPP := $(sort $(wildcard dv/top/*.cpp dv/harness/*.cpp))
TOP_DEPS := $(wildcard dv/top/*.h dv/harness/*.h)

TOP_TESTS := quiet:1 main_path:1 four_page_types:2 four_page_types:7 back_to_back_hits:3 hit_worse:4 \
	erase_race:5 untrusted_clamp:6 random:11 random:12 random:14 faults:21 faults:22 faults_plan:25 \
	late_decodes:31 late_decodes:32 stuck_channel:41 stuck_channel:42 abort_deadline:51 abort_deadline:52 deadlines:53 deadlines:54 \
	table_commit:61 registers:71 reset_traffic:81 reset_traffic:82 reset_traffic:84 first_cycle:91 \
	restore:95 restore_both_banks:96 latency:101 latency_quiet:103 throughput:111
TOP_LEAN_TESTS := --lean quiet:2 main_path:1 random:13 faults:23 registers:72 reset_traffic:83 first_cycle:92 \
	latency:102 latency_quiet:104 throughput:112
TOP_MEASURE_TESTS := latency_full:201 throughput:202 warm_cache:1 table_recovery:1

$(eval $(call sim_test,top,rrm_top,$(TOP_CPP),,$(TOP_TESTS)))
$(eval $(call sim_test,top-lean,rrm_top,$(TOP_CPP),$(LEAN_PARAMS),$(TOP_LEAN_TESTS)))

$(BUILD)/top/Vrrm_top $(BUILD)/top-lean/Vrrm_top: $(TOP_DEPS)

.PHONY: measure
measure: $(BUILD)/top/Vrrm_top
	$(BUILD)/top/Vrrm_top $(TOP_MEASURE_TESTS)
