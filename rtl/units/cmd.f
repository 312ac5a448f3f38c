rtl/units/rrm_cmd_slot.v
rtl/units/rrm_cmd_build.v
