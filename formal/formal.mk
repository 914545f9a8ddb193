# FORMAL PROOFS
# Each proof is one task of a SymbiYosys file in formal/, named FILE-TASK.
# It passes only when SymbiYosys ends in PASS. A failed property, an
# undecided induction, an error and the time limit all fail it.
FORMAL_PROOFS := \
  tlb-grant tlb-bound \
  stale-engine stale-l1 stale-bank stale-tracker stale-walker stale-compose \
  stale-l1_cover stale-bank_cover stale-tracker_cover stale-compose_cover \
  tlb_compose-prove tlb_compose-named tlb_compose-cover \
  l1_tlb-prove l1_tlb-mshrs l1_tlb-mshrs4 l1_tlb-spans l1_tlb-bound l1_tlb-cover \
  l2_bank-prove l2_bank-bound l2_bank-slots l2_bank-slots_wait4 l2_bank-cover \
  tracker_value-prove tracker_value-cover \
  tracker_slot-prove tracker_slot-cover \
  walker_pool-prove walker_pool-cover \
  axi_rd-prove axi_rd-cover \
  resp_net-prove resp_net-cover \
  sched-slots sched-credits sched-bound sched-bound_wait4 sched-head sched-rule sched-cover sched-bound_cover \
  shootdown-prove shootdown-bound shootdown-cover \
  miss_tracker-prove miss_tracker-bound miss_tracker-cover
FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)

.PHONY: formal

$(BUILD)/formal/%.result: FORCE
	@$(RECORD)
	file=formal/$(word 1,$(subst -, ,$*)).sby
	task=$(word 2,$(subst -, ,$*))
	dir=$(BUILD)/formal/$*
	log=$$dir.log
	mkdir -p $(BUILD)/formal
	if [ ! -f $$file ]; then
	  record FAIL formal:$* MISSING "$$file not found" $@
	  exit 0
	fi
	if ! command -v sby > /dev/null; then
	  record FAIL formal:$* MISSING "sby is not installed" $@
	  exit 0
	fi
	rc=0
	timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$file $$task > $$log 2>&1 || rc=$$?
	status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $$log | tail -n 1)
	seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -n 1)
	if grep -q 'successful proof by k-induction' $$log; then
	  kind="full proof, k-induction"
	elif grep -q 'engine_0 (abc [^)]*pdr) returned PASS' $$log; then
	  kind="full proof, pdr"
	elif grep -q 'reached cover statement' $$log; then
	  kind="cover points reached: $$(grep -c 'summary: *reached cover statement' $$log)"
	elif grep -q 'engine_0 (abc [^)]*bmc3) returned' $$log; then
	  kind="bounded, steps 0 to $$(sed -n 's/.*engine_0: \([0-9]*\) + :.*/\1/p' $$log | tail -n 1)"
	else
	  kind="bounded, steps 0 to $$(sed -n 's/.*Checking assertions in step \([0-9]*\).*/\1/p' $$log | tail -n 1)"
	fi
	if [ $$rc -eq 124 ]; then
	  record_test formal:$* TIMEOUT "no result within $(FORMAL_TIMEOUT) s, see $$log" $@ $$log
	elif [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then
	  record_test formal:$* PASS "$$kind, $${seconds:-?} s" $@
	else
	  record_test formal:$* FAIL "$${status:-no status} (exit $$rc), see $$log" $@ $$log
	fi

formal: $(FORMAL_RESULTS)
	@$(call summarize,$^)
