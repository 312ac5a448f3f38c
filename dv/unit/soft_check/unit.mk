SOFT_CHECK_DIR := dv/unit/soft_check
SOFT_CHECK_SOURCES := $(SOFT_CHECK_DIR)/test_soft_check.cpp $(SOFT_CHECK_DIR)/soft_ref.cpp

# Small codewords with many jobs, then the full size with fewer.
$(eval $(call sim_test,soft_check,rrm_soft,$(SOFT_CHECK_SOURCES),-GCW_BITS=1024 -CFLAGS -DSOFT_CHECK_CW_BITS=1024,--seed 11 --rounds 24 --jobs 80))
$(eval $(call sim_test,soft_check_full,rrm_soft,$(SOFT_CHECK_SOURCES),-GCW_BITS=36864 -CFLAGS -DSOFT_CHECK_CW_BITS=36864,--seed 12 --rounds 12 --jobs 16))

$(BUILD)/soft_check/Vrrm_soft $(BUILD)/soft_check_full/Vrrm_soft: $(SOFT_CHECK_DIR)/soft_ref.h
