$(eval $(call sim_test,sched,rrm_die_sched,dv/unit/sched/sched_tb.cpp,-GDIE_COUNT=16 -GCTX_COUNT=64 -CFLAGS -DTB_DIE_COUNT=16 -CFLAGS -DTB_CTX_TOTAL=80,))
$(eval $(call sim_test,sched_full,rrm_die_sched,dv/unit/sched/sched_tb.cpp,-CFLAGS -DTB_DIE_COUNT=128 -CFLAGS -DTB_CTX_TOTAL=272,))

$(BUILD)/sched/Vrrm_die_sched $(BUILD)/sched_full/Vrrm_die_sched: dv/unit/sched/sched_plane_tests.h
