ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/regs/formal

.PHONY: formal prove fifo cover clean

# Induction proofs of the ring and of the path through the FIFO, then reachability
formal: prove fifo cover

prove fifo cover:
	mkdir -p $(BUILD)
	sby -f --prefix $(BUILD)/queue queue.sby $@

clean:
	rm -rf $(BUILD)/queue_*
