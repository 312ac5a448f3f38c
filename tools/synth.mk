# The rules below must not become the default goal of the including Makefile.
SYNTH_OUTER_GOAL := $(.DEFAULT_GOAL)

BUILD ?= build
JOBS ?= $(shell nproc)
SYNTH ?= gatesyn

SYNTH_DIR := $(BUILD)/synth
SYNTH_TOP := rrm_top
SYNTH_FILE_LIST := rtl/rrm.f
SYNTH_SDC := syn/rrm_top.sdc
SYNTH_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/*/*.f rtl/include/*.vh) $(SYNTH_FILE_LIST)
SYNTH_RTL_OPTIONS := -define RRM_USE_MACROS

# ASAP7 LIBRARIES
# Slow corner (SS) RVT cells from the flow's platform. The macro library comes
# last because the first library sets the time unit (picoseconds).
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
ASAP7_CORNER_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
ASAP7_LEFS := \
	$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(ASAP7_DIR)/lef/fakeregfile_128x64.lef

# Fractional-drive cells and the scan and clock-gate cells are left to layout,
# as in the platform's own dont-use list.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_LIBS := $(call ASAP7_CORNER_LIBS,SS) $(ASAP7_MACRO_LIBS)

# UNITS
# Each unit top at the parameters the default build gives it, which are the
# module defaults. SYNTH_UNIT_OPTIONS_<unit> can set others.
SYNTH_UNITS := timebase regs jobs hcache die_sched cmd_build dec_arb policy valley soft xor axi health

# SCRIPT
# Arguments: top, constraints, output folder, file list, then read_rtl options.
# Libraries, LEFs, dont-use patterns and threads come from the environment.
define SYNTH_TCL
lassign $argv top sdc out file_list
set rtl_options [lrange $argv 4 end]

proc read_file_list {path} {
    set chan [open $path]
    set text [read $chan]
    close $chan
    set words {}
    foreach line [split $text "\n"] {
        regsub {//.*$} $line {} line
        lappend words {*}[regexp -all -inline {\S+} $line]
    }
    set sources {}
    set includes {}
    for {set i 0} {$i < [llength $words]} {incr i} {
        set word [lindex $words $i]
        if {$word eq "-f"} {
            incr i
            lassign [read_file_list [lindex $words $i]] more_sources more_includes
            lappend sources {*}$more_sources
            lappend includes {*}$more_includes
        } elseif {[string match +incdir+* $word]} {
            foreach dir [split [string range $word 8 end] +] {
                if {$dir ne ""} {
                    lappend includes $dir
                }
            }
        } else {
            lappend sources $word
        }
    }
    return [list $sources $includes]
}

# LIBRARIES
read_liberty {*}$env(SYNTH_LIBS)
set_dont_use $env(SYNTH_DONT_USE)
read_lef {*}$env(SYNTH_LEFS)
set_thread_count $env(SYNTH_THREADS)

# DESIGN
lassign [read_file_list $file_list] sources includes
set read_options [list -top $top]
foreach dir $includes {
    lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$rtl_options {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# The inner stages guide the equivalence check of the netlist.
synthesize -stages $out/stages

# REPORTS
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 10 -digits 1 > $out/paths.txt
report_checks -path_count 1000 -format end -digits 1 > $out/endpoints.txt
write_netlist $out/$top.v

# PER UNIT
# Endpoints are grouped by the top-level instance they lie in. Registers of
# the top module itself count under its name, and output ports apart.
set macro_inputs [get_pins -filter direction==input \
    -of_objects [get_cells -filter is_macro==true *]]
set internal_ends [concat [all_registers -data_pins] $macro_inputs]
array set unit_pins {}
array set unit_worst {}
array set unit_failing {}
foreach pin [concat $internal_ends [all_outputs]] {
    set name [get_full_name $pin]
    set dot [string first . $name]
    if {[get_property $pin is_port]} {
        set unit outputs
    } elseif {$dot < 0} {
        set unit $top
    } else {
        set unit [string range $name 0 [expr {$dot - 1}]]
    }
    set pin_slack [get_property $pin slack_max]
    if {$pin_slack >= 1e29} {
        continue
    }
    lappend unit_pins($unit) $pin
    if {![info exists unit_failing($unit)]} {
        set unit_worst($unit) $pin_slack
        set unit_failing($unit) 0
    }
    if {$pin_slack < $unit_worst($unit)} {
        set unit_worst($unit) $pin_slack
    }
    if {$pin_slack < 0} {
        incr unit_failing($unit)
    }
}
set unit_report [open $out/units.txt w]
puts $unit_report [format "%-14s %10s %10s %12s" unit endpoints failing worst_ps]
foreach unit [lsort [array names unit_pins]] {
    puts $unit_report [format "%-14s %10d %10d %12.1f" $unit \
        [llength $unit_pins($unit)] $unit_failing($unit) $unit_worst($unit)]
}
close $unit_report
file delete $out/unit_paths.txt
foreach unit [lsort [array names unit_pins]] {
    report_checks -path_count 3 -digits 1 -to $unit_pins($unit) >> $out/unit_paths.txt
}

# SUMMARY
# The layout estimate counts the buffer trees that layout builds on wide nets,
# while report_results times these nets unbuffered.
set estimated_slack 1e30
set chan [open $out/estimate.txt]
foreach line [split [read $chan] "\n"] {
    if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> path_slack]} {
        set estimated_slack [expr {min($estimated_slack, $path_slack)}]
    }
}
close $chan
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength [get_cells *]]"
puts $summary "macros [llength [get_cells -filter is_macro==true *]]"
puts $summary "estimated_setup_slack_ps [format %.1f $estimated_slack]"
puts $summary "unbuffered_setup_slack_ps [format %.1f [worst_slack -max]]"
puts $summary "unbuffered_total_negative_ps [format %.1f [total_negative_slack -max]]"
close $summary
endef

SYNTH_ENV = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(ASAP7_LEFS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS=$(JOBS)

# $(1) output folder, $(2) top module, $(3) extra read_rtl options
define synth_run
	@test -n "$(ASAP7_DIR)" && test -d "$(ASAP7_LIB_DIR)" || \
		{ echo "synth: ASAP7 platform not found, set FLOW_HOME or ASAP7_DIR"; exit 1; }
	@mkdir -p $(1)
	$(SYNTH_ENV) $(SYNTH) $(SYNTH_DIR)/synth.tcl $(2) $(SYNTH_SDC) $(1) $(SYNTH_FILE_LIST) \
		$(SYNTH_RTL_OPTIONS) $(3) > $(1)/synth.log 2>&1 || \
		{ tail -n 30 $(1)/synth.log; exit 1; }
endef

SYNTH_PRINT = @awk '{ printf "  %-30s %s\n", $$1, $$2 }' $(1)/summary.txt; \
	grep -h 'FLOW-04[0-2]' $(1)/synth.log || true

.PHONY: synth synth-check synth-units

$(SYNTH_DIR):
	mkdir -p $@

$(SYNTH_DIR)/synth.tcl: tools/synth.mk | $(SYNTH_DIR)
	$(file >$@,$(value SYNTH_TCL))

$(SYNTH_DIR)/full/summary.txt: $(SYNTH_SOURCES) $(SYNTH_SDC) $(SYNTH_DIR)/synth.tcl
	$(call synth_run,$(SYNTH_DIR)/full,$(SYNTH_TOP))

synth: $(SYNTH_DIR)/full/summary.txt
	@echo "synthesis of $(SYNTH_TOP), reports in $(SYNTH_DIR)/full"
	$(call SYNTH_PRINT,$(SYNTH_DIR)/full)

# The check uses the layout estimate. The unbuffered figure is reported too,
# but wide nets without their buffers make it far too pessimistic for a gate.
synth-check: $(SYNTH_DIR)/full/summary.txt
	@awk '$$1 == "estimated_setup_slack_ps" { slack = $$2 } \
		END { if (slack == "" || slack < 0) { print "synth-check: setup slack " slack " ps"; exit 1 } \
		print "synth-check: setup met, slack " slack " ps" }' $<

# UNIT BY UNIT
define synth_unit_rule
$(SYNTH_DIR)/unit/$(1)/summary.txt: $(SYNTH_SOURCES) $(SYNTH_SDC) $(SYNTH_DIR)/synth.tcl
	$$(call synth_run,$(SYNTH_DIR)/unit/$(1),rrm_$(1),$(SYNTH_UNIT_OPTIONS_$(1)))

.PHONY: synth-unit-$(1)
synth-unit-$(1): $(SYNTH_DIR)/unit/$(1)/summary.txt
	@echo "synthesis of rrm_$(1)"
	$$(call SYNTH_PRINT,$(SYNTH_DIR)/unit/$(1))
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_unit_rule,$(unit))))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

.DEFAULT_GOAL := $(SYNTH_OUTER_GOAL)
