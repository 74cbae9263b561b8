# Commands of the team's synthesis tool and simulator, included by the top Makefile

SYN := gatesyn
SIM := poppy

# Elaboration check: refuse latches, loops, undriven and multiply driven nets.
# The macros are declared as black boxes in a trusted file. The clock-gate
# wrapper is a black box too, because its simulation view holds a latch.
# It prints the warnings and errors of its log and fails on a refusal.
# $(1) top, $(2) file list, $(3) macro declarations, $(4) log
ELAB_CMD = ( $(SYN) lint --top $(1) --rules chip --no-latches --portable \
  --ours $(3) --empty-blackboxes --blackbox cnm_clock_gate -f $(2) > $(4) 2>&1; status=$$?; \
  grep -E '^(Warning|ERROR)' $(4); exit $$status )

# Full-size synthesis at the slow corner
# $(1) top, $(2) file list, $(3) constraints, $(4) output folder
SYNTH_CMD = $(SYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) $(SYNTH_EFFORT)
SYNTH_THREADS ?= $(NPROC)
SYNTH_EFFORT ?= medium

# Simulator templates for the test runner. The runner fills the braces.
# The random start state covers the design under test, whose scope the
# runner finds in the testbench top.
export SIM_RUN_CMD := $(SIM) sim -f {filelist} {cover} --top {top} --seed {seed} \
  --two-state=random:{seed} --two-state-scope {scope} \
  --status {status} --status-ended {plusargs}

# First word of the status file when the sources were refused (a build error)
export SIM_REFUSED_WORD := refused

# Message prefixes of a failed check or assertion
export SIM_ERROR_RE := ^(ERROR|FATAL):

# Added to the run command of a planted-bug test, which ends at the first
# failed check
export SIM_FIRST_FAIL := --stop-after-errors 1

# Commands that the flow needs on the path
TEAM_TOOLS := $(SYN) $(SIM)

# Layout, equivalence and gate-level runs of the release

LAYPNR := laypnr
EQCHECK := eqcheck
PNR_THREADS ?= 3
comma := ,

# Flat synthesis of one block for layout, with the stages for the check
# $(1) top, $(2) parameters (name=value,.. or -), $(3) file list,
# $(4) constraints, $(5) output folder
BLOCK_SYNTH_CMD = $(SYN) tools/block_synth.tcl $(1) $(2) $(3) $(4) $(5) $(PNR_THREADS)

# Stock flow on the synthesized netlist. The netlist and constraints are
# copied in as the flow's synthesis results, and -o keeps make from
# redoing its own synthesis.
# $(1) config, $(2) block, $(3) top, $(4) synthesis folder, $(5) work folder,
# $(6) constraints
LAYOUT_RESULTS = $(5)/results/asap7/$(2)/base
LAYOUT_CMD = mkdir -p $(LAYOUT_RESULTS) \
  && cp $(4)/netlist.v $(LAYOUT_RESULTS)/1_2_yosys.v \
  && cp $(6) $(LAYOUT_RESULTS)/1_2_yosys.sdc \
  && $(MAKE) --no-print-directory -C $(5) -f $(FLOW_HOME)/Makefile \
     DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(5) \
     BLOCK_NAME=$(2) BLOCK_TOP=$(3) BLOCK_NETLIST=$(4)/netlist.v \
     OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
     -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc

# Equivalence of the routed netlist with its source. The reference is the
# source as word-level cells, the check runs in its own folder with its
# inputs one folder below, and only exit 0 passes.
# $(1) top, $(2) parameters, $(3) sources, $(4) check folder, $(5) routed
# netlist, $(6) stages folder, $(7) clocks
EQ_PLATFORM_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
  $(EQ_PLATFORM_LIBS)/asap7sc7p5t_$(group)) \
  $(foreach macro,fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46 \
  fakeram7_256x32 fakeregfile_32x46,$(EQ_PLATFORM_LIBS)/$(macro).lib)
EQ_BUDGET_S ?= 1800
EQ_CMD = rm -rf $(4) && mkdir -p $(4)/in \
  && $(SYN) ref --top $(1) $(if $(filter-out -,$(2)),$(addprefix -G ,$(subst $(comma), ,$(2)))) \
     $(addprefix --lib ,$(EQ_LIBS)) --findings $(4)/in/ref.findings -o $(4)/in/ref.v $(3) \
     > $(4)/ref.log 2>&1 \
  && cp $(5) $(4)/in/netlist.v && cp -r $(6) $(4)/in/stages \
  && tools/eq_job.sh $(1) "$(7)" $(EQ_BUDGET_S) $(EQ_LIBS) > $(4)/job.yaml \
  && cd $(4) && $(EQCHECK) --config job.yaml > check.log 2>&1

# Gate-level run of a full-size netlist from unknown start values, with the
# ASAP7 cell models and without their timing
# $(1) file list, $(2) netlist, $(3) testbench top, $(4) plusargs, $(5) log
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_CMD = $(SIM) sim --threads $(PNR_THREADS) -nospecify -f $(1) $(2) $(GLS_CELLS) --top $(3) --seed 1 $(4) > $(5) 2>&1
