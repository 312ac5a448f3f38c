[tasks]
levels
one_op
one_op_kept
progress
cover

[options]
~cover: mode bmc
levels: depth 14
one_op: depth 14
one_op_kept: depth 14
cover: mode cover
cover: depth 20
progress: depth 14

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
levels: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_rr_search.v rrm_rr_arb.v rrm_die_track.v rrm_die_queue.v rrm_die_enqueue.v rrm_die_state.v rrm_die_pick.v rrm_die_issue.v rrm_grp_slots.v rrm_grp_step.v rrm_die_events.v rrm_die_sched.v sched_formal.sv --top sched_formal -G CHECKS=1
one_op: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_rr_search.v rrm_rr_arb.v rrm_die_track.v rrm_die_queue.v rrm_die_enqueue.v rrm_die_state.v rrm_die_pick.v rrm_die_issue.v rrm_grp_slots.v rrm_grp_step.v rrm_die_events.v rrm_die_sched.v sched_formal.sv --top sched_formal -G CHECKS=2
one_op_kept: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_rr_search.v rrm_rr_arb.v rrm_die_track.v rrm_die_queue.v rrm_die_enqueue.v rrm_die_state.v rrm_die_pick.v rrm_die_issue.v rrm_grp_slots.v rrm_grp_step.v rrm_die_events.v rrm_die_sched.v sched_formal.sv --top sched_formal -G CHECKS=6 -G RELEASES=0
progress: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_rr_search.v rrm_rr_arb.v rrm_die_track.v rrm_die_queue.v rrm_die_enqueue.v rrm_die_state.v rrm_die_pick.v rrm_die_issue.v rrm_grp_slots.v rrm_grp_step.v rrm_die_events.v rrm_die_sched.v sched_formal.sv --top sched_formal -G CHECKS=8 -G RELEASES=0
cover: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_rr_search.v rrm_rr_arb.v rrm_die_track.v rrm_die_queue.v rrm_die_enqueue.v rrm_die_state.v rrm_die_pick.v rrm_die_issue.v rrm_grp_slots.v rrm_grp_step.v rrm_die_events.v rrm_die_sched.v sched_formal.sv --top sched_formal -G CHECKS=0
prep -top sched_formal
memory_map
opt_clean

[files]
../../rtl/include/rrm_widths.vh
../../rtl/include/rrm_defs.vh
../../rtl/lib/rrm_ram_1r1w.v
../../rtl/lib/rrm_ram_1r1w_flops.v
../../rtl/lib/rrm_fifo.v
../../rtl/lib/rrm_rr_search.v
../../rtl/lib/rrm_rr_arb.v
../../rtl/units/rrm_die_track.v
../../rtl/units/rrm_die_queue.v
../../rtl/units/rrm_die_enqueue.v
../../rtl/units/rrm_die_state.v
../../rtl/units/rrm_die_pick.v
../../rtl/units/rrm_die_issue.v
../../rtl/units/rrm_grp_slots.v
../../rtl/units/rrm_grp_step.v
../../rtl/units/rrm_die_events.v
../../rtl/units/rrm_die_sched.v
sched_formal.sv
