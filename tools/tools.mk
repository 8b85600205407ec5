# simulator, synthesis, layout and equivalence tools, named only here

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# simulator: compiles and runs in one command, four-state, with the dut started from random state
SIMULATOR_RUN = simulator@@@@$(POPPY) sim -f {flist} --top {top} --seed {seed} +seed={seed} {random}@@--two-state=random:{seed} --two-state-module {dut}

# a mutant's run ends at its first error, which is enough to kill it
SIMULATOR_STOP = --stop-after-errors 1

# design rule lint of the elaborated design, macros as black boxes
SYNTH_LINT = $(GATESYN) lint --rules chip --no-latches --ours $(MACRO_STUBS) --empty-blackboxes

# synthesis at the slow corner, on four threads unless told, since a whole-design run is large
SYNTH_THREADS ?= 4
SYNTH_RUN = SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) $(CURDIR)/tools/synth.tcl

# table of the per-unit runs, read from their logs
SYNTH_TABLE = $(PYTHON) $(CURDIR)/tools/synth_table.py

TOOL_VERSIONS = $(POPPY) --version; $(GATESYN) --version; $(LAYPNR) -version; $(EQCHECK) --version

# what the synthesis report prints in its failing-endpoint list when no endpoint fails
SYNTH_NONE_FAILING := no path is found

# layout: the stock flow runs on the layout tool, which takes OpenROAD's commands and variables.
# Hooks stand in for flow variables that the tool does not read or steps that the stock
# flow lacks: the units keep their module ports from the first step on (keep_ports.tcl), so that
# the routed netlist can be proved unit by unit; the ports' virtual clock follows the block's own
# tree from detailed placement on (follow_tree.tcl); and setup and hold are repaired once more on
# extracted wires after detailed routing (routed_repair.tcl), with the hold margin that the route
# step would otherwise have dropped (route_margin.tcl).
LAYOUT_FLOW_TOOLS = OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
  POST_SYNTH_TCL=$(CURDIR)/tools/keep_ports.tcl \
  POST_DETAIL_PLACE_TCL=$(CURDIR)/tools/follow_tree.tcl \
  PRE_DETAIL_ROUTE_TCL=$(CURDIR)/tools/route_margin.tcl \
  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/routed_repair.tcl

# equivalence of a routed netlist with the source, from the synthesis run's inner stages
EQUIV_RUN = $(PYTHON) $(CURDIR)/tools/equiv.py --synthesis $(GATESYN) --checker $(EQCHECK)

# gate-level runs: the netlist with the kit's cell models and timing checks off, from unknown state
# unless a random start is asked for
GATE_SIM = $(POPPY) sim -nospecify --seed 1
GATE_SIM_RANDOM = --two-state=random:1 --two-state-module fz_top
