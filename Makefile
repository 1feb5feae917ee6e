# Sunfish-DSSS build. Run every target from the repository root.
#   make lint          Verilator -Wall and slang on rtl/snf.f (top snf_top)
#   make elab          Yosys read_slang elaboration: no latch, loop, undriven
#                      or multiply driven net (syn/elab.tcl)
#   make test          dv/run_tests.py (K=substring, J=jobs)
#   make format-check  verible-verilog-format --verify on rtl/ and dv/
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
	python3 dv/run_tests.py $(if $(K),-k $(K)) $(if $(J),-j $(J))

format-check:
	@echo "[format] verible-verilog-format --verify on $(words $(FMT_FILES)) files"
	@out=$$(verible-verilog-format --verify --inplace --failsafe_success=false \
	    $(FMT_FILES) 2>&1); rc=$$?; \
	if [ $$rc -ne 0 ] || [ -n "$$out" ]; then \
	  printf '%s\n' "$$out" | grep -v '^$$'; \
	  echo "[format] FAILED: run verible-verilog-format --inplace on the files above"; exit 1; \
	fi
	@echo "[format] OK"

clean:
	rm -rf build obj_dir
