SIM_VERILATE ?= poppy verilate
SIM_VERILATE_FLAGS ?= --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS "-O1 -std=c++17" -LDFLAGS "-pthread"
# Four-state runs start every register unknown. The cell models' timing checks
# are left out, because the netlist carries no delays.
SIM_FOUR_STATE ?= poppy sim -nospecify
ELAB_LINT ?= gatesyn lint --rules chip --no-latches
SYNTH ?= gatesyn
EQUIV ?= eqcheck

include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
