PYTHON ?= python3
BUILD ?= build
JOBS ?= $(NPROC)
export TMPDIR ?= /tmp

TOP_F := rtl/onx.f
VLT := rtl/onx.vlt
NPROC := $(shell nproc)

# with a compiler cache, a mutant's build compiles only the objects its change touched
CCACHE := $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
endif

# the four builds that lint and elab check, which with the default take every parameter to both ends
BUILD_1 :=
BUILD_2 := -GNUM_PORTS=1 -GNUM_TAGS=32 -GREPLAY_BYTES=2048 -GMAX_PAYLOAD_BYTES=128
BUILD_3 := -GNUM_PORTS=3 -GNUM_TAGS=64 -GREPLAY_BYTES=16384 -GMAX_PAYLOAD_BYTES=256
BUILD_4 := -GNUM_PORTS=4 -GNUM_TAGS=256 -GREPLAY_BYTES=8192 -GMAX_PAYLOAD_BYTES=256
BUILD_IDS := 1 2 3 4

.PHONY: all ci lint elab test formal model mutants clean synth sta power activity coverage coverage-report gatesim \
  pnr pnr-piece

# ASAP7 synthesis with the OpenROAD flow in FLOW_HOME, timing and power with OpenSTA, outside CI
SYNTH_RTL ?= rtl
SYNTH_TOP ?= onx_top
SYNTH_PARAMS ?=
SYNTH_WORK = $(abspath $(BUILD))/synth
ORFS = env -u MAKEFLAGS -u MAKELEVEL TERM=xterm $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(SYNTH_TOP) WORK_HOME=$(SYNTH_WORK) \
  ONX_RTL=$(abspath $(SYNTH_RTL)) ONX_SYN=$(CURDIR)/syn \
  $(if $(SYNTH_PARAMS),VERILOG_TOP_PARAMS="$(SYNTH_PARAMS)")
STA = ONX_SYNTH=$(SYNTH_WORK) ONX_SYN=$(CURDIR)/syn ONX_TOP=$(SYNTH_TOP) sta -no_init -no_splash -exit

synth:
	$(ORFS) clean_synth synth
	$(ORFS) print-LIB_FILES > $(SYNTH_WORK)/lib_files.txt

sta:
	$(STA) syn/sta.tcl

# switching activity of one top-level test, e.g. TEST="tb_perf test_write_throughput". WINDOW=1 takes
# it between the test's window marks only, as the difference of a run to each mark.
WINDOW ?= 0
activity:
	ONX_BUILD=$(abspath $(BUILD)) $(PYTHON) dv/top/activity.py $(if $(filter 1,$(WINDOW)),--window) $(TEST)

power:
	ONX_ACTIVITY=$(abspath $(ACTIVITY)) $(STA) syn/power.tcl

# reset from X and one MMIO test on a reduced build's netlist in Icarus, outside CI. The netlist is
# synthesized into BUILD/gatesim only when it is missing, so delete it to pick up RTL changes.
GATE_PARAMS ?= NUM_PORTS 1 NUM_TAGS 32 REPLAY_BYTES 2048 MAX_PAYLOAD_BYTES 128
GATE_WORK = $(abspath $(BUILD))/gatesim
GATE_NETLIST = $(GATE_WORK)/synth/results/asap7/onx_top/base/1_2_yosys.v

gatesim:
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory synth BUILD=$(GATE_WORK) SYNTH_PARAMS="$(GATE_PARAMS)"
	ONX_BUILD=$(GATE_WORK) ONX_NETLIST=$(GATE_NETLIST) ONX_GATE_PARAMS="$(GATE_PARAMS)" \
	  $(PYTHON) -m pytest -q -p no:cacheprovider dv/gate/gate_suite.py

# Layout of the block in pieces with the OpenROAD flow, outside CI. The default build is far too large for
# one layout, so each piece is a unit, a reduced build of one or, for the units past the limit at every
# size, one of their submodules, at most PNR_MAX_CELLS cells after synthesis. A piece is its top module, the
# domain of a plain clk_i (CLOCK=), flow settings of its own (NAME=value, + for a space) and parameter
# name-value pairs. make pnr PIECE="name ..." runs some.
PNR_MAX_CELLS ?= 40000
PNR_PIECES := msg ord_cpl_deliver pm fc dll_rx ord_rx_filter ord_ob_arb err ord_ib_dispatch ord_ob_queue \
  ord_ib_queue axi_mst dll_tx regs cpl_port tag_table tag_alloc tag_cpl tag_rbeat tag_timeout tag_err tag_ram \
  axi_slv_cfg axi_slv_decode axi_slv_aw_decode axi_slv_track axi_slv_rd_path axi_slv_wr_disp axi_slv_wr_data axi_slv_root \
  axi_slv_err axi_slv_merge_req axi_slv_merge_r axi_slv_merge_b
PNR_fc := onx_fc
PNR_dll_rx := onx_dll_rx CLOCK=link
PNR_dll_tx := onx_dll_tx CLOCK=link
# err and msg hold no RAM macro, whose paths the flow's 20 ps hold margin is for
PNR_err := onx_err HOLD_SLACK_MARGIN=0
PNR_msg := onx_msg HOLD_SLACK_MARGIN=0
PNR_pm := onx_pm
PNR_ord_ob_arb := onx_ord_ob_arb
PNR_ord_cpl_deliver := onx_ord_cpl_deliver
PNR_ord_rx_filter := onx_ord_rx_filter
PNR_ord_ib_dispatch := onx_ord_ib_dispatch
PNR_ord_ob_queue := onx_ord_ob_queue
PNR_ord_ib_queue := onx_ord_ib_queue
PNR_axi_mst := onx_axi_mst
PNR_regs := onx_regs
# units over the size limit, by their submodules
PNR_cpl_port := onx_cpl_port CLOCK=host
PNR_tag_table := onx_tag_table CLOCK=host NUM_TAGS 32
PNR_tag_alloc := onx_tag_alloc CLOCK=host NUM_TAGS 32
# the slot table reaches tag_cpl and tag_timeout through their ports, 5,157 and 2,335 pins, which need a
# larger die or pins on more layers
PNR_tag_cpl := onx_tag_cpl CLOCK=host NUM_TAGS 64 CORE_UTILIZATION=24
PNR_tag_rbeat := onx_tag_rbeat CLOCK=host NUM_TAGS 32
PNR_tag_timeout := onx_tag_timeout CLOCK=host NUM_TAGS 32 CORE_UTILIZATION=30 IO_PLACER_H=M4+M6 \
  IO_PLACER_V=M5+M7
PNR_tag_err := onx_tag_err CLOCK=host
PNR_tag_ram := onx_ram_1r1w CLOCK=host WIDTH 257 DEPTH 256
PNR_axi_slv_cfg := onx_axi_slv_cfg CLOCK=host
PNR_axi_slv_decode := onx_axi_slv_decode CLOCK=host
PNR_axi_slv_aw_decode := onx_axi_slv_decode CLOCK=host LATE_ACCEPT 1
PNR_axi_slv_track := onx_axi_slv_id_track CLOCK=host
PNR_axi_slv_rd_path := onx_axi_slv_rd_path CLOCK=host
PNR_axi_slv_wr_disp := onx_axi_slv_wr_disp CLOCK=host
PNR_axi_slv_wr_data := onx_axi_slv_wr_data CLOCK=host
PNR_axi_slv_root := onx_axi_slv_root CLOCK=host
PNR_axi_slv_err := onx_axi_slv_err CLOCK=host
PNR_axi_slv_merge_req := onx_axi_slv_merge CLOCK=host SOURCES 2 WIDTH 148
PNR_axi_slv_merge_r := onx_axi_slv_merge CLOCK=host SOURCES 4 WIDTH 267
PNR_axi_slv_merge_b := onx_axi_slv_merge CLOCK=host SOURCES 5 WIDTH 10
PNR_SPEC = $(PNR_$(PIECE))
PNR_TOP = $(firstword $(PNR_SPEC))
PNR_CLOCK = $(patsubst CLOCK=%,%,$(filter CLOCK=%,$(PNR_SPEC)))
PNR_SETTINGS = $(foreach word,$(filter-out CLOCK=%,$(PNR_SPEC)),$(if $(findstring =,$(word)),'$(subst +, ,$(word))'))
PNR_PARAMS = $(filter-out $(PNR_TOP),$(foreach word,$(PNR_SPEC),$(if $(findstring =,$(word)),,$(word))))
PNR_WORK = $(abspath $(BUILD))/pnr/$(PIECE)
PNR_ORFS = env -u MAKEFLAGS -u MAKELEVEL TERM=xterm $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) WORK_HOME=$(PNR_WORK) \
  ONX_RTL=$(abspath $(SYNTH_RTL)) ONX_SYN=$(CURDIR)/syn ONX_CLOCK_DOMAIN=$(PNR_CLOCK) NUM_CORES=$(PNR_CORES) $(PNR_SETTINGS) \
  $(if $(PNR_PARAMS),VERILOG_TOP_PARAMS="$(PNR_PARAMS)")

# pieces run PNR_JOBS at a time, each into build/pnr/name.log, and the run fails if any piece fails
# A piece of 30,000 cells takes about 10 GB in detailed routing, so the jobs are limited by memory too.
MEM_GB := $(or $(shell awk '/^MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo),0)
PNR_JOBS ?= $(shell j=$$(( $(NPROC) / 2 )); m=$$(( $(MEM_GB) / 10 )); [ $$m -lt $$j ] && j=$$m; echo $$(( j > 1 ? j : 1 )))
PNR_RUN = $(or $(PIECE),$(PNR_PIECES))
PNR_RUN_JOBS = $(shell echo $$(( $(words $(PNR_RUN)) < $(PNR_JOBS) ? $(words $(PNR_RUN)) : $(PNR_JOBS) )))
PNR_CORES ?= $(NPROC)
pnr:
	@mkdir -p $(BUILD)/pnr
	@$(MAKE) --no-print-directory -k -j$(PNR_RUN_JOBS) \
	  $(if $(filter command line,$(origin PNR_CORES)),,PNR_CORES=$$(( $(NPROC) / $(PNR_RUN_JOBS) > 1 ? $(NPROC) / $(PNR_RUN_JOBS) : 1 ))) \
	  $(addprefix pnr-run-,$(PNR_RUN)); status=$$?; \
	  grep -H -E "^onx_[a-z0-9_]+: |^  FAIL " $(addprefix $(BUILD)/pnr/,$(addsuffix .log,$(PNR_RUN))); \
	  exit $$status

pnr-run-%:
	@echo "pnr $* started"
	@$(MAKE) --no-print-directory pnr-piece PIECE=$* > $(BUILD)/pnr/$*.log 2>&1; status=$$?; \
	  echo "pnr $*: $$([ $$status -eq 0 ] && echo passed || echo "failed, see $(BUILD)/pnr/$*.log")"; exit $$status

pnr-piece:
	@test -n "$(PNR_TOP)" || { echo "unknown piece $(PIECE)"; exit 1; }
	$(PNR_ORFS) synth
	$(PYTHON) syn/pnr_check.py --synth-only --max-cells $(PNR_MAX_CELLS) $(PNR_WORK) $(PNR_TOP)
	$(PNR_ORFS) finish
	$(PYTHON) syn/pnr_check.py --max-cells $(PNR_MAX_CELLS) --sdc syn/onx_top.sdc $(PNR_WORK) $(PNR_TOP)

all: lint elab test

# the CI test command, stage by stage with the time of each
CI_STAGES := lint elab coverage formal mutants
ci:
	@for stage in $(CI_STAGES); do \
	  start=$$(date +%s); $(MAKE) --no-print-directory $$stage; status=$$?; \
	  echo "stage $$stage: $$(( $$(date +%s) - start )) s, exit $$status"; \
	  [ $$status -eq 0 ] || exit 1; \
	done

lint:
	@$(MAKE) --no-print-directory -j$(NPROC) $(addprefix lint-,$(BUILD_IDS))

lint-%:
	@echo "verilator --lint-only -Wall $(BUILD_$*)"
	@verilator --lint-only -Wall -Irtl/lib $(VLT) -F $(TOP_F) --top-module onx_top $(BUILD_$*)
	@slang -q -Irtl/lib -F $(TOP_F) --top onx_top $(subst -G,-G ,$(BUILD_$*))

elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -j$(NPROC) $(addprefix elab-,$(BUILD_IDS))

elab-%:
	@echo "yosys elab $(BUILD_$*)"
	@yosys -q -l $(BUILD)/elab/yosys_$*.log -p "read_slang -DONX_NO_ASSERT --keep-hierarchy -Irtl/lib -F $(TOP_F) \
	  --top onx_top $(subst -G,-G ,$(BUILD_$*)); script syn/elab.ys"
	@$(PYTHON) syn/elab_check.py $(BUILD)/elab/yosys_$*.log

# COVERAGE=1 builds every bench with line, branch and cover-point coverage and keeps each run's data
# cocotb reads COVERAGE from the environment as its own switch, so the make variable stays out of it
COVERAGE ?= 0
unexport COVERAGE
COVERAGE_DATA = $(abspath $(BUILD))/coverage_data
ifeq ($(COVERAGE),1)
TEST_ENV = ONX_COVERAGE=1 ONX_BUILD=$(abspath $(BUILD))
endif

test:
	$(if $(TEST_ENV),rm -rf $(COVERAGE_DATA))
	$(TEST_ENV) $(PYTHON) dv/top/build_top.py --jobs 2
	$(TEST_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider -n $(JOBS) --dist worksteal \
	  --junitxml=$(abspath $(BUILD))/test_results.xml dv

coverage-report:
	PYTHON=$(PYTHON) bash dv/cover/report.sh $(COVERAGE_DATA) $(abspath $(BUILD))/coverage_report

coverage:
	@status=0; $(MAKE) test COVERAGE=1 || status=1; $(MAKE) coverage-report || status=1; exit $$status

# SymbiYosys proofs at small sizes; test runs the same properties as concurrent SVA in Verilator
# longest first, so that both cores finish together. A proof that reaches the time limit in its .sby file,
# about twice its time on two loaded cores, fails.
FORMAL_PROOFS := contain dll tag async_fifo order fc fifo pm
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -j$(NPROC) -k $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@mkdir -p $(BUILD)/formal
	@sby -f --prefix $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1; status=$$?; \
	  echo "sby $*: $$(grep -E 'summary: (engine|successful|failed)|DONE' $(BUILD)/formal/$*.log | tail -1), exit $$status"; \
	  exit $$status

model:
	bash dv/model/run.sh

mutants:
	MUTANT_BASE_BUILD=$(abspath $(BUILD)) MUTANT_BASE_RESULTS=$(abspath $(BUILD))/test_results.xml \
	  bash dv/mutants/run.sh $(abspath $(BUILD))/mutants

clean:
	rm -rf $(BUILD)
