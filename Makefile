SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
YOSYS      ?= yosys
SLANG      ?= slang

RTL_FILES  := $(shell cat rtl/fau.f)
CHK_FILES  := $(wildcard rtl/chk/*.sv)
TB_FILES   := $(shell cat dv/tb/tb.f 2>/dev/null)
VFLAGS     := --timing --assert -Wall -Wno-fatal -Irtl -CFLAGS -O1 \
              --x-assign unique --x-initial unique -j $(JOBS)

.PHONY: all lint elab test test-top test-unit model synth clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt $(RTL_FILES) --top-module fau_top
	$(SLANG) -q --top fau_top $(RTL_FILES)
	$(SLANG) -q --top fau_top -DSYNTHESIS --ignore-unknown-modules $(RTL_FILES)

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

$(BUILD)/tb/Vfau_tb: $(RTL_FILES) $(CHK_FILES) $(TB_FILES)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) --binary $(VFLAGS) -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --top-module fau_tb \
	  --Mdir $(BUILD)/tb -o Vfau_tb $(RTL_FILES) $(CHK_FILES) $(TB_FILES) > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }

test-top: $(BUILD)/tb/Vfau_tb
	dv/run_tests.sh $(BUILD)/tb/Vfau_tb dv/tests/cases/top.list $(BUILD)/tb/logs

test: test-top

model:
	command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }
	mkdir -p $(BUILD)/model
	for m in fau_home fau_pipe; do \
	  rumur --deadlock-detection off --output $(BUILD)/model/$$m.c dv/protocol/$$m.m; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  if ! $(BUILD)/model/$$m > $(BUILD)/model/$$m.log 2>&1 || ! grep -q 'No error found' $(BUILD)/model/$$m.log; then \
	    tail -40 $(BUILD)/model/$$m.log; exit 1; fi; \
	done

clean:
	rm -rf $(BUILD)
