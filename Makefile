# Oberlin-LSU build, check and test targets

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
TEST_TIMEOUT ?= 600
MODEL_TIMEOUT ?= 300

RTL_F := rtl/obl_rtl.f
CHK_F := rtl/obl_chk.f
LINT_VLT := rtl/obl_lint.vlt
TOP := obl_top

file_list = $(shell sed -e 's|//.*||' $(1) 2>/dev/null)
RTL_FILES := $(call file_list,$(RTL_F))
CHK_FILES := $(call file_list,$(CHK_F))

.PHONY: help lint elab test coverage model mutants formal synth clean

help:
	@echo "targets: lint elab test coverage kernels formal model mutants synth pnr gatesim clean"

# Lint
# Each build is linted by both tools, and every failure is shown before the target
# fails. The macro build needs a simulation model of each macro shape it uses.
# The list check catches an RTL file that is in no file list.
# The layout build sets the top's parameters to LAYOUT_SIZES, the sizes that
# make pnr lays out, and reads the checkers so that their bounds are linted
# at those sizes too. slang ignores a -G name that the top does not have, but
# Verilator stops on it.
MACRO_MODELS := dv/models/fakeram7_256x32.sv
LINT_BUILDS := shipped checkers macros layout
lint_shipped := --top $(TOP) -f $(RTL_F)
lint_checkers := --top $(TOP) -f $(RTL_F) -f $(CHK_F)
lint_macros := --top $(TOP) -DOBL_SYNTH_MACROS -f $(RTL_F) $(MACRO_MODELS)
lint_layout = --top $(TOP) $(LAYOUT_SIZES:%=-G%) -f $(RTL_F) -f $(CHK_F)

lint:
	@status=0; \
	missing=$$(comm -23 <(ls rtl/obl_*.sv | sort) <(printf "%s\n" $(RTL_FILES) $(CHK_FILES) | sort -u)); \
	if [ -n "$$missing" ]; then echo "lint: in no file list:" $$missing; status=1; fi; \
	$(foreach build,$(LINT_BUILDS), \
	  echo "lint $(build): verilator -Wall"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_VLT) $(lint_$(build)) || status=1; \
	  echo "lint $(build): slang -Wextra"; \
	  $(SLANG) -q -Wextra -Werror $(lint_$(build)) || status=1;) \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: $(LINT_BUILDS) builds clean under verilator -Wall and slang -Wextra"

# Elaboration
# Yosys-slang drives every variable bit that nothing assigns from a constant x
# through a $$buf, so those bits are listed as undriven. Muxes of 1,024 bits or
# more are split into single bits first, because the loop check is quadratic in
# cell width.
# The unroll limit is raised as in syn/config.mk.
ELAB_DIR := $(BUILD_DIR)/elab
ELAB_SCRIPT := read_slang --unroll-limit 100000 --top $(TOP) -f $(RTL_F); hierarchy -check -top $(TOP); \
  setundef -anyseq t:$$buf; tee -q -o $(ELAB_DIR)/undriven.txt select -list t:$$anyseq %co:+[Y] %co:+[A] %co:+[Y] w:* %i; \
  proc; flatten; opt_clean; tee -q -o $(ELAB_DIR)/stat.txt stat; \
  demuxmap r:WIDTH>=1024; simplemap t:$$mux t:$$bwmux %u r:WIDTH>=1024 %i; check -nolatches -assert

elab:
	@mkdir -p $(ELAB_DIR); rm -f $(ELAB_DIR)/*.txt
	@$(YOSYS) -l $(ELAB_DIR)/yosys.log -p '$(ELAB_SCRIPT)' > /dev/null; rc=$$?; \
	grep -E -A12 '^(Warning|ERROR)|: (error|warning):' $(ELAB_DIR)/yosys.log | head -200; \
	grep -v '\$$' $(ELAB_DIR)/undriven.txt 2>/dev/null | sed 's/^/undriven variable bits: /'; \
	if [ $$rc -ne 0 ] || [ ! -f $(ELAB_DIR)/undriven.txt ] || grep -q . $(ELAB_DIR)/undriven.txt; then \
	  echo "elab: FAILED, log in $(ELAB_DIR)/yosys.log"; exit 1; fi
	@echo "elab: $(TOP) has $$(awk '/ cells$$/ {print $$1; exit}' $(ELAB_DIR)/stat.txt) cells after proc and flatten"
	@echo "elab: no latch, combinational loop, undriven bit or multiply driven net"

# Test suites
# A suite is one testbench: its top module, its Verilator sources and a run list
# dv/tests/cases/<suite>_tests.txt with one "test seed plusargs" line per run.
SUITES := top bypass_pred rename load_pipe commit_pipe store_buffer svw verify csr reset_sync
CASES_DIR := dv/tests/cases
KNOWN_FAILING := $(CASES_DIR)/known_failing.txt

top_TOP := obl_tb_top
# Sizes of the layout configuration (make pnr). A top build at those
# sizes, for example for the gate-level checks, is made in a build folder of
# its own with TB_SIZES="$(LAYOUT_SIZES)".
LAYOUT_SIZES := SSBF_ENTRIES=128 SAL_ENTRIES=16 SRQ_ENTRIES=16 PREG_COUNT=96 CKPT_COUNT=2 STAMP_SETS=4
TB_SIZES ?=
# The register header is compiled into the top model, so register_header
# checks what software includes.
top_SOURCES := $(TB_SIZES:%=-DOBL_TB_%) +incdir+dv/tb dv/tb/obl_tb_pkg.sv dv/tb/obl_tb_if.sv dv/tb/obl_tb_if_chk.sv \
  dv/tb/obl_tb_top.sv dv/tb/obl_tb_coverage.cpp dv/tb/obl_tb_regs.cpp -CFLAGS -I$(CURDIR)/sw
top_DEPS := sw/obl_regs.h

bypass_pred_TOP := tb_bypass_pred
bypass_pred_SOURCES := dv/unit/bypass_pred/tb_bypass_pred.sv

rename_TOP := tb_rename
rename_SOURCES := dv/unit/rename/tb_rename.sv

load_pipe_TOP := tb_load_pipe
load_pipe_SOURCES := dv/unit/load_pipe/tb_load_pipe.sv

commit_pipe_TOP := tb_commit_pipe
commit_pipe_SOURCES := dv/unit/commit_pipe/tb_commit_pipe.sv

store_buffer_TOP := obl_store_buffer_tb
store_buffer_SOURCES := dv/unit/store_buffer/obl_store_buffer_tb.sv

svw_TOP := obl_svw_tb
svw_SOURCES := dv/unit/svw/obl_svw_tb.sv

verify_TOP := obl_verify_tb
verify_SOURCES := dv/unit/verify/obl_verify_tb.sv

csr_TOP := obl_csr_tb
csr_SOURCES := dv/unit/csr/obl_csr_tb.sv

reset_sync_TOP := obl_reset_sync_tb
reset_sync_SOURCES := dv/unit/reset_sync/obl_reset_sync_tb.sv

# Simulation builds
# Warnings are not fatal here because lint covers the RTL with -Wall. Every build
# starts from random register contents, seeded per run. The C++ compile is a
# sub-make, so it shares the job slots of make -j.
# The same build serves make test and make coverage. It counts lines, branches
# and the cover points of dv/coverage (SIM_COVERAGE=0 leaves them out, which
# the mutant copies use because they only need the verdict).
VL_SIM_FLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
  --timescale 1ns/1ps
SIM_COVERAGE ?= 1
# C++ optimization of the models, Verilator's -Os by default. -O0 compiles
# faster and runs slower, which pays where the runs are short. SIM_CXX_OPT
# sets every suite that has no <suite>_CXX_OPT of its own. The top, rename and
# load_pipe suites take -Os by default, because their longest runs take
# minutes at -O0. The svw suite keeps -Os even where SIM_CXX_OPT asks for
# -O0, because its table selects loop over every entry and a run took 330 s
# at -O0 against 71 s at -Os.
SIM_CXX_OPT ?=
$(foreach suite,bypass_pred commit_pipe store_buffer verify csr reset_sync,$(eval $(suite)_CXX_OPT := -O0))
svw_CXX_OPT := -Os
sim_cxx_opt = $(or $($(1)_CXX_OPT),$(SIM_CXX_OPT))
# A unit model is compiled as one C++ file (VM_PARALLEL_BUILDS=0). On our unit
# models that takes a quarter to a half less CPU time than one file at a time,
# which builds two precompiled headers and reads the runtime headers once a
# file. The top and rename models stay split where they are optimized,
# because gcc at -Os takes longer on their one big file. SIM_OBJCACHE (ccache
# in CI) is put before every compile of a one-file model, so the runtime
# objects are built once for all suites and mutant copies with the same flags.
SIM_SPLIT_SUITES := top rename
SIM_OBJCACHE ?=
sim_split = $(if $(filter -O0,$(call sim_cxx_opt,$(1))),,$(filter $(1),$(SIM_SPLIT_SUITES)))
sim_cxx_flags = $(if $(call sim_cxx_opt,$(1)),OPT_FAST=$(call sim_cxx_opt,$(1)) OPT_SLOW=$(call sim_cxx_opt,$(1)) \
  OPT_GLOBAL=$(call sim_cxx_opt,$(1))) $(if $(call sim_split,$(1)),,VM_PARALLEL_BUILDS=0 \
  $(if $(SIM_OBJCACHE),OBJCACHE=$(SIM_OBJCACHE)))
COVER_SOURCES := $(sort $(wildcard dv/coverage/*.sv))
COVER_SCOPE := dv/coverage/obl_coverage_scope.vlt
ifeq ($(SIM_COVERAGE),1)
VL_SIM_FLAGS += --coverage-line --coverage-user
SIM_COVER_SOURCES := $(COVER_SCOPE) $(COVER_SOURCES)
endif
SIM_DIR := $(BUILD_DIR)/sim
RESULT_DIR := $(BUILD_DIR)/results

suite_files = $(filter-out +% -%,$($(1)_SOURCES))
suite_deps = $(wildcard $(RTL_F) $(CHK_F) $(RTL_FILES) $(CHK_FILES) $(SIM_COVER_SOURCES) $(call suite_files,$(1)) \
  $($(1)_DEPS) $(addsuffix *.svh,$(sort $(dir $(call suite_files,$(1))))))

# A missing source is left out of the prerequisites, so the build itself fails on it
# and every run of the suite is reported as failed.
# The precompiled headers are made again each time, because one made with other
# C++ flags is refused.
define sim_build
$(SIM_DIR)/$(1)/built: $(call suite_deps,$(1))
	@rm -f $$@ $$(@D)/*.gch; mkdir -p $$(@D)
	@echo "build $(1)"
	@if $(VERILATOR) $(VL_SIM_FLAGS) --Mdir $$(@D) --prefix Vsim --top-module $($(1)_TOP) -o sim \
	  -f $(RTL_F) -f $(CHK_F) $(SIM_COVER_SOURCES) $($(1)_SOURCES) > $$(@D)/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $$(@D) -f Vsim.mk $(call sim_cxx_flags,$(1)) >> $$(@D)/build.log 2>&1; then touch $$@; \
	else echo "build $(1) FAILED, log in $$(@D)/build.log"; fi
endef

# One run. The result file holds PASS or FAIL with a reason. A run passes when the
# simulator exits with status 0 and prints a PASS line and no FAIL line.
# sim_run(suite, test, seed, plusargs)
define sim_run
$(RESULT_DIR)/$(1)/$(2).$(3).result: $(SIM_DIR)/$(1)/built
	@mkdir -p $$(@D)
	@log=$$(@:.result=.log); rm -f $$(@:.result=.dat); \
	if [ ! -f $$< ]; then echo "FAIL build failed ($(SIM_DIR)/$(1)/build.log)" > $$@; exit 0; fi; \
	start=$$$$(date +%s); \
	timeout $(TEST_TIMEOUT) $(SIM_DIR)/$(1)/sim +test=$(2) +seed=$(3) +TEST=$(2) +SEED=$(3) \
	  +verilator+seed+$(3) +verilator+rand+reset+2 +STREAM_ROOT=$(BUILD_DIR) \
	  +verilator+coverage+file+$$(@:.result=.dat) $(4) > $$$$log 2>&1; rc=$$$$?; \
	took="$$$$(( $$$$(date +%s) - start )) s"; \
	failure=$$$$(grep -m1 -E '^FAIL|%Error|%Fatal' $$$$log | cut -c1-160); \
	if [ $$$$rc -eq 124 ]; then echo "FAIL wall-clock time-out after $(TEST_TIMEOUT) s" > $$@; \
	elif [ $$$$rc -gt 128 ]; then echo "FAIL crash, signal $$$$((rc - 128))" > $$@; \
	elif [ -n "$$$$failure" ]; then echo "FAIL $$$$failure" > $$@; \
	elif [ $$$$rc -ne 0 ]; then echo "FAIL exit status $$$$rc" > $$@; \
	elif ! grep -q '^PASS' $$$$log; then echo "FAIL no PASS line" > $$@; \
	else echo "PASS $$$$took" > $$@; fi
endef

# Runs are named suite/test:seed.
suite_runs = $(shell awk -v suite=$(1) 'NF >= 2 && $$1 !~ /^[#]/ {print suite "/" $$1 ":" $$2}' \
  $(CASES_DIR)/$(1)_tests.txt 2>/dev/null)
run_args = $(shell awk '$$1 == "$(2)" && $$2 == "$(3)" {for (i = 3; i <= NF; i++) printf "%s ", $$i}' \
  $(CASES_DIR)/$(1)_tests.txt)
run_suite = $(firstword $(subst /, ,$(1)))
run_test = $(firstword $(subst :, ,$(lastword $(subst /, ,$(1)))))
run_seed = $(lastword $(subst :, ,$(1)))
run_result = $(RESULT_DIR)/$(call run_suite,$(1))/$(call run_test,$(1)).$(call run_seed,$(1)).result

ALL_RUNS := $(foreach suite,$(SUITES),$(call suite_runs,$(suite)))

# Kernel streams
# Each kernel is built with gcc-riscv64-unknown-elf and run on Spike, and its
# commit log becomes the stream that the top-level kernel runs replay.
KERNELS := stack_spill struct_copy pointer_chase histogram
KERNEL_DIR := $(BUILD_DIR)/kernels

.PHONY: kernels
kernels: $(KERNELS:%=$(KERNEL_DIR)/%.stream)

$(KERNEL_DIR)/%.stream: $(wildcard dv/tests/cases/kernels/*) scripts/kernel_trace.py
	python3 scripts/kernel_trace.py --out $(KERNEL_DIR) $*

$(foreach seed,1 2 3 4,$(RESULT_DIR)/top/kernel.$(seed).result): $(KERNELS:%=$(KERNEL_DIR)/%.stream)

$(foreach suite,$(SUITES),$(eval $(call sim_build,$(suite))))
$(foreach run,$(ALL_RUNS),$(eval $(call sim_run,$(call run_suite,$(run)),$(call run_test,$(run)),$(call run_seed,$(run)),\
  $(call run_args,$(call run_suite,$(run)),$(call run_test,$(run)),$(call run_seed,$(run))))))

.PHONY: test-runs run-one
# The longest runs start first, so that none of them is left running alone at
# the end.
FIRST_RUNS := top/ssn_wrap:1 rename/ssn_wrap:10 top/kernel:3 top/random_corner:6
test-runs: $(foreach run,$(filter $(ALL_RUNS),$(FIRST_RUNS)) $(filter-out $(FIRST_RUNS),$(ALL_RUNS)),$(call run_result,$(run)))

# One run, for the mutant script and for debugging: make run-one RUN=suite/test:seed
run-one:
	@rm -f $(call run_result,$(RUN))
	@$(MAKE) --no-print-directory -j$(JOBS) $(call run_result,$(RUN))
	@cat $(call run_result,$(RUN)); grep -q '^PASS' $(call run_result,$(RUN))

# Test summary
# Known-failing runs are listed as "suite/test seed". Their failures are reported
# and not counted, and a listed run that passes is reported so that it can be removed.
test:
	@rm -rf $(RESULT_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-runs || true
	@pass=0; fail=0; known=0; \
	for suite in $(SUITES); do \
	  if [ ! -f $(CASES_DIR)/$${suite}_tests.txt ]; then echo "FAIL $$suite: $(CASES_DIR)/$${suite}_tests.txt is missing"; fail=$$((fail + 1)); \
	  elif ! grep -q -v -E '^[[:space:]]*(#|$$)' $(CASES_DIR)/$${suite}_tests.txt; then echo "FAIL $$suite: no runs listed"; fail=$$((fail + 1)); fi; \
	done; \
	for run in $(ALL_RUNS); do \
	  suite=$${run%%/*}; rest=$${run#*/}; name=$${rest%:*}; seed=$${rest##*:}; \
	  outcome=$$(cat $(RESULT_DIR)/$$suite/$$name.$$seed.result 2>/dev/null || echo "FAIL did not run"); \
	  listed=$$(awk -v run="$$suite/$$name" -v seed=$$seed '$$1 == run && $$2 == seed' $(KNOWN_FAILING) 2>/dev/null); \
	  case "$$outcome" in \
	    PASS*) pass=$$((pass + 1)); \
	      echo "PASS $$suite/$$name seed $$seed ($${outcome#PASS })$${listed:+, listed as known failing: remove it}" ;; \
	    *) if [ -n "$$listed" ]; then known=$$((known + 1)); echo "KNOWN $$suite/$$name seed $$seed: $${outcome#FAIL }"; \
	      else fail=$$((fail + 1)); echo "FAIL $$suite/$$name seed $$seed: $${outcome#FAIL }"; fi ;; \
	  esac; \
	done; \
	echo "$$known known failing, not counted"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# The top list at the layout sizes, in a build folder of its own and outside CI
.PHONY: test-layout
test-layout:
	@$(MAKE) --no-print-directory test SUITES=top BUILD_DIR=$(BUILD_DIR)/layout TB_SIZES="$(LAYOUT_SIZES)"

# Coverage
# Merges the data files that the runs of make test left (the runs are made here
# when they are missing) and prints RTL line and branch coverage per file after
# the exclusions in dv/coverage/exclusions.txt, and the hits of every cover point.
.PHONY: coverage
COVERAGE_DIR := $(BUILD_DIR)/coverage

coverage:
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-runs || true
	@scripts/coverage.sh $(RESULT_DIR) $(COVERAGE_DIR)

# Murphi models, run outside CI
MODELS := $(basename $(notdir $(wildcard model/*.m)))
MODEL_DIR := $(BUILD_DIR)/model

model: $(MODELS:%=$(MODEL_DIR)/%.ok)
	@echo "model: $(MODELS) checked, no error found"

$(MODEL_DIR)/%.ok: model/%.m
	@mkdir -p $(@D); rm -f $@
	rumur --output $(MODEL_DIR)/$*.c $<
	cc -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@echo "model $*: running, log in $(MODEL_DIR)/$*.log"
	@timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; rc=$$?; \
	sed -n '/^Status:/,$$p' $(MODEL_DIR)/$*.log; \
	if [ $$rc -eq 124 ]; then echo "model $*: time-out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	[ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$*.log && touch $@

# Mutants
mutants:
	BUILD_DIR=$(BUILD_DIR) scripts/run_mutants.sh

# Formal proofs
# Every task of every .sby in formal/ must end in PASS. The same properties
# are then run as concurrent SVA under Verilator on each harness's random driver.
# The proofs run FORMAL_JOBS tasks at a time.
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS ?= 2
FORMAL_SIMS := store_buffer verify verify_ssbf share_counters
formal_store_buffer_FILES := rtl/obl_pkg.sv rtl/obl_store_buffer_pkg.sv rtl/obl_store_buffer.sv
formal_verify_FILES := rtl/obl_pkg.sv rtl/obl_verify_pkg.sv rtl/obl_verify_forward.sv \
  rtl/obl_verify_merge.sv rtl/obl_verify_port.sv rtl/obl_verify.sv formal/obl_verify_env_formal.sv \
  formal/obl_verify_regs_formal.sv
formal_verify_ssbf_FILES := rtl/obl_pkg.sv rtl/obl_svw_pkg.sv rtl/obl_ssbf.sv \
  $(filter-out rtl/obl_pkg.sv,$(formal_verify_FILES))
formal_share_counters_FILES := rtl/obl_pkg.sv rtl/obl_bypass_rename_pkg.sv rtl/obl_share_group.sv \
  rtl/obl_share_counters.sv

.PHONY: formal
formal:
	@status=0; FORMAL_JOBS=$(FORMAL_JOBS) formal/run.sh $(FORMAL_DIR) || status=1; \
	$(foreach unit,$(FORMAL_SIMS), \
	  dir=$(FORMAL_DIR)/sim_$(unit); mkdir -p $$dir; \
	  if $(VERILATOR) --binary -j $(FORMAL_JOBS) --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	       --Mdir $$dir --top-module obl_$(unit)_formal_sim -o sim $(formal_$(unit)_FILES) \
	       formal/obl_$(unit)_formal.sv formal/obl_$(unit)_formal_sim.sv > $$dir/build.log 2>&1 && \
	     timeout $(TEST_TIMEOUT) $$dir/sim +verilator+seed+1 +verilator+rand+reset+2 > $$dir/run.log 2>&1 && \
	     grep -q '^PASS' $$dir/run.log && ! grep -q -E '%Error|%Fatal' $$dir/run.log; then \
	    echo "formal sim $(unit): PASS ($$(grep -m1 '^PASS' $$dir/run.log))"; \
	  else echo "formal sim $(unit): FAIL, logs in $$dir"; status=1; fi;) \
	exit $$status

# Synthesis and slow-corner timing
# scripts/synth_unit.sh synthesizes a copy of rtl/ and syn/ with the flow and
# times the netlist with syn/timing.tcl. RTL_ROOT names a folder holding rtl/
# (a snapshot, say), by default this tree. A run that passes SYNTH_TIMEOUT
# seconds fails. synth-unit takes one module as top (obl_top gives the whole
# design in one flow run).
#
# synth builds the full design from unit netlists. The units are synthesized
# side by side, SYNTH_PARALLEL at a time (SYNTH_REUSE=1 keeps a unit netlist
# already in BUILD_DIR), then the top with every unit left empty, and the
# stitched netlist is timed as a whole. One flow run over the whole design did
# not finish technology mapping in an hour. Every run also times the recovery
# of the reset release on an ideal reset net, and reports its removal.
.PHONY: synth-unit
UNIT ?=
RTL_ROOT ?= .
SYNTH_JOBS ?= 1
SYNTH_TIMEOUT ?= 3600
SYNTH_PARALLEL ?= 4
SYNTH_REUSE ?= 0
SYNTH_UNITS := obl_ssn_alloc obl_bypass_pred obl_bypass_rename obl_load_pipe obl_commit_pipe \
  obl_verify obl_svw obl_store_buffer obl_csr
SYN_DIR := $(abspath $(BUILD_DIR))
# SYNTH_SIZES reduces table sizes, for example SYNTH_SIZES="$(LAYOUT_SIZES)".
SYNTH_SIZES ?=
synth_run = OBL_SIZES="$(SYNTH_SIZES)" JOBS=$(SYNTH_JOBS) SYNTH_TIMEOUT=$(SYNTH_TIMEOUT) scripts/synth_unit.sh
synth_netlist = $(SYN_DIR)/synth_$(1)/results/asap7/$(1)/base/1_2_yosys.v

synth-unit:
	@[ -n "$(UNIT)" ] || { echo "synth-unit: name the module, for example UNIT=obl_svw"; exit 1; }
	@$(synth_run) $(UNIT) $(BUILD_DIR) $(RTL_ROOT)

synth:
	@mkdir -p $(SYN_DIR)
	@printf "%s\n" $(SYNTH_UNITS) | xargs -P $(SYNTH_PARALLEL) -I UNIT sh -c \
	  '[ $(SYNTH_REUSE) = 1 ] && [ -f $(SYN_DIR)/synth_UNIT/results/asap7/UNIT/base/1_2_yosys.v ] && exit 0; \
	   $(synth_run) UNIT $(BUILD_DIR) $(RTL_ROOT) > $(SYN_DIR)/synth_UNIT.log 2>&1; \
	   grep "^synth UNIT:" $(SYN_DIR)/synth_UNIT.log'
	@for netlist in $(foreach unit,$(SYNTH_UNITS),$(call synth_netlist,$(unit))); do \
	  [ -f $$netlist ] || { echo "synth: FAIL, no unit netlist $$netlist"; exit 1; }; done
	@SYNTH_BLACKBOXES="$(SYNTH_UNITS)" SYNTH_WORK=$(SYN_DIR)/synth_glue FLOW_ARGS=SYNTH_HIERARCHICAL=0 \
	  $(synth_run) $(TOP) $(BUILD_DIR) $(RTL_ROOT)
	@SYNTH_NETLIST_FILES="$(foreach unit,$(SYNTH_UNITS),$(call synth_netlist,$(unit))) \
	  $(SYN_DIR)/synth_glue/results/asap7/$(TOP)/base/1_2_yosys.v" \
	  SYNTH_WORK=$(SYN_DIR)/synth_stitched $(synth_run) $(TOP) $(BUILD_DIR) $(RTL_ROOT)

# Layout, outside CI
# pnr takes one unit (PNR_DESIGN, any module that obl_top instantiates)
# through the flow with syn/config.mk and syn/constraints.sdc at the sizes of
# LAYOUT_SIZES, and then checks the final reports. The flow works on a copy of
# rtl/ and syn/ in PNR_DIR that keeps file times, so a second make pnr
# continues the run and redoes only what changed. pnr-all lays out every unit
# in turn and pnr-table prints the figures of the runs found in BUILD_DIR.
.PHONY: pnr pnr-check pnr-all pnr-table gatesim
PNR_UNITS := obl_reset_sync obl_ssn_alloc obl_evt_mark obl_bypass_pred obl_bypass_rename obl_load_pipe \
  obl_commit_pipe obl_verify obl_svw obl_store_buffer obl_csr
PNR_DESIGN ?= obl_bypass_rename
PNR_DIR ?= $(abspath $(BUILD_DIR))/pnr_$(PNR_DESIGN)
PNR_CORES ?= 4
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_DESIGN)/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/$(PNR_DESIGN)/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_DESIGN)/base
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp OBL_SIZES="$(LAYOUT_SIZES)" \
  make --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_DIR)/src/syn/config.mk \
  WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) DESIGN_NAME=$(PNR_DESIGN) DESIGN_NICKNAME=$(PNR_DESIGN)

pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@[ -n "$(filter $(PNR_DESIGN),$(PNR_UNITS))" ] || { echo "pnr: $(PNR_DESIGN) is not one of $(PNR_UNITS)"; exit 1; }
	@mkdir -p $(PNR_DIR)/src && rsync -a --delete rtl syn $(PNR_DIR)/src/
	@rm -f $(PNR_DIR)/check.log
	@echo "pnr $(PNR_DESIGN): flow running at $(LAYOUT_SIZES), log in $(PNR_DIR)/flow.log"
	@$(pnr_flow) finish > $(PNR_DIR)/flow.log 2>&1 || { echo "pnr $(PNR_DESIGN): FAIL, the flow stopped"; \
	  tail -5 $(PNR_DIR)/flow.log; echo "pnr summary: $(PNR_DESIGN) flow stopped" > $(PNR_DIR)/check.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-check PNR_DESIGN=$(PNR_DESIGN) PNR_DIR=$(PNR_DIR)

pnr-check:
	@scripts/pnr_check.sh $(PNR_DESIGN) $(PNR_REPORTS) $(PNR_LOGS) $(PNR_RESULTS) | tee $(PNR_DIR)/check.log

pnr-all:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr PNR_DESIGN=$$unit PNR_DIR=$(abspath $(BUILD_DIR))/pnr_$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-table; exit $$status

# A unit without a finished check is listed as not run, and fails the table.
# So does a check of another unit, which a run with PNR_DIR set by hand can
# leave in the unit's folder.
pnr-table:
	@printf "%-18s %8s %6s %9s %9s %9s %9s %5s %s\n" unit cells util% "WC setup" "WC hold" "BC setup" "BC hold" DRC result
	@status=0; for unit in $(PNR_UNITS); do \
	  line=$$(sed -n 's/^pnr summary: //p' $(abspath $(BUILD_DIR))/pnr_$$unit/check.log 2>/dev/null); \
	  set -- $${line:-$$unit not run}; \
	  if [ "$$1" != $$unit ]; then printf "%-18s %s\n" $$unit "check of $$1"; \
	  elif [ $$# -eq 9 ]; then printf "%-18s %8s %6s %9s %9s %9s %9s %5s %s\n" "$$@"; \
	  else printf "%-18s %s\n" $$unit "$${*:2}"; fi; \
	  [ $$# -eq 9 ] && [ "$$1" = $$unit ] && [ "$$9" = PASS ] || status=1; \
	done; exit $$status

# Gate-level checks, outside CI
# Both checks take the synthesized netlist of one unit that make pnr lays out
# (PNR_DESIGN, from the flow's results in PNR_DIR, or GATESIM_NETLIST) and our
# macro models. Icarus runs the unit's reset check dv/gatesim/<unit>_reset_tb.sv
# on the netlist with the platform's cell models, from unknown flop contents.
# Verilator runs GATESIM_RUNS on the top testbench at LAYOUT_SIZES, with file
# lists that replace the unit's RTL by the netlist and leave out the checkers
# bound inside the unit. Every other unit stays RTL. Each unit has its own
# build folder, so the top models of two units never overwrite each other.
GATESIM_NETLIST ?= $(PNR_DIR)/results/asap7/$(PNR_DESIGN)/base/1_2_yosys.v
GATESIM_RUNS ?= top/smoke:1
GATESIM_DIR ?= $(abspath $(BUILD_DIR))/gatesim/$(PNR_DESIGN)
GATESIM_RESET_TB := dv/gatesim/$(PNR_DESIGN)_reset_tb.sv
# C++ optimization of the top model with a netlist, see the README
GATESIM_CXX_OPT ?= -O0
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
CELL_LIBERTY = $(foreach family,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$(family)_RVT_TT_nldm_*.lib*))
MACRO_LIBERTY = $(ASAP7_DIR)/lib/NLDM/fakeram7_256x32.lib

# Checkers bound inside each unit
gatesim_chk_obl_ssn_alloc := obl_ssn_alloc_chk
gatesim_chk_obl_evt_mark := obl_evt_mark_chk
gatesim_chk_obl_bypass_pred := obl_bypass_pred_chk obl_pred_table_chk
gatesim_chk_obl_bypass_rename := obl_bypass_rename_chk obl_share_counters_chk
gatesim_chk_obl_load_pipe := obl_load_pipe_chk obl_load_lane_chk obl_delayed_buffer_chk
gatesim_chk_obl_commit_pipe := obl_commit_pipe_chk
gatesim_chk_obl_verify := obl_verify_chk
gatesim_chk_obl_svw := obl_svw_chk
gatesim_chk_obl_store_buffer := obl_store_buffer_chk
gatesim_chk_obl_csr := obl_csr_chk

gatesim_copy := $(GATESIM_DIR)/$(PNR_DESIGN).v
gatesim_flat := $(GATESIM_DIR)/$(PNR_DESIGN)_flat.v
gatesim_chk = $(filter-out $(patsubst %,rtl/%.sv,$(gatesim_chk_$(PNR_DESIGN))),$(CHK_FILES))
gatesim_top = $(MAKE) --no-print-directory BUILD_DIR=$(GATESIM_DIR)/top JOBS=$(JOBS) SIM_COVERAGE=0 \
  SIM_CXX_OPT=$(GATESIM_CXX_OPT) RTL_F=$(GATESIM_DIR)/rtl.f CHK_F=$(GATESIM_DIR)/chk.f TB_SIZES="$(LAYOUT_SIZES)"

# Verilator runs the platform's cell models with every flop output changing in
# the active region of the clock edge, so a netlist flop could take the new
# value of the flop before it, and RTL beside it could see the netlist's
# outputs change at the edge. Yosys therefore rebuilds the netlist from the
# cells' Liberty functions as one flat module whose flops are plain
# nonblocking always blocks, for the Verilator build only. The macros stay
# instances of our models. The netlist has its sizes built in and no
# parameters, so -Wno-PINNOTFOUND lets obl_top keep its parameter overrides.
gatesim_yosys = read_liberty -ignore_miss_func $(CELL_LIBERTY); read_liberty -lib $(MACRO_LIBERTY); \
  read_verilog $(gatesim_copy); hierarchy -check -top $(PNR_DESIGN); flatten; opt_clean; check -assert; \
  write_verilog -noattr $(gatesim_flat)

# Icarus only warns when a port of the netlist and the testbench signal on it
# differ in width, and then drops or pads bits, so the reset check fails on
# that warning.
gatesim_width_warning = warning: Port [0-9]+ \(.*\) of module $(PNR_DESIGN) expects

# Icarus 13 cannot parse the named assignment pattern of obl_sal_entry, so the
# reset check reads a copy of obl_pkg without that function. It needs only the
# package's types. A file is rewritten only when it changes, so that the top
# build is reused.
gatesim:
	@[ -n "$(FLOW_HOME)" ] || { echo "gatesim: FAIL, FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@[ -f $(GATESIM_NETLIST) ] || { echo "gatesim: FAIL, no netlist $(GATESIM_NETLIST)"; \
	  echo "gatesim: make pnr PNR_DESIGN=$(PNR_DESIGN) makes it, or GATESIM_NETLIST names one"; exit 1; }
	@[ -f $(GATESIM_RESET_TB) ] || { echo "gatesim: FAIL, no reset testbench $(GATESIM_RESET_TB)"; exit 1; }
	@[ -n "$(strip $(GATESIM_RUNS))" ] || { echo "gatesim: FAIL, GATESIM_RUNS names no top-level run"; exit 1; }
	@[ -n "$(filter rtl/$(PNR_DESIGN).sv,$(RTL_FILES))" ] || { echo "gatesim: FAIL, rtl/$(PNR_DESIGN).sv is not in $(RTL_F)"; exit 1; }
	@grep -q '^module $(PNR_DESIGN)(' $(GATESIM_NETLIST) || { echo "gatesim: FAIL, $(GATESIM_NETLIST) does not define $(PNR_DESIGN)"; exit 1; }
	@mkdir -p $(GATESIM_DIR)
	@cmp -s $(GATESIM_NETLIST) $(gatesim_copy) || cp $(GATESIM_NETLIST) $(gatesim_copy)
	@[ $(gatesim_flat) -nt $(gatesim_copy) ] || TMPDIR=/tmp $(YOSYS) -q -l $(GATESIM_DIR)/flat.log \
	  -p '$(gatesim_yosys)' > /dev/null || { echo "gatesim: FAIL, Yosys could not flatten the netlist, log in $(GATESIM_DIR)/flat.log"; \
	  rm -f $(gatesim_flat); exit 1; }
	@printf "%s\n" -Wno-PINNOTFOUND $(filter-out rtl/$(PNR_DESIGN).sv,$(RTL_FILES)) $(MACRO_MODELS) $(gatesim_flat) \
	  > $(GATESIM_DIR)/rtl.f.new
	@printf "%s\n" $(gatesim_chk) > $(GATESIM_DIR)/chk.f.new
	@sed '/function automatic obl_sal_entry_t obl_sal_entry/,/endfunction/d' rtl/obl_pkg.sv > $(GATESIM_DIR)/obl_pkg.sv
	@for list in rtl chk; do cmp -s $(GATESIM_DIR)/$$list.f.new $(GATESIM_DIR)/$$list.f || \
	  mv $(GATESIM_DIR)/$$list.f.new $(GATESIM_DIR)/$$list.f; done
	@status=0; \
	echo "gatesim netlist: $(GATESIM_NETLIST), $$(grep -c -E '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' $(gatesim_copy)) cells," \
	  "$$(grep -c -E '^ +(DFF|SDF|DHL|DLL|ICG)[A-Za-z0-9_]+_ASAP7_75t_R ' $(gatesim_copy)) of them sequential," \
	  "$$(grep -c -E '^ +fakeram7_[0-9x]+ ' $(gatesim_copy)) macros"; \
	echo "gatesim checkers left out: $(or $(gatesim_chk_$(PNR_DESIGN)),none)"; \
	echo "gatesim reset: Icarus, $(GATESIM_RESET_TB)"; \
	start=$$(date +%s); \
	if iverilog -g2012 -Idv/gatesim $(LAYOUT_SIZES:%=-DOBL_LAYOUT_%) -o $(GATESIM_DIR)/reset.vvp -s $(PNR_DESIGN)_reset_tb $(GATESIM_DIR)/obl_pkg.sv $(MACRO_MODELS) \
	     $(CELL_MODELS) $(gatesim_copy) $(GATESIM_RESET_TB) > $(GATESIM_DIR)/reset_build.log 2>&1 && \
	   ! grep -q -E '$(gatesim_width_warning)' $(GATESIM_DIR)/reset_build.log && \
	   timeout $(TEST_TIMEOUT) vvp -n $(GATESIM_DIR)/reset.vvp > $(GATESIM_DIR)/reset.log 2>&1 && \
	   grep -q '^PASS' $(GATESIM_DIR)/reset.log && ! grep -q '^FAIL' $(GATESIM_DIR)/reset.log; then \
	  echo "gatesim reset: $$(grep -m1 '^PASS' $(GATESIM_DIR)/reset.log) ($$(( $$(date +%s) - start )) s)"; \
	else echo "gatesim reset: FAIL, logs in $(GATESIM_DIR)"; grep -h -m5 -E '^FAIL|error|$(gatesim_width_warning)' $(GATESIM_DIR)/reset_build.log $(GATESIM_DIR)/reset.log 2>/dev/null; status=1; fi; \
	echo "gatesim build: Verilator, $(PNR_DESIGN) from the netlist, top testbench at LAYOUT_SIZES, C++ $(or $(GATESIM_CXX_OPT),-Os)"; \
	start=$$(date +%s); \
	$(gatesim_top) -s -j$(JOBS) $(GATESIM_DIR)/top/sim/top/built; \
	if [ -f $(GATESIM_DIR)/top/sim/top/built ]; then echo "gatesim build: $$(( $$(date +%s) - start )) s"; \
	else echo "gatesim build: FAIL, log in $(GATESIM_DIR)/top/sim/top/build.log"; status=1; fi; \
	for run in $(GATESIM_RUNS); do \
	  start=$$(date +%s); \
	  $(gatesim_top) run-one RUN=$$run | sed "s|^|gatesim $$run: |" || status=1; \
	  echo "gatesim $$run: $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
