# netlist tests of the reduced build
GLS_DIR = $(BUILD)/gls
GLS_FLOW_DIR = $(CURDIR)/$(GLS_DIR)/flow
GLS_NETLIST = $(GLS_FLOW_DIR)/results/asap7/mdk_reduced/base/1_2_yosys.v
GLS_CELLS = $(wildcard $(MDK_PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
	$(MDK_PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_MACROS = $(wildcard dv/macros/*.v)
GLS_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(FULL_F))

.PHONY: gls gls-reset gls-netlist

gls-netlist: $(GLS_NETLIST)

$(GLS_NETLIST): $(REDUCED_F) $(GLS_RTL) $(wildcard rtl/include/*.vh) syn/config.mk \
		| mdk-platform-check
	rm -rf $(GLS_FLOW_DIR)
	mkdir -p $(GLS_DIR)
	$(MDK_FLOW_REDUCED) WORK_HOME=$(GLS_FLOW_DIR) synth > $(GLS_DIR)-synth.log 2>&1 \
		|| { tail -n 20 $(GLS_DIR)-synth.log; exit 1; }

# one top-level test on the netlist
# The units' own checkers bind to RTL modules that the netlist no longer has, so
# only the port protocol checkers are built in. The generated model is compiled
# without optimization, which takes a fraction of the time on files this large.
# The flop overrides are read ahead of the platform's models, and Verilator keeps
# the first definition of a module that it reads twice.
GLS_KIND ?= match
GLS_SEED ?= 1
GLS_CASE = $(GLS_DIR)/cases/$(GLS_KIND)-$(GLS_SEED)
GLS_OBJ = $(GLS_DIR)/obj
GLS_SIM = $(GLS_OBJ)/Vtb_top
GLS_CHECKERS = dv/sva/mdk_axi4_mgr_chk.sv dv/sva/mdk_axil_chk.sv dv/sva/mdk_axis_chk.sv
GLS_FLOPS = dv/gls/mdk_gls_cells.v
GLS_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-MODDUP \
	--x-initial unique --x-assign unique --timescale 1ns/1ps -j $(MDK_JOBS) \
	-Irtl/include -Idv/gls -Idv/tb +define+MDK_GLS +define+MDK_REDUCED --top-module tb_top \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(GLS_SIM): $(GLS_NETLIST) $(GLS_FLOPS) $(GLS_MACROS) $(GLS_CHECKERS) \
		$(wildcard dv/tb/*.sv dv/tb/*.svh) $(wildcard dv/gls/*.svh)
	mkdir -p $(GLS_DIR)
	@for cell in $$(grep -oE '^ *(DFF|SDF|DHL|DLL)[A-Za-z0-9]*_ASAP7_75t_R' $(GLS_NETLIST) \
			| sort -u); do \
		grep -q "^module $$cell " $(GLS_FLOPS) \
			|| { echo "gls: the netlist uses $$cell, which has no override"; exit 1; }; \
	done
	$(VERILATOR) $(GLS_FLAGS) -Mdir $(GLS_OBJ) $(GLS_FLOPS) $(GLS_NETLIST) $(GLS_CELLS) \
		$(GLS_MACROS) $(GLS_CHECKERS) $(wildcard dv/tb/*.sv) > $(GLS_DIR)/build.log 2>&1 \
		|| { tail -n 40 $(GLS_DIR)/build.log; exit 1; }

gls: $(GLS_SIM)
	rm -rf $(GLS_CASE)
	$(TOP_GEN) --seed $(GLS_SEED) --test $(GLS_KIND) --build reduced --out $(GLS_CASE)
	$(GLS_SIM) +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED) +testdir=$(GLS_CASE) \
		> $(GLS_DIR)/$(GLS_KIND)-$(GLS_SEED).log 2>&1 \
		|| { tail -n 30 $(GLS_DIR)/$(GLS_KIND)-$(GLS_SEED).log; exit 1; }
	grep -q "TEST PASSED" $(GLS_DIR)/$(GLS_KIND)-$(GLS_SEED).log
	@echo "gls: PASS"

# reset from X in Icarus
# Icarus leaves every flop, latch and macro output unknown at time zero, which
# is the start this test needs, so it runs there and not in Verilator.
gls-reset: $(GLS_NETLIST)
	mkdir -p $(GLS_DIR)
	$(IVERILOG) -g2012 -o $(GLS_DIR)/reset.vvp -s tb_gls_reset dv/gls/tb_gls_reset.v \
		$(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) > $(GLS_DIR)/reset-build.log 2>&1 \
		|| { tail -n 30 $(GLS_DIR)/reset-build.log; exit 1; }
	$(VVP) -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1 \
		|| { tail -n 30 $(GLS_DIR)/reset.log; exit 1; }
	grep -q "tb_gls_reset: PASS" $(GLS_DIR)/reset.log || { tail -n 30 $(GLS_DIR)/reset.log; exit 1; }
	@cat $(GLS_DIR)/reset.log | grep "tb_gls_reset"
