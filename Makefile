SHELL := bash
.SHELLFLAGS := -o pipefail -c
.ONESHELL:
.DEFAULT_GOAL := ci

JOBS ?= $(shell nproc 2>/dev/null || echo 2)
MAKEFLAGS += -j$(JOBS) -k -Otarget --no-print-directory

BUILD := build
TOP := hs_tlb
FULL_LIST := rtl/hs_tlb.f
SMALL_LIST := rtl/hs_tlb_small.f
KNOWN_FAILURES := dv/known_failures.txt

# Seed 1 starts the DUT from X, seed 2 from a random register state.
UNIT_SEEDS := 1 2
RANDOM_STATE_SEEDS := 2
TEST_TIMEOUT ?= 900

.PHONY: ci lint test elab model mutants synth synth-units test-one clean FORCE
FORCE:

# RESULT RECORDS
# Every check writes one tab-separated line: status, name, raw result, detail.
# The status is PASS, FAIL, XFAIL or XPASS; the raw result is PASS, FAIL,
# BUILD, TIMEOUT or MISSING. Only tests can be listed as known failures.
define RECORD
record() {
  local status=$$1 name=$$2 raw=$$3 detail=$$4 out=$$5 log=$${6:-}
  mkdir -p "$$(dirname "$$out")"
  printf '%s\t%s\t%s\t%s\n' "$$status" "$$name" "$$raw" "$$detail" > "$$out"
  printf '%-6s %s  %s\n' "$$status" "$$name" "$$detail"
  if [ "$$status" = FAIL ] && [ -n "$$log" ] && [ -f "$$log" ]; then
    tail -n 15 "$$log" | sed 's/^/       | /'
  fi
}
record_test() {
  local name=$$1 raw=$$2 detail=$$3 out=$$4 log=$${5:-} status reason
  if [ "$$raw" = PASS ]; then status=PASS; else status=FAIL; fi
  if [ -f $(KNOWN_FAILURES) ] && reason=$$(awk -v name="$$name" \
      '$$1 == name { $$1 = ""; sub(/^[ \t]+/, ""); print; found = 1; exit } END { exit !found }' \
      $(KNOWN_FAILURES)); then
    if [ -z "$$reason" ]; then
      detail="$$detail (listed as a known failure without a reason, so not excused)"
    elif [ "$$status" = PASS ]; then
      status=XPASS
      detail="unexpected pass, listed as a known failure: $$reason"
    else
      status=XFAIL
      detail="$$detail (known failure: $$reason)"
    fi
  fi
  record "$$status" "$$name" "$$raw" "$$detail" "$$out" "$$log"
}
endef

# $(call summarize,RESULT_FILES)
define summarize
for result in $(1); do
  if [ -s "$$result" ]; then cat "$$result"; else printf 'FAIL\t%s\tMISSING\tno result written\n' "$$result"; fi
done | awk -F'\t' '
  $$1 == "PASS" { passed++ }
  $$1 == "XPASS" { passed++; xpass = xpass " " $$2 }
  $$1 == "XFAIL" { expected++; xfail = xfail " " $$2 }
  $$1 == "FAIL" { failed++; fail = fail " " $$2 }
  END {
    if (xpass != "") print "unexpected passes:" xpass
    if (expected) print "expected failures (" expected ", not counted):" xfail
    if (failed) print "failed:" fail
    printf "%d passed, %d failed\n", passed, failed
    exit (failed > 0 || passed == 0)
  }'
endef

# SIMULATOR AND SYNTHESIS TOOL COMMANDS
include tools/flow.mk

# FORMAL PROOFS AND COVERAGE
include formal/formal.mk
include cov/coverage.mk

# $(call run_sim_test,NAME,FILE_LIST,TOP,SEED,ARGS,LOG,RESULT)
define run_sim_test
mkdir -p "$$(dirname $(6))"
if [ ! -f $(2) ]; then
  record_test $(1) MISSING "file list $(2) not found" $(7)
  exit 0
fi
if [ -z "$(strip $(4))" ]; then
  record_test $(1) MISSING "no seed given" $(7)
  exit 0
fi
rc=0
timeout $(TEST_TIMEOUT) $(call sim_run,$(2),$(3),$(4),$(5)) > $(6) 2>&1 || rc=$$?
summary=$$(grep -Eo '[0-9]+ passed, [0-9]+ failed' $(6) | tail -n 1)
if [ $$rc -eq 124 ]; then
  record_test $(1) TIMEOUT "no result within $(TEST_TIMEOUT) s, see $(6)" $(7) $(6)
elif [ $$rc -ne 0 ] && ! $(call sim_build,$(2),$(3)) > $(6).build 2>&1; then
  record_test $(1) BUILD "build error, see $(6).build" $(7) $(6).build
elif [ $$rc -ne 0 ]; then
  record_test $(1) FAIL "exit $$rc, see $(6)" $(7) $(6)
elif [[ ! "$$summary" =~ ^([0-9]+)\ passed,\ 0\ failed$$ ]] || [ "$${BASH_REMATCH[1]}" -eq 0 ] \
    || grep -Eq '[0-9]+ passed, [1-9][0-9]* failed' $(6); then
  record_test $(1) FAIL "no clean 'N passed, 0 failed' line, see $(6)" $(7) $(6)
else
  record_test $(1) PASS "$$summary" $(7)
fi
endef

# LINT
LINT_RESULTS := $(foreach tool,verilator slang,$(foreach size,full small,$(BUILD)/lint/$(tool)-$(size).result)) \
  $(BUILD)/lint/waivers.result
lint_list = $(if $(filter small,$(1)),$(SMALL_LIST),$(FULL_LIST))

$(BUILD)/lint/verilator-%.result: FORCE
	@$(RECORD)
	log=$(BUILD)/lint/verilator-$*.log
	mkdir -p $(BUILD)/lint
	if verilator --lint-only -Wall -Mdir $(BUILD)/lint/obj-$* lint/verilator.vlt -f $(call lint_list,$*) \
	    --top-module $(TOP) > $$log 2>&1; then
	  record PASS lint:verilator-$* PASS "$(call lint_list,$*)" $@
	else
	  record FAIL lint:verilator-$* FAIL "$$(grep -c '^%Warning' $$log) warnings, $$(grep -c '^%Error' $$log) errors, see $$log" $@ $$log
	fi

$(BUILD)/lint/slang-%.result: FORCE
	@$(RECORD)
	log=$(BUILD)/lint/slang-$*.log
	mkdir -p $(BUILD)/lint
	if slang -Wextra --error-limit 0 -f lint/slang.f -f $(call lint_list,$*) --top $(TOP) > $$log 2>&1 \
	    && grep -q '^Build succeeded: 0 errors, 0 warnings$$' $$log; then
	  record PASS lint:slang-$* PASS "$(call lint_list,$*)" $@
	else
	  record FAIL lint:slang-$* FAIL "$$(grep -cE '(^|: )warning:' $$log) warnings, $$(grep -cE '(^|: )error:' $$log) errors, see $$log" $@ $$log
	fi

# Every waiver in lint/ sits below a comment that gives its reason.
$(BUILD)/lint/waivers.result: FORCE
	@$(RECORD)
	unexplained=$$(awk 'FNR == 1 { previous = "" }
	  /^[ \t]*(lint_off|-W)/ && previous !~ /^[ \t]*\/\// { print FILENAME ":" FNR }
	  NF { previous = $$0 }' lint/verilator.vlt lint/slang.f)
	if [ -z "$$unexplained" ]; then
	  record PASS lint:waivers PASS "$$(grep -cE '^[ \t]*(lint_off|-W)' lint/verilator.vlt lint/slang.f | awk -F: '{ n += $$2 } END { print n + 0 }') waivers, each with a reason" $@
	else
	  record FAIL lint:waivers FAIL "waivers without a reason: $$unexplained" $@
	fi

lint: $(LINT_RESULTS)
	@$(call summarize,$^)

# TESTS
UNITS := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/))))
UNIT_RESULTS := $(foreach unit,$(UNITS),$(foreach seed,$(UNIT_SEEDS),$(BUILD)/test/unit/$(unit)/$(seed).result))
# A unit may list more runs in dv/unit/<unit>/tests.txt, one "NAME SEED ARGS" a line.
UNIT_EXTRA := $(foreach unit,$(UNITS),$(shell awk -v unit=$(unit) 'NF && $$1 !~ /^#/ { print unit "/" $$1 }' \
  dv/unit/$(unit)/tests.txt 2>/dev/null))
UNIT_RESULTS += $(UNIT_EXTRA:%=$(BUILD)/test/extra/%.result)
TOP_TESTS := $(shell awk 'NF && $$1 !~ /^#/ { print $$1 }' dv/top/tests.txt 2>/dev/null)
TOP_RESULTS := $(TOP_TESTS:%=$(BUILD)/test/top/%.result)
VERILATOR_RESULTS := $(addprefix $(BUILD)/test/verilator/,$(addsuffix .result,$(firstword $(TOP_TESTS))))
ifneq ($(wildcard dv/top),)
ifeq ($(TOP_TESTS),)
TOP_RESULTS := $(BUILD)/test/top/tests-list.result
endif
endif
# The Verilator build is the longest job, so it starts first.
TEST_RESULTS := $(VERILATOR_RESULTS) $(TOP_RESULTS) $(UNIT_RESULTS)
ifeq ($(TEST_RESULTS),)
TEST_RESULTS := $(BUILD)/test/none.result
endif

$(BUILD)/test/unit/%.result: FORCE
	@$(RECORD)
	unit=$(*D)
	args=
	if [[ " $(RANDOM_STATE_SEEDS) " == *" $(*F) "* ]] && [ -f dv/unit/$$unit/files.f ]; then
	  if ! grep -Eqs "^[[:space:]]*module[[:space:]]+hs_$$unit\b" rtl/*.sv; then
	    record_test $$unit:$(*F) MISSING "no module hs_$$unit to start from a random state" $@
	    exit 0
	  fi
	  args="$(call sim_random_state,$(*F),hs_$$unit)"
	fi
	$(call run_sim_test,$$unit:$(*F),dv/unit/$$unit/files.f,tb_$$unit,$(*F),$$args,$(BUILD)/test/unit/$*.log,$@)

$(BUILD)/test/extra/%.result: FORCE
	@$(RECORD)
	unit=$(*D)
	read -r seed args < <(awk -v name=$(*F) '$$1 == name { $$1 = ""; print; exit }' dv/unit/$$unit/tests.txt)
	$(call run_sim_test,$$unit:$(*F),dv/unit/$$unit/files.f,tb_$$unit,$$seed,$$args,$(BUILD)/test/extra/$*.log,$@)

$(BUILD)/test/top/tests-list.result: FORCE
	@$(RECORD)
	record_test top:tests.txt MISSING "dv/top exists but dv/top/tests.txt lists no test" $@

$(BUILD)/test/top/%.result: FORCE
	@$(RECORD)
	seed=$$(awk -v name=$* '$$1 == name { print $$2; exit }' dv/top/tests.txt)
	$(call run_sim_test,top:$*,dv/top/files.f,tb_top,$$seed,+test=$*,$(BUILD)/test/top/$*.log,$@)

# The first top-level test also runs in Verilator, which later measures coverage.
# It runs one short test, so the C++ is built without optimization, which
# halves the build time.
VERILATOR_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
$(BUILD)/test/verilator/%.result: FORCE
	@$(RECORD)
	dir=$(BUILD)/test/verilator
	log=$$dir/$*.log
	seed=$$(awk -v name=$* '$$1 == name { print $$2; exit }' dv/top/tests.txt)
	mkdir -p $$dir
	rc=0
	if [ ! -f dv/top/files.f ]; then
	  record_test verilator:$* MISSING "file list dv/top/files.f not found" $@
	elif ! verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
	    --build-jobs $(JOBS) -MAKEFLAGS "$(VERILATOR_OPT)" -Mdir $$dir/obj -o Vtb_top --top-module tb_top -f dv/top/files.f \
	    > $$log.build 2>&1; then
	  record_test verilator:$* BUILD "build error, see $$log.build" $@ $$log.build
	else
	  timeout $(TEST_TIMEOUT) $$dir/obj/Vtb_top +test=$* +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $$log 2>&1 || rc=$$?
	  summary=$$(grep -Eo '[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1)
	  if [ $$rc -eq 124 ]; then
	    record_test verilator:$* TIMEOUT "no result within $(TEST_TIMEOUT) s, see $$log" $@ $$log
	  elif [ $$rc -ne 0 ]; then
	    record_test verilator:$* FAIL "exit $$rc, see $$log" $@ $$log
	  elif [[ ! "$$summary" =~ ^([0-9]+)\ passed,\ 0\ failed$$ ]] || [ "$${BASH_REMATCH[1]}" -eq 0 ] \
	      || grep -Eq '[0-9]+ passed, [1-9][0-9]* failed' $$log; then
	    record_test verilator:$* FAIL "no clean 'N passed, 0 failed' line, see $$log" $@ $$log
	  else
	    record_test verilator:$* PASS "$$summary" $@
	  fi
	fi

$(BUILD)/test/none.result: FORCE
	@$(RECORD)
	record FAIL test:none MISSING "no unit testbench in dv/unit and no dv/top" $@

test: $(TEST_RESULTS)
	@$(call summarize,$^)

# One test by name, as mutants/run.sh calls it: UNIT:SEED, top:NAME or verilator:NAME,
# or one proof as formal:FILE-TASK.
# A unit run named by a word instead of a seed is one of its listed runs.
test_kind = $(if $(filter top:% verilator:%,$(1)),,$(if $(shell echo '$(1)' | grep -E ':[0-9]+$$'),unit/,extra/))
test_result = $(if $(filter formal:%,$(1)),$(BUILD)/formal/$(1:formal:%=%).result,$(BUILD)/test/$(call test_kind,$(1))$(subst :,/,$(1)).result)

test-one: $(call test_result,$(TEST))

# ELABORATION CHECK
# Rules are in tools/flow.mk.
elab: $(ELAB_RESULTS)
	@$(call summarize,$^)

# MUTANTS
MUTANT_IDS := $(shell mutants/run.sh --list 2>/dev/null)
MUTANT_RESULTS := $(BUILD)/mutants/table.result $(MUTANT_IDS:%=$(BUILD)/mutants/%.result)

$(BUILD)/mutants/table.result: FORCE
	@mutants/run.sh --check $@

$(BUILD)/mutants/%.result: FORCE
	@mutants/run.sh $* $@

mutants: $(MUTANT_RESULTS)
	@$(call summarize,$^)

# CONTINUOUS INTEGRATION
ci: $(TEST_RESULTS) $(LINT_RESULTS) $(ELAB_RESULTS) $(MUTANT_RESULTS) $(FORMAL_RESULTS) $(COV_RESULTS)
	@$(call summarize,$^)

model:
	$(MAKE) -C model

# SYNTHESIS
# Outside CI. The rules are in tools/synth.mk.
include tools/synth.mk

# Every timing exception in syn/ sits below a comment that gives its reason.
SDC_RESULTS := $(BUILD)/synth/exceptions.result
SDC_EXCEPTIONS := set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis|set_clock_groups|set_data_check|unset_[a-z_]+

$(BUILD)/synth/exceptions.result: FORCE
	@$(RECORD)
	read -r count unexplained < <(awk 'FNR == 1 { previous = "" }
	  /^[ \t]*($(SDC_EXCEPTIONS))([ \t]|$$)/ {
	    count++
	    if (previous !~ /^[ \t]*#/) unexplained = unexplained " " FILENAME ":" FNR
	  }
	  NF { previous = $$0 }
	  END { print count + 0 unexplained }' syn/*.sdc)
	if [ -z "$$unexplained" ]; then
	  record PASS sdc:exceptions PASS "$$count timing exceptions in syn/, each with a reason" $@
	else
	  record FAIL sdc:exceptions FAIL "timing exceptions without a reason: $$unexplained" $@
	fi

synth: $(SYNTH_RESULTS) $(SDC_RESULTS)
	@$(call summarize,$^)

synth-units: $(SYNTH_UNIT_RESULTS)
	@$(call summarize,$^)

# PLACE AND ROUTE
# Outside CI. The rules are in tools/pnr.mk.
include tools/pnr.mk

.PHONY: pnr
pnr: $(PNR_RESULTS) $(SDC_RESULTS)
	@$(PNR_TABLES)
	$(call summarize,$^)

clean:
	rm -rf $(BUILD)
