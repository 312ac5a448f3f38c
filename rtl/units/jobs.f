rtl/units/rrm_intake.v
rtl/units/rrm_intake_group.v
rtl/units/rrm_intake_state.v
rtl/units/rrm_ctx.v
rtl/units/rrm_cpl.v
rtl/units/rrm_jobs.v
