# Unit test of the scatter-gather DMA on its own: make -C dv/unit/dma [SEEDS="1 2 3"]

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/unit/dma
SEEDS     ?= 1 2
VERILATOR ?= verilator

VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique -j 2 --top-module tb_dma
RUN    := +verilator+rand+reset+2

.PHONY: test build clean

test: build
	@set -e; cd $(BUILD); \
	for seed in $(SEEDS); do \
	  ./tb_dma $(RUN) +verilator+seed+$$seed +TEST=dma_random +SEED=$$seed | grep -q "TEST PASSED" \
	    || { echo "dma_random seed $$seed failed"; exit 1; }; echo "dma_random seed $$seed passed"; \
	done; \
	./tb_dma $(RUN) +verilator+seed+1 +TEST=dma_perf +SEED=1 | tee perf.log | grep -E "cycles|TEST PASSED"; \
	grep -q "TEST PASSED" perf.log || { echo "dma_perf failed"; exit 1; }

build:
	@mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/dma/tb_dma.f -Mdir $(BUILD)/obj -o ../tb_dma \
	  > $(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
