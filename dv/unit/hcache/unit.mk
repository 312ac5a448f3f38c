HCACHE_DIR := dv/unit/hcache
HCACHE_OPTS := $(HCACHE_DIR)/rrm_hcache_tb.sv +define+RRM_SIM_BACKDOOR -CFLAGS -I$(CURDIR)/$(HCACHE_DIR)

$(eval $(call sim_test,hcache,rrm_hcache_tb,$(HCACHE_DIR)/test_hcache.cpp,$(HCACHE_OPTS) -GCACHE_SETS=64,))
$(eval $(call sim_test,hcache_full,rrm_hcache_tb,$(HCACHE_DIR)/test_hcache.cpp,$(HCACHE_OPTS) -GCACHE_SETS=1024 -CFLAGS -DHCACHE_SETS=1024,))
