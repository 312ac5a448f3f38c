$(eval $(call sim_test,regs,rrm_regs_tb,dv/unit/regs/test_regs.cpp,dv/unit/regs/rrm_regs_tb.sv,--seed 1))
$(eval $(call sim_test,regs_lean,rrm_regs_tb,dv/unit/regs/test_regs.cpp,dv/unit/regs/rrm_regs_tb.sv -GDIE_COUNT=64 -GSOFT_EN=0 -GXOR_EN=0,--seed 5 --die-count 64 --soft 0 --xor 0))
$(eval $(call sim_test,regs_dies62,rrm_regs_tb,dv/unit/regs/test_regs.cpp,dv/unit/regs/rrm_regs_tb.sv -GDIE_COUNT=62,--seed 9 --die-count 62 --transfers 20000))
