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

# TEST
test: test-model test-unit test-top test-regs test-recovery test-train test-pair

test-model:
	$(PYTHON) -m pytest -q dv/model

test-unit:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" bash dv/run_tests.sh dv/unit/units.list $(BUILD)/unit

test-top:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb.f TB_TOP=tb bash dv/run_tests.sh dv/tests/tests.list $(BUILD)/top

test-regs:
	$(PYTHON) dv/tests/check_header.py
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb_link.f TB_TOP=tb_link bash dv/run_tests.sh dv/tests/regs.list $(BUILD)/regs

test-recovery:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb_link.f TB_TOP=tb_link bash dv/run_tests.sh dv/tests/recovery.list $(BUILD)/recovery

test-train:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb_link.f TB_TOP=tb_link bash dv/run_tests.sh dv/tests/train.list $(BUILD)/train/logs
	$(PYTHON) dv/tests/check_train.py

test-pair:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb_pair.f TB_TOP=tb_pair bash dv/run_tests.sh dv/tests/pair.list $(BUILD)/pair

# COVERAGE
# Verilator runs the coverage list, one build per bench and parameter set, and
# the merged line and branch figures of each build must reach COVERAGE_LIMIT.
# Every build is made first and in parallel, then shared by the tests.
COVERAGE       := $(BUILD)/coverage
COVERAGE_LIMIT := 90
COVERAGE_RUN    = bash dv/coverage/vlt_run.sh {work} {top} {seed} {files}

coverage:
	@command -v $(VERILATOR) > /dev/null && command -v verilator_coverage > /dev/null \
	  || { echo "missing tool: verilator or verilator_coverage"; exit 1; }
	rm -rf $(COVERAGE)/runs $(COVERAGE)/bin $(COVERAGE)/builds
	mkdir -p $(COVERAGE)/train
	{ bash dv/coverage/expand.sh dv/unit/units.list - -; \
	  bash dv/coverage/expand.sh dv/tests/tests.list rtl/blt_rtl.f,dv/tb/tb.f tb; \
	  bash dv/coverage/expand.sh dv/tests/regs.list rtl/blt_rtl.f,dv/tb/tb_link.f tb_link; \
	  bash dv/coverage/expand.sh dv/tests/recovery.list rtl/blt_rtl.f,dv/tb/tb_link.f tb_link; \
	  bash dv/coverage/expand.sh dv/tests/pair.list rtl/blt_rtl.f,dv/tb/tb_pair.f tb_pair; \
	  bash dv/coverage/expand.sh dv/coverage/coverage.list - -; } > $(COVERAGE)/coverage.list
	awk '!/^[[:space:]]*(#|$$)/ { params = ""; known = ($$1 == "xfail"); \
	  for (i = 5 + known; i <= NF; i++) if ($$i ~ /^-G/) params = params " " $$i; \
	  files = $$(2 + known); top = $$(3 + known); \
	  if (!((files top params) in seen)) { seen[files top params] = 1; print "build" ++n, files, top, 1 params } }' \
	  $(COVERAGE)/coverage.list > $(COVERAGE)/builds.list
	JOBS=$(JOBS) SIM_RUN="$(COVERAGE_RUN)" VLT_BUILD_ONLY=1 \
	  VERILATOR=$(VERILATOR) VLT_BIN=$(abspath $(COVERAGE)/bin) \
	  bash dv/run_tests.sh $(COVERAGE)/builds.list $(COVERAGE)/builds
	JOBS=$(JOBS) SIM_RUN="$(COVERAGE_RUN)" SIM_RANDOM_INIT="+verilator+rand+reset+2" \
	  VERILATOR=$(VERILATOR) VLT_BIN=$(abspath $(COVERAGE)/bin) \
	  bash dv/run_tests.sh $(COVERAGE)/coverage.list $(COVERAGE)/runs
	$(PYTHON) dv/coverage/report.py $(COVERAGE)/runs $(COVERAGE) dv/coverage/exclusions.txt \
	  rtl/blt_rtl.f $(COVERAGE_LIMIT)

# ELAB
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_lint,rtl/blt_$*.f,$(BUILD)/elab/$*.log)

# FORMAL PROOFS
# Every proof must end PASS. A proof in bmc mode counts only with a "# Bounded:"
# line that gives the reason for its depth.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))

formal:
	@mkdir -p $(BUILD)/formal
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in dv/formal"; exit 1; }
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(JOBS) -I{} sh -c '\
	  name=$$(basename {} .sby); \
	  if grep -q "^mode bmc" {} && ! grep -q "^# Bounded:" {}; then \
	    echo "FAIL   $$name: bounded run without a stated depth"; exit 1; fi; \
	  start=$$(date +%s); \
	  timeout 1200 sby -f {} --prefix $(BUILD)/formal/$$name > $(BUILD)/formal/$$name.log 2>&1; \
	  rc=$$?; \
	  result=$$(grep -h "DONE (" $(BUILD)/formal/$$name.log | sed "s/.*DONE (\([A-Z]*\).*/\1/" | sort -u | tr "\n" " "); \
	  printf "%-6s %-14s %4ds  %s\n" "$${result:-ERROR}" $$name $$(( $$(date +%s) - start )) $(BUILD)/formal/$$name.log; \
	  test $$rc -eq 0 && test "$$result" = "PASS "'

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
	$(PYTHON) pnr/report.py $(PNR_REPORTS) $(PNR_LOGS)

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
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/blt_rtl.f,dv/tb/tb.f TB_TOP=tb \
	  bash dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD)/mutants $(UNITS)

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
BEQ_OPTIONS := LANES=24 LANES=128 MLSD=2 FFE_POST=1 FFE_POST=9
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
	$(PYTHON) dv/eqmodel/gen_cases.py $(BEQ)/cases

check-beq-header:
	$(PYTHON) dv/tests/beq_check_header.py

test-beq-unit:
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" bash dv/run_tests.sh dv/unit/beq_units.list $(BEQ)/unit

test-beq-top: beq-cases
	JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(BEQ_SIM_RANDOM_INIT)" \
	  TB_FILES=rtl/beq_default.f,dv/tb/beq_tb.f TB_TOP=beq_tb bash dv/run_tests.sh dv/tests/beq_tests.list $(BEQ)/top
