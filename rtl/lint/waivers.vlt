`verilator_config

// Every module includes the whole table of shared encodings and uses a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/rrm_defs.vh"
