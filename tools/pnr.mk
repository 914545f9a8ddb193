# PLACE AND ROUTE
# Outside CI. Each run synthesizes its top with gatesyn, lays it out under the
# stock OpenROAD flow scripts with laypnr as their OpenROAD, reads the flow's
# reports with pnr/report.tcl and proves the routed netlist equal to the RTL
# with eqcheck. The layout config and report script are in pnr/, the
# constraints are syn/constraints.sdc. Read after tools/synth.mk.
PNR_CORES ?= 3
PNR_TIMEOUT ?= 14400
PNR_TOOL ?= /usr/local/bin/laypnr
PNR_CONFIG := pnr/config.mk
PNR_REPORT := pnr/report.tcl
PNR_WIRING := tools/wiring.tcl
PNR_SDC := syn/constraints.sdc

# The small top is laid out whole and each unit alone at full size. A run
# reduced by its parameters lists them in PNR_PARAMS_<run> as -G words.
PNR_UNITS := hs_walker_pool hs_sched hs_miss_tracker hs_l2_bank hs_l1_tlb hs_resp_net hs_shootdown hs_axi_rd
PNR_RUNS := hs_tlb_small $(PNR_UNITS)
pnr_top = $(if $(filter hs_tlb_small,$(1)),$(TOP),$(1))
pnr_list = $(if $(filter hs_tlb_small,$(1)),$(SMALL_LIST),$(FULL_LIST))

# The heavy steps of a run (synthesis, layout, equivalence) hold one of two
# lanes, so that at most two of them run at once: the small top in one lane,
# the units one after another in the other.
pnr_lane = $(if $(filter hs_tlb_small,$(1)),1,2)
define PNR_LANE
take_lane() {
  mkdir -p $(BUILD)/pnr
  exec {lane_fd}> $(BUILD)/pnr/lane$(1).lock
  flock $$lane_fd
}
endef

PNR_MACRO_LIBS := $(filter %fakeram7_128x64.lib %fakeregfile_32x46.lib,$(SYNTH_LIBS))

# SYNTHESIS FOR LAYOUT
# As make synth, but registers keep the polarity of the source and each
# synchronous reset gets a gate where the cells would keep an unknown value,
# so that the netlist leaves reset known in simulation. The stages guide the
# equivalence check, and the reference is the RTL as read. The check takes an
# unknown value of the reference as free, so the netlist must agree whatever
# it holds, and the count of such values is only noted here.
$(BUILD)/pnr/%/synth.result: FORCE
	@$(RECORD)
	$(call PNR_LANE,$(call pnr_lane,$*))
	dir=$(BUILD)/pnr/$*/synth
	top=$(call pnr_top,$*)
	take_lane
	rm -rf $$dir
	mkdir -p $$dir
	start=$$(date +%s)
	rc=0
	TMPDIR=/tmp /usr/bin/time -o $$dir/memory.txt -f %M gatesyn --top $$top --threads $(PNR_CORES) $(SYNTH_LIBS:%=--lib %) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --sdc $(SYNTH_SDC) --sdc-dir $(dir $(SYNTH_SDC)) \
	  --same-polarity --reset i_rst_n --reset-gates --gates-where-needed --stages $$dir/stages \
	  -o $$dir/$$top.v -f $(call pnr_list,$*) $(PNR_PARAMS_$*) > $$dir/messages.txt 2>&1 || rc=$$?
	if [ $$rc -eq 0 ]; then
	  gatesyn ref --top $$top $(PNR_MACRO_LIBS:%=--lib %) -o $$dir/ref.v --findings $$dir/ref.found \
	    -f $(call pnr_list,$*) $(PNR_PARAMS_$*) > $$dir/ref.txt 2>&1 || rc=$$?
	fi
	seconds=$$(( $$(date +%s) - start ))
	summary=$$(sed -n 's/^Note: \[FLOW-040\] //p' $$dir/messages.txt)
	if [ $$rc -ne 0 ] || [ ! -f $$dir/$$top.v ] || [ ! -f $$dir/ref.v ]; then
	  record FAIL synth:$* FAIL "exit $$rc, see $$dir/messages.txt and $$dir/ref.txt" $@ $$dir/messages.txt
	elif grep -Eq '^(Warning|ERROR|Error)' $$dir/messages.txt $$dir/ref.txt; then
	  record FAIL synth:$* FAIL "warnings or errors, see $$dir/messages.txt and $$dir/ref.txt" $@ $$dir/messages.txt
	elif grep -q '^stop ' $$dir/ref.found; then
	  record FAIL synth:$* FAIL "no reference written, see $$dir/ref.found" $@
	else
	  unknowns=$$(grep -cE '^(x|z|undriven) ' $$dir/ref.found)
	  record PASS synth:$* PASS "$$seconds s, $$(( $$(cat $$dir/memory.txt) / 1024 )) MB, $$summary; $$unknowns unknown or undriven values in the reference" $@
	fi

# LAYOUT
# The netlist and the constraints are put in place of the flow's own
# synthesis, and -o keeps make from redoing it. The report script then runs
# in the flow's environment and prints the run's table; its last line says
# whether every figure is met. laypnr's check_wiring then looks for opens
# and dead ends in the routed metal.
# The flow reads settings.mk from its working folder and private.mk from
# PRIVATE_DIR if they exist, so it runs in the run's own new folder with
# PRIVATE_DIR inside it, where neither can be left over.
pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C $(abspath $(BUILD)/pnr/$(1)/flow) -f $(FLOW_HOME)/Makefile \
  FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PRIVATE_DIR=$(abspath $(BUILD)/pnr/$(1)/flow/private) \
  WORK_HOME=$(abspath $(BUILD)/pnr/$(1)/flow) DESIGN_NAME=$(call pnr_top,$(1)) DESIGN_NICKNAME=$(1) \
  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/pnr/$(1)/synth/$(call pnr_top,$(1)).v) \
  OPENROAD_EXE=$(PNR_TOOL) NUM_CORES=$(PNR_CORES)
pnr_results = $(abspath $(BUILD)/pnr/$(1)/flow/results/asap7/$(1)/base)

$(BUILD)/pnr/%/layout.result: $(BUILD)/pnr/%/synth.result
	@$(RECORD)
	$(call PNR_LANE,$(call pnr_lane,$*))
	dir=$(BUILD)/pnr/$*
	results=$(call pnr_results,$*)
	netlist=$$dir/synth/$(call pnr_top,$*).v
	rm -rf $$dir/flow $$dir/report.txt $$dir/wiring.log
	if ! grep -q '^PASS' $(BUILD)/pnr/$*/synth.result || [ ! -f $$netlist ]; then
	  record FAIL pnr:$* MISSING "synthesis failed, see $(BUILD)/pnr/$*/synth.result" $@
	  exit 0
	fi
	take_lane
	mkdir -p $$results
	cp -p $$netlist $$results/1_2_yosys.v
	cp -p $(PNR_SDC) $$results/1_2_yosys.sdc
	start=$$(date +%s)
	rc=0
	# timeout puts the flow in a process group of its own, which is stopped
	# with the recipe.
	timeout $(PNR_TIMEOUT) $(call pnr_flow,$*) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish \
	  > $$dir/flow.log 2>&1 &
	flow_pid=$$!
	trap 'kill -- -$$flow_pid 2> /dev/null; exit 1' INT TERM
	wait $$flow_pid || rc=$$?
	trap - INT TERM
	seconds=$$(( $$(date +%s) - start ))
	if [ $$rc -ne 0 ]; then
	  record FAIL pnr:$* FAIL "flow exit $$rc after $$seconds s, see $$dir/flow.log" $@ $$dir/flow.log
	  exit 0
	fi
	memory=$$(grep -ho 'Peak memory: [0-9]*KB' $$dir/flow/logs/asap7/$*/base/*.log | tr -dc '0-9\n' | sort -n | tail -n 1)
	$(call pnr_flow,$*) run RUN_SCRIPT=$(abspath $(PNR_REPORT)) RUN_LOG_NAME_STEM=7_report > $$dir/report.log 2>&1
	awk '/^run / { table = 1 } table' $$dir/report.log > $$dir/report.txt
	cat $$dir/report.txt
	verdict=$$(tail -n 1 $$dir/report.txt)
	misses=$$(grep -c '^miss: ' $$dir/report.txt)
	$(call pnr_flow,$*) run RUN_SCRIPT=$(abspath $(PNR_WIRING)) RUN_LOG_NAME_STEM=7_wiring > $$dir/wiring.log 2>&1
	faults=$$(sed -n 's/^wiring faults \([0-9][0-9]*\)$$/\1/p' $$dir/wiring.log | tail -n 1)
	if [ "$$verdict" != "layout passes" ] && [ "$$verdict" != "layout fails" ]; then
	  record FAIL pnr:$* FAIL "the report script gave no verdict, see $$dir/report.log" $@ $$dir/report.log
	elif [ -z "$$faults" ]; then
	  record FAIL pnr:$* FAIL "the wiring check gave no count, see $$dir/wiring.log" $@ $$dir/wiring.log
	elif [ "$$verdict" = "layout fails" ] || [ "$$faults" -ne 0 ]; then
	  record FAIL pnr:$* FAIL "$$seconds s, $$misses misses, $$faults wiring faults, see $$dir/report.txt and $$dir/wiring.log" $@
	else
	  record PASS pnr:$* PASS "$$seconds s, $$(( $${memory:-0} / 1024 )) MB, every net routed without wiring faults, no DRC violation, every port delay given, setup and hold met at every corner" $@
	fi

# EQUIVALENCE OF THE ROUTED NETLIST
# eqcheck refuses inputs in its working folder and paths through links, so
# it runs in a real folder with the inputs one folder below.
PNR_EQ_BUDGET ?= 5400

$(BUILD)/pnr/%/eqcheck.result: $(BUILD)/pnr/%/layout.result
	@$(RECORD)
	$(call PNR_LANE,$(call pnr_lane,$*))
	dir=$(BUILD)/pnr/$*/eqcheck
	synth=$(BUILD)/pnr/$*/synth
	routed=$(call pnr_results,$*)/6_final.v
	rm -rf $$dir
	mkdir -p $$dir/in
	missing=
	for file in $$routed $$synth/ref.v $$synth/ref.v.boxes $$synth/stages/hints.lec; do
	  [ -f $$file ] || missing="$$missing $$file"
	done
	if [ -n "$$missing" ]; then
	  record FAIL eqcheck:$* MISSING "not found:$$missing" $@
	  exit 0
	fi
	cp $$routed $$dir/in/routed.v
	cp $$synth/ref.v $$synth/ref.v.boxes $$dir/in/
	cp -r $$synth/stages $$dir/in/stages
	{
	  echo "input_paths:"
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
	  echo "verilog_design1_top: '$(call pnr_top,$*)'"
	  echo "verilog_design2_top: '$(call pnr_top,$*)'"
	  echo "liberty_files: [$$(printf "'%s', " $(SYNTH_LIBS) | sed 's/, $$//')]"
	  echo "mode: replace"
	  echo "golden_x: free"
	  echo "coarse_cells: true"
	  echo "clock: ['i_clk']"
	  echo "hints: ['in/stages']"
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"
	  echo "threads: $(PNR_CORES)"
	} > $$dir/job.yaml
	take_lane
	start=$$(date +%s)
	rc=0
	(cd $$dir && exec /usr/bin/time -o ../eqcheck-memory.txt -f %M eqcheck --config job.yaml) > $$dir/eqcheck.log 2>&1 || rc=$$?
	seconds=$$(( $$(date +%s) - start ))
	verdict=$$(grep -o 'Verdict: [A-Z]*' $$dir/eqcheck.log | tail -n 1)
	if [ $$rc -eq 0 ]; then
	  record PASS eqcheck:$* PASS "$$seconds s, $$(( $$(cat $$dir/../eqcheck-memory.txt) / 1024 )) MB, routed netlist equal to the RTL ($$verdict)" $@
	else
	  record FAIL eqcheck:$* FAIL "exit $$rc after $$seconds s ($$verdict), see $$dir/eqcheck.log" $@ $$dir/eqcheck.log
	fi

# GATE-LEVEL TESTS OF THE SMALL TOP
# The synthesized netlist runs from X with the kit's cell models, without
# their timing, and models of the macros from dv/gate. The testbench takes
# its sizes from hs_pkg, so it gets a copy whose core, bank and walker counts
# are those of the small top's file list.
PNR_GATE_TEST := random

# The known-failures list excuses no gate-level test, because both are part
# of the sign-off.
define PNR_STRICT
record_test() {
  local status=FAIL
  [ "$$2" = PASS ] && status=PASS
  record $$status "$$@"
}
endef
PNR_GATE_RESULTS := $(BUILD)/pnr/gate/top-$(PNR_GATE_TEST).result $(BUILD)/pnr/gate/reset-x.result
PNR_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

$(BUILD)/pnr/gate/hs_pkg.sv: rtl/hs_pkg.sv $(SMALL_LIST)
	@mkdir -p $(dir $@)
	awk 'FILENAME != "rtl/hs_pkg.sv" { if (sub(/^-G/, "")) { split($$0, pair, "="); size[pair[1]] = pair[2] }; next }
	  { for (name in size) if ($$0 ~ "localparam int unsigned " name " = ") sub(/= [0-9]+;/, "= " size[name] ";"); print }' \
	  $(SMALL_LIST) rtl/hs_pkg.sv > $@

$(BUILD)/pnr/gate/files.f: $(BUILD)/pnr/gate/hs_pkg.sv $(BUILD)/pnr/hs_tlb_small/synth.result
	@{
	  echo $(BUILD)/pnr/gate/hs_pkg.sv
	  printf '%s\n' $(PNR_CELL_MODELS)
	  echo dv/gate/fakeram7_128x64.sv
	  echo dv/gate/fakeregfile_32x46.sv
	  echo $(BUILD)/pnr/hs_tlb_small/synth/$(TOP).v
	  echo +incdir+dv/top
	  echo +define+GATE_NETLIST
	  grep -v -e '^-f' -e 'incdir' -e 'tb_top_props' dv/top/files.f
	  echo dv/gate/tb_reset_x.sv
	} > $@

$(BUILD)/pnr/gate/top-%.result: $(BUILD)/pnr/gate/files.f
	@$(RECORD)
	$(PNR_STRICT)
	seed=$$(awk -v name=$* '$$1 == name { print $$2; exit }' dv/top/tests.txt)
	$(call run_sim_test,gate:top-$*,$(BUILD)/pnr/gate/files.f,tb_top,$$seed,-nospecify +test=$*,$(BUILD)/pnr/gate/top-$*.log,$@)

$(BUILD)/pnr/gate/reset-x.result: $(BUILD)/pnr/gate/files.f
	@$(RECORD)
	$(PNR_STRICT)
	$(call run_sim_test,gate:reset-x,$(BUILD)/pnr/gate/files.f,tb_reset_x,1,-nospecify,$(BUILD)/pnr/gate/reset-x.log,$@)

# UNITS OF THE TOP
# Every unit that the top instantiates has a layout run of its own.
$(BUILD)/pnr/units.result: FORCE
	@$(RECORD)
	found=$$(awk 'match($$0, /^[ \t]*hs_[a-z0-9_]+[ \t]*(#|[a-z_][a-z0-9_]*[ \t]*\()/) {
	  name = $$1; sub(/[^a-z0-9_].*$$/, "", name); print name }' rtl/$(TOP).sv | sort -u)
	missing=$$(for unit in $$found; do [[ " $(PNR_UNITS) " == *" $$unit "* ]] || echo $$unit; done)
	if [ -z "$$found" ]; then
	  record FAIL pnr:units MISSING "no unit instance found in rtl/$(TOP).sv" $@
	elif [ -n "$$missing" ]; then
	  record FAIL pnr:units FAIL "units of rtl/$(TOP).sv without a layout run: $$(echo $$missing)" $@
	else
	  record PASS pnr:units PASS "$$(echo $$found | wc -w) units of rtl/$(TOP).sv, each laid out alone" $@
	fi

# ALL RUNS
PNR_RESULTS := $(BUILD)/pnr/units.result $(foreach run,$(PNR_RUNS),$(foreach step,synth layout eqcheck,$(BUILD)/pnr/$(run)/$(step).result)) \
  $(PNR_GATE_RESULTS)

# In make pnr the units of the second lane follow one another by make's own
# order as well, so that the units waiting for the lane take none of make's
# jobs from the small top and the gate-level tests.
ifneq ($(filter pnr,$(MAKECMDGOALS)),)
pnr_pairs := $(filter-out :%,$(join $(wordlist 2,$(words $(PNR_UNITS)),$(PNR_UNITS)),$(addprefix :,$(PNR_UNITS))))
$(foreach pair,$(pnr_pairs),$(eval $(BUILD)/pnr/$(word 1,$(subst :, ,$(pair)))/synth.result: \
  | $(BUILD)/pnr/$(word 2,$(subst :, ,$(pair)))/eqcheck.result))
endif

# The tables of all layout runs, under one header.
define PNR_TABLES
header=
for run in $(PNR_RUNS); do
  report=$(BUILD)/pnr/$$run/report.txt
  [ -f $$report ] || continue
  [ -n "$$header" ] || sed -n 1p $$report
  header=1
  sed -n 2p $$report
done
endef

# One run alone, such as make pnr-hs_sched.
$(PNR_RUNS:%=pnr-%): pnr-%: $(BUILD)/pnr/%/eqcheck.result
	@$(call summarize,$(BUILD)/pnr/$*/synth.result $(BUILD)/pnr/$*/layout.result $^)

.PHONY: $(PNR_RUNS:%=pnr-%)
