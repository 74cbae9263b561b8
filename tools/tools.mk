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

# Commands that the flow needs on the path
TEAM_TOOLS := $(SYN) $(SIM)
