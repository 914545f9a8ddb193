# LINE AND BRANCH COVERAGE
# Every testbench is built once in Verilator with line and covergroup coverage
# and runs all of its tests. The merged data is reported for rtl/ only.
COV_DIR := $(or $(BUILD),build)/cov
COV_THRESHOLD := 90
COV_SEEDS := $(or $(UNIT_SEEDS),1 2)
COV_UNITS := $(patsubst dv/unit/%/files.f,%,$(sort $(wildcard dv/unit/*/files.f)))
COV_TOP_TESTS := $(shell awk 'NF && $$1 !~ /^#/ { print $$1 }' dv/top/tests.txt 2>/dev/null)
COV_UNIT_EXTRA := $(foreach unit,$(COV_UNITS),$(shell awk -v unit=$(unit) 'NF && $$1 !~ /^#/ { print unit "/" $$1 }' \
  dv/unit/$(unit)/tests.txt 2>/dev/null))

COV_BUILDS := $(COV_DIR)/build/top.result $(COV_UNITS:%=$(COV_DIR)/build/%.result)
COV_RUNS := $(COV_TOP_TESTS:%=$(COV_DIR)/run/top/%.result) \
  $(foreach unit,$(COV_UNITS),$(COV_SEEDS:%=$(COV_DIR)/run/unit/$(unit)/%.result)) \
  $(COV_UNIT_EXTRA:%=$(COV_DIR)/run/unit/%.result)

# Toggle coverage stays off. The C++ is built without optimization, except
# for the testbenches whose tests run long enough to repay the longer build
# (top-level tests run about five times faster at -O1, walker pool tests
# twenty times).
COV_VERILATOR := verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
  --coverage-line --coverage-user
COV_OPTIMIZED := top walker_pool
cov_opt = OPT_FAST=$(if $(filter $(1),$(COV_OPTIMIZED)),-O1,-O0) OPT_SLOW=-O0 OPT_GLOBAL=-O0

# $(call cov_check_run,NAME,RC,LOG,RESULT) judges a finished run like the test target does.
# A run listed in the known failures under NAME is expected to fail here too.
define cov_check_run
summary=$$(grep -Eo '[0-9]+ passed, [0-9]+ failed' $(3) | tail -n 1)
if [ $(2) -eq 124 ]; then
  raw=TIMEOUT detail="no result within $(TEST_TIMEOUT) s, see $(3)"
elif [ $(2) -ne 0 ]; then
  raw=FAIL detail="exit $(2), see $(3)"
elif [[ ! "$$summary" =~ ^([0-9]+)\ passed,\ 0\ failed$$ ]] || [ "$${BASH_REMATCH[1]}" -eq 0 ] \
    || grep -Eq '[0-9]+ passed, [1-9][0-9]* failed' $(3); then
  raw=FAIL detail="no clean 'N passed, 0 failed' line, see $(3)"
else
  raw=PASS detail="$$summary"
fi
status=FAIL
[ $$raw = PASS ] && status=PASS
if [ -f $(KNOWN_FAILURES) ] && reason=$$(awk -v name="$(1)" \
    '$$1 == name { $$1 = ""; sub(/^[ \t]+/, ""); print; found = 1; exit } END { exit !found }' \
    $(KNOWN_FAILURES)) && [ -n "$$reason" ]; then
  if [ $$status = PASS ]; then
    status=XPASS detail="unexpected pass, listed as a known failure: $$reason"
  else
    status=XFAIL detail="$$detail (known failure: $$reason)"
  fi
fi
record $$status coverage:$(1) $$raw "$$detail" $(4) $(3)
endef

# BUILDS
$(COV_DIR)/build/%.result: FORCE
	@$(RECORD)
	bench=$*
	if [ $$bench = top ]; then list=dv/top/files.f jobs=$(or $(JOBS),2); else list=dv/unit/$$bench/files.f jobs=1; fi
	dir=$(COV_DIR)/$$bench
	rm -rf $$dir/obj
	mkdir -p $$dir $(dir $@)
	if [ ! -f $$list ]; then
	  record FAIL coverage:build:$$bench MISSING "file list $$list not found" $@
	elif $(COV_VERILATOR) --build-jobs $$jobs -MAKEFLAGS "$(call cov_opt,$*)" -Mdir $$dir/obj -o Vtb_$$bench \
	    --top-module tb_$$bench -f $$list > $$dir/build.log 2>&1; then
	  record PASS coverage:build:$$bench PASS "$$list" $@
	else
	  record FAIL coverage:build:$$bench BUILD "build error, see $$dir/build.log" $@ $$dir/build.log
	fi

# RUNS
$(COV_DIR)/run/top/%.result: $(COV_DIR)/build/top.result FORCE
	@$(RECORD)
	log=$(COV_DIR)/run/top/$*.log
	data=$(COV_DIR)/run/top/$*.dat
	seed=$$(awk -v name=$* '$$1 == name { print $$2; exit }' dv/top/tests.txt)
	rm -f $$data
	mkdir -p $(dir $@)
	if [ ! -x $(COV_DIR)/top/obj/Vtb_top ]; then
	  record FAIL coverage:top:$* BUILD "no testbench build, see $(COV_DIR)/top/build.log" $@
	  exit 0
	fi
	rc=0
	timeout $(TEST_TIMEOUT) $(COV_DIR)/top/obj/Vtb_top +test=$* +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+$$data > $$log 2>&1 || rc=$$?
	$(call cov_check_run,top:$*,$$rc,$$log,$@)

# A unit run is a seed, or a name listed in the unit's tests.txt with its
# seed and plusargs.
$(COV_DIR)/run/unit/%.result: FORCE
	@$(RECORD)
	unit=$(*D)
	run=$(*F)
	log=$(COV_DIR)/run/unit/$*.log
	data=$(COV_DIR)/run/unit/$*.dat
	binary=$(COV_DIR)/$$unit/obj/Vtb_$$unit
	rm -f $$data
	mkdir -p $(dir $@)
	if [[ $$run =~ ^[0-9]+$$ ]]; then
	  seed=$$run args=
	else
	  read -r seed args < <(awk -v name=$$run '$$1 == name { $$1 = ""; print; exit }' dv/unit/$$unit/tests.txt)
	fi
	if [ -z "$$seed" ]; then
	  record FAIL coverage:$$unit:$$run MISSING "no seed for $$run in dv/unit/$$unit/tests.txt" $@
	  exit 0
	fi
	for arg in $$args; do
	  if [[ $$arg != +* ]]; then
	    record FAIL coverage:$$unit:$$run MISSING "argument $$arg is not a plusarg" $@
	    exit 0
	  fi
	done
	if [ ! -x $$binary ]; then
	  record FAIL coverage:$$unit:$$run BUILD "no testbench build, see $(COV_DIR)/$$unit/build.log" $@
	  exit 0
	fi
	rc=0
	timeout $(TEST_TIMEOUT) $$binary $$args +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+$$data > $$log 2>&1 || rc=$$?
	$(call cov_check_run,$$unit:$$run,$$rc,$$log,$@)

$(foreach unit,$(COV_UNITS),$(eval $(filter $(COV_DIR)/run/unit/$(unit)/%,$(COV_RUNS)): $(COV_DIR)/build/$(unit).result))

# MERGE AND REPORT
# Lines and branches of rtl/ must each reach the threshold. A run that failed
# adds no data, and is a failure of its own above.
$(COV_DIR)/coverage.result: $(COV_RUNS) FORCE
	@$(RECORD)
	data=
	for run in $(COV_RUNS:.result=.dat); do [ -s $$run ] && data="$$data $$run"; done
	runs=$$(wc -w <<< "$$data")
	rm -f $(COV_DIR)/merged.dat
	if [ $$runs -eq 0 ]; then
	  record FAIL coverage:rtl MISSING "no run wrote coverage data" $@
	  exit 0
	fi
	if ! verilator_coverage --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1; then
	  record FAIL coverage:rtl FAIL "merge failed, see $(COV_DIR)/merge.log" $@ $(COV_DIR)/merge.log
	  exit 0
	fi
	rm -rf $(COV_DIR)/annotate
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1
	rc=0
	python3 cov/report.py $(COV_DIR)/merged.dat --exclusions cov/exclusions --threshold $(COV_THRESHOLD) \
	  --files $(or $(FULL_LIST),rtl/hs_tlb.f) --uncovered $(COV_DIR)/uncovered.txt > $(COV_DIR)/report.txt 2>&1 || rc=$$?
	sed 's/^/       | /' $(COV_DIR)/report.txt
	figure=$$(grep -E '^coverage: ' $(COV_DIR)/report.txt | tail -n 1 | sed 's/^coverage: //')
	if [ $$rc -eq 0 ] && [ -n "$$figure" ]; then
	  record PASS coverage:rtl PASS "$$figure, from $$runs of $(words $(COV_RUNS)) runs" $@
	else
	  record FAIL coverage:rtl FAIL "$${figure:-no figure}, from $$runs of $(words $(COV_RUNS)) runs, see $(COV_DIR)/report.txt" $@
	fi

COV_RESULTS := $(COV_BUILDS) $(COV_RUNS) $(COV_DIR)/coverage.result

coverage: $(COV_RESULTS)
	@$(call summarize,$^)

.PHONY: coverage
