# SYNTHESIS
# The libraries, don't-use list and constraints are set in syn/libraries.mk.
# Targets are named from BUILD and TOP, so this file is read after them.
include syn/libraries.mk

# The whole block is the run whose figures count. Units alone take their ports
# at the block's port delays, which are not their budgets inside the block, so
# those runs serve to work on paths inside a unit.
SYNTH_RESULTS := $(BUILD)/synth/$(TOP).result
SYNTH_UNITS := hs_l1_tlb hs_sched hs_l2_bank hs_miss_tracker hs_walker_pool hs_shootdown hs_resp_net hs_axi_rd
SYNTH_UNIT_RESULTS := $(SYNTH_UNITS:%=$(BUILD)/synth/%.result)
synth_threads = $(if $(filter $(TOP),$(1)),$(JOBS),2)

# A run fails on an exit code other than 0, on any warning or error, on a
# missing report section, and on negative setup slack by either timing: the
# netlist before repair, or the estimate with wires, clock tree and buffers.
$(BUILD)/synth/%.result: FORCE
	@$(RECORD)
	dir=$(BUILD)/synth/$*
	rm -rf $$dir
	mkdir -p $$dir
	missing=
	for file in $(SYNTH_LIBS) $(SYNTH_SDC) $(FULL_LIST); do [ -f $$file ] || missing="$$missing $$file"; done
	if [ -n "$$missing" ]; then
	  record FAIL synth:$* MISSING "not found:$$missing" $@
	  exit 0
	fi
	start=$$(date +%s)
	rc=0
	gatesyn tools/synth.tcl $$dir $* $(FULL_LIST) $(SYNTH_SDC) $(dir $(SYNTH_SDC)) $(call synth_threads,$*) \
	  "$(SYNTH_DONT_USE)" \
	  $(SYNTH_LIBS) \
	  > $$dir/report.txt 2> $$dir/messages.txt || rc=$$?
	seconds=$$(( $$(date +%s) - start ))
	awk -v seconds=$$seconds -v threads=$(call synth_threads,$*) -v top=$* -v list=$(FULL_LIST) \
	    -v messages=$$dir/messages.txt '
	  FILENAME == messages && /^Note: \[FLOW-040\]/ {
	    estimate = $$0; sub(/^Note: \[FLOW-040\] [^;]*; /, "", estimate)
	    if (match(estimate, /is met with [0-9.]+ ps/)) estimated_slack = substr(estimate, RSTART + 12, RLENGTH - 15) + 0
	    else if (match(estimate, /is missed by [0-9.]+ ps/)) estimated_slack = -substr(estimate, RSTART + 13, RLENGTH - 16)
	  }
	  FILENAME == messages && /^(Warning|ERROR|Error)/ { problems++ }
	  FILENAME != messages && /^#### / { section = $$2; unit = $$3 }
	  FILENAME != messages && section == "RESULTS" && /^(cells|registers|area|macros) / { figure[$$1] = $$2 }
	  FILENAME != messages && section == "RESULTS" && /^macro / { kinds = kinds (kinds == "" ? "" : ", ") $$2 " " $$3 }
	  FILENAME != messages && section == "RESULTS" && /^worst slack / { figure["wns"] = $$3 }
	  FILENAME != messages && section == "RESULTS" && /^total negative slack / { figure["tns"] = $$4 }
	  FILENAME != messages && section == "RESULTS" && /nets are over the limit/ { if ($$2 != "0") checks = checks " " $$0 }
	  FILENAME != messages && section == "UNITS" && /^endpoints / { endpoints = $$2; untimed = $$4 }
	  FILENAME != messages && (section == "UNIT" || section == "INSIDE") && /^Endpoint / && !((section, unit) in slack) {
	    if (section == "UNIT") units[++count] = unit
	    line = $$0; sub(/^Endpoint /, "", line); split(line, parts, ", slack ")
	    endpoint[section, unit] = parts[1]; slack[section, unit] = parts[2] + 0
	  }
	  FILENAME != messages && (section == "UNIT" || section == "INSIDE") && /^Startpoint / && !((section, unit) in start) {
	    line = $$0; sub(/^Startpoint /, "", line); sub(/,.*$$/, "", line); start[section, unit] = line
	  }
	  FILENAME != messages && section == "ESTIMATE" && /^Module / {
	    module = $$2; sub(/:$$/, "", module); sub(/__[0-9a-f]+$$/, "", module)
	  }
	  FILENAME != messages && section == "ESTIMATE" && /^Path from .*, slack / {
	    value = $$NF + 0
	    if (!(module in estimated) || value < estimated[module]) {
	      if (!(module in estimated)) modules[++module_count] = module
	      estimated[module] = value; line = $$0
	      sub(/^Path from /, "", line); sub(/: starts at .*$$/, "", line); estimated_path[module] = line
	    }
	  }
	  FILENAME != messages && section == "END" { ended = 1 }
	  END {
	    printf "synthesis of %s from %s at the slow corner, %d s on %d threads\n", top, list, seconds, threads
	    printf "  %-34s %s\n", "cells", figure["cells"]
	    printf "  %-34s %s\n", "flip-flops", figure["registers"]
	    printf "  %-34s %s (%s)\n", "macros", figure["macros"], kinds
	    printf "  %-34s %.1f um2\n", "area", figure["area"]
	    printf "  %-34s %.1f ps\n", "worst setup slack", figure["wns"]
	    printf "  %-34s %.1f ps\n", "total negative setup slack", figure["tns"]
	    printf "  %-34s %s\n", "layout estimate", estimate
	    printf "  %-34s %s of %s\n", "untimed endpoints", untimed, endpoints
	    if (checks != "") printf "  %-34s%s\n", "design rule violations", checks
	    printf "worst path ending in each unit (unit, slack ps, startpoint, endpoint)\n"
	    for (i = 1; i <= count; i++) {
	      u = units[i]
	      printf "  %-14s %9.1f  %s  ->  %s\n", u, slack["UNIT", u], start["UNIT", u], endpoint["UNIT", u]
	    }
	    printf "worst path inside each unit\n"
	    for (i = 1; i <= count; i++) {
	      u = units[i]
	      if (("INSIDE", u) in slack)
	        printf "  %-14s %9.1f  %s  ->  %s\n", u, slack["INSIDE", u], start["INSIDE", u], endpoint["INSIDE", u]
	    }
	    printf "layout estimate, worst path of each module built on its own\n"
	    for (i = 1; i <= module_count; i++) {
	      m = modules[i]
	      printf "  %-14s %9.1f  %s\n", m, estimated[m], estimated_path[m]
	    }
	    missing = ""
	    if (!ended) missing = missing " end of report"
	    if (count == 0) missing = missing " unit paths"
	    if (figure["cells"] == "" || figure["registers"] == "" || figure["macros"] == "" || figure["wns"] == "") missing = missing " results"
	    if (estimate == "") missing = missing " layout estimate"
	    if (estimated_slack == "") missing = missing " estimated slack"
	    printf "%d\t%s\t%s\t%s\n", problems + 0, (figure["wns"] == "" ? "-" : figure["wns"]),
	      (estimated_slack == "" ? "-" : estimated_slack), (missing == "" ? "-" : missing) > "/dev/stderr"
	  }' $$dir/messages.txt $$dir/report.txt > $$dir/summary.txt 2> $$dir/verdict.txt
	cat $$dir/summary.txt
	IFS=$$'\t' read -r problems wns estimated missing < $$dir/verdict.txt
	if [ $$rc -ne 0 ]; then
	  record FAIL synth:$* FAIL "exit $$rc, see $$dir/messages.txt" $@ $$dir/messages.txt
	elif [ "$$problems" -ne 0 ]; then
	  record FAIL synth:$* FAIL "$$problems warnings or errors, see $$dir/messages.txt" $@ $$dir/messages.txt
	elif [ "$$missing" != - ]; then
	  record FAIL synth:$* FAIL "report lacks:$$missing, see $$dir/report.txt" $@
	elif awk -v wns="$$wns" -v estimated="$$estimated" 'BEGIN { exit !(wns < 0 || estimated < 0) }'; then
	  record FAIL synth:$* FAIL "setup missed, worst slack $$wns ps, $$estimated ps by the layout estimate, see $$dir/summary.txt" $@
	else
	  record PASS synth:$* PASS "setup met, worst slack $$wns ps, $$estimated ps by the layout estimate" $@
	fi
