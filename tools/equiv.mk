# The rules below must not become the default goal of the including Makefile.
EQUIV_OUTER_GOAL := $(.DEFAULT_GOAL)

# EQUIVALENCE OF THE ROUTED AND SYNTHESIZED NETLISTS
# eqcheck proves each unit's routed netlist (6_final.v of pnr-unit-<unit>)
# equal to the RTL, and equiv-synth-<unit> does the same for the netlist of
# synth-unit-<unit> without layout. gatesyn writes the RTL as the reference, a
# flat module of word-level cells, and the register-file macros are compared
# at their pins.
EQUIV ?= eqcheck
EQUIV_REF ?= gatesyn ref
EQUIV_DIR := $(BUILD)/equiv
EQUIV_BUDGET_S ?= 1800
# A plain make pnr runs one unit's check at a time, after its layout, so the
# check takes every core.
EQUIV_THREADS ?= $(JOBS)
EQUIV_UNITS ?= $(PNR_UNITS)

EQUIV_LIBS = $(SYNTH_LIBS)
equiv_quote = $(subst $(eval) ,$(comma) ,$(foreach lib,$(1),'$(lib)'))
comma := ,

# $(1) unit. eqcheck refuses inputs in its working folder and paths through
# symbolic links, so the inputs go one folder below a real one. Mode replace
# asks that every power-up of the netlist acts as some power-up of the RTL,
# with registers free to be merged or duplicated, as layout leaves them.
define equiv_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'rrm_$(1)'
verilog_design2_top: 'rrm_$(1)'
liberty_files: [$(call equiv_quote,$(EQUIV_LIBS))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck_run.log'
threads: $(EQUIV_THREADS)
budget_wall_s: $(EQUIV_BUDGET_S)
endef

# An unknown value of the RTL must be matched whatever it holds
# (golden_x: free). The reference's findings of unknown values (a read past
# the end of an array, an undriven net, a case without a default) are listed
# in the result, and the proof shows that none of them reaches an output or a
# register.
EQUIV_X_FINDINGS := ^(x|undriven|full_case|parallel_case) 

# The result file records the verdict whatever it is, so that the sign-off
# check lists every unit. Exit 0 alone is a proof, 1 a difference, 2 no
# answer, and 3 to 5 a refused input or a tool that could not run.
# $(1) unit, $(2) folder below $(EQUIV_DIR), $(3) netlist, $(4) the summary it
# comes with.
define equiv_rule
$(EQUIV_DIR)/$(2)/$(1)/in:
	mkdir -p $$@

$(EQUIV_DIR)/$(2)/$(1)/job.yaml: tools/equiv.mk | $(EQUIV_DIR)/$(2)/$(1)/in
	$$(file >$$@,$$(call equiv_job,$(1)))

$(EQUIV_DIR)/$(2)/$(1)/result.txt: $(4) $(SYNTH_SOURCES) $(EQUIV_DIR)/$(2)/$(1)/job.yaml
	cd $(EQUIV_DIR)/$(2)/$(1) && rm -rf in/ref.v in/ref.v.boxes in/net.v in/stages result.txt exit.txt \
		run.yaml eqcheck.log eqcheck_run.log report.json
	@date +%s > $(EQUIV_DIR)/$(2)/$(1)/start
	$(EQUIV_REF) --top rrm_$(1) $(addprefix --lib ,$(EQUIV_LIBS)) -D RRM_USE_MACROS \
		$(EQUIV_UNIT_OPTIONS_$(1)) -f $(SYNTH_FILE_LIST) -o $(EQUIV_DIR)/$(2)/$(1)/in/ref.v \
		--findings $(EQUIV_DIR)/$(2)/$(1)/findings.txt > $(EQUIV_DIR)/$(2)/$(1)/ref.log 2>&1 || \
		{ tail -n 20 $(EQUIV_DIR)/$(2)/$(1)/ref.log; exit 1; }
	cp $(3) $(EQUIV_DIR)/$(2)/$(1)/in/net.v
	cp -r $(SYNTH_DIR)/unit/$(1)/stages $(EQUIV_DIR)/$(2)/$(1)/in/stages
	cd $(EQUIV_DIR)/$(2)/$(1) && cp job.yaml run.yaml && \
		{ $(EQUIV) --config run.yaml > eqcheck.log 2>&1; echo $$$$? > exit.txt; }
	@cd $(EQUIV_DIR)/$(2)/$(1) && { \
		awk 'BEGIN { split("equivalent not_equivalent no_answer netlist_refused job_refused tool_failed", word, " ") } \
			{ code = $$$$1; print "tool eqcheck"; print "exit", code; \
			  print "verdict", (code >= 0 && code <= 5) ? word[code + 1] : "failed" }' exit.txt; \
		grep '^golden_x' run.yaml | tr -d :; \
		grep -E '$(EQUIV_X_FINDINGS)' findings.txt | sed 's/^/finding /'; \
		} > result.txt
	@echo "wall_time_s $$$$(( $$$$(date +%s) - $$$$(cat $(EQUIV_DIR)/$(2)/$(1)/start) ))" \
		>> $(EQUIV_DIR)/$(2)/$(1)/result.txt
	@grep -h 'Verdict' $(EQUIV_DIR)/$(2)/$(1)/eqcheck.log || tail -n 5 $(EQUIV_DIR)/$(2)/$(1)/eqcheck.log
endef

define equiv_unit_rule
$(call equiv_rule,$(1),unit,$(call pnr_results,$(1))/6_final.v,$(PNR_DIR)/unit/$(1)/summary.txt)
$(call equiv_rule,$(1),synth,$(SYNTH_DIR)/unit/$(1)/rrm_$(1).v,$(SYNTH_DIR)/unit/$(1)/summary.txt)

.PHONY: equiv-unit-$(1) equiv-synth-$(1)
equiv-unit-$(1): $(EQUIV_DIR)/unit/$(1)/result.txt
	@cat $$<
	@grep -qx 'verdict equivalent' $$<

equiv-synth-$(1): $(EQUIV_DIR)/synth/$(1)/result.txt
	@cat $$<
	@grep -qx 'verdict equivalent' $$<
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call equiv_unit_rule,$(unit))))

.PHONY: equiv-units
equiv-units: $(addprefix equiv-unit-,$(EQUIV_UNITS))

# EQUIVALENCE WITH AN EARLIER REVISION
# A change that must leave a unit's behaviour as it was (a split into modules,
# a renamed register) is proved by comparing the unit's synthesized netlist
# with a reference written from the RTL of revision EQUIV_BASE. The revision's
# rtl/ is taken from git into the job's folder, so the work tree is not
# touched. The settings are those of the routed netlists' jobs above.
#
# A split into modules renames every register it moves, because the flat
# netlist names a register by its instance path, and the search then pairs
# thousands of registers by their function alone. EQUIV_BASE_DROP lists the
# instances whose prefix is taken off the names of the netlist and of the
# stages given as hints (for u_a, \u_a.x becomes \x and q$u_a.x becomes q$x),
# which gives the registers the names they had in the revision. Nothing else
# changes, and two names that would meet make the netlist illegal, so the
# checker refuses it. A proof of the netlist against the RTL of the work tree
# (EQUIV_BASE=HEAD, nothing dropped) closes the chain.
EQUIV_BASE ?= HEAD
EQUIV_BASE_DROP ?=
equiv_drop_sed = $(if $(strip $(EQUIV_BASE_DROP)),-E 's/([\\$$])($(subst $(eval) ,|,$(strip $(EQUIV_BASE_DROP))))\./\1/g',-e '')

define equiv_base_rule
$(EQUIV_DIR)/base/$(1)/in:
	mkdir -p $$@

$(EQUIV_DIR)/base/$(1)/job.yaml: tools/equiv.mk | $(EQUIV_DIR)/base/$(1)/in
	$$(file >$$@,$$(call equiv_job,$(1)))

$(EQUIV_DIR)/base/$(1)/result.txt: $(SYNTH_DIR)/unit/$(1)/summary.txt $(EQUIV_DIR)/base/$(1)/job.yaml FORCE
	cd $(EQUIV_DIR)/base/$(1) && rm -rf tree in/ref.v in/ref.v.boxes in/net.v in/stages result.txt \
		exit.txt run.yaml eqcheck.log eqcheck_run.log report.json findings.txt
	mkdir -p $(EQUIV_DIR)/base/$(1)/tree
	@date +%s > $(EQUIV_DIR)/base/$(1)/start
	git rev-parse --verify '$(EQUIV_BASE)^{commit}' > $(EQUIV_DIR)/base/$(1)/base.txt
	git archive $$$$(cat $(EQUIV_DIR)/base/$(1)/base.txt) rtl | tar -x -C $(EQUIV_DIR)/base/$(1)/tree
	cd $(EQUIV_DIR)/base/$(1)/tree && $(EQUIV_REF) --top rrm_$(1) $(addprefix --lib ,$(EQUIV_LIBS)) \
		-D RRM_USE_MACROS $(EQUIV_UNIT_OPTIONS_$(1)) -f $(SYNTH_FILE_LIST) -o ../in/ref.v \
		--findings ../findings.txt > ../ref.log 2>&1 || { tail -n 20 ../ref.log; exit 1; }
	sed $$(equiv_drop_sed) $(SYNTH_DIR)/unit/$(1)/rrm_$(1).v > $(EQUIV_DIR)/base/$(1)/in/net.v
	cp -r $(SYNTH_DIR)/unit/$(1)/stages $(EQUIV_DIR)/base/$(1)/in/stages
	for stage in $(EQUIV_DIR)/base/$(1)/in/stages/*.v; do sed -i $$(equiv_drop_sed) $$$$stage; done
	cd $(EQUIV_DIR)/base/$(1) && cp job.yaml run.yaml && \
		{ $(EQUIV) --config run.yaml > eqcheck.log 2>&1; echo $$$$? > exit.txt; }
	@cd $(EQUIV_DIR)/base/$(1) && { \
		echo "base $$$$(cat base.txt)"; \
		echo "dropped $(if $(strip $(EQUIV_BASE_DROP)),$(strip $(EQUIV_BASE_DROP)),none)"; \
		awk 'BEGIN { split("equivalent not_equivalent no_answer netlist_refused job_refused tool_failed", word, " ") } \
			{ code = $$$$1; print "tool eqcheck"; print "exit", code; \
			  print "verdict", (code >= 0 && code <= 5) ? word[code + 1] : "failed" }' exit.txt; \
		grep '^golden_x' run.yaml | tr -d :; \
		grep -E '$(EQUIV_X_FINDINGS)' findings.txt | sed 's/^/finding /'; \
		} > result.txt
	@echo "wall_time_s $$$$(( $$$$(date +%s) - $$$$(cat $(EQUIV_DIR)/base/$(1)/start) ))" \
		>> $(EQUIV_DIR)/base/$(1)/result.txt
	@grep -h 'Verdict' $(EQUIV_DIR)/base/$(1)/eqcheck.log || tail -n 5 $(EQUIV_DIR)/base/$(1)/eqcheck.log

.PHONY: equiv-base-unit-$(1)
equiv-base-unit-$(1): $(EQUIV_DIR)/base/$(1)/result.txt
	@cat $$<
	@grep -qx 'verdict equivalent' $$<
endef

# NETLIST AGAINST NETLIST
# The unit is synthesized a second time from rtl/ and syn/ of EQUIV_BASE, and
# eqcheck compares that netlist with the work tree's, once in each direction,
# so that each design's power-ups act as some power-up of the other. Neither
# side holds unknowns, and registers keep their names once EQUIV_BASE_DROP is
# applied, so no hints are needed.
define equiv_net_job
input_paths: ['in/$(2).v', 'in/$(3).v']
verilog_design1_top: 'rrm_$(1)'
verilog_design2_top: 'rrm_$(1)'
liberty_files: [$(call equiv_quote,$(EQUIV_LIBS))]
mode: replace
clock: ['clk']
report_json: 'report_$(2).json'
log_file: 'eqcheck_run_$(2).log'
threads: $(EQUIV_THREADS)
budget_wall_s: $(EQUIV_BUDGET_S)
endef

define equiv_base_net_rule
$(EQUIV_DIR)/base-net/$(1)/in:
	mkdir -p $$@

$(EQUIV_DIR)/base-net/$(1)/job_base.yaml: tools/equiv.mk | $(EQUIV_DIR)/base-net/$(1)/in
	$$(file >$$@,$$(call equiv_net_job,$(1),base,work))

$(EQUIV_DIR)/base-net/$(1)/job_work.yaml: tools/equiv.mk | $(EQUIV_DIR)/base-net/$(1)/in
	$$(file >$$@,$$(call equiv_net_job,$(1),work,base))

$(EQUIV_DIR)/base-net/$(1)/result.txt: $(SYNTH_DIR)/unit/$(1)/summary.txt $(SYNTH_DIR)/synth.tcl \
		$(EQUIV_DIR)/base-net/$(1)/job_base.yaml $(EQUIV_DIR)/base-net/$(1)/job_work.yaml FORCE
	cd $(EQUIV_DIR)/base-net/$(1) && rm -rf tree synth in/base.v in/work.v result.txt exit_*.txt \
		eqcheck_*.log report_*.json
	mkdir -p $(EQUIV_DIR)/base-net/$(1)/tree $(EQUIV_DIR)/base-net/$(1)/synth
	@date +%s > $(EQUIV_DIR)/base-net/$(1)/start
	git rev-parse --verify '$(EQUIV_BASE)^{commit}' > $(EQUIV_DIR)/base-net/$(1)/base.txt
	git archive $$$$(cat $(EQUIV_DIR)/base-net/$(1)/base.txt) rtl syn | tar -x -C $(EQUIV_DIR)/base-net/$(1)/tree
	cd $(EQUIV_DIR)/base-net/$(1)/tree && $(SYNTH_ENV) $(SYNTH) $(abspath $(SYNTH_DIR)/synth.tcl) rrm_$(1) \
		$(SYNTH_SDC) $(abspath $(EQUIV_DIR)/base-net/$(1)/synth) $(SYNTH_FILE_LIST) $(SYNTH_RTL_OPTIONS) \
		$(SYNTH_UNIT_OPTIONS_$(1)) > ../synth.log 2>&1 || { tail -n 30 ../synth.log; exit 1; }
	cp $(EQUIV_DIR)/base-net/$(1)/synth/rrm_$(1).v $(EQUIV_DIR)/base-net/$(1)/in/base.v
	sed $$(equiv_drop_sed) $(SYNTH_DIR)/unit/$(1)/rrm_$(1).v > $(EQUIV_DIR)/base-net/$(1)/in/work.v
	cd $(EQUIV_DIR)/base-net/$(1) && for golden in base work; do \
		$(EQUIV) --config job_$$$$golden.yaml > eqcheck_$$$$golden.log 2>&1; echo $$$$? > exit_$$$$golden.txt; done
	@cd $(EQUIV_DIR)/base-net/$(1) && { \
		echo "base $$$$(cat base.txt)"; \
		echo "dropped $(if $(strip $(EQUIV_BASE_DROP)),$(strip $(EQUIV_BASE_DROP)),none)"; \
		echo "tool eqcheck"; \
		for golden in base work; do \
			awk -v golden=$$$$golden 'BEGIN { split("equivalent not_equivalent no_answer netlist_refused job_refused tool_failed", word, " ") } \
				{ code = $$$$1; print "exit_golden_" golden, code; \
				  print "verdict_golden_" golden, (code >= 0 && code <= 5) ? word[code + 1] : "failed" }' exit_$$$$golden.txt; \
		done; \
		if grep -qx 0 exit_base.txt && grep -qx 0 exit_work.txt; then echo "verdict equivalent"; \
		else echo "verdict not_proved"; fi; \
		} > result.txt
	@echo "wall_time_s $$$$(( $$$$(date +%s) - $$$$(cat $(EQUIV_DIR)/base-net/$(1)/start) ))" \
		>> $(EQUIV_DIR)/base-net/$(1)/result.txt
	@grep -h 'Verdict' $(EQUIV_DIR)/base-net/$(1)/eqcheck_base.log $(EQUIV_DIR)/base-net/$(1)/eqcheck_work.log || true

.PHONY: equiv-base-net-unit-$(1)
equiv-base-net-unit-$(1): $(EQUIV_DIR)/base-net/$(1)/result.txt
	@cat $$<
	@grep -qx 'verdict equivalent' $$<
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call equiv_base_net_rule,$(unit))))

.PHONY: FORCE
FORCE:

$(foreach unit,$(SYNTH_UNITS),$(eval $(call equiv_base_rule,$(unit))))

.DEFAULT_GOAL := $(EQUIV_OUTER_GOAL)
