COV_BUILD := $(BUILD)/coverage
COV_DATA := $(COV_BUILD)/data
COV_VERILATE ?= verilator
COV_MERGE ?= verilator_coverage
COV_VERILATE_FLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
	--coverage-line --coverage-user -CFLAGS -std=c++17 -LDFLAGS -pthread \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
COV_SUPPORT := dv/coverage/rrm_coverage_dump.sv dv/coverage/coverage_collect.cpp
COV_HEADERS := $(wildcard dv/harness/*.h dv/top/*.h dv/unit/*/*.h)
COV_TOP_GROUPS ?= 8
COV_RUNS :=
COV_TIME_ZERO :=

# COVERAGE BUILD AND RUN OF ONE TEST
# Same arguments as sim_test. The binary is built by Verilator itself with line, branch and
# user coverage, and the collector module is bound into the test's top module.
define coverage_build
$(COV_BUILD)/$(1)/V$(2): $(RTL_SOURCES) $(CHECKERS) $(COV_SUPPORT) $(COV_HEADERS) $(3) $(filter %.v %.sv,$(4))
	@mkdir -p $(COV_BUILD)/$(1)
	echo 'bind $(2) rrm_coverage_dump u_rrm_coverage_dump (.clk(clk), .rst_n(rst_n));' > $(COV_BUILD)/$(1)/coverage_bind.sv
	$$(COV_VERILATE) $$(COV_VERILATE_FLAGS) -j $(JOBS) -Mdir $(COV_BUILD)/$(1) --top-module $(2) \
		-o V$(2) -f $(RTL_F) $(CHECKERS) $(COV_SUPPORT) $(COV_BUILD)/$(1)/coverage_bind.sv $(4) $(3) \
		> $(COV_BUILD)/$(1)/build.log 2>&1 || { tail -40 $(COV_BUILD)/$(1)/build.log; exit 1; }

# Points that the model counts at time zero only, read from its generated code
$(COV_BUILD)/$(1)/time_zero.tsv: $(COV_BUILD)/$(1)/V$(2) dv/coverage/time_zero.py
	python3 dv/coverage/time_zero.py $(COV_BUILD)/$(1) --out $$@

COV_TIME_ZERO += $(COV_BUILD)/$(1)/time_zero.tsv
endef

# $(1) data name, $(2) binary, $(3) run arguments
define coverage_run
$(COV_DATA)/$(1).dat: $(2)
	@mkdir -p $(COV_DATA) $(COV_BUILD)/run/$(1)
	@rm -f $$@
	@echo "coverage run $(1)"
	@cd $(COV_BUILD)/run/$(1) && RRM_COVERAGE_FILE=$(abspath $(COV_DATA)/$(1).dat) \
		$(abspath $(2)) $(3) > log.txt 2>&1; status=$$$$?; \
		grep -E "^(KNOWN FAIL|FAIL)" log.txt || true; \
		if [ $$$$status -ne 0 ]; then tail -20 log.txt; rm -f $(abspath $(COV_DATA)/$(1).dat); echo "coverage run $(1) failed"; exit 1; fi; \
		if [ ! -s $(abspath $(COV_DATA)/$(1).dat) ]; then echo "coverage run $(1) wrote no data"; exit 1; fi

COV_RUNS += $(COV_DATA)/$(1).dat
endef

define sim_test
$(call coverage_build,$(1),$(2),$(3),$(4))
$(call coverage_run,$(1),$(COV_BUILD)/$(1)/V$(2),$(5))
endef

# UNIT TESTS
# The unit fragments are read a second time with the definition above, and with BUILD
# pointing into the coverage folder so that their extra dependencies land on these binaries.
COV_SAVED_BUILD := $(BUILD)
override BUILD := $(COV_BUILD)
include $(sort $(wildcard dv/unit/*/unit.mk))
override BUILD := $(COV_SAVED_BUILD)

# TOP-LEVEL SUITES
# Both lists run in groups on one binary per build. Tests marked known: report and do not
# fail their group.
cov_group = $(foreach i,$(shell seq $(1) $(COV_TOP_GROUPS) $(words $(2))),$(word $(i),$(2)))

# The harness refers weakly to the backdoor's DPI exports, because the netlist build has none.
# A weak reference pulls nothing out of the model's library, so the link asks for them.
COV_TOP_LINK := $(foreach f,rrm_top_flip_cache_tag rrm_top_flip_cache_update_tag,-LDFLAGS -Xlinker -LDFLAGS --undefined=$(f))

$(eval $(call coverage_build,top,rrm_top,$(TOP_CPP),$(TOP_SV) $(COV_TOP_LINK)))
$(eval $(call coverage_build,top-lean,rrm_top,$(TOP_CPP),$(TOP_SV) $(COV_TOP_LINK) $(LEAN_PARAMS)))
$(foreach g,$(shell seq 1 $(COV_TOP_GROUPS)),$(eval $(call coverage_run,top-$(g),$(COV_BUILD)/top/Vrrm_top,$(call cov_group,$(g),$(TOP_TESTS)))))
$(foreach g,$(shell seq 1 $(COV_TOP_GROUPS)),$(eval $(call coverage_run,top-lean-$(g),$(COV_BUILD)/top-lean/Vrrm_top,--lean $(call cov_group,$(g),$(filter-out --lean,$(TOP_LEAN_TESTS))))))

# MERGE AND REPORT
COV_MERGED := $(COV_BUILD)/merged.dat

# The top-level runs come first so that make starts their long builds early.
COV_TOP_RUNS := $(filter $(COV_DATA)/top-%,$(COV_RUNS))
COV_ORDERED_RUNS := $(COV_TOP_RUNS) $(filter-out $(COV_TOP_RUNS),$(COV_RUNS))

.PHONY: coverage-report
coverage-report: $(COV_ORDERED_RUNS) $(COV_TIME_ZERO)
	$(COV_MERGE) --write $(COV_MERGED) $(COV_RUNS)
	$(COV_MERGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null
	python3 dv/coverage/report.py --data $(COV_MERGED) --runs $(COV_RUNS) --time-zero $(COV_TIME_ZERO) \
		--exclusions dv/coverage/exclusions.tsv --checkers dv/checkers --test-plan doc/test_plan.rst \
		--units $(sort $(wildcard rtl/units/*.f)) --sources $(sort $(filter %.v,$(RTL_SOURCES))) \
		--out $(COV_BUILD)/report.txt
