UNIT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT := $(abspath $(UNIT_DIR)/../../..)
BUILD ?= $(abspath $(UNIT_DIR)/../../../build/siso)
MODEL_DIR := $(ROOT)/dv/model
RTL_DIR := $(ROOT)/rtl

# Build configurations as NUM_SISO_WINDOW_LEN_LLR_WIDTH
CONFIGS ?= 16_32_6 4_16_6 8_64_8 16_32_5
SEED ?= 1
JOBS ?= 2

include $(ROOT)/dv/random_state.mk

RTL_FILES := $(addprefix $(RTL_DIR)/,htd_pkg.sv htd_siso_pkg.sv htd_ram_1r1w.sv htd_siso_acs.sv \
  htd_siso_llr.sv htd_tail_metric.sv htd_nii_store.sv htd_siso.sv htd_siso_seq.sv htd_siso_array.sv \
  checkers/htd_siso_array_checker.sv checkers/htd_siso_array_bind.sv)
TB_FILES := $(UNIT_DIR)/tb_siso_array_top.sv $(UNIT_DIR)/tb_siso_array.cpp
LIMIT_RTL_FILES := $(addprefix $(RTL_DIR)/,htd_pkg.sv htd_siso_pkg.sv)
LIMIT_TB_FILES := $(UNIT_DIR)/tb_nii_limit_top.sv $(UNIT_DIR)/tb_nii_limit.cpp
MODEL_FILES := $(addprefix $(MODEL_DIR)/,code.cpp channel.cpp float_decoder.cpp fixed_decoder.cpp)

config_word = $(word $(2),$(subst _, ,$(1)))
config_defines = -DHTD_NUM_SISO=$(call config_word,$(1),1) -DHTD_WINDOW_LEN=$(call config_word,$(1),2) \
  -DHTD_LLR_WIDTH=$(call config_word,$(1),3)

BINARIES := $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb_siso_array_top \
  $(BUILD)/$(config)/limit/Vtb_nii_limit_top)

.PHONY: test build clean

build: $(BINARIES)

$(BUILD)/%/Vtb_siso_array_top: $(RTL_FILES) $(TB_FILES) $(MODEL_FILES) $(MODEL_DIR)/htd_model.h
	mkdir -p $(BUILD)/$*
	verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -O2 \
	  $(call config_defines,$*) --top-module tb_siso_array_top \
	  -Mdir $(BUILD)/$* -o Vtb_siso_array_top \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1" \
	  -CFLAGS "-std=c++17 -I$(MODEL_DIR) $(call config_defines,$*)" \
	  $(RTL_FILES) $(TB_FILES) $(MODEL_FILES) > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; exit 1)

$(BUILD)/%/limit/Vtb_nii_limit_top: $(LIMIT_RTL_FILES) $(LIMIT_TB_FILES) $(MODEL_DIR)/channel.cpp \
  $(MODEL_DIR)/htd_model.h
	mkdir -p $(BUILD)/$*/limit
	verilator --cc --exe --build -j $(JOBS) -O2 $(call config_defines,$*) --top-module tb_nii_limit_top \
	  -Mdir $(BUILD)/$*/limit -o Vtb_nii_limit_top \
	  -CFLAGS "-std=c++17 -I$(MODEL_DIR) $(call config_defines,$*)" \
	  $(LIMIT_RTL_FILES) $(LIMIT_TB_FILES) $(MODEL_DIR)/channel.cpp > $(BUILD)/$*/limit/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/limit/build.log; exit 1)

# Every configuration runs even after a failure; a binary that does not run counts as a failure.
test: build
	@passed=0; failed=0; $(STATE_SEED_SH); \
	for config in $(CONFIGS); do \
	  state=$$(state_seed "siso $$config $(SEED)"); \
	  state_args="$(STATE_RESET) +verilator+seed+$$state"; \
	  log=$(BUILD)/$$config/test.log; \
	  $(BUILD)/$$config/Vtb_siso_array_top --seed=$(SEED) $$state_args > $$log 2>&1; status=$$?; \
	  grep -E "FAILED|late|expected|model|assertion|Error|flush" $$log | head -40; \
	  summary=$$(tail -1 $$log); \
	  echo "$$config: $$summary (seed=$(SEED) state=$$state)"; \
	  p=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	  f=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	  if [ -z "$$p" ]; then p=0; f=1; fi; \
	  if [ $$status -ne 0 ] && [ "$$f" = "0" ]; then f=1; fi; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	  log=$(BUILD)/$$config/limit/test.log; \
	  if $(BUILD)/$$config/limit/Vtb_nii_limit_top --seed=$(SEED) $$state_args > $$log 2>&1; then \
	    passed=$$((passed + 1)); echo "$$config limit: $$(tail -2 $$log | head -1)"; \
	  else \
	    failed=$$((failed + 1)); tail -12 $$log; echo "$$config limit: FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

clean:
	rm -rf $(BUILD)
