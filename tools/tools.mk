# Simulator, synthesis, layout and equivalence commands of the flow.

SIM          ?= poppy sim
SIM_FLAGS    ?= --check on
SIM_DPI_LIB   = -sv_lib
ELAB_LINT    ?= gatesyn lint --rules chip --no-latches
SYNTH        ?= gatesyn
ROUTER_EXE   ?= /usr/local/bin/laypnr
EQUIV        ?= eqcheck

# $(call sim_run,FILELIST,TOP,SEED,EXTRA): the caller sends the output to a log, and the wall and
# processor seconds of the run are kept beside it (the log's name with .time)
SIM_WRAP ?= tools/sim_run.sh
sim_run = $(SIM_WRAP) $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(4)

# $(call synth_unit,TOP,FILELIST,SDC,OUTDIR): one unit alone at the slow corner, with the log,
# the netlist and the summary of the layout estimate in OUTDIR. A synthesis run fails on a missed
# clock or SYNTH_MARGIN and on a constraint that was not applied (tools/synth_check.sh).
synth_unit = mkdir -p $(4) && TMPDIR=/tmp SYNTH_MARGIN=$(SYNTH_MARGIN) $(SYNTH) \
  tools/synth_unit.tcl $(1) $(2) $(3) $(4) > $(4)/synth.log 2>&1 \
  || { tail -30 $(4)/synth.log; exit 1; }; \
  grep -E '\[FLOW-04[0-6]\]' $(4)/synth.log; tools/synth_check.sh $(4)/synth.log $(SYNTH_MARGIN) $(3)

# $(call elab_macros,MODEL_FILES): models are trusted, and the macros stay black boxes as in synthesis
elab_macros = $(foreach file,$(1),--ours $(file)) \
  $(foreach file,$(1),$(if $(findstring RM_IHPSG13_,$(file)),--blackbox $(basename $(notdir $(file)))))

# $(call elab_check,TOP,FILELIST,CFG,MACRO_MODELS,LOG): one build read whole with the RAMs on
# macros. On a failure the last errors of the log are printed.
elab_check = $(ELAB_LINT) --top $(1) $(call elab_macros,$(4)) -D SRG_SRAM_MACROS -f $(2) \
  "-GCFG=$(3)" > $(5) 2>&1 || { grep -v '^Warning' $(5) | tail -30; exit 1; }

# The line the simulator prints under every message raised while a test runs, and never under a
# build error. The mutant runs take a failure with it for a kill.
SIM_RUNTIME_MARK ?= ^\s+Time: [0-9]+\s+Scope:

# $(call synth_top,TOP,FILELIST,SDC,OUTDIR,CFG,MACROS,UNITS[,STAGES]): a whole build with its
# macros at the slow corner. The summary (result notes, cells, area, memories, the worst endpoints
# overall and in each instance of UNITS, and the latest paths of the estimate) is printed and kept
# in OUTDIR/summary.txt. STAGES, if given, is the folder for the inner stages that guide the
# equivalence checker. SYNTH_MARGIN (ns) is a setup margin that every path must keep besides.
# SYNTH_ENDPOINTS, a list of register name patterns, adds the worst endpoint of each to the summary.
# SYNTH_EFFORT, if set, is the synthesis effort (low, medium, high or max).
SYNTH_THREADS   ?= 2
SYNTH_MARGIN    ?= 0
SYNTH_ENDPOINTS ?=
SYNTH_EFFORT    ?=
synth_top = mkdir -p $(4) && TMPDIR=/tmp SYNTH_STAGES_DIR=$(8) SYNTH_MARGIN=$(SYNTH_MARGIN) \
  SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_ENDPOINTS="$(SYNTH_ENDPOINTS)" $(SYNTH) tools/synth_top.tcl $(1) $(2) $(3) $(4) "$(5)" \
  $(SYNTH_THREADS) "$(7)" $(6) > $(4)/synth.log 2>&1 || { tail -30 $(4)/synth.log; exit 1; }; \
  { grep -E '\[FLOW-04[0-7]\]|\[SDC-002\]' $(4)/synth.log || true; \
    sed -n '/^SUMMARY-BEGIN$$/,/^SUMMARY-END$$/p' $(4)/synth.log | sed '1d;$$d'; \
    sed -n '/^ESTIMATE-BEGIN$$/,/^ESTIMATE-END$$/p' $(4)/synth.log | grep -E '^(Module|Path from) '; \
  } > $(4)/summary.txt; \
  cat $(4)/summary.txt; tools/synth_check.sh $(4)/synth.log $(SYNTH_MARGIN) $(3)

# $(call pnr_flow,CONFIG,NETLIST,WORKDIR,TARGETS): OpenROAD-flow-scripts on a synthesized netlist,
# with laypnr standing in for openroad. The flow's results, reports and logs go to WORKDIR. Two
# hooks use laypnr's own commands: its estimates follow the extraction rules at every step
# (set_extraction_rules_file), and repair_routed_timing repairs once more after detailed routing.
# The flow's makefile always runs one job at a time, whatever -j the caller gave, because some of
# its files (2_1_floorplan.sdc) are made by the rule of another file, and a parallel make asks for
# them before that rule has run.
PNR_CORES ?= 2
ROUTER_HOOKS = LAYER_PARASITICS_FILE=$(abspath tools/router_rc.tcl) \
  POST_DETAIL_ROUTE_TCL=$(abspath tools/router_post_route.tcl)
pnr_flow = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(ROUTER_EXE) \
  $(ROUTER_HOOKS) NUM_CORES=$(PNR_CORES) $(4)

# $(call equiv_top,WORKDIR,TOP,FILELIST,CFG,SYNTH_NETLIST,ROUTED_NETLIST,STAGES,MACRO_MODELS): a
# routed netlist of the whole top against its RTL in two proofs, with the macros compared at their
# pins
EQUIV_WALL ?= 3600
equiv_top = TMPDIR=/tmp EQUIV_WALL=$(EQUIV_WALL) tools/equiv_top.sh $(1) $(2) $(3) "$(4)" $(5) $(6) \
  $(7) $(8)

# $(call equiv_unit,WORKDIR,TOP,REF_FILELIST,CFG,NETLIST,STAGES,MACRO_MODELS): a synthesized unit
# against the RTL of another file list, which may hold an earlier commit's files, in one proof with
# the macros compared at their pins. EQUIV_MEMORY (GB) bounds the checker's memory.
EQUIV_MEMORY ?= 8
equiv_unit = TMPDIR=/tmp EQUIV_WALL=$(EQUIV_WALL) EQUIV_MEMORY=$(EQUIV_MEMORY) tools/equiv_unit.sh \
  $(1) $(2) $(3) "$(4)" $(5) $(6) $(7)

# Options of the simulator for a netlist with the cell models: no delays and no timing checks.
# Registers start unknown.
SIM_GATE_FLAGS ?= -nospecify

# $(call reset_check,NETLIST,TOP,CYCLES,LIBERTY,MACRO_LIBERTY,OUTFILE): the registers that an output
# depends on and that are still unknown after CYCLES clock edges in reset, with every other input
# unknown
reset_check = $(SYNTH) reset-check --top $(2) --cycles $(3) --clock clk_i --reset rst_ni \
  $(foreach lib,$(4),--lib $(lib)) $(foreach lib,$(5),--macro-lib $(lib)) -o $(6) $(1)
