BUILD ?= build
JOBS ?= $(shell nproc)

include tools/tools.mk

# COMPILER CACHE
# Each planted fault compiles the same harness again. Paths are hashed relative to the
# work tree, so the copies of the planted faults hit the objects of the main tree.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

RTL_F := rtl/rrm.f
RTL_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/*/*.f rtl/include/*.vh) $(RTL_F)
CHECKERS := $(wildcard dv/checkers/*.sv)
LEAN_PARAMS := -GSOFT_EN=0 -GXOR_EN=0

TEST_TARGETS :=

.PHONY: all lint lint-verilator lint-slang test elab model mutants formal coverage clean

all: lint test elab

# SIMULATION BUILD AND TEST FUNCTIONS
# $(1) name, $(2) top module, $(3) C++ sources, $(4) extra Verilog sources and options, $(5) run arguments
define sim_build
$(BUILD)/$(1)/V$(2): $(RTL_SOURCES) $(CHECKERS) $(3) $(filter %.v %.sv,$(4))
	$$(SIM_VERILATE) $$(SIM_VERILATE_FLAGS) -j $(JOBS) -Mdir $(BUILD)/$(1) --top-module $(2) \
		-o V$(2) -f $(RTL_F) $(CHECKERS) $(4) $(3)
endef

define sim_test
$(call sim_build,$(1),$(2),$(3),$(4))

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/V$(2)
	$(BUILD)/$(1)/V$(2) $(5)

TEST_TARGETS += test-$(1)
endef

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include dv/gate/gate.mk
-include dv/harness/tests/harness_tests.mk
-include dv/model/model.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module rrm_top
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module rrm_top $(LEAN_PARAMS)

lint-slang:
	slang -q -f $(RTL_F) --top rrm_top
	slang -q -f $(RTL_F) --top rrm_top $(LEAN_PARAMS)

# TESTS
test: $(TEST_TARGETS) $(TOP_GROUP_TARGETS) harness-tests

# CONTINUOUS INTEGRATION
# Lint, tests, elaboration and coverage in one make, so that the coverage models build while
# the tests run. The top-level builds of both simulators come first, because their suites
# are the longest chains.
.PHONY: ci-checks
ci-checks: $(BUILD)/top/Vrrm_top $(BUILD)/top-lean/Vrrm_top $(COV_BUILD)/top/Vrrm_top \
	$(COV_BUILD)/top-lean/Vrrm_top lint test elab coverage

# PLANTED FAULTS
# Each row of dv/mutants/table.tsv is a deliberate test bug applied to a copy of rtl/.
mutants:
	dv/mutants/run.sh

# LINE, BRANCH AND COVER POINT COVERAGE
coverage: coverage-report

# ELABORATION CHECK
elab:
	$(ELAB_LINT) --top rrm_top -f $(RTL_F)
	$(ELAB_LINT) --top rrm_top -f $(RTL_F) $(LEAN_PARAMS)

# SIGN-OFF
# Synthesis, layout and equivalence of every unit, then the check of the
# flow's reports. The units go on after one of them fails, so that the check
# lists every unit.
SIGNOFF_UNITS ?= $(PNR_UNITS)

.PHONY: pnr
pnr:
	$(MAKE) -k $(foreach unit,$(SIGNOFF_UNITS),$(EQUIV_DIR)/unit/$(unit)/result.txt); \
	status=$$?; \
	python3 syn/pnr/check_signoff.py --out $(PNR_DIR)/signoff.txt \
		--reports '$(call pnr_reports,{unit})' \
		--summary '$(PNR_DIR)/unit/{unit}/summary.txt' \
		--equiv '$(EQUIV_DIR)/unit/{unit}/result.txt' $(SIGNOFF_UNITS); \
	check=$$?; \
	test $$status -eq 0 && test $$check -eq 0

clean:
	rm -rf $(BUILD)
