# tools
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
IVERILOG ?= iverilog
VVP ?= vvp

# design
MDK_TOP ?= mdk_top
MDK_FILELISTS ?= $(or $(FULL_F),rtl/full.f) $(or $(REDUCED_F),rtl/reduced.f)
MDK_BUILD_DIR ?= $(or $(BUILD),build)
MDK_WAIVERS ?= $(wildcard rtl/lint_waivers.vlt)
MDK_JOBS ?= 2
TOP_JOBS ?= $(MDK_JOBS)
MDK_SEED ?= 1
MDK_SLANG_FLAGS ?= -Wextra

# platform macros, read as black boxes from their Liberty views
MDK_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
MDK_MACROS := fakeram_256x128 fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
	fakeram7_256x34 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 \
	fakeregfile_32x46
MDK_MACRO_LIBS = $(foreach macro,$(MDK_MACROS),$(MDK_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
MDK_SEQ_LIB = $(MDK_PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MDK_SIMPLE_LIB = $(MDK_PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MDK_READ_MACROS = $(foreach lib,$(MDK_MACRO_LIBS) $(MDK_SEQ_LIB) $(MDK_SIMPLE_LIB),read_liberty -lib $(lib);)

# compiler cache
# A mutant's build differs from its unit's build in one source line, so most
# of its generated C++ is found in the cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(MDK_BUILD_DIR))/ccache
endif

# Yosys runs abc, which hangs under a long TMPDIR.
MDK_YOSYS = TMPDIR=/tmp $(YOSYS)

MDK_BUILDS := $(basename $(notdir $(MDK_FILELISTS)))
mdk_filelist = $(filter %/$(1).f $(1).f,$(MDK_FILELISTS))

.PHONY: lint elab test-lib
.PHONY: $(addprefix lint-,$(MDK_BUILDS)) $(addprefix elab-,$(MDK_BUILDS))

# lint
lint: $(addprefix lint-,$(MDK_BUILDS))

$(addprefix lint-,$(MDK_BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall $(MDK_WAIVERS) -f $(call mdk_filelist,$*) \
		--top-module $(MDK_TOP)
	$(SLANG) $(MDK_SLANG_FLAGS) -f $(call mdk_filelist,$*) --top $(MDK_TOP)

# elaboration checks
# Each build is read twice, once with the behavioral RAM models and once with
# the macro tiling, whose macros and clock-gate cell come in as black boxes from
# Liberty. The enable latch of the clock-gate model is the one intended latch.
MDK_LATCHES = t:$$dlatch t:$$adlatch %u t:$$dlatchsr %u t:$$_DLATCH_* %u t:$$_DLATCHSR_* %u \
	a:src=rtl/lib/mdk_clk_gate.v:* %d
mdk_elab_script = read_slang -f $(1) --top $(MDK_TOP) -D SYNTHESIS $(2); \
	hierarchy -check -top $(MDK_TOP); proc; flatten; check -assert; \
	select -assert-none $(MDK_LATCHES)

elab: $(addprefix elab-,$(MDK_BUILDS))

$(addprefix elab-,$(MDK_BUILDS)): elab-%: mdk-platform-check
	mkdir -p $(MDK_BUILD_DIR)/elab
	$(MDK_YOSYS) -q -l $(MDK_BUILD_DIR)/elab/$*.log \
		-p '$(call mdk_elab_script,$(call mdk_filelist,$*))'
	$(MDK_YOSYS) -q -l $(MDK_BUILD_DIR)/elab/$*-macros.log \
		-p '$(MDK_READ_MACROS) $(call mdk_elab_script,$(call mdk_filelist,$*),-D MDK_SYNTH_MACROS)'

.PHONY: mdk-platform-check
mdk-platform-check:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -d "$(MDK_PLATFORM_DIR)" || { echo "no platform in $(MDK_PLATFORM_DIR)"; exit 1; }

# wrapper tests
MDK_LIB_DIR = $(MDK_BUILD_DIR)/test-lib
MDK_LIB_RAM = rtl/lib/mdk_ram_sp.v rtl/lib/mdk_ram_1r1w.v \
	dv/unit/lib/tb_ram_sp_harness.sv dv/unit/lib/tb_ram_1r1w_harness.sv \
	dv/unit/lib/tb_mdk_ram.sv
MDK_LIB_GATE = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v dv/unit/lib/tb_mdk_clk_gate.sv
MDK_LIB_FIFO = rtl/lib/mdk_rst_sync.v rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v \
	rtl/lib/mdk_fifo.v dv/sva/mdk_greg_sva.sv dv/sva/mdk_fifo_sva.sv \
	dv/unit/lib/tb_fifo_harness.sv dv/unit/lib/tb_mdk_fifo.sv
MDK_SIM_FLAGS = --binary --timing --assert -j $(MDK_JOBS) --timescale 1ns/1ps -Irtl/include \
	-Idv/tb --x-initial unique --x-assign unique
MDK_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(MDK_SEED)

test-lib: mdk-platform-check
	mkdir -p $(MDK_LIB_DIR) $(COV_DATA)
	$(VERILATOR) $(MDK_SIM_FLAGS) $(UNIT_COV_FLAGS) -Mdir $(MDK_LIB_DIR)/ram --top-module tb_mdk_ram \
		$(MDK_LIB_RAM)
	$(MDK_LIB_DIR)/ram/Vtb_mdk_ram $(MDK_RUN_FLAGS) $(call unit_cov,ram) > $(MDK_LIB_DIR)/ram.log
	grep -q "tb_mdk_ram: PASS" $(MDK_LIB_DIR)/ram.log
	$(VERILATOR) $(MDK_SIM_FLAGS) $(UNIT_COV_FLAGS) +define+MDK_SYNTH_MACROS -Mdir $(MDK_LIB_DIR)/ram_macros \
		--top-module tb_mdk_ram $(MDK_LIB_RAM) $(wildcard dv/macros/*.v)
	$(MDK_LIB_DIR)/ram_macros/Vtb_mdk_ram $(MDK_RUN_FLAGS) $(call unit_cov,ram_macros) > $(MDK_LIB_DIR)/ram_macros.log
	grep -q "tb_mdk_ram: PASS" $(MDK_LIB_DIR)/ram_macros.log
	$(IVERILOG) -g2012 -I rtl/include -I dv/tb -o $(MDK_LIB_DIR)/ram.vvp -s tb_mdk_ram $(MDK_LIB_RAM)
	$(VVP) -n $(MDK_LIB_DIR)/ram.vvp > $(MDK_LIB_DIR)/ram_icarus.log
	grep -q "tb_mdk_ram: PASS" $(MDK_LIB_DIR)/ram_icarus.log
	$(VERILATOR) $(MDK_SIM_FLAGS) $(UNIT_COV_FLAGS) $(MDK_WAIVERS) -Mdir $(MDK_LIB_DIR)/gate \
		--top-module tb_mdk_clk_gate $(MDK_LIB_GATE) dv/sva/mdk_greg_sva.sv
	$(MDK_LIB_DIR)/gate/Vtb_mdk_clk_gate $(MDK_RUN_FLAGS) $(call unit_cov,gate) > $(MDK_LIB_DIR)/gate.log
	grep -q "tb_mdk_clk_gate: PASS" $(MDK_LIB_DIR)/gate.log
	$(IVERILOG) -g2012 -I dv/tb -o $(MDK_LIB_DIR)/gate.vvp -s tb_mdk_clk_gate $(MDK_LIB_GATE)
	$(VVP) -n $(MDK_LIB_DIR)/gate.vvp > $(MDK_LIB_DIR)/gate_icarus.log
	grep -q "tb_mdk_clk_gate: PASS" $(MDK_LIB_DIR)/gate_icarus.log
	$(VERILATOR) $(MDK_SIM_FLAGS) $(UNIT_COV_FLAGS) $(MDK_WAIVERS) -Mdir $(MDK_LIB_DIR)/fifo --top-module tb_mdk_fifo \
		$(MDK_LIB_FIFO)
	$(MDK_LIB_DIR)/fifo/Vtb_mdk_fifo $(MDK_RUN_FLAGS) $(call unit_cov,fifo) > $(MDK_LIB_DIR)/fifo.log
	grep -q "tb_mdk_fifo: PASS" $(MDK_LIB_DIR)/fifo.log
	! $(MDK_LIB_DIR)/fifo/Vtb_mdk_fifo $(MDK_RUN_FLAGS) +inject_overflow \
		+verilator+coverage+file+$(MDK_LIB_DIR)/fifo_overflow.dat \
		> $(MDK_LIB_DIR)/fifo_overflow.log 2>&1
	grep -q "a_no_overflow" $(MDK_LIB_DIR)/fifo_overflow.log
	! $(MDK_LIB_DIR)/fifo/Vtb_mdk_fifo $(MDK_RUN_FLAGS) +inject_underflow \
		+verilator+coverage+file+$(MDK_LIB_DIR)/fifo_underflow.dat \
		> $(MDK_LIB_DIR)/fifo_underflow.log 2>&1
	grep -q "a_no_underflow" $(MDK_LIB_DIR)/fifo_underflow.log
	MDK_PLATFORM_DIR=$(MDK_PLATFORM_DIR) $(MDK_YOSYS) -q -l $(MDK_LIB_DIR)/tiling.log \
		-c dv/unit/lib/ram_tiling.tcl
	@echo "test-lib: PASS"
