rtl/units/rrm_policy_tables.v
rtl/units/rrm_policy_records.v
rtl/units/rrm_policy_job.v
rtl/units/rrm_policy_intake.v
rtl/units/rrm_policy_output.v
rtl/units/rrm_policy_side.v
rtl/units/rrm_policy.v
rtl/units/rrm_dec_arb.v
