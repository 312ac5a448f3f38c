SOFT_DIR := dv/unit/soft
SOFT_TEST := $(SOFT_DIR)/test_soft.cpp

# Four-line codewords, one-line codewords (every sense beat hits the line just written) and the full size.
$(eval $(call sim_test,soft,rrm_soft,$(SOFT_TEST),-GCW_BITS=1024 -CFLAGS -DSOFT_CW_BITS=1024,--seed 1))
$(eval $(call sim_test,soft_line,rrm_soft,$(SOFT_TEST),-GCW_BITS=256 -CFLAGS -DSOFT_CW_BITS=256,--seed 2))
$(eval $(call sim_test,soft_full,rrm_soft,$(SOFT_TEST),-GCW_BITS=36864 -CFLAGS -DSOFT_CW_BITS=36864,--seed 3 --jobs 12 --rounds 40))
