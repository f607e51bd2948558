# Simulator, synthesis and elaboration-check commands used by the Makefile.

POPPY     ?= poppy
GATESYN   ?= gatesyn

# $(1): build file list, $(2): log
define elab_lint
	$(GATESYN) lint --top blt_top --rules chip --no-latches --blackbox blt_clock_gate -f $(1) > $(2) 2>&1 || (cat $(2); exit 1)
	@tail -n 3 $(2)
endef

# The same check for another top, where every warning must stand in the
# waiver list with its reason. The check shows at most 20 findings of one code,
# and those it leaves out cannot be matched, so they fail too.
# $(1): top, $(2): build file list, $(3): log
ELAB_WAIVERS = tools/elab_waivers.txt

define elab_lint_top
	$(GATESYN) lint --top $(1) --rules chip --no-latches --blackbox blt_clock_gate -f $(2) > $(3) 2>&1 || (cat $(3); exit 1)
	@awk 'NR == FNR { if ($$1 !~ /^#/ && NF >= 4) waived[$$1 " " $$2 " " $$3] = 1; next } \
	  /^Note: \[[A-Z]+-[0-9]+\] [0-9]+ more like these/ { print "findings left out of the log: " $$0; bad = 1 } \
	  /^Warning:/ { code = $$2; gsub(/[][]/, "", code); file = $$3; sub(/:[0-9]+:$$/, "", file); \
	    if ((code " " file " " $$4) in waived) count++; else { print "not waived: " $$0; bad = 1 } } \
	  END { printf "%d warnings waived in $(ELAB_WAIVERS)\n", count; exit bad }' $(ELAB_WAIVERS) $(3)
	@tail -n 3 $(3)
endef

# Test runner template; dv/run_tests.sh fills {files}, {top}, {seed} and {work}.
# Tests of one bench share its compiled image through the cache, which is keyed
# by the sources and options. Mutant copies compile once each and skip it.
SIM_CACHE    = $(abspath $(BUILD))/sim_cache
SIM_RUN_ONCE = $(POPPY) sim {files} --top {top} --seed {seed}
SIM_RUN      = $(SIM_RUN_ONCE) --cache $(SIM_CACHE)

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
	  ! grep -h "SDC-002" $(4)/$$top.log || { echo "constraints not read whole"; exit 1; }; \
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

# Place and route under the stock flow, with laypnr standing in for OpenROAD
# and the synthesized netlist taken as it is.
LAYPNR      ?= laypnr
EQCHECK     ?= eqcheck
PNR_DIR      = $(BUILD)/pnr
PNR_CORES   ?= 4
PNR_NETLIST  = $(SYNTH_DIR)/blt_top.v
PNR_STAGE    = asap7/blt_top/base
PNR_REPORTS  = $(PNR_DIR)/reports/$(PNR_STAGE)
PNR_LOGS     = $(PNR_DIR)/logs/$(PNR_STAGE)
PNR_ROUTED   = $(PNR_DIR)/results/$(PNR_STAGE)/6_final.v

# $(1): flow target
define pnr_flow
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) NUM_CORES=$(PNR_CORES) $(1)
endef

# Constraint lines that name nothing only warn in the flow, so they fail here.
define pnr_sdc_check
	@! grep -h "STA-0366\|STA-0471\|SDC-002" $(PNR_LOGS)/2_1_floorplan.log || { echo "constraints name missing objects"; exit 1; }
endef

# Equivalence of a netlist with the RTL of the default build, with the
# library clock gate in place of the latch model as in synthesis. eqcheck
# refuses inputs in its working folder and paths through links, so they are
# copied one folder below it. With two clocks the control rule is off.
comma := ,
empty :=
space := $(empty) $(empty)
EQ_LIBERTY = $(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_LIBS),'$(lib)'))

# $(1): netlist, $(2): folder
define eq_run
	rm -rf $(2)
	mkdir -p $(2)/in
	sed 's#^rtl/blt_clock_gate.v$$#$(SYNTH_GATE)#' rtl/blt_rtl.f > $(2)/ref.f
	$(GATESYN) ref --top blt_top $(addprefix --lib ,$(SYNTH_LIBS)) -o $(2)/in/ref.v \
	  --findings $(2)/ref.found -f $(2)/ref.f > $(2)/ref.log 2>&1 || { cat $(2)/ref.log; exit 1; }
	cp $(1) $(2)/in/net.v
	cp -r $(SYNTH_DIR)/blt_top.stages $(2)/in/stages
	sed "s|@LIBERTY@|$(EQ_LIBERTY)|" tools/eq_job.yaml > $(2)/job.yaml
	cd $(2) && { start=$$(date +%s); $(EQCHECK) --config job.yaml > eq.log 2>&1; status=$$?; \
	  grep "Verdict" eq.log; echo "equivalence wall $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || { tail -n 20 eq.log; echo "equivalence check exit $$status"; exit 1; }; }
endef

# Gate-level simulation from an unknown start with the platform's cell models,
# without timing.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v

# $(1): file list, $(2): netlist, $(3): top, $(4): log, $(5): seed and plusargs
define gate_sim
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "no ASAP7 cell models under $(GATE_CELL_DIR)"; exit 1; }
	$(POPPY) sim -f $(1) $(2) $(GATE_CELLS) -nospecify --top $(3) $(5) > $(4) 2>&1 || { tail -n 30 $(4); exit 1; }
	@grep -q PASSED $(4) && ! grep -q FAILED $(4) || { tail -n 30 $(4); echo "no pass in $(4)"; exit 1; }
	@echo "pass $(4)"
endef
