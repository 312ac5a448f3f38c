rtl/units/rrm_axi.v
rtl/units/rrm_xor.v
rtl/units/rrm_xor_wait.v
rtl/units/rrm_xor_engine.v
rtl/units/rrm_xor_tables.v
rtl/units/rrm_xor_bus.v
