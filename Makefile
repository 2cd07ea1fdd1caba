# Broome-PFC build and test targets
SHELL        := /bin/bash
BUILD        ?= build
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
JOBS         ?= 2
export TMPDIR := /tmp

RTL_F        := rtl/brm.f
VFLAGS_TB    := --binary --timing --assert -Irtl -Idv/checkers -Wno-fatal -Wno-lint -Wno-style \
                -Wno-TIMESCALEMOD -O2 --x-assign unique --x-initial unique -j $(JOBS) \
                --output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
UNIT_TESTS   := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint test elab mutants formal synth clean test-units test-top $(addprefix test-,$(UNIT_TESTS))

all: lint test elab

# Unit testbenches: dv/unit/NAME/files.f lists sources, top is tb_NAME
define unit_rule
$(BUILD)/$(1)/Vtb_$(1): $$(shell cat dv/unit/$(1)/files.f 2>/dev/null | grep -v '^-' ) rtl/brm_defs.vh
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS_TB) --Mdir $(BUILD)/$(1) -f dv/unit/$(1)/files.f --top-module tb_$(1) -o Vtb_$(1) > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)

test-$(1): $(BUILD)/$(1)/Vtb_$(1)
	@bash dv/run_test.sh $(1) $(BUILD)/$(1)/Vtb_$(1) $(BUILD)/$(1)/run.log
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rule,$(t))))

test-units: $(addprefix test-,$(UNIT_TESTS))

test: 
	@bash dv/run_all.sh

lint:
	@bash syn/lint.sh

elab:
	@bash syn/elab.sh

mutants:
	@bash dv/mutants/run_mutants.sh

formal:
	@mkdir -p $(BUILD)/formal
	@for task in prove prove_queue; do \
	  rm -rf $(BUILD)/formal/$$task; \
	  (cd dv/formal && sby -f -d ../../$(BUILD)/formal/$$task brm_credit.sby $$task > /dev/null 2>&1); \
	  if grep -q "^PASS" $(BUILD)/formal/$$task/status 2>/dev/null; \
	  then echo "PASS formal credit $$task (abc pdr, unbounded)"; \
	  else echo "FAIL formal credit $$task"; tail -20 $(BUILD)/formal/$$task/logfile.txt 2>/dev/null; exit 1; fi; \
	done

synth:
	@bash syn/synth.sh

clean:
	rm -rf $(BUILD)
