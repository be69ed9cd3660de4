# Receive path unit test

REPO ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO)/build/unit_rx
SEED ?= 1
JOBS ?= 2

VERILATOR ?= verilator
SOURCES = $(REPO)/rtl/lk_crc_s1.v $(REPO)/rtl/lk_crc_s2.v $(REPO)/rtl/lk_crc_hdr.v \
  $(REPO)/rtl/lk_rxgearbox.v $(REPO)/rtl/lk_rxdefmt.v $(REPO)/rtl/lk_rxdemux.v \
  $(REPO)/dv/checkers/lk_rxgearbox_chk.sv $(REPO)/dv/checkers/lk_rxdefmt_chk.sv \
  $(REPO)/dv/checkers/lk_rxdemux_chk.sv $(REPO)/dv/unit/rx/tb_rx.sv
DPI = $(REPO)/dv/unit/rx/tb_rx_dpi.c

.PHONY: run build

run: $(BUILD_DIR)/tb_rx
	@echo "running tb_rx, seed $(SEED)"
	@cd $(BUILD_DIR) && ./tb_rx +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  || { echo "TEST FAILED"; exit 1; }

build: $(BUILD_DIR)/tb_rx

$(BUILD_DIR)/tb_rx: $(SOURCES) $(DPI) $(REPO)/rtl/lk_defs.vh
	@echo "building tb_rx in $(BUILD_DIR)"
	@mkdir -p $(BUILD_DIR)/obj
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -I$(REPO)/rtl --top-module tb_rx -Mdir $(BUILD_DIR)/obj -o ../tb_rx \
	  $(SOURCES) $(DPI) -LDFLAGS -lz -j $(JOBS)
