XOR_DIR := dv/unit/xor
XOR_OPTS := $(XOR_DIR)/xor_unit_top.sv -CFLAGS -I$(CURDIR)/$(XOR_DIR)

$(eval $(call sim_test,xor,xor_unit_top,$(XOR_DIR)/test_xor.cpp,$(XOR_OPTS),--seed 1))
$(eval $(call sim_test,xor_full,xor_unit_top,$(XOR_DIR)/test_xor.cpp,$(XOR_OPTS) -GCW_BITS=36864 -CFLAGS -DXOR_CW_BITS=36864,--seed 2 --rounds 4))
