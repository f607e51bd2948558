# Simulator, synthesis and elaboration-check commands used by the Makefile.

POPPY     ?= poppy
GATESYN   ?= gatesyn

# $(1): build file list, $(2): log
define elab_lint
	$(GATESYN) lint --top blt_top --rules chip --no-latches --blackbox blt_clock_gate -f $(1) > $(2) 2>&1 || (cat $(2); exit 1)
	@tail -n 3 $(2)
endef

# Test runner template; dv/run_tests.sh fills {files}, {top}, {seed} and {work}.
SIM_RUN = $(POPPY) sim {files} --top {top} --seed {seed}

# Synthesis at the slow corner with the RVT cells of ASAP7. The platform's
# fake flip-flop libraries are left out.
SYNTH_DIR       = $(BUILD)/synth
SYNTH_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS      = $(filter-out %_FAKE.lib,$(sort $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_*.lib*)))
SYNTH_GATE      = syn/blt_clock_gate_asap7.v
SYNTH_UNITS     = blt_framer blt_bundle_launch blt_bundle_capture blt_deframer blt_responder \
                  blt_req_engine blt_supervisor blt_rx_glue blt_regs blt_eye_monitor blt_hill_climber

# One line a report section: start, end, slack and cells on the path.
SYNTH_PATHS = awk '/^=== /{section=$$2" "$$3} /^Endpoint/{end=$$2; sub(/,$$/,"",end); slack=$$4} \
	/^Startpoint/{start=$$2; sub(/,$$/,"",start); depth=0} / -> / && !/\/CLK -> /{depth++} \
	/slack \((met|violated|VIOLATED)\)/{printf "%-22s %-52s %-58s %9s %4d\n", section, start, end, slack, depth}'

# $(1): top, $(2): file list, $(3): constraints, $(4): output folder
define synth_run
	@mkdir -p $(4)
	@test -n "$(SYNTH_LIBS)" || { echo "no ASAP7 libraries under $(SYNTH_LIB_DIR)"; exit 1; }
	@for top in $(1); do \
	  start=$$(date +%s); \
	  $(GATESYN) tools/synth.tcl $(4) $$top $(2) $(3) $(SYNTH_GATE) $(SYNTH_LIBS) > $(4)/$$top.log 2>&1 \
	    || { cat $(4)/$$top.log; exit 1; }; \
	  echo "wall $$(( $$(date +%s) - start )) s" >> $(4)/$$top.log; \
	  $(SYNTH_PATHS) $(4)/$$top.log > $(4)/$$top.paths; \
	  echo "--- $$top"; \
	  grep -h "FLOW-040\|FLOW-042\|^cpu\|^wall" $(4)/$$top.log; \
	  cat $(4)/$$top.paths; \
	done
endef

# Random initial state of every register in the design, for the test option @random_init.
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module blt_top

# Commands that CI checks for before it runs.
TOOL_COMMANDS = $(POPPY) $(GATESYN)
