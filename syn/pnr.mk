# =============================================================================
# pnr.mk : ASAP7 layout of the reduced build
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
UNIT        ?= top
PNR_CORES   ?= 3
PNR_WORK     = $(abspath $(BUILD))/pnr
PNR_CONFIG   = $(abspath syn/pnr/config.mk)
PNR_FLOW     = make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$(UNIT) \
               WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_DIRS     = asap7/dl_$(UNIT)/reduced

# A stopped run resumes from a saved stage through the flow's do- targets,
# for example from global route with the list below.
PNR_RESUME_ROUTE = do-5_2_route do-5_3_fillcell do-5_route do-5_route.sdc do-finish
PNR_TARGETS     ?= finish

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# The lock keeps one layout run on the machine at a time, because a routed
# unit of 60,000 cells takes 18 GB.
.PHONY: pnr pnr-report
pnr:
	flock /tmp/dl_pnr.lock nice -n 10 $(PNR_FLOW) $(PNR_TARGETS)
	$(MAKE) pnr-report UNIT=$(UNIT)

pnr-report:
	$(PYTHON) syn/pnr/report.py --flow "$(PNR_FLOW)" \
	  --results $(PNR_WORK)/results/$(PNR_DIRS) \
	  --reports $(PNR_WORK)/reports/$(PNR_DIRS) \
	  --logs $(PNR_WORK)/logs/$(PNR_DIRS)

# -----------------------------------------------------------------------------
# Netlist check
# -----------------------------------------------------------------------------
# The top-level test runs on the RTL with a recorder bound to the unit, and
# Icarus replays the recorded inputs into the unit netlist, which starts
# from X. Every output must be known on the first cycle out of reset and
# match the recording on every cycle after it.
GATE_TEST     ?= regs
GATE_NETLIST  ?= $(PNR_WORK)/results/$(PNR_DIRS)/6_final.v
GATE_WORK      = $(abspath $(BUILD))/gate/$(UNIT)
GATE_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gate
gate:
	$(PYTHON) syn/gate/gen_gate_bench.py --netlist $(GATE_NETLIST) --design dl_$(UNIT) \
	  --out $(GATE_WORK)
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(GATE_WORK)/top -f dv/top/reduced.f \
	  $(GATE_WORK)/gate_trace.sv --top-module tb_top -o sim > $(GATE_WORK)/build.log 2>&1 || \
	  { tail -40 $(GATE_WORK)/build.log; exit 1; }
	cd $(GATE_WORK) && top/sim $(VRUN_FLAGS) +test=$(GATE_TEST) +root=$(CURDIR) \
	  +regs=$(CURDIR)/sw/dl_regs.h +outdir=. > top.log 2>&1 || { tail -20 top.log; exit 1; }
	iverilog -g2012 -o $(GATE_WORK)/replay $(GATE_WORK)/tb_gate.v $(GATE_NETLIST) $(GATE_CELLS)
	cd $(GATE_WORK) && vvp -n replay | tee replay.log | tail -30
	@grep -q '^PASS tb_gate' $(GATE_WORK)/replay.log
