# Sunfish-DSSS build. Run every target from the repository root.
#   make lint          Verilator -Wall and slang on rtl/snf.f (top snf_top)
#   make elab          Yosys read_slang elaboration: no latch, loop, undriven
#                      or multiply driven net (syn/elab.tcl)
#   make test          dv/run_tests.py (K=substring, J=jobs, COVERAGE=1 builds
#                      with coverage for make coverage)
#   make format-check  verible-verilog-format --verify on rtl/ and dv/
#   make mutants       dv/mutants/run.py on the mutant table (ID=ids, UNIT=units, J=jobs)
#   make coverage      dv/coverage/report.py on the make test COVERAGE=1 run in
#                      build/, after running it when the sources have changed
#   make regress       200 random tb_top seeds (dv/top/regress.py, SEEDS=, J=)
#   make formal        SymbiYosys jobs in dv/formal/ (dv/formal/run.py)
#   make formal-faults every formal job on its planted faults (dv/formal/faults.py,
#                      not in CI)
#   make target-ber    DQPSK BER target run (also target-acq, target-rake, target-dll,
#                      target-long-sf, target-stamp)
#   make synth         ORFS synthesis and timing report (DESIGN=snf_top or a unit)
#   make synth-units   make synth for every unit
#   make pnr           ORFS flow to a routed unit (DESIGN=unit, not in CI)
#   make netlist       gate-level test of the snf_top netlist of make synth in
#                      Icarus (dv/netlist/run.py, not in CI)
#   make clean

SHELL     := /bin/bash
FLIST     := rtl/snf.f
TOP       := snf_top
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
FMT_FILES := $(sort $(wildcard rtl/*.sv) $(shell find dv -name '*.sv'))

.PHONY: lint lint-verilator lint-slang elab test format-check clean

lint: lint-verilator lint-slang

lint-verilator:
	@echo "[lint] verilator --lint-only -Wall -f $(FLIST) --top-module $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) -f $(FLIST) rtl/snf_lint.vlt
	@echo "[lint] verilator: OK"

lint-slang:
	@echo "[lint] slang -f $(FLIST) --top $(TOP)"
	slang -f $(FLIST) --top $(TOP) --error-limit 0
	@echo "[lint] slang: OK"

elab:
	@echo "[elab] yosys read_slang -f $(FLIST), top $(TOP) (log: build/elab/yosys.log)"
	@mkdir -p build/elab
	@TMPDIR=/tmp SNF_FILELIST=$(FLIST) SNF_TOP=$(TOP) \
	  yosys -q -l build/elab/yosys.log -c syn/elab.tcl >/dev/null 2>&1; rc=$$?; \
	grep -E '(^|: )(error|warning):|^(ERROR|Warning):|^elab: ' build/elab/yosys.log || true; \
	if [ $$rc -ne 0 ]; then echo "[elab] FAILED (exit $$rc)"; exit 1; fi
	@echo "[elab] OK"

test:
	@echo "[test] python3 dv/run_tests.py"
	python3 dv/run_tests.py $(if $(K),-k $(K)) $(if $(J),-j $(J)) $(if $(filter 1,$(COVERAGE)),--coverage)

format-check:
	@echo "[format] verible-verilog-format --verify on $(words $(FMT_FILES)) files"
	@out=$$(verible-verilog-format --verify --inplace --failsafe_success=false \
	    $(FMT_FILES) 2>&1); rc=$$?; \
	if [ $$rc -ne 0 ] || [ -n "$$out" ]; then \
	  printf '%s\n' "$$out" | grep -v '^$$'; \
	  echo "[format] FAILED: run verible-verilog-format --inplace on the files above"; exit 1; \
	fi
	@echo "[format] OK"

.PHONY: mutants
mutants:
	@echo "[mutants] python3 dv/mutants/run.py"
	python3 dv/mutants/run.py $(if $(ID),--id $(ID)) $(if $(UNIT),--unit $(UNIT)) $(if $(J),-j $(J))

# Line and branch coverage come from the unit benches and the covergroups
# from the random and event tb_top tests, all of one make test COVERAGE=1 run.
# The run is reused while rtl/ and dv/ are unchanged; a failing test fails
# make test, not the report.
COV_TOP_TESTS := --top top_random_ --top top_event_

.PHONY: coverage formal formal-faults regress
coverage:
	@python3 dv/coverage/report.py --check build || \
	  { echo "[coverage] running make test COVERAGE=1 first"; \
	    $(MAKE) --no-print-directory test COVERAGE=1 $(if $(J),J=$(J)); \
	    echo "[coverage] test run exit status $$?"; }
	python3 dv/coverage/report.py $(COV_TOP_TESTS) build

regress:
	python3 dv/top/regress.py $(if $(SEEDS),--seeds $(SEEDS)) $(if $(J),-j $(J))

formal:
	@echo "[formal] python3 dv/formal/run.py (work folders: build/formal/)"
	python3 dv/formal/run.py $(if $(J),-j $(J))

formal-faults:
	@echo "[faults] python3 dv/formal/faults.py (work folders: build/formal/faults/)"
	python3 dv/formal/faults.py $(if $(J),-j $(J))

# Target runs, outside CI; each prints the measured figure and the target
.PHONY: target-ber target-acq target-rake target-dll target-long-sf target-stamp
target-ber:
	python3 dv/top/target_ber.py
target-acq:
	python3 dv/top/target_acq.py
target-rake:
	python3 dv/top/target_rake.py
target-dll:
	python3 dv/top/target_dll.py
target-long-sf:
	python3 dv/top/target_long_sf.py $(ARGS)
target-stamp:
	python3 dv/top/target_stamp.py $(ARGS)

clean:
	rm -rf build obj_dir

# OpenROAD flow (ASAP7), one DESIGN at a time, results in build/syn/$(DESIGN)/
DESIGN    ?= snf_top
SYN_UNITS := snf_frontend snf_interp snf_code snf_acq snf_dwell snf_finger \
             snf_carrier snf_symbol snf_burst snf_regs snf_out
SYN_DIR   := build/syn/$(DESIGN)
SYN_LOGS  := $(SYN_DIR)/logs/asap7/$(DESIGN)/base

# Yosys's abc hangs when TERM is unset or dumb or TMPDIR is a long path.
ORFS = TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -C $(SYN_DIR) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  DESIGN=$(DESIGN) WORK_HOME=. NUM_CORES=2

# $(call syn_report,stage,corners): report.tcl, then the checked summary
define syn_report
	@echo "[$(1)] $(DESIGN): timing and size report"
	@rm -f $(SYN_DIR)/$(1)_report.txt
	@$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=snf_$(1)_report \
	  SNF_STAGE=$(1) SNF_REPORT=$(CURDIR)/$(SYN_DIR)/$(1)_report.txt \
	  SNF_PATHS_REPORT=$(CURDIR)/$(SYN_DIR)/$(1)_paths.txt \
	  > $(SYN_DIR)/$(1)_report.log 2>&1 || \
	  { tail -n 30 $(SYN_DIR)/$(1)_report.log; \
	    echo "[$(1)] FAILED: see $(SYN_DIR)/$(1)_report.log"; exit 1; }
	@python3 syn/summary.py $(SYN_DIR)/$(1)_report.txt --design $(DESIGN) \
	  --stage $(1) --corners $(2)
endef

.PHONY: synth synth-units pnr netlist

synth:
	@echo "[synth] $(DESIGN): ORFS synthesis (logs: $(SYN_LOGS))"
	@mkdir -p $(SYN_DIR)
	@$(ORFS) clean_synth >/dev/null
	@$(ORFS) synth > $(SYN_DIR)/synth.log 2>&1 || \
	  { tail -n 30 $(SYN_DIR)/synth.log; echo "[synth] FAILED: see $(SYN_DIR)/synth.log"; exit 1; }
	$(call syn_report,synth,WC)

synth-units:
	@failed=; for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth DESIGN=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "[synth] FAILED:$$failed"; exit 1; fi
	@echo "[synth] every unit synthesized"

pnr: synth
	@echo "[pnr] $(DESIGN): floorplan to final report (logs: $(SYN_LOGS))"
	@$(ORFS) finish > $(SYN_DIR)/pnr.log 2>&1 || \
	  { tail -n 30 $(SYN_DIR)/pnr.log; echo "[pnr] FAILED: see $(SYN_DIR)/pnr.log"; exit 1; }
	$(call syn_report,pnr,WC BC)

netlist:
	@echo "[netlist] python3 dv/netlist/run.py (work folder: build/netlist/)"
	python3 dv/netlist/run.py $(if $(NETLIST),--netlist $(NETLIST))
