[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 18

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_skid.v rrm_rr_search.v rrm_rr_arb.v rrm_xor_tables.v rrm_xor_wait.v rrm_xor_engine.v rrm_xor_bus.v rrm_xor.v xor_formal.sv --top xor_formal
prep -top xor_formal
memory_map
opt_clean

[files]
../../rtl/include/rrm_widths.vh
../../rtl/include/rrm_defs.vh
../../rtl/lib/rrm_ram_1r1w.v
../../rtl/lib/rrm_ram_1r1w_flops.v
../../rtl/lib/rrm_fifo.v
../../rtl/lib/rrm_skid.v
../../rtl/lib/rrm_rr_search.v
../../rtl/lib/rrm_rr_arb.v
../../rtl/units/rrm_xor_tables.v
../../rtl/units/rrm_xor_wait.v
../../rtl/units/rrm_xor_engine.v
../../rtl/units/rrm_xor_bus.v
../../rtl/units/rrm_xor.v
xor_formal.sv
