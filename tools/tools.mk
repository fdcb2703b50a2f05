# Commands of the tools that the build uses. The Makefile and the test
# runner name steps only ("the simulator", "synthesis") and take the
# commands from here.

# Simulation: one test, one seed (see tools/sim.sh for the arguments)
SIM_RUN := tools/sim.sh

# Simulation under Verilator, needed for line and branch coverage
SIM_VERILATE := tools/verilate.sh

# Coverage builds under Verilator: line, branch and covergroup points. The
# forced include works around a declaration order problem in the generated
# testbench classes, see dv/coverage_forward.h. The generated C++ is compiled
# at -O1 instead of -Os, which cut the processor time of the top-level build
# by a third with no slower run. dv/coverage_large.mk, read by the same make
# run, drops a generated file over 8 MB to -O0. That rule goes by file name,
# so grouping stays off (--output-groups 0). With -j, Verilator would
# otherwise include the generated files in a few group files, and the one
# that holds the largest file would compile at -O1.
COVER_BUILD := verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
  -Wno-style --x-assign unique --x-initial unique --coverage-line --coverage-user --output-groups 0 \
  -CFLAGS '-include $(CURDIR)/dv/coverage_forward.h' -MAKEFLAGS OPT_FAST=-O1 \
  -MAKEFLAGS '-f $(CURDIR)/dv/coverage_large.mk'
COVER_MERGE := verilator_coverage

# Formal proofs
FORMAL_TOOLS := sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla

# Lint
LINT_VERILATOR := verilator -Wall --lint-only --timescale 1ns/1ps
LINT_SLANG := slang -Wextra -Wpedantic --timescale 1ns/1ps

# Elaboration checks: no latch, loop, undriven or multiply driven net.
# The SRAM macros are black boxes declared by their simulation models.
ELAB_CHECK := gatesyn lint --rules chip --no-latches
ELAB_BLACKBOX = $(foreach m,$(MACRO_MODELS),--blackbox $(basename $(notdir $(m))) --ours $(m)) \
  --ours dv/macros/gld_sram_model.sv

# Warnings of the elaboration check that fail it, as an extended regular
# expression. SV-276 is a read whose index can pass the end of its array,
# where the netlist may give any value and simulation gives x.
ELAB_FATAL := \[SV-276\]

# Tools that must be on PATH for lint, test and elab
TOOLS_REQUIRED := poppy gatesyn verilator slang

# Synthesis: tools/synth.sh OUTDIR TOP FILELIST SDC [lib|lef|dont_use|blackbox FILE ...]
SYNTH_CMD := tools/synth.sh

# Layout of one unit, with equivalence of its routed netlist:
# tools/pnr.sh OUTDIR UNIT FILELIST SDC CONFIG [synthesis KEY VALUE ...]
PNR_CMD := tools/pnr.sh

# Equivalence of a netlist against the RTL:
# tools/equiv.sh OUTDIR TOP FILELIST NETLIST STAGES [synthesis KEY VALUE ...]
EQUIV_CMD := tools/equiv.sh

# Gate-level simulation: the kit's cell models, timing checks and paths off
SIM_GATE_OPTIONS := -nospecify

# Tools for synthesis, layout and equivalence
TOOLS_LAYOUT := gatesyn laypnr eqcheck
