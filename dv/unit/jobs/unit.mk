$(eval $(call sim_test,jobs,rrm_jobs,dv/unit/jobs/test_jobs.cpp,,--seed 1))
$(eval $(call sim_test,jobs_lean,rrm_jobs,dv/unit/jobs/test_jobs.cpp,-GXOR_EN=0 -GDIE_COUNT=64,--seed 2 --lean --die-count 64))
