$(eval $(call sim_test,policy,policy_unit_top,dv/unit/policy/policy_test.cpp,dv/unit/policy/policy_unit_top.sv,+seed=1))
$(eval $(call sim_test,policy_lean,policy_unit_top,dv/unit/policy/policy_test.cpp,dv/unit/policy/policy_unit_top.sv -GSOFT_EN=0 -GXOR_EN=0,+seed=2 +contexts=16 +nosoft +noxor))
$(eval $(call sim_test,policy_soft_only,policy_unit_top,dv/unit/policy/policy_test.cpp,dv/unit/policy/policy_unit_top.sv -GXOR_EN=0,+seed=3 +contexts=16 +noxor))
$(eval $(call sim_test,policy_xor_only,policy_unit_top,dv/unit/policy/policy_test.cpp,dv/unit/policy/policy_unit_top.sv -GSOFT_EN=0,+seed=4 +nosoft))
