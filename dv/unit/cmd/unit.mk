$(eval $(call sim_test,cmd,rrm_cmd_build,dv/unit/cmd/test_cmd.cpp,,--seed 1))
$(eval $(call sim_test,cmd_small,rrm_cmd_build,dv/unit/cmd/test_cmd.cpp,-GCW_BITS=8192 -GXOR_EN=0,--seed 7 --contexts 256 --cw-bytes 1024))
