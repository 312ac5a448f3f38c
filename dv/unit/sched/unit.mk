$(eval $(call sim_test,sched,rrm_die_sched,dv/unit/sched/sched_tb.cpp,-GDIE_COUNT=16 -GCTX_COUNT=64 -CFLAGS -DTB_DIE_COUNT=16 -CFLAGS -DTB_CTX_TOTAL=80,))
$(eval $(call sim_test,sched_full,rrm_die_sched,dv/unit/sched/sched_tb.cpp,-CFLAGS -DTB_DIE_COUNT=128 -CFLAGS -DTB_CTX_TOTAL=272,))

$(BUILD)/sched/Vrrm_die_sched $(BUILD)/sched_full/Vrrm_die_sched: dv/unit/sched/sched_plane_tests.h

# FOUR-STATE SLOT READ
# The two-state simulator reads an array past its end as zero, so a slot read
# that runs past the last row shows only in a four-state run. The coverage
# build reads this file again, and the run is defined once.
ifndef SCHED_KNOWN_DIR
SCHED_KNOWN_DIR := $(BUILD)/sched_known

.PHONY: test-sched-known
test-sched-known: dv/unit/sched/rrm_grp_slots_known_tb.sv rtl/units/rrm_grp_slots.v
	@mkdir -p $(SCHED_KNOWN_DIR)
	$(SIM_FOUR_STATE) --top rrm_grp_slots_known_tb +incdir+rtl/include \
		dv/unit/sched/rrm_grp_slots_known_tb.sv rtl/units/rrm_grp_slots.v \
		> $(SCHED_KNOWN_DIR)/run.log 2>&1; status=$$?; cat $(SCHED_KNOWN_DIR)/run.log; \
		grep -q '^PASS' $(SCHED_KNOWN_DIR)/run.log && test $$status -eq 0

test-sched: test-sched-known
endif
