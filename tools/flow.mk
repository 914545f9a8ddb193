# SIMULATOR
# $(call sim_run,FILE_LIST,TOP,SEED,ARGS) compiles and runs in one step.
sim_run = poppy sim --threads 1 --build-threads 1 -f $(1) --top $(2) --seed $(3) $(4)

# $(call sim_build,FILE_LIST,TOP) only compiles, to tell a build error from a failing test.
sim_build = poppy sim --lint-only -f $(1) --top $(2)

# $(call sim_random_state,SEED,MODULE) starts every instance of MODULE from random register values.
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# ELABORATION CHECK
# The RAM wrappers place ASAP7 macros when SYNTHESIS is defined. The check
# reads port-only declarations of them, cut from the platform's models at run
# time, because the register file model does not parse.
FLOW_HOME ?= /opt/orfs/flow
MACRO_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_128x64.sv \
  $(FLOW_HOME)/platforms/asap7/verilog/fakeregfile_32x46.v
ELAB_RESULTS := $(BUILD)/elab/full.result $(BUILD)/elab/small.result
elab_list = $(if $(filter small,$(1)),$(SMALL_LIST),$(FULL_LIST))

$(BUILD)/elab/macros.v: $(wildcard $(MACRO_MODELS))
	@mkdir -p $(dir $@)
	for model in $^; do
	  awk '/^[ \t]*(reg|wire|integer|always|initial|specify|endmodule)([ \t(;]|$$)/ && !/^[ \t]*output/ { exit }
	    { print } END { print "endmodule" }' $$model
	done > $@.tmp
	mv $@.tmp $@

# Any warning fails the check, as does a refusal.
$(BUILD)/elab/%.result: FORCE $(BUILD)/elab/macros.v
	@$(RECORD)
	log=$(BUILD)/elab/$*.log
	mkdir -p $(BUILD)/elab
	missing=
	for model in $(MACRO_MODELS); do [ -f $$model ] || missing="$$missing $$model"; done
	if [ -n "$$missing" ]; then
	  record FAIL elab:$* MISSING "macro models not found:$$missing" $@
	  exit 0
	fi
	rc=0
	gatesyn lint --top $(TOP) --rules chip --no-latches --empty-blackboxes --ours $(BUILD)/elab/macros.v \
	  -f $(call elab_list,$*) > $$log 2>&1 || rc=$$?
	findings=$$(grep -cE '^(Warning|ERROR|Error)' $$log)
	if [ $$rc -eq 0 ] && [ $$findings -eq 0 ]; then
	  record PASS elab:$* PASS "$(call elab_list,$*), no latch, loop, undriven or multiply driven net" $@
	else
	  record FAIL elab:$* FAIL "exit $$rc, $$findings findings, see $$log" $@ $$log
	fi

# VERSIONS
tool-versions:
	@poppy --version
	gatesyn --version
	laypnr --version
	eqcheck --version
	verilator --version
	slang --version
	verible-verilog-format --version | head -n 1

.PHONY: tool-versions
