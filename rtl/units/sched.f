rtl/units/rrm_die_track.v
rtl/units/rrm_die_queue.v
rtl/units/rrm_die_enqueue.v
rtl/units/rrm_die_state.v
rtl/units/rrm_die_pick.v
rtl/units/rrm_die_issue.v
rtl/units/rrm_grp_slots.v
rtl/units/rrm_grp_step.v
rtl/units/rrm_die_events.v
rtl/units/rrm_die_sched.v
