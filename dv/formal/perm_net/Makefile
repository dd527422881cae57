ROOT := ../../..
BUILD ?= $(ROOT)/build/agu_perm/formal

.PHONY: formal clean

# Bounded proof of 34 cycles, then a cover run that reaches the last write-back
# of a complete interleaved half after the job setup (cycle 26) and after a
# flush in the middle of an interleaved half (cycle 33). The proof also ties
# the ready, issue and write-back times to the control inputs alone, so both
# points are reached for every (f1, f2).
formal:
	@mkdir -p $(BUILD)
	sby -f -d $(BUILD)/prove perm_net.sby prove
	sby -f -d $(BUILD)/reach perm_net.sby reach

clean:
	rm -rf $(BUILD)
