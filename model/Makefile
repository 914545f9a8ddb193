# Murphi models of the shootdown protocol and the L2 bank pipeline

BUILD := ../build/model
LIMIT := 300
THREADS ?= 2
CONFIGS := $(sort $(wildcard config/*.m))

.PHONY: model clean

model:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
	  if ./run.sh $$config $(BUILD) $(LIMIT) $(THREADS); then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "model: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
