# =============================================================================
# Makefile : lint, tests, elaboration, mutants and synthesis
# =============================================================================

SHELL  := bash
ROOT   := $(CURDIR)
BUILD  := build
PYTHON ?= python3
CHECK  := bash dv/check.sh

include tools/tools.mk

.PHONY: all ci lint lint-full test elab mutants synth cd-accuracy we-study clean FORCE
all: ci

# -----------------------------------------------------------------------------
# Design and builds
# -----------------------------------------------------------------------------
# IB_N of every shipped build
TOP          ?= ib_rxeq_top
RTL_F        ?= rtl/ib_rxeq.f
WAIVERS      := rtl/lint_waivers.vlt
BUILDS       ?= 64 256 448
# Verilator on the 448-point build takes over an hour and 7 GB, so continuous
# integration runs it through lint-full only. slang covers every build.
CI_VERILATOR_BUILDS ?= 64 256
ELAB_BUILDS  ?= 64 256 448
ELAB_TOP     ?= $(TOP)
SYNTH_N      ?= 448

RTL_SRCS     := $(addprefix $(dir $(RTL_F)),$(shell sed -e 's|//.*||' -e '/^[[:space:]]*[-+]/d' $(RTL_F)))
RTL_MODULES  := $(shell sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(RTL_SRCS) 2>/dev/null)
LINT_TOP     := $(filter $(TOP),$(RTL_MODULES))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# Waivers for slang stand in the Verilator waiver file as "// slang -Wno-NAME : reason"
SLANG_WAIVERS := $(shell sed -n 's|^// slang \(-W[^ ]*\).*|\1|p' $(WAIVERS))

LINT_RESULTS := $(foreach n,$(CI_VERILATOR_BUILDS),$(BUILD)/results/lint/verilator_n$(n).txt) \
                $(foreach n,$(BUILDS),$(BUILD)/results/lint/slang_n$(n).txt)
LINT_FULL    := $(foreach n,$(BUILDS),$(BUILD)/results/lint/verilator_n$(n).txt $(BUILD)/results/lint/slang_n$(n).txt)

# Verilator takes tens of minutes on the larger builds, whose timing recovery
# and coefficient paths unroll into wide loops.
LINT_TIMEOUT ?= 5400

$(BUILD)/results/lint/verilator_n%.txt: FORCE
	@TIMEOUT=$(LINT_TIMEOUT) $(CHECK) cmd $@ lint:verilator:n$* $(BUILD)/lint/verilator_n$*.log -- \
	  verilator --lint-only -Wall $(WAIVERS) -DIB_N=$* \
	  $(if $(LINT_TOP),--top-module $(LINT_TOP)) -F $(RTL_F)

$(BUILD)/results/lint/slang_n%.txt: FORCE
	@TIMEOUT=$(LINT_TIMEOUT) $(CHECK) cmd $@ lint:slang:n$* $(BUILD)/lint/slang_n$*.log -- \
	  slang -Werror $(SLANG_WAIVERS) -DIB_N=$* \
	  $(if $(LINT_TOP),--top $(LINT_TOP)) $(if $(RTL_MODULES),,--lint-only) -F $(RTL_F)

lint: $(LINT_RESULTS)
	@$(CHECK) report $^

lint-full: $(LINT_FULL)
	@$(CHECK) report $^

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Every dv/tests/NAME/test.mk registers test NAME (see dv/tests/README.rst)
TB_DIR          ?= $(BUILD)/tests
TEST_TIMEOUT    ?= 1200
VERILATOR_JOBS  ?= 2
TEST_FRAGMENTS  := $(sort $(wildcard dv/tests/*/test.mk))
TESTS           := $(patsubst dv/tests/%/test.mk,%,$(TEST_FRAGMENTS))
include $(TEST_FRAGMENTS)

VERILATOR_TEST := verilator --binary -j $(VERILATOR_JOBS) --assert --x-initial unique --x-assign unique \
                  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --Mdir obj -o sim

# Defaults of each fragment
define TEST_DEFAULTS
$(1)_TOP     ?= tb_$(1)
$(1)_SEEDS   ?= 1
$(1)_SIMS    ?= verilator
$(1)_TIMEOUT ?= $(TEST_TIMEOUT)
endef
$(foreach t,$(TESTS),$(eval $(call TEST_DEFAULTS,$(t))))

# $(1) test, $(2) build folder
test_srcs = $(foreach d,$($(1)_DEFINES),-D$(d)) -I$(ROOT)/dv/tb -F $(abspath $(RTL_F)) $(abspath $($(1)_FILES))
test_args = +builddir=$(abspath $(2)) +seed=@SEED@ $($(1)_ARGS)
test_env  = GEN='$(if $($(1)_GEN),$($(1)_GEN) $(abspath $(2)))' SEEDS='$($(1)_SEEDS)' TIMEOUT=$($(1)_TIMEOUT)

define TEST_RULES
$(TB_DIR)/$(1)/verilator.result: FORCE
	@$(call test_env,$(1),$(TB_DIR)/$(1)/verilator) \
	 BUILD='$(VERILATOR_TEST) --top-module $($(1)_TOP) $(call test_srcs,$(1))' \
	 RUN='obj/sim +verilator+rand+reset+2 +verilator+seed+@SEED@ $(call test_args,$(1),$(TB_DIR)/$(1)/verilator)' \
	 $(CHECK) test $(1) verilator $(abspath $(TB_DIR)/$(1)/verilator) $$@

$(TB_DIR)/$(1)/sim.result: FORCE
	@$(call test_env,$(1),$(TB_DIR)/$(1)/sim) BUILD='' \
	 RUN='$(call SIM_RUN,$($(1)_TOP),$(call test_srcs,$(1)),@SEED@,$($(1)_DUT),$(call test_args,$(1),$(TB_DIR)/$(1)/sim))' \
	 $(CHECK) test $(1) sim $(abspath $(TB_DIR)/$(1)/sim) $$@

$(1)_RESULTS := $(foreach s,$($(1)_SIMS),$(TB_DIR)/$(1)/$(s).result)
TEST_RESULTS += $$($(1)_RESULTS)

.PHONY: test-$(1)
test-$(1): $$($(1)_RESULTS)
	@$(CHECK) report $$^
endef
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

test: $(TEST_RESULTS)
	@$(if $(TESTS),,echo "no test registered under dv/tests"; exit 1)
	@$(CHECK) report $^

# -----------------------------------------------------------------------------
# Elaboration by synthesis lint
# -----------------------------------------------------------------------------
ELAB_RESULTS := $(foreach n,$(ELAB_BUILDS),$(BUILD)/results/elab/$(ELAB_TOP)_n$(n).txt)

$(BUILD)/results/elab/$(ELAB_TOP)_n%.txt: FORCE
	@TIMEOUT=600 $(CHECK) cmd $@ elab:$(ELAB_TOP):n$* $(BUILD)/elab/$(ELAB_TOP)_n$*.log -- \
	  $(call ELAB_RUN,$(ELAB_TOP),-DIB_N=$* -F $(RTL_F))

elab: $(ELAB_RESULTS)
	@$(CHECK) report $^

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Units whose own tests pass; only their rows of the table run
MUTANT_UNITS   ?= fe osc fft cmul ifo cdc cdest regs tr eq cfo cpr demap
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_ROWS    := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                    '$$1 ~ /^M[0-9]+$$/ && NF >= 9 && index(units, " " $$2 " ") { print $$1 ":" $$NF }' $(MUTANT_TABLE) 2>/dev/null)
MUTANT_RESULTS := $(foreach r,$(MUTANT_ROWS),$(BUILD)/mutants/$(word 1,$(subst :, ,$(r)))/result.txt)

# $(1) mutant id, $(2) catching test
define MUTANT_RULES
$(BUILD)/mutants/$(1)/result.txt: FORCE
	@rm -rf $(BUILD)/mutants/$(1)
	@mkdir -p $(BUILD)/mutants
	@if [ '$(2)' = waived ]; then \
	   mkdir -p $(BUILD)/mutants/$(1); \
	   reason=$$$$(awk -F'\t' '$$$$1 == "$(1)" { print $$$$2 }' dv/mutants/waivers.tsv); \
	   if [ -n "$$$$reason" ]; then echo "mutant:$(1) WAIVED $$$$reason" > $$@; \
	   else echo "mutant:$(1) ERROR waived without a reason in dv/mutants/waivers.tsv" > $$@; fi; \
	 elif [ '$(2)' != eqy ] && ! echo ' $(TESTS) ' | grep -q ' $(2) '; then \
	   mkdir -p $(BUILD)/mutants/$(1); echo "mutant:$(1) ERROR catching test $(2) is not registered" > $$@; \
	 elif ! $(PYTHON) dv/mutants/draw.py apply --table $(MUTANT_TABLE) --id $(1) --out $(BUILD)/mutants/$(1) \
	        > $(BUILD)/mutants/$(1).apply.log 2>&1; then \
	   mkdir -p $(BUILD)/mutants/$(1); echo "mutant:$(1) NO-BUILD $$$$(tail -n 1 $(BUILD)/mutants/$(1).apply.log)" > $$@; \
	 elif [ '$(2)' = eqy ]; then \
	   if timeout 1200 $(PYTHON) dv/mutants/equiv.py --table $(MUTANT_TABLE) --id $(1) \
	        --mutant $(BUILD)/mutants/$(1)/rtl --out $(BUILD)/mutants/$(1)/eqy > $(BUILD)/mutants/$(1).eqy.log 2>&1; then \
	     echo "mutant:$(1) EQUIVALENT proved by eqy" > $$@; \
	   else \
	     echo "mutant:$(1) SURVIVED equivalence not proved, see $(BUILD)/mutants/$(1)/eqy/eqy.log" > $$@; \
	   fi; \
	 else \
	   $(MAKE) --no-print-directory TB_DIR=$(BUILD)/mutants/$(1)/tests RTL_F=$(BUILD)/mutants/$(1)/rtl/ib_rxeq.f \
	     $(BUILD)/mutants/$(1)/tests/$(2)/sim.result; \
	   $(CHECK) mutant $(1) $(BUILD)/mutants/$(1)/tests/$(2)/sim.result $$@; \
	 fi
endef
$(foreach r,$(MUTANT_ROWS),$(eval $(call MUTANT_RULES,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))))))

mutants: $(MUTANT_RESULTS)
	@echo "mutants: units enabled: $(if $(MUTANT_UNITS),$(MUTANT_UNITS),none)"
	@$(CHECK) report $^

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
ci: $(LINT_RESULTS) $(TEST_RESULTS) $(ELAB_RESULTS) $(MUTANT_RESULTS)
	@$(if $(TESTS),,echo "no test registered under dv/tests"; exit 1)
	@$(CHECK) report $^

# -----------------------------------------------------------------------------
# Full-size synthesis and timing, outside CI
# -----------------------------------------------------------------------------
synth:
	$(call SYNTH_RUN,$(TOP),IB_N=$(SYNTH_N),$(BUILD)/synth)

clean:
	rm -rf $(BUILD)/tests $(BUILD)/results $(BUILD)/lint $(BUILD)/elab $(BUILD)/mutants $(BUILD)/synth

FORCE:

# -----------------------------------------------------------------------------
# Studies, outside CI
# -----------------------------------------------------------------------------
# Wrap and penalty of the generated bank at each build
cd-accuracy:
	$(PYTHON) dv/model/cd_accuracy.py

# CDC output penalty against the output width WE
we-study:
	$(PYTHON) dv/model/we_study.py
