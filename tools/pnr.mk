# The rules below must not become the default goal of the including Makefile.
PNR_OUTER_GOAL := $(.DEFAULT_GOAL)

# LAYOUT UNIT BY UNIT
# Each unit's netlist from synth-unit-<unit> goes through the OpenROAD flow
# scripts of $(FLOW_HOME), with laypnr standing in for openroad. Settings and
# scripts of the layout itself are in syn/pnr.
PNR ?= laypnr
PNR_EXE = $(shell command -v $(PNR))
PNR_CORES ?= 3
PNR_DIR := $(BUILD)/pnr
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_CONFIG_DIR := syn/pnr
PNR_SETTINGS = $(PNR_CONFIG_DIR)/common.mk $(wildcard $(PNR_CONFIG_DIR)/*.tcl) $(SYNTH_SDC)

# Keys of the figures file, in the order of the summary.
PNR_FIGURES := die_area_um2 core_area_um2 utilization_pct cells macros rows_without_taps \
	hold_buffers setup_slack_WC_ps hold_slack_WC_ps setup_slack_BC_ps hold_slack_BC_ps \
	drc_count unrouted_nets wire_length_um clocks clock_period_ps ideal_clocks \
	inputs_without_min_delay inputs_without_max_delay outputs_without_min_delay \
	outputs_without_max_delay unconstrained_endpoints

# $(1) unit. The flow's own make runs without the variables of this one.
pnr_work = $(abspath $(PNR_DIR)/unit/$(1)/flow)
pnr_results = $(call pnr_work,$(1))/results/asap7/rrm_$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/rrm_$(1)/base
pnr_logs = $(call pnr_work,$(1))/logs/asap7/rrm_$(1)/base
pnr_make = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG_DIR)/$(1)/config.mk) \
	WORK_HOME=$(call pnr_work,$(1)) \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/unit/$(1)/rrm_$(1).v)

# The second call names the copied netlist and constraints as old, because
# the flow would otherwise run its own synthesis again.
define pnr_run
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		{ echo "pnr: OpenROAD flow scripts not found, set FLOW_HOME"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: $(PNR) not found"; exit 1; }
	rm -rf $(PNR_DIR)/unit/$(1)
	@mkdir -p $(PNR_DIR)/unit/$(1)
	@date +%s > $(PNR_DIR)/unit/$(1)/start
	$(call pnr_make,$(1)) synth > $(PNR_DIR)/unit/$(1)/flow_synth.log 2>&1 || \
		{ tail -n 30 $(PNR_DIR)/unit/$(1)/flow_synth.log; exit 1; }
	$(call pnr_make,$(1)) \
		-o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
		$(call pnr_logs,$(1))/6_report.log > $(PNR_DIR)/unit/$(1)/flow.log 2>&1 || \
		{ tail -n 40 $(PNR_DIR)/unit/$(1)/flow.log; exit 1; }
	@echo "wall_time_s $$(( $$(date +%s) - $$(cat $(PNR_DIR)/unit/$(1)/start) ))" \
		> $(PNR_DIR)/unit/$(1)/wall.txt
endef

# A figure that the report lacks, or that is not a number, fails the target.
define pnr_summary
	@awk -v keys="$(PNR_FIGURES)" -v unit=rrm_$(1) ' \
		FNR == 1 { file++ } \
		NF == 2 && $$2 ~ /^-?[0-9]+(\.[0-9]+)?$$/ { value[$$1] = $$2; next } \
		NF > 0 { bad = bad " " $$0 } \
		END { \
			if (bad != "") { print "pnr: unparsed line:" bad > "/dev/stderr"; exit 1 } \
			n = split(keys " wall_time_s", key, " "); \
			print "top", unit; \
			for (i = 1; i <= n; i++) { \
				if (!(key[i] in value)) { print "pnr: no figure " key[i] > "/dev/stderr"; exit 1 } \
				print key[i], value[key[i]] } }' \
		$(call pnr_reports,$(1))/6_figures.txt $(PNR_DIR)/unit/$(1)/wall.txt \
		> $(PNR_DIR)/unit/$(1)/summary.tmp
	@mv $(PNR_DIR)/unit/$(1)/summary.tmp $(PNR_DIR)/unit/$(1)/summary.txt
endef

PNR_PRINT = @awk '{ printf "  %-30s %s\n", $$1, $$2 }' $(1)/summary.txt

define pnr_unit_rule
$(PNR_DIR)/unit/$(1)/summary.txt: $(SYNTH_DIR)/unit/$(1)/summary.txt \
		$(PNR_CONFIG_DIR)/$(1)/config.mk $(PNR_SETTINGS) tools/pnr.mk
	$$(call pnr_run,$(1))
	$$(call pnr_summary,$(1))

.PHONY: pnr-unit-$(1)
pnr-unit-$(1): $(PNR_DIR)/unit/$(1)/summary.txt
	@echo "layout of rrm_$(1), flow results in $(call pnr_results,$(1))"
	$$(call PNR_PRINT,$(PNR_DIR)/unit/$(1))
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call pnr_unit_rule,$(unit))))

.PHONY: pnr-units
pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

.DEFAULT_GOAL := $(PNR_OUTER_GOAL)
