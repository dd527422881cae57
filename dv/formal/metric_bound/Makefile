ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/metric_bound/formal
Z3 ?= z3
Z3_TIMEOUT ?= 900

.PHONY: formal clean

# Every query states a compare spread above a bound. The bounds must give
# unsat, and the few reach queries sat. Any other answer, including a timeout
# or a missing z3, fails.
formal:
	mkdir -p $(BUILD)
	python3 metric_bound.py --out $(BUILD)
	@count=0; while read -r name expected; do \
	  answer=$$($(Z3) -T:$(Z3_TIMEOUT) $(BUILD)/$$name.smt2 2>&1); \
	  echo "$$name: $$answer"; \
	  if [ "$$answer" != "$$expected" ]; then echo "metric_bound: $$name is not $$expected"; exit 1; fi; \
	  count=$$((count + 1)); \
	done < $(BUILD)/queries.txt; \
	if [ $$count -eq 0 ]; then echo "metric_bound: no query written"; exit 1; fi; \
	echo "metric_bound: $$count queries answered as expected"

clean:
	rm -rf $(BUILD)
