# GATE-LEVEL SIMULATION
# The top is synthesized at a reduced size of the same RTL, with fewer dies,
# contexts and cache sets. Every RAM that maps to macros keeps at least the
# macro's 128 words, as at full size. An empty GATE_PARAMETERS gives the full
# size. The standard cells run on the platform's own models and the
# register-file macros on the model in this folder, since the PDK has none.
GATE_DIR := $(BUILD)/gate
GATE_PARAMETERS ?= DIE_COUNT=16 CTX_COUNT=128 CACHE_SETS=128
GATE_NETLIST := $(GATE_DIR)/synth/rrm_top.v
GATE_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_MODELS = $(GATE_CELL_MODELS) dv/gate/fakeregfile_128x64.v
GATE_TESTS := main_path:1 quiet:1 plane_groups:1

.PHONY: gls gls-synth gls-test gls-reset

$(GATE_DIR)/synth/summary.txt: $(SYNTH_SOURCES) $(SYNTH_SDC) $(SYNTH_DIR)/synth.tcl
	$(call synth_run,$(GATE_DIR)/synth,$(SYNTH_TOP),$(addprefix -parameter ,$(GATE_PARAMETERS)))

gls-synth: $(GATE_DIR)/synth/summary.txt
	@echo "synthesis of $(SYNTH_TOP) at $(or $(GATE_PARAMETERS),full size), reports in $(GATE_DIR)/synth"
	$(call SYNTH_PRINT,$(GATE_DIR)/synth)

# HARNESS ON THE NETLIST
# The bound checkers are left out, because the netlist has none of the RTL's
# modules. The harness starts every register at a random value.
$(GATE_DIR)/test/Vrrm_top: $(GATE_DIR)/synth/summary.txt $(GATE_MODELS) $(TOP_CPP) $(TOP_DEPS)
	$(SIM_VERILATE) $(SIM_VERILATE_FLAGS) -j $(JOBS) -Mdir $(GATE_DIR)/test \
		--top-module $(SYNTH_TOP) -o Vrrm_top $(GATE_NETLIST) $(GATE_MODELS) $(TOP_CPP) \
		> $(GATE_DIR)/test_build.log 2>&1 || { tail -n 30 $(GATE_DIR)/test_build.log; exit 1; }

gls-test: $(GATE_DIR)/test/Vrrm_top
	$(GATE_DIR)/test/Vrrm_top $(GATE_TESTS)

# RESET FROM UNKNOWN VALUES
gls-reset: $(GATE_DIR)/synth/summary.txt $(GATE_MODELS) dv/gate/rrm_gate_reset_tb.sv
	@mkdir -p $(GATE_DIR)/reset
	$(SIM_FOUR_STATE) --top rrm_gate_reset_tb +incdir+rtl/include dv/gate/rrm_gate_reset_tb.sv $(GATE_NETLIST) \
		$(GATE_MODELS) > $(GATE_DIR)/reset/run.log 2>&1; status=$$?; cat $(GATE_DIR)/reset/run.log; \
		grep -q '^PASS' $(GATE_DIR)/reset/run.log && test $$status -eq 0

gls: gls-test gls-reset
