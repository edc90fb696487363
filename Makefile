# Makefile of Jerez-ICE. Targets and formats: doc/build.rst.
#   make lint   [CONFIG=zonal-gateway|body-controller]  Verilator -Wall, slang, Verible
#   make elab   [CONFIG=...]                            Yosys elaboration check
#   make test   [CONFIG=...] [TESTS=regex]              testbenches and the test suite
#   make formal                                         SymbiYosys proofs (dv/formal)
#   make format                                         rewrite sources with Verible
# Without CONFIG every shipped configuration is run.

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.ONESHELL:
.DEFAULT_GOAL := help

CONFIGS := zonal-gateway body-controller
CONFIG  ?=
ifneq ($(CONFIG),)
  ifeq ($(filter $(CONFIG),$(CONFIGS)),)
    $(error CONFIG=$(CONFIG) is not one of: $(CONFIGS))
  endif
endif
CFGS    := $(or $(CONFIG),$(CONFIGS))
TOP     ?= jice_top
RTL_F   ?= rtl/jice.f
BUILD   ?= build
JOBS    ?= $(shell nproc)
TESTS   ?=
TIMEOUT ?= 600

VERILATOR_LINT := verilator --lint-only -Wall
SLANG          := slang -q -Wextra -Werror -f lint/slang.args
VERIBLE_FMT    := verible-verilog-format --flagfile=.verible-format
VERIBLE_LINT   := verible-verilog-lint --rules_config=lint/verible.rules
ASAP7_MODELS   := -f rtl/common/asap7/asap7.f

# Common cells linted on their own (module[:parameter overrides separated by colons]).
COMMON_CELLS := jice_sync jice_sync:-GWIDTH=4:-GSTAGES=3 jice_rst_sync jice_hs_cdc \
  jice_clk_gate jice_ram_1p jice_ram_1p:-GDEPTH=5:-GWIDTH=3 jice_ram_1r1w \
  jice_fifo jice_fifo:-GDEPTH=1 jice_fifo:-GDEPTH=5 jice_fifo:-GRAM=1:-GDEPTH=7 jice_skid \
  jice_rr_arb jice_rr_arb:-GN=1 jice_rr_arb:-GN=5 jice_wrr_arb jice_wrr_arb:-GN=1 \
  jice_credit jice_credit:-GMAX=1
# Wrappers checked again as tiled from the ASAP7 macro models.
COMMON_ASAP7 := jice_ram_1p:-GDEPTH=256:-GWIDTH=512 jice_ram_1p:-GDEPTH=300:-GWIDTH=40 \
  jice_ram_1r1w:-GDEPTH=256:-GWIDTH=130 jice_ram_1r1w:-GDEPTH=24:-GWIDTH=512 \
  jice_fifo:-GRAM=1:-GDEPTH=64:-GWIDTH=145 jice_clk_gate

.PHONY: help lint elab test formal format clean lint-format lint-verible lint-common

help:
	@sed -n '2,8p' Makefile | sed 's/^# //'

# ------------------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------------------
lint: lint-format lint-verible lint-common $(addprefix lint-cfg-,$(CFGS))
	@echo "lint: PASS ($(CFGS))"

# Every .sv and .svh under rtl/ and dv/ must be as verible-verilog-format writes it.
lint-format:
	@files=$$(find rtl dv -name '*.sv' -o -name '*.svh' | sort)
	[[ -n $$files ]] || { echo "lint-format: no source found"; exit 1; }
	bad=0
	for f in $$files; do
	  out=$$($(VERIBLE_FMT) --verify "$$f" 2>&1 >/dev/null) || { echo "$$out"; bad=1; }
	done
	[[ $$bad -eq 0 ]] || { echo "lint-format: FAIL (make format rewrites the files)"; exit 1; }
	echo "lint-format: PASS ($$(echo $$files | wc -w) files)"

lint-verible:
	@$(VERIBLE_LINT) $$(find rtl dv -name '*.sv' -o -name '*.svh' | sort)
	echo "lint-verible: PASS"

# Each common cell alone: assertions on, assertions off (SYNTHESIS), and in slang.
lint-common:
	@for c in $(COMMON_CELLS); do
	  m=$${c%%:*}; p=
	  if [[ $$c == *:* ]]; then p=$$(echo "$${c#*:}" | tr ':' ' '); fi
	  $(VERILATOR_LINT) lint/verilator.vlt lint/verilator_assert.vlt -f rtl/common/common.f \
	    --top-module $$m $$p
	  $(VERILATOR_LINT) -DSYNTHESIS lint/verilator.vlt -f rtl/common/common.f --top-module $$m $$p
	  $(SLANG) -f rtl/common/common.f --top $$m $$p
	done > /dev/null
	for c in $(COMMON_ASAP7); do
	  m=$${c%%:*}; p=
	  if [[ $$c == *:* ]]; then p=$$(echo "$${c#*:}" | tr ':' ' '); fi
	  $(VERILATOR_LINT) +define+JICE_ASAP7 lint/verilator.vlt lint/verilator_assert.vlt \
	    -f rtl/common/common.f $(ASAP7_MODELS) --top-module $$m $$p
	  $(SLANG) -DJICE_ASAP7 -f rtl/common/common.f $(ASAP7_MODELS) --top $$m $$p
	done > /dev/null
	echo "lint-common: PASS"

# The whole design per configuration: Verilator with assertions, without (SYNTHESIS), with
# the ASAP7 macro mapping, and slang.
lint-cfg-%:
	@p=$$(scripts/cfg_params.sh cfg/$*.cfg gflag)
	$(VERILATOR_LINT) lint/verilator.vlt lint/verilator_assert.vlt -f $(RTL_F) \
	  --top-module $(TOP) $$p > /dev/null
	$(VERILATOR_LINT) -DSYNTHESIS lint/verilator.vlt -f $(RTL_F) --top-module $(TOP) $$p \
	  > /dev/null
	$(VERILATOR_LINT) +define+JICE_ASAP7 lint/verilator.vlt lint/verilator_assert.vlt \
	  $(ASAP7_MODELS) -f $(RTL_F) --top-module $(TOP) $$p > /dev/null
	$(SLANG) -f $(RTL_F) --top $(TOP) $$p
	echo "lint $*: PASS"

# ------------------------------------------------------------------------------------------
# elab
# ------------------------------------------------------------------------------------------
elab: $(addprefix elab-cfg-,$(CFGS))

elab-cfg-%:
	@scripts/elab.sh $* $(RTL_F) $(TOP) $(BUILD)/$*/elab

# ------------------------------------------------------------------------------------------
# test
# ------------------------------------------------------------------------------------------
test:
	@python3 scripts/run_tests.py --configs "$(CFGS)" --build $(BUILD) --jobs $(JOBS) \
	  --timeout $(TIMEOUT) --filter "$(TESTS)"

# ------------------------------------------------------------------------------------------
# formal
# ------------------------------------------------------------------------------------------
formal:
	@scripts/formal.sh $(BUILD)/formal dv/formal/*.sby

# ------------------------------------------------------------------------------------------
format:
	@$(VERIBLE_FMT) --inplace $$(find rtl dv -name '*.sv' -o -name '*.svh' | sort)

clean:
	@rm -rf $(addprefix $(BUILD)/,$(CONFIGS) formal)
