$(eval $(call sim_test,health,rrm_health,dv/unit/health/test_health.cpp,,--seed 1))
$(eval $(call sim_test,health_small,rrm_health,dv/unit/health/test_health.cpp,-GCTX_COUNT=128,--seed 9 --jobs 4000 --contexts 128))
