rtl/units/rrm_die_track.v
rtl/units/rrm_die_queue.v
rtl/units/rrm_die_enqueue.v
rtl/units/rrm_die_sched.v
