[tasks]
prove
member bmc
member_cover

[options]
prove: mode prove
member: mode bmc
member: depth 12
member_cover: mode cover
member_cover: depth 12

[engines]
prove: abc pdr
member: abc bmc3
member_cover: smtbmc yices

[script]
prove: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_intake.v rrm_intake_group.v rrm_intake_state.v rrm_ctx.v rrm_cpl.v rrm_jobs.v jobs_formal.sv --top jobs_formal
member: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_intake.v rrm_intake_group.v rrm_intake_state.v rrm_ctx.v rrm_cpl.v rrm_jobs.v jobs_formal.sv --top jobs_formal -G CTX_COUNT=2 -G XOR_EN=1
member_cover: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_intake.v rrm_intake_group.v rrm_intake_state.v rrm_ctx.v rrm_cpl.v rrm_jobs.v jobs_formal.sv --top jobs_formal -G CTX_COUNT=2 -G XOR_EN=1
prep -top jobs_formal
memory_map
opt_clean

[files]
../../rtl/include/rrm_widths.vh
../../rtl/include/rrm_defs.vh
../../rtl/lib/rrm_ram_1r1w.v
../../rtl/lib/rrm_ram_1r1w_flops.v
../../rtl/lib/rrm_fifo.v
../../rtl/units/rrm_intake.v
../../rtl/units/rrm_intake_group.v
../../rtl/units/rrm_intake_state.v
../../rtl/units/rrm_ctx.v
../../rtl/units/rrm_cpl.v
../../rtl/units/rrm_jobs.v
jobs_formal.sv
