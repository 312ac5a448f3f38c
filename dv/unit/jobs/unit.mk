$(eval $(call sim_test,jobs,rrm_jobs,dv/unit/jobs/test_jobs.cpp,,--seed 1))
$(eval $(call sim_test,jobs_lean,rrm_jobs,dv/unit/jobs/test_jobs.cpp,-GXOR_EN=0 -GDIE_COUNT=64,--seed 2 --lean --die-count 64))
$(eval $(call sim_test,jobs_small,rrm_jobs,dv/unit/jobs/test_jobs.cpp,-GCTX_COUNT=128,--seed 3 --ctx-count 128))
$(eval $(call sim_test,jobs_small_lean,rrm_jobs,dv/unit/jobs/test_jobs.cpp,-GXOR_EN=0 -GCTX_COUNT=96 -GDIE_COUNT=64,--seed 4 --lean --ctx-count 96 --die-count 64))
