VALLEY_DIR := dv/unit/valley
VALLEY_OPTS := -CFLAGS -I$(CURDIR)/$(VALLEY_DIR)

$(eval $(call sim_test,valley,rrm_valley,$(VALLEY_DIR)/test_valley.cpp,$(VALLEY_OPTS),--seed 1))
$(eval $(call sim_test,valley_lean,rrm_valley,$(VALLEY_DIR)/test_valley.cpp,$(VALLEY_OPTS) -GXOR_EN=0 -CFLAGS -DVALLEY_CONTEXTS=256,--seed 2))
