# Gilding-EVB build. Tool commands come from tools/tools.mk.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

TOP := gld_top
TOP_FILE := rtl/$(TOP).sv
RTL_FILES := rtl/gld_top.f
SIM_FILES := dv/gld_top_sim.f
MACRO_MODELS := $(wildcard dv/macros/RM_*.sv)
LINT_WAIVERS := rtl/lint_waivers.vlt
LINT_WAIVERS_SLANG := rtl/lint_waivers_slang.f
TEST_LIST := dv/tests.txt
KNOWN_FAILURES := dv/known_failures.txt
BUILD := build
JOBS ?= $(shell nproc)
SEED ?=

# SG13G2 views for synthesis and layout, slow corner first
PDK_ROOT ?= $(error PDK_ROOT must name the folder that holds ihp-sg13g2)
SG13G2 = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SRAM_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_256x16_c2_bm_bist
SLOW_LIBS = $(SG13G2)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach m,$(SRAM_MACROS),$(SG13G2)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
TECH_LEF = $(SG13G2)/sg13g2_stdcell/lef/sg13g2_tech.lef
CELL_LEF = $(SG13G2)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
# Cells that the kit's layout flow keeps out of designs
DONT_USE_CELLS := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SDC := syn/$(TOP).sdc
SYNTH_ARGS = $(foreach f,$(SLOW_LIBS),lib $(f)) lef $(TECH_LEF) lef $(CELL_LEF) \
  $(foreach c,$(DONT_USE_CELLS),dont_use $(c))
SYNTH_NETLIST = $(BUILD)/syn/$(TOP)/$(TOP).v
CELL_MODELS = $(SG13G2)/sg13g2_stdcell/verilog/sg13g2_udp.v \
  $(SG13G2)/sg13g2_stdcell/verilog/sg13g2_stdcell.v

# Layout runs unit by unit, every unit of the top level, the fragment buffer with its ten SRAM
# macros. The top level itself holds only wiring and its units.
PNR_UNITS := gld_link_frontend gld_frag_parser gld_hit_filter gld_event_core gld_uplink_sched \
  gld_regs gld_frag_buffer gld_trigger_throttle gld_glue
PNR_CONFIG := syn/config.mk

# Gate-level test of the synthesized top level: the testbench's own list
# without the RTL
GLS_TEST := gld_top_gls_two_uplinks
GLS_TB_FILES := dv/tb/gld_tb.f
# Keeps the testbench away from names inside the top level that the netlist lacks
GLS_DEFINES := GLD_TB_NETLIST

# Upsets in the gate-level test. Each entry names a copy flop by a regular
# expression of its netlist name and the edge, counted from the first L1
# accept, after which that copy loads the complement of its next value. The
# test prints the edges on which each uplink sends: uplink 0 from 108 to 137,
# 516 to 558 and 710 to 743, uplink 1 from 311 to 340, 537 to 568 and 912 to
# 942. Before the registers at the unit boundaries these came three edges
# earlier. The simulator run of the same test now has reader 0 reading the
# SRAM on edges 105 to 115, 513 to 539 and 707 to 724, and reader 1 on 308 to
# 319, 534 to 547 and 909 to 921. The test's trigger cycles and seed fix
# these windows in the simulator, so a change to either must retime the
# entries. The force goes on delayed_D inside the kit's flop model and not on
# the D pin, because a force on a pin whose net the copies share was seen to
# reach the other copies too.
GLS_UPSET_ANCHOR := tb.vif.l1a_valid
GLS_UPSET_NET := delayed_D
GLS_UPSETS := \
  'g_chip\[0\]\.u_parser\.u_cmd_fifo\.u_tmr_control\.copies@5' \
  'u_glue\.u_reset_sync\.second_stage@15' \
  'u_event_core\.u_table\.u_ring\.u_tmr_tail\.copies@25' \
  'u_frag_buffer\.gen_writer\[1\]\.u_writer\.u_packer\.u_write_queue\.u_tmr_control\.copies@80' \
  'u_frag_buffer\.gen_reader\[0\]\.u_reader\.u_prefetch\.u_tmr_control\.copies@106' \
  'u_uplink_sched\.g_uplink\[0\]\.u_payload_queue\.u_tmr_control\.copies@115' \
  'u_uplink_sched\.g_uplink\[0\]\.u_command_queue\.u_tmr_control\.copies@122' \
  'u_event_core\.u_table\.u_ring\.u_tmr_head\.copies@128' \
  'u_frag_buffer\.gen_reader\[1\]\.u_reader\.u_tmr_walk\.copies@309' \
  'u_uplink_sched\.g_uplink\[1\]\.u_tmr_job_count\.copies@315' \
  'u_uplink_sched\.g_uplink\[1\]\.u_payload_queue\.u_tmr_control\.copies@322' \
  'u_uplink_sched\.g_uplink\[1\]\.u_command_queue\.u_tmr_control\.copies@329' \
  'u_frag_buffer\.gen_reader\[1\]\.u_reader\.u_prefetch\.u_tmr_control\.copies@536' \
  'u_uplink_sched\.g_uplink\[1\]\.u_formatter\.u_tmr_up_data\.copies@545' \
  'u_uplink_sched\.g_uplink\[0\]\.u_tmr_job_count\.copies@550' \
  'u_frag_buffer\.gen_reader\[1\]\.u_reader\.u_tmr_fetch_word\.copies@910' \
  'u_uplink_sched\.g_uplink\[1\]\.u_formatter\.u_tmr_word_count\.copies@920'

# Errors in the fragment buffer's SRAM models of the gate-level test, from
# the test's +gls_sram_flips in the test list. Each entry is an error, the
# buffer word, counted in writes from the first L1 accept, that takes it right
# after its write, and the reader that must read that word. A single error
# flips one check bit in the check-bit macro, a double error two data bits of
# one codeword, one in each data macro. The testbench then expects
# ECC_CORRECTED and ECC_UNCORRECTABLE to count them and the double error's
# fragment to be marked corrupted in its trailer. A fragment's partial last
# word is never read, so the same test in make test fails unless each word is
# a full word of an event on its reader's uplink. Words 15 and 27 are read
# while both uplinks send.
comma := ,
GLS_SRAM_FLIPS := $(subst $(comma), ,$(patsubst +gls_sram_flips=%,%,$(filter +gls_sram_flips=%,\
  $(shell awk -v name=$(GLS_TEST) '$$1 == name' $(TEST_LIST)))))

include tools/tools.mk

.PHONY: help lint test elab model verilate-test coverage formal mutants mutants-ci synth pnr \
  equiv equiv-part gls targets run-times clean check-tools check-filelists

help:
	@echo "targets: lint test elab coverage formal model verilate-test T=NAME [SEED=N] mutants-ci"
	@echo "         synth equiv gls targets run-times"
	@echo "         pnr [PNR_UNITS=...] clean"
	@echo "not yet set up: mutants"

check-tools:
	@for tool in $(TOOLS_REQUIRED); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done

# Every file named by the design's file lists must exist
check-filelists:
	@missing=0; pending="$(RTL_FILES)"; \
	while [ -n "$$pending" ]; do \
	  set -- $$pending; list=$$1; shift; pending="$$*"; \
	  if [ ! -f "$$list" ]; then echo "ERROR: missing file list $$list"; missing=1; continue; fi; \
	  while read -r entry rest; do \
	    case "$$entry" in \
	      ""|//*|+*) ;; \
	      -f|-F) pending="$$pending $$rest" ;; \
	      -*) ;; \
	      *) [ -f "$$entry" ] || { echo "ERROR: $$list names missing file $$entry"; missing=1; } ;; \
	    esac; \
	  done < "$$list"; \
	done; \
	[ -f $(TOP_FILE) ] || { echo "ERROR: the top level $(TOP_FILE) does not exist yet"; missing=1; }; \
	exit $$missing

lint: check-tools check-filelists
	@echo "lint: Verible format of every RTL file"
	@bad=0; for f in $$(find rtl -name '*.sv' | sort); do \
	  verible-verilog-format --verify "$$f" > /dev/null 2>&1 || { echo "ERROR: $$f differs from its formatted text"; bad=1; }; \
	done; [ "$$bad" -eq 0 ]
	@echo "lint: Verilator on $(TOP)"
	$(LINT_VERILATOR) --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_FILES) $(MACRO_MODELS) \
	  dv/macros/gld_sram_model.sv
	@echo "lint: slang on $(TOP)"
	$(LINT_SLANG) --top $(TOP) -f $(LINT_WAIVERS_SLANG) -f $(RTL_FILES) $(MACRO_MODELS) \
	  dv/macros/gld_sram_model.sv 2>&1 | tee $(BUILD)/lint_slang.log
	@! grep -q "warning:" $(BUILD)/lint_slang.log || { echo "ERROR: slang warnings"; exit 1; }

$(BUILD):
	@mkdir -p $(BUILD)

lint: | $(BUILD)

# Wall-clock limit of one run. The longest run, gld_top_babble_rejoin, took 538 s alone on a
# loaded machine and 678 processor seconds in a full run. CI runs coverage and the proofs beside
# the tests, which on two cores can double a run's wall time, so the limit leaves room for that.
# Every test has a cycle watchdog of its own.
TEST_TIMEOUT ?= 3600

test: check-tools | $(BUILD)
	python3 dv/run_tests.py --hook $(SIM_RUN) --list $(TEST_LIST) --known $(KNOWN_FAILURES) \
	  --out $(BUILD)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(T),--only $(T))

# One test under Verilator: make verilate-test T=name [SEED=n]
verilate-test: | $(BUILD)
	@test -n "$(T)" || { echo "usage: make verilate-test T=name [SEED=n]"; exit 1; }
	@line=$$(awk -v name="$(T)" '$$1 == name' $(TEST_LIST)); \
	test -n "$$line" || { echo "ERROR: $(T) is not in $(TEST_LIST)"; exit 1; }; \
	set -- $$line; name=$$1; list=$$2; top=$$3; seeds=$$4; shift 4; \
	seed="$(SEED)"; [ -n "$$seed" ] || seed=$${seeds%%,*}; \
	plusargs=""; csources=""; \
	for arg in "$$@"; do case "$$arg" in +*) plusargs="$$plusargs $$arg" ;; *) csources="$$csources $$arg" ;; esac; done; \
	mkdir -p $(BUILD)/verilator; \
	$(SIM_VERILATE) $(BUILD)/verilator/$$name $$list $$top $$seed "$$plusargs" "$$csources" \
	  2>&1 | tee $(BUILD)/verilator/$$name.seed$$seed.log \
	  && grep -q "TEST PASSED" $(BUILD)/verilator/$$name.seed$$seed.log \
	  && echo "PASS $$name seed=$$seed (Verilator)" \
	  || { echo "FAIL $$name seed=$$seed (Verilator)"; exit 1; }

elab: check-tools check-filelists | $(BUILD)
	@echo "elab: synthesis reads $(TOP) and checks for latches, loops, undriven and multiply driven nets and reads past an array end"
	$(ELAB_CHECK) --top $(TOP) $(ELAB_BLACKBOX) -f $(RTL_FILES) > $(BUILD)/elab.log 2>&1 \
	  || { cat $(BUILD)/elab.log; echo "ERROR: elaboration checks failed"; exit 1; }
	@! grep -q "ERROR" $(BUILD)/elab.log || { cat $(BUILD)/elab.log; echo "ERROR: elaboration checks failed"; exit 1; }
	$(if $(ELAB_FATAL),@! grep -E "$(ELAB_FATAL)" $(BUILD)/elab.log \
	  || { echo "ERROR: elaboration warnings that must not pass"; exit 1; })
	@echo "elab: clean"

model:
	@test -x dv/protocol/run_models.sh || test -f dv/protocol/run_models.sh \
	  || { echo "ERROR: dv/protocol/run_models.sh is missing"; exit 1; }
	MODEL_THREADS=$(JOBS) bash dv/protocol/run_models.sh

mutants-ci: check-tools | $(BUILD)
	MUTANT_JOBS=$${MUTANT_JOBS:-$(JOBS)} bash dv/mutants/ci.sh

# Full-size synthesis at the slow corner; fails on negative setup slack
synth: check-tools check-filelists | $(BUILD)
	@echo "synth: $(TOP) at the slow corner, 1.08 V"
	$(SYNTH_CMD) $(BUILD)/syn/$(TOP) $(TOP) $(RTL_FILES) $(SDC) $(SYNTH_ARGS)

# The netlist for equivalence and the gate-level test; a missed clock still
# leaves one
$(SYNTH_NETLIST): | $(BUILD)
	$(SYNTH_CMD) $(BUILD)/syn/$(TOP) $(TOP) $(RTL_FILES) $(SDC) $(SYNTH_ARGS) || [ $$? -eq 1 ]

# Equivalence of the full-size design part by part. Each unit is synthesized
# alone as for layout and proved against its RTL, the hit filter once for each
# chip number. The top level is synthesized with the units as boxes, so its
# part holds the wiring and the few gates that merge flags. The units take their reset at a port, where the checker
# accepts copy flops that hold the complement of a reset value of 1. Behind
# the voted reset of the top level it finds no partner for them, so the flat
# netlist cannot be proved (implementation document, section Equivalence).
EQUIV_UNITS := gld_link_frontend gld_frag_parser gld_hit_filter gld_event_core gld_uplink_sched \
  gld_regs gld_frag_buffer gld_trigger_throttle gld_glue
EQUIV_PARTS := $(filter-out gld_hit_filter,$(EQUIV_UNITS)) \
  $(foreach c,0 1 2 3,gld_hit_filter_chip$(c)) gld_top_glue
$(foreach c,0 1 2 3,$(eval EQUIV_TOP_gld_hit_filter_chip$(c) := gld_hit_filter))
$(foreach c,0 1 2 3,$(eval EQUIV_KEYS_gld_hit_filter_chip$(c) := parameter Chip=$(c)))
EQUIV_TOP_gld_top_glue := $(TOP)
EQUIV_KEYS_gld_top_glue := boxes_by_parameters 1 $(foreach u,$(EQUIV_UNITS),blackbox $(u))
EQUIV_VERDICTS = $(BUILD)/equiv/verdicts.txt

equiv: check-tools check-filelists | $(BUILD)
	@mkdir -p $(BUILD)/equiv; rm -f $(EQUIV_VERDICTS)
	@printf '%s\n' $(EQUIV_PARTS) | xargs -P $(JOBS) -I {} $(MAKE) --no-print-directory equiv-part PART={} \
	  || true
	@status=0; for part in $(EQUIV_PARTS); do \
	  verdict=$$(awk -v p=$$part '$$1 == p {print $$2}' $(EQUIV_VERDICTS)); \
	  echo "equiv: $$part $${verdict:-not run}"; \
	  [ "$$verdict" = proved ] || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "equiv: a part was not proved, see $(BUILD)/equiv"; fi; \
	exit $$status

# One part: synthesis, where a missed clock still leaves a netlist, then the proof. It fails
# unless the part is proved, and make equiv reads the verdicts of all parts before it fails.
equiv-part:
	@test -n "$(PART)" || { echo "usage: make equiv-part PART=name"; exit 1; }
	@top=$(or $(EQUIV_TOP_$(PART)),$(PART)); out=$(BUILD)/equiv/$(PART); mkdir -p $$out; \
	start=$$(date +%s); \
	$(SYNTH_CMD) $$out/syn $$top $(RTL_FILES) $(SDC) $(SYNTH_ARGS) $(EQUIV_KEYS_$(PART)) \
	  > $$out/synth.out 2>&1; synth_status=$$?; \
	if [ $$synth_status -ge 2 ]; then \
	  tail -5 $$out/synth.out; echo "$(PART) synthesis-failed" >> $(EQUIV_VERDICTS); exit 1; \
	fi; \
	$(EQUIV_CMD) $$out $$top $(RTL_FILES) $$out/syn/$$top.v $$out/syn/stages $(SYNTH_ARGS) \
	  $(EQUIV_KEYS_$(PART)) > $$out/equiv.out 2>&1; equiv_status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$equiv_status -eq 0 ]; then verdict=proved; else verdict=exit-$$equiv_status; fi; \
	echo "$(PART) $$verdict $${seconds}s" >> $(EQUIV_VERDICTS); \
	echo "equiv: $(PART) $$verdict after $${seconds} s"; tail -2 $$out/equiv.out; \
	[ "$$verdict" = proved ]

# Synthesis, layout, sign-off timing at both corners and equivalence of each
# routed unit; runs outside CI
pnr: check-tools check-filelists | $(BUILD)
	@for tool in $(TOOLS_LAYOUT); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(PNR_CMD) $(BUILD)/pnr/$$unit $$unit $(RTL_FILES) $(SDC) $(PNR_CONFIG) $(SYNTH_ARGS) \
	    > $(BUILD)/pnr/$$unit.log 2>&1 || status=1; \
	  tail -16 $(BUILD)/pnr/$$unit.log; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: a unit missed a target or failed, see $(BUILD)/pnr"; fi; \
	exit $$status

pnr: | $(BUILD)/pnr
$(BUILD)/pnr:
	@mkdir -p $@

# The synthesized top level in the top-level testbench, started from X
gls: check-tools $(SYNTH_NETLIST)
	@mkdir -p $(BUILD)/gls
	@{ echo "$(SIM_GATE_OPTIONS)"; for d in $(GLS_DEFINES); do echo "+define+$$d"; done; \
	  for m in $(CELL_MODELS); do echo "$$m"; done; echo "$(SYNTH_NETLIST)"; \
	  echo "dv/macros/gld_sram_model.sv"; for m in $(MACRO_MODELS); do echo "$$m"; done; \
	  grep -v -x -F -e "-f $(SIM_FILES)" $(GLS_TB_FILES); \
	  echo "dv/gls/gld_gls_known_check.sv"; echo "$(BUILD)/gls/gld_gls_upsets.sv"; } > $(BUILD)/gls/$(TOP)_gls.f
	python3 dv/gls/gls_upsets.py --netlist $(SYNTH_NETLIST) --out $(BUILD)/gls/gld_gls_upsets.sv \
	  --anchor $(GLS_UPSET_ANCHOR) --force-net $(GLS_UPSET_NET) $(foreach u,$(GLS_UPSETS),--target $(u)) \
	  $(foreach f,$(GLS_SRAM_FLIPS),--sram-flip $(f))
	@line=$$(awk -v name="$(GLS_TEST)" '$$1 == name' $(TEST_LIST)); \
	test -n "$$line" || { echo "ERROR: $(GLS_TEST) is not in $(TEST_LIST)"; exit 1; }; \
	set -- $$line; name=$$1; top=$$3; seed=$${4%%,*}; shift 4; \
	plusargs=""; csources=""; \
	for arg in "$$@"; do case "$$arg" in +*) plusargs="$$plusargs $$arg" ;; *) csources="$$csources $$arg" ;; esac; done; \
	$(SIM_RUN) $(BUILD)/gls/$$name $(BUILD)/gls/$(TOP)_gls.f $$top $$seed "$$plusargs" "$$csources" \
	  2>&1 | tee $(BUILD)/gls/$$name.seed$$seed.log; \
	grep -q "TEST PASSED" $(BUILD)/gls/$$name.seed$$seed.log \
	  && grep -q "GLS: control outputs checked on [1-9][0-9]* edges after reset, 0 unknown" \
	    $(BUILD)/gls/$$name.seed$$seed.log \
	  && grep -q "GLS: upsets planned $(words $(GLS_UPSETS)), stored $(words $(GLS_UPSETS)), repaired $(words $(GLS_UPSETS))$$" \
	    $(BUILD)/gls/$$name.seed$$seed.log \
	  && grep -q "GLS: SRAM flips planned $(words $(GLS_SRAM_FLIPS)), made $(words $(GLS_SRAM_FLIPS)), read $(words $(GLS_SRAM_FLIPS)), overwritten 0$$" \
	    $(BUILD)/gls/$$name.seed$$seed.log \
	  && echo "PASS $$name seed=$$seed on the synthesized netlist" \
	  || { echo "FAIL $$name seed=$$seed on the synthesized netlist"; exit 1; }

# Line, branch and cover point coverage of the test list under Verilator. COVER_JOBS_FILE
# names a file whose number, once written, replaces JOBS while the step runs.
coverage: | $(BUILD)
	@for tool in $(firstword $(COVER_BUILD)) $(COVER_MERGE); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done
	python3 dv/coverage.py --build "$(COVER_BUILD)" --merge "$(COVER_MERGE)" --list $(TEST_LIST) \
	  --known $(KNOWN_FAILURES) --skip dv/coverage_skip.txt --waivers dv/coverage_waivers.txt \
	  --cover-points dv/cover_points.txt --out $(BUILD)/coverage --jobs $(JOBS) --first-seed \
	  $(if $(COVER_JOBS_FILE),--jobs-file $(COVER_JOBS_FILE))

# SymbiYosys proofs, each with its harness in dv/formal
formal: | $(BUILD)
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done
	bash dv/formal/run.sh $(BUILD)/formal $(JOBS) dv/formal/known_failures.txt

mutants:
	@echo "ERROR: make $@ is not yet set up"; exit 1


# Requirement targets: the measuring tests of the test list, then the long runs of
# dv/tests_long.txt, and every FIGURE line they printed
TARGET_TESTS := gld_top_random_traffic gld_top_stall_reject gld_top_silent_chip \
  gld_top_skip_trigger gld_top_babble_short gld_top_up2_latency gld_top_up2_stall_reject \
  gld_top_up2_silent_chip gld_top_up2_babble_short
targets: check-tools | $(BUILD)
	python3 dv/run_tests.py --hook $(SIM_RUN) --list $(TEST_LIST) --known /dev/null \
	  --out $(BUILD)/targets --jobs $(JOBS) --only $(TARGET_TESTS)
	python3 dv/run_tests.py --hook $(SIM_RUN) --list dv/tests_long.txt --known /dev/null \
	  --out $(BUILD)/targets --jobs $(JOBS) --timeout 7200
	@grep -H "^FIGURE" $(BUILD)/targets/*/run.log | sed 's|$(BUILD)/targets/||; s|/run.log:| |'

# The committed run times that order the runs, from the last make test and make coverage
run-times:
	python3 dv/run_times.py --test $(BUILD)/test/times.txt --coverage $(BUILD)/coverage/times.txt \
	  --out dv/run_times.txt

clean:
	rm -rf $(BUILD)
