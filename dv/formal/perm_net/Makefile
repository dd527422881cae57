ROOT := ../../..
BUILD ?= $(ROOT)/build/agu_perm/formal

.PHONY: formal clean

# Bounded proof of 30 cycles: reset, job setup and one full half of 8 steps
# through the read crossbar, the loopback and the write crossbar, plus a
# cover run that shows the last write-back of an interleaved half is reached.
formal:
	@mkdir -p $(BUILD)
	sby -f -d $(BUILD)/prove perm_net.sby prove
	sby -f -d $(BUILD)/reach perm_net.sby reach

clean:
	rm -rf $(BUILD)
