# Simulator, synthesis and elaboration-check commands used by the Makefile.

POPPY     ?= poppy
GATESYN   ?= gatesyn

# $(1): build file list, $(2): log
define elab_lint
	$(GATESYN) lint --top blt_top --rules chip --no-latches --blackbox blt_clock_gate -f $(1) > $(2) 2>&1 || (cat $(2); exit 1)
	@tail -n 3 $(2)
endef

# Test runner template; dv/run_tests.sh fills {files}, {top}, {seed} and {work}.
SIM_RUN = $(POPPY) sim -f {files} --top {top} --seed {seed}
