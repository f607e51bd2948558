# Bataan-LT build and check targets. Tool commands live in tools/tools.mk.

BUILDS   := default no_bg no_cm2
BUILD    := build
PYTHON   ?= python3
JOBS     ?= $(shell nproc)

VERILATOR ?= verilator
SLANG     ?= slang
RUMUR     ?= rumur
CC        ?= gcc

include tools/tools.mk

.PHONY: all check-tools lint lint-options test elab model synth clean test-model test-unit test-top test-regs test-recovery test-train test-pair coverage formal
.PHONY: check-header check-train coverage-lists coverage-report ci test-times

all: lint test elab

check-tools:
	@for tool in $(TOOL_COMMANDS) $(VERILATOR) verilator_coverage $(SLANG) sby yosys yosys-abc yices-smt2 bitwuzla $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# LINT
lint: $(addprefix lint-,$(BUILDS)) lint-options

# An illegal build option must stop elaboration with an error naming it.
lint-options:
	@mkdir -p $(BUILD)/lint
	for option in BG_MONITOR=2 CM2_SEARCH=2; do \
	  name=$${option%%=*}; \
	  if $(VERILATOR) --lint-only -Irtl/include -f rtl/blt_rtl.f --top-module blt_top -G$$option \
	    > $(BUILD)/lint/$$name.log 2>&1; then echo "illegal $$option accepted"; exit 1; fi; \
	  grep -q "blt_param_error_$${name}_must_be_0_or_1" $(BUILD)/lint/$$name.log \
	    || { echo "no error naming $$name"; exit 1; }; \
	done

lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/blt_$*.f --top-module blt_top
	$(SLANG) -q -Irtl/include -f rtl/blt_$*.f --top blt_top

# TEST POOL
# dv/run_tests.sh runs suites (LIST:OUT[:FILES:TOP[:KIND]]) and make targets
# (@TARGET[:AFTER]) in one pool of JOBS processes, longest first by the times in
# POOL_TIMES. A suite of kind K runs K_RUN and K_RANDOM_INIT, or SIM_RUN where
# K_RUN is not set.
POOL_TIMES = dv/test_times.txt
POOL_KINDS = $(sort SIM $(foreach suite,$(CI_SUITES),$(word 5,$(subst :, ,$(suite)))))
POOL = JOBS=$(JOBS) MAKE="$(MAKE)" POOL_OUT=$(BUILD)/ci POOL_ROOT=$(BUILD) POOL_TIMES=$(POOL_TIMES) \
  $(foreach kind,$(POOL_KINDS),$(kind)_RUN="$(or $($(kind)_RUN),$(SIM_RUN))" \
  $(kind)_RANDOM_INIT="$($(kind)_RANDOM_INIT)") bash dv/run_tests.sh

# TEST
SUITE_UNIT     = dv/unit/units.list:$(BUILD)/unit
SUITE_TOP      = dv/tests/tests.list:$(BUILD)/top:rtl/blt_rtl.f,dv/tb/tb.f:tb
SUITE_REGS     = dv/tests/regs.list:$(BUILD)/regs:rtl/blt_rtl.f,dv/tb/tb_link.f:tb_link
SUITE_RECOVERY = dv/tests/recovery.list:$(BUILD)/recovery:rtl/blt_rtl.f,dv/tb/tb_link.f:tb_link
SUITE_TRAIN    = dv/tests/train.list:$(BUILD)/train/logs:rtl/blt_rtl.f,dv/tb/tb_link.f:tb_link
SUITE_PAIR     = dv/tests/pair.list:$(BUILD)/pair:rtl/blt_rtl.f,dv/tb/tb_pair.f:tb_pair
TEST_SUITES    = $(SUITE_UNIT) $(SUITE_TOP) $(SUITE_REGS) $(SUITE_RECOVERY) $(SUITE_TRAIN) $(SUITE_PAIR)
TEST_TARGETS   = test-model check-header

# The comparison with the model starts once the last training run has ended.
TRAIN_CHECK = @check-train:$(BUILD)/train/logs

test:
	$(POOL) $(TEST_SUITES) $(addprefix @,$(TEST_TARGETS)) $(TRAIN_CHECK)

test-model:
	$(PYTHON) -m pytest -q dv/model

check-header:
	$(PYTHON) dv/tests/check_header.py

check-train:
	$(PYTHON) dv/tests/check_train.py

test-unit:
	$(POOL) $(SUITE_UNIT)

test-top:
	$(POOL) $(SUITE_TOP)

test-regs: check-header
	$(POOL) $(SUITE_REGS)

test-recovery:
	$(POOL) $(SUITE_RECOVERY)

test-train:
	$(POOL) $(SUITE_TRAIN) $(TRAIN_CHECK)

test-pair:
	$(POOL) $(SUITE_PAIR)

# COVERAGE
# Verilator runs the coverage list, one build per bench and parameter set, and
# the merged line and branch figures of each build must reach COVERAGE_LIMIT.
# Every build is a job of its own, shared by the runs of its bench; a run that
# starts before its build has ended waits for it.
COVERAGE        := $(BUILD)/coverage
COVERAGE_LIMIT  := 90
COVERAGE_VLT     = VERILATOR=$(VERILATOR) VLT_BIN=$(abspath $(COVERAGE)/bin) bash dv/coverage/vlt_run.sh
COVERAGE_RUN     = env $(COVERAGE_VLT) {work} {top} {seed} {files}
COVERAGE_BUILD_RUN = env VLT_BUILD_ONLY=1 $(COVERAGE_VLT) {work} {top} {seed} {files}
COVERAGE_RANDOM_INIT = +verilator+rand+reset+2
COVERAGE_LISTS   = $(SUITE_UNIT) $(SUITE_TOP) $(SUITE_REGS) $(SUITE_RECOVERY) $(SUITE_PAIR) dv/coverage/coverage.list:-
COVERAGE_SUITES  = $(COVERAGE)/builds.list:$(COVERAGE)/builds:-:-:COVERAGE_BUILD \
                   $(COVERAGE)/coverage.list:$(COVERAGE)/runs:-:-:COVERAGE
COVERAGE_REPORT  = @coverage-report:$(COVERAGE)/runs

coverage: coverage-lists
	$(POOL) $(COVERAGE_SUITES) $(COVERAGE_REPORT)

coverage-lists:
	@command -v $(VERILATOR) > /dev/null && command -v verilator_coverage > /dev/null \
	  || { echo "missing tool: verilator or verilator_coverage"; exit 1; }
	rm -rf $(COVERAGE)/runs $(COVERAGE)/bin $(COVERAGE)/builds
	mkdir -p $(COVERAGE)/train
	{ $(foreach suite,$(COVERAGE_LISTS),bash dv/coverage/expand.sh $(word 1,$(subst :, ,$(suite))) \
	  $(or $(word 3,$(subst :, ,$(suite))),-) $(or $(word 4,$(subst :, ,$(suite))),-);) } > $(COVERAGE)/coverage.list
	$(COVERAGE_BUILDS) $(COVERAGE)/coverage.list > $(COVERAGE)/builds.list

# One build job for each bench, file lists and parameter set of a coverage list
COVERAGE_BUILDS = awk '!/^[[:space:]]*(\#|$$)/ { params = ""; known = ($$1 == "xfail"); \
	  for (i = 5 + known; i <= NF; i++) if ($$i ~ /^-G/) params = params " " $$i; \
	  files = $$(2 + known); top = $$(3 + known); \
	  if (!((files top params) in seen)) { seen[files top params] = 1; print "build" ++n, files, top, 1 params } }'

coverage-report:
	$(PYTHON) dv/coverage/report.py $(COVERAGE)/runs $(COVERAGE) dv/coverage/exclusions.txt \
	  rtl/blt_rtl.f $(COVERAGE_LIMIT) $(BUILDS)

# ELAB
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_lint,rtl/blt_$*.f,$(BUILD)/elab/$*.log)

# FORMAL PROOFS
# Every proof must end PASS. A proof in bmc mode counts only with a "# Bounded:"
# line that gives the reason for its depth. Each proof runs at most two engine
# processes at a time.
FORMAL_PROOFS  := $(sort $(wildcard dv/formal/*.sby))
FORMAL_TARGETS := $(addprefix formal-,$(basename $(notdir $(FORMAL_PROOFS))))

formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in dv/formal"; exit 1; }
	$(POOL) $(addprefix @,$(FORMAL_TARGETS))

formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal
	@if grep -q "^mode bmc" $< && ! grep -q "^# Bounded:" $<; then \
	  echo "FAIL   $*: bounded run without a stated depth"; exit 1; fi; \
	start=$$(date +%s); \
	timeout 1200 sby -j 2 -f $< --prefix $(BUILD)/formal/$* > $(BUILD)/formal/$*.log 2>&1; \
	rc=$$?; \
	result=$$(grep -h "DONE (" $(BUILD)/formal/$*.log | sed "s/.*DONE (\([A-Z]*\).*/\1/" | sort -u | tr "\n" " "); \
	printf "%-6s %-14s %4ds  %s\n" "$${result:-ERROR}" $* $$(( $$(date +%s) - start )) $(BUILD)/formal/$*.log; \
	test $$rc -eq 0 && test "$$result" = "PASS "

# SYNTHESIS
synth: synth-top
	$(call synth_run,$(SYNTH_UNITS),rtl/blt_rtl.f,syn/blt_unit.sdc,$(SYNTH_DIR)/units)

.PHONY: synth-top
synth-top:
	$(call synth_run,blt_top,rtl/blt_rtl.f,syn/blt_top_prelayout.sdc,$(SYNTH_DIR))

# PLACE AND ROUTE (outside CI)
.PHONY: pnr pnr-flow pnr-report pnr-eq pnr-gate
GATE_DIR = $(PNR_DIR)/gate

pnr: pnr-flow pnr-report pnr-eq pnr-gate

pnr-flow: synth-top
	rm -rf $(addprefix $(PNR_DIR)/,logs objects reports results)
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); \
	  $(call pnr_flow,finish) > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }; \
	  echo "layout wall $$(( $$(date +%s) - start )) s"
	$(pnr_sdc_check)

pnr-report:
	$(PYTHON) pnr/report.py $(PNR_REPORTS) $(PNR_LOGS) rx_clk tx_clk

pnr-eq:
	$(call eq_run,$(PNR_ROUTED),$(PNR_DIR)/eq)

# Both netlists under the handshake test and the unknown-start reset test.
# The netlist top is renamed so that the wrapper can take the RTL top's name.
pnr-gate:
	@mkdir -p $(GATE_DIR)
	sed -E 's/^module blt_top ?\(/module blt_top_netlist (/' $(PNR_NETLIST) > $(GATE_DIR)/synth.v
	sed -E 's/^module blt_top ?\(/module blt_top_netlist (/' $(PNR_ROUTED) > $(GATE_DIR)/routed.v
	grep -q "^module blt_top_netlist" $(GATE_DIR)/synth.v && grep -q "^module blt_top_netlist" $(GATE_DIR)/routed.v
	$(call gate_sim,dv/gate/tb_gate.f,$(GATE_DIR)/synth.v,tb,$(GATE_DIR)/hs_presets_synth.log,--seed 14 +TEST=hs_case +CASE=presets)
	$(call gate_sim,dv/gate/tb_gate.f,$(GATE_DIR)/routed.v,tb,$(GATE_DIR)/hs_presets_routed.log,--seed 14 +TEST=hs_case +CASE=presets)
	$(call gate_sim,dv/gate/tb_xreset.f,$(GATE_DIR)/synth.v,tb_xreset,$(GATE_DIR)/xreset_synth.log,--seed 1)
	$(call gate_sim,dv/gate/tb_xreset.f,$(GATE_DIR)/routed.v,tb_xreset,$(GATE_DIR)/xreset_routed.log,--seed 1)

# MUTANTS (deliberate test bugs, each on its own copy of the RTL)
.PHONY: mutants
mutants:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN_ONCE)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb.f TB_TOP=tb \
	  bash dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD)/mutants $(UNITS)

# CONTINUOUS INTEGRATION
# Every check of CI in one pool. Another block joins with CI_SUITES += SUITE,
# CI_TARGETS += TARGET and, for targets that must end before the pool starts,
# CI_FIRST += TARGET.
CI_SUITES  += $(TEST_SUITES) $(COVERAGE_SUITES)
CI_TARGETS += $(addprefix lint-,$(BUILDS)) lint-options $(addprefix elab-,$(BUILDS)) \
              $(TEST_TARGETS) $(FORMAL_TARGETS) mutants
CI_AFTER   += $(TRAIN_CHECK) $(COVERAGE_REPORT)

ci: coverage-lists
	$(if $(strip $(CI_FIRST)),$(MAKE) --no-print-directory $(CI_FIRST))
	$(POOL) $(CI_SUITES) $(addprefix @,$(CI_TARGETS)) $(CI_AFTER)

# Job times of the last make ci, which set the order of the pool. A coverage
# run's wait for its build is left out.
test-times:
	{ echo "# Generated by make test-times from the job times of the last runs of the pool: seconds, log path under the build folder"; \
	  cat $(foreach suite,$(CI_SUITES),$(word 2,$(subst :, ,$(suite)))/results.txt) $(BUILD)/ci/results.txt \
	  | awk -v root="$(BUILD)/" '{ seconds = $$3 + 0; file = $$4; \
	      while ((getline line < file) > 0) if (line ~ /^waited [0-9]+ s for build /) { split(line, word, " "); seconds -= word[2] } \
	      close(file); path = file; sub(/\.log$$/, "", path); print seconds, substr(path, length(root) + 1) }' \
	  | sort -s -k1,1nr; } > $(POOL_TIMES)

# PROTOCOL MODELS (outside CI)
model:
	@mkdir -p $(BUILD)/model
	for m in dv/murphi/*.m; do \
	  name=$$(basename $$m .m); \
	  $(RUMUR) --output $(BUILD)/model/$$name.c $$m || exit 1; \
	  $(CC) -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$name || exit 1; \
	done

clean:
	rm -rf $(BUILD)

# BATAAN-EQ
BEQ_BUILDS  := default no_mlsd lanes16
BEQ_OPTIONS := LANES=0 LANES=24 LANES=128 MLSD=2 FFE_POST=1 FFE_POST=9
BEQ         := $(BUILD)/beq
BEQ_SIM_RANDOM_INIT = $(subst blt_top,beq_top,$(SIM_RANDOM_INIT))

.PHONY: lint-beq lint-beq-options elab-beq test-beq-model beq-cases test-beq-unit test-beq-top check-beq-header

lint-beq: $(addprefix lint-beq-,$(BEQ_BUILDS)) lint-beq-options

# An illegal build option must stop elaboration with an error naming it.
lint-beq-options:
	@mkdir -p $(BEQ)/lint
	for option in $(BEQ_OPTIONS); do \
	  name=$${option%%=*}; log=$(BEQ)/lint/$$(echo $$option | tr = _).log; \
	  if $(VERILATOR) --lint-only -Irtl/include -f rtl/beq_rtl.f --top-module beq_top -G$$option \
	    > $$log 2>&1; then echo "illegal $$option accepted"; exit 1; fi; \
	  grep -q "beq_param_error_$${name}_must_be" $$log || { echo "no error naming $$name"; exit 1; }; \
	done

lint-beq-%:
	@mkdir -p $(BEQ)/lint
	$(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/beq_$*.f --top-module beq_top
	$(SLANG) -q -Irtl/include -f rtl/beq_$*.f --top beq_top

elab-beq: $(addprefix elab-beq-,$(BEQ_BUILDS))

elab-beq-%:
	@mkdir -p $(BEQ)/elab
	$(call elab_lint_top,beq_top,rtl/beq_$*.f,$(BEQ)/elab/$*.log)

test-beq-model:
	$(PYTHON) -m pytest -q dv/eqmodel

beq-cases:
	$(PYTHON) dv/eqmodel/gen_cases.py $(BEQ)/cases --jobs $(JOBS)

# The adaptation target on the model, the same with other gear settings, and
# the study of the update rules and starting levels behind the chosen rule.
# The first and the last rewrite their tables in dv/tests/cases/eq. None runs
# in CI (about 4, 15 and 20 minutes at JOBS=2).
# Every legal value of each build option elaborates in the simulator, and
# every illegal one stops it with an error naming the option.
.PHONY: check-beq-options
check-beq-options:
	SIM_RUN="$(SIM_RUN_ONCE)" bash dv/tests/beq_check_options.sh $(BEQ)/options

.PHONY: adapt-target adapt-sweep adapt-study
adapt-target:
	$(PYTHON) dv/eqmodel/adapt_target.py --write --jobs $(JOBS)

adapt-sweep:
	$(PYTHON) dv/eqmodel/adapt_target.py --sweep --jobs $(JOBS)

adapt-study:
	$(PYTHON) dv/eqmodel/adapt_study.py --write --jobs $(JOBS)

# MLSD metric variants on the channel set and its stressed copy, and the MLSD
# gain on the receiver-ISI copy over records of 2^22 symbols, on the model
# alone. They rewrite dv/tests/cases/eq/gain_table.txt and rx_isi_table.txt
# (the RTL slice cases are written from the second) and do not run in CI.
.PHONY: gain-table gain-rx-isi
gain-table:
	$(PYTHON) dv/eqmodel/gain.py --jobs $(JOBS)

gain-rx-isi:
	$(PYTHON) dv/eqmodel/rx_isi.py --jobs 3

check-beq-header:
	$(PYTHON) dv/tests/beq_check_header.py

test-beq-unit:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" bash dv/run_tests.sh dv/unit/beq_units.list $(BEQ)/unit

test-beq-top: beq-cases
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(BEQ_SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/beq_default.f,dv/tb/beq_tb.f TB_TOP=beq_tb bash dv/run_tests.sh dv/tests/beq_tests.list $(BEQ)/top

# Deliberate test bugs, each applied to a copy of the RTL under $(BEQ)/mutants
.PHONY: mutants-beq
mutants-beq: beq-cases
	$(MAKE) --no-print-directory mutants-beq-table

# JOINING LINT, TEST, ELAB AND CI
# The cases are written before a pool starts, because the top-level suite and
# the mutants read them.
SUITE_BEQ_UNIT = dv/unit/beq_units.list:$(BEQ)/unit
SUITE_BEQ_TOP  = dv/tests/beq_tests.list:$(BEQ)/top:rtl/beq_default.f,dv/tb/beq_tb.f:beq_tb:BEQ_SIM

TEST_SUITES  += $(SUITE_BEQ_UNIT) $(SUITE_BEQ_TOP)
TEST_TARGETS += test-beq-model check-beq-header
CI_TARGETS   += $(addprefix lint-beq-,$(BEQ_BUILDS)) lint-beq-options check-beq-options $(addprefix elab-beq-,$(BEQ_BUILDS)) \
                mutants-beq-table
CI_FIRST     += beq-cases

lint: lint-beq
elab: elab-beq check-beq-options
test: beq-cases

# The mutant rows without remaking the cases, for the pool.
.PHONY: mutants-beq-table
mutants-beq-table:
	MUTANT_LISTS="dv/unit/beq_units.list:- dv/tests/beq_tests.list:-" JOBS=$(JOBS) \
	  SIM_RUN="$(SIM_RUN_ONCE) +CASES=$(abspath $(BEQ)/cases)" \
	  bash dv/mutants/run.sh dv/mutants/beq_mutants.tsv $(BEQ)/mutants

# BATAAN-EQ SYNTHESIS
# The whole block at full size under the top-level constraints, then each unit
# alone under the unit constraints. Every path must meet the receive clock, so
# the target fails on a negative slack once all reports are written.
BEQ_SYNTH_DIR   = $(BUILD)/beq_synth
BEQ_SYNTH_UNITS = beq_ffe beq_dfe beq_mlsd beq_out beq_adapt beq_monitor beq_regs

.PHONY: synth-beq
synth-beq:
	$(call synth_run,beq_top,rtl/beq_default.f,syn/beq_top_prelayout.sdc,$(BEQ_SYNTH_DIR))
	$(call synth_run,$(BEQ_SYNTH_UNITS),rtl/beq_rtl.f,syn/beq_unit.sdc,$(BEQ_SYNTH_DIR)/units)
	@awk '$$(NF-1) < 0 {print FILENAME ": " $$0; bad = 1} END {exit bad}' \
	  $(BEQ_SYNTH_DIR)/beq_top.paths $(addprefix $(BEQ_SYNTH_DIR)/units/,$(addsuffix .paths,$(BEQ_SYNTH_UNITS))) \
	  || { echo "negative slack at the receive clock"; exit 1; }

# BATAAN-EQ PLACE AND ROUTE (outside CI)
# The 16-lane build is laid out whole under the same flow as Bataan-LT.
# Synthesis reads the layout constraints with the reset pins cut, because
# resets are unbuffered until placement.
BEQ_PNR_DIR     = $(BUILD)/beq_pnr
BEQ_PNR_LIST    = rtl/beq_lanes16.f
BEQ_PNR_SYNTH   = $(BEQ_PNR_DIR)/synth
BEQ_PNR_NETLIST = $(BEQ_PNR_SYNTH)/beq_top.v
BEQ_PNR_STAGE   = asap7/beq_top/base
BEQ_PNR_REPORTS = $(BEQ_PNR_DIR)/reports/$(BEQ_PNR_STAGE)
BEQ_PNR_LOGS    = $(BEQ_PNR_DIR)/logs/$(BEQ_PNR_STAGE)
BEQ_PNR_ROUTED  = $(BEQ_PNR_DIR)/results/$(BEQ_PNR_STAGE)/6_final.v
BEQ_GATE_DIR    = $(BEQ_PNR_DIR)/gate

.PHONY: pnr-beq pnr-beq-synth pnr-beq-flow pnr-beq-report pnr-beq-eq pnr-beq-gate

pnr: pnr-beq

pnr-beq: pnr-beq-flow pnr-beq-report pnr-beq-eq pnr-beq-gate

pnr-beq-synth:
	@mkdir -p $(BEQ_PNR_SYNTH)
	{ cat syn/beq_top.sdc; echo "set_false_path -to [all_registers -async_pins]"; } > $(BEQ_PNR_SYNTH)/prelayout.sdc
	$(call synth_run,beq_top,$(BEQ_PNR_LIST),$(BEQ_PNR_SYNTH)/prelayout.sdc,$(BEQ_PNR_SYNTH))

pnr-beq-flow: pnr-beq-synth
	rm -rf $(addprefix $(BEQ_PNR_DIR)/,logs objects reports results)
	@start=$$(date +%s); \
	  $(call pnr_flow,finish,pnr/beq_config.mk,$(BEQ_PNR_DIR),$(BEQ_PNR_NETLIST)) > $(BEQ_PNR_DIR)/flow.log 2>&1 \
	    || { tail -n 40 $(BEQ_PNR_DIR)/flow.log; exit 1; }; \
	  echo "layout wall $$(( $$(date +%s) - start )) s"
	$(call pnr_sdc_check,$(BEQ_PNR_LOGS))

pnr-beq-report:
	$(PYTHON) pnr/report.py $(BEQ_PNR_REPORTS) $(BEQ_PNR_LOGS) rx_clk

# The reference is the flat RTL list with the build's parameters.
BEQ_PNR_RTL        = $(shell sed -n 's/^-f //p' $(BEQ_PNR_LIST))
BEQ_PNR_PARAMETERS = $(shell sed -n 's/^-G//p' $(BEQ_PNR_LIST))

pnr-beq-eq:
	$(call eq_run,$(BEQ_PNR_ROUTED),$(BEQ_PNR_DIR)/eq,beq_top,$(BEQ_PNR_RTL),$(BEQ_PNR_PARAMETERS),$(BEQ_PNR_SYNTH)/beq_top.stages,tools/beq_eq_job.yaml)

# Both netlists under one 16-lane agreement case and the unknown-start reset
# test. The netlist top is renamed so that the wrapper can take the RTL top's
# name.
BEQ_GATE_AGREE = --seed 338 -GLANES=16 +TEST=agree_ch09 +CASE=ch09_agree_l16 +CASES=$(abspath $(BEQ)/cases)

pnr-beq-gate: beq-cases
	@mkdir -p $(BEQ_GATE_DIR)
	sed -E 's/^module beq_top ?\(/module beq_top_netlist (/' $(BEQ_PNR_NETLIST) > $(BEQ_GATE_DIR)/synth.v
	sed -E 's/^module beq_top ?\(/module beq_top_netlist (/' $(BEQ_PNR_ROUTED) > $(BEQ_GATE_DIR)/routed.v
	grep -q "^module beq_top_netlist" $(BEQ_GATE_DIR)/synth.v && grep -q "^module beq_top_netlist" $(BEQ_GATE_DIR)/routed.v
	$(call gate_sim,dv/gate/beq_tb_gate.f,$(BEQ_GATE_DIR)/synth.v,beq_tb,$(BEQ_GATE_DIR)/agree_synth.log,$(BEQ_GATE_AGREE))
	$(call gate_sim,dv/gate/beq_tb_gate.f,$(BEQ_GATE_DIR)/routed.v,beq_tb,$(BEQ_GATE_DIR)/agree_routed.log,$(BEQ_GATE_AGREE))
	$(call gate_sim,dv/gate/beq_tb_xreset.f,$(BEQ_GATE_DIR)/synth.v,beq_tb_xreset,$(BEQ_GATE_DIR)/xreset_synth.log,--seed 1)
	$(call gate_sim,dv/gate/beq_tb_xreset.f,$(BEQ_GATE_DIR)/routed.v,beq_tb_xreset,$(BEQ_GATE_DIR)/xreset_routed.log,--seed 1)
# BATAAN-EQ COVERAGE
# Verilator builds the top-level bench at BEQ_COVERAGE_LANES lanes, the most
# that compile within a CI job, for every build but the 16-lane one. The model
# writes the cases of that lane count into $(BEQ_COVERAGE)/cases.
BEQ_COVERAGE        := $(BEQ)/coverage
BEQ_COVERAGE_LANES  := 32
BEQ_COVERAGE_BUILDS := $(BEQ_BUILDS) post2 post8
BEQ_COVERAGE_VLT     = VERILATOR=$(VERILATOR) VLT_BIN=$(abspath $(BEQ_COVERAGE)/bin) bash dv/coverage/vlt_run.sh
BEQ_COVERAGE_RUN     = env $(BEQ_COVERAGE_VLT) {work} {top} {seed} {files}
BEQ_COVERAGE_BUILD_RUN = env VLT_BUILD_ONLY=1 $(BEQ_COVERAGE_VLT) {work} {top} {seed} {files}
BEQ_COVERAGE_RANDOM_INIT = $(COVERAGE_RANDOM_INIT)
BEQ_COVERAGE_SUITES  = $(BEQ_COVERAGE)/builds.list:$(BEQ_COVERAGE)/builds:-:-:BEQ_COVERAGE_BUILD \
                       $(BEQ_COVERAGE)/coverage.list:$(BEQ_COVERAGE)/runs:-:-:BEQ_COVERAGE
BEQ_COVERAGE_REPORT  = @coverage-beq-report:$(BEQ_COVERAGE)/runs

.PHONY: coverage-beq coverage-beq-lists coverage-beq-report beq-coverage-cases

coverage-beq: beq-cases beq-coverage-cases coverage-beq-lists
	$(POOL) $(BEQ_COVERAGE_SUITES) $(BEQ_COVERAGE_REPORT)

beq-coverage-cases:
	$(PYTHON) dv/coverage/beq_cases.py $(BEQ_COVERAGE)/cases --lanes $(BEQ_COVERAGE_LANES) --jobs $(JOBS) > /dev/null

coverage-beq-lists:
	@command -v $(VERILATOR) > /dev/null && command -v verilator_coverage > /dev/null \
	  || { echo "missing tool: verilator or verilator_coverage"; exit 1; }
	rm -rf $(BEQ_COVERAGE)/runs $(BEQ_COVERAGE)/bin $(BEQ_COVERAGE)/builds
	mkdir -p $(BEQ_COVERAGE)
	bash dv/coverage/expand.sh dv/coverage/beq_coverage.list - - > $(BEQ_COVERAGE)/coverage.list
	$(COVERAGE_BUILDS) $(BEQ_COVERAGE)/coverage.list > $(BEQ_COVERAGE)/builds.list

coverage-beq-report:
	$(PYTHON) dv/coverage/report.py $(BEQ_COVERAGE)/runs $(BEQ_COVERAGE) dv/coverage/beq_exclusions.txt \
	  rtl/beq_rtl.f $(COVERAGE_LIMIT) $(BEQ_COVERAGE_BUILDS)

# make coverage and CI run both blocks in one pool.
COVERAGE_SUITES += $(BEQ_COVERAGE_SUITES)
COVERAGE_REPORT += $(BEQ_COVERAGE_REPORT)
CI_FIRST        += beq-coverage-cases
coverage: beq-cases beq-coverage-cases coverage-beq-lists
ci: coverage-beq-lists
