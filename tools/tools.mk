SIM_VERILATE ?= poppy verilate
SIM_VERILATE_FLAGS ?= --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS "-O1 -std=c++17" -LDFLAGS "-pthread"
ELAB_LINT ?= gatesyn lint --rules chip --no-latches
SYNTH ?= gatesyn
EQUIV ?= eqcheck

include tools/synth.mk
include tools/pnr.mk
