# =============================================================================
# pnr.mk : ASAP7 layout of the reduced build
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
# make pnr lays out every unit of the reduced build on its own, smallest
# first, from the unit netlist of make synth. UNIT=<unit> on the command line
# lays out that unit alone. dl_top is not laid out whole (README).
PNR_UNITS   ?= $(if $(filter command line,$(origin UNIT)),$(UNIT),csr mon ted frame demap err foe ingress interp mimo grad cpr)
UNIT        ?= csr
PNR_CORES   ?= $(shell nproc)
PNR_MEM_GB  ?= 20
PNR_LIMIT   ?= 43200
PNR_WORK     = $(abspath $(BUILD))/pnr
PNR_CONFIG   = $(abspath syn/pnr/config.mk)
PNR_NETLIST  = $(abspath $(BUILD))/syn/results/asap7/dl_$(UNIT)/reduced/1_2_yosys.v
PNR_FLOW     = make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$(UNIT) \
               WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) PNR_NETLIST=$(PNR_NETLIST)
PNR_DIRS     = asap7/dl_$(UNIT)/reduced

# A stopped run resumes from a saved stage through the flow's do- targets,
# for example from global route with the list below.
PNR_RESUME_ROUTE = do-5_2_route do-5_3_fillcell do-5_route do-5_route.sdc do-finish
PNR_TARGETS     ?= finish

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# Every unit is laid out and judged even if an earlier one fails, and the
# target fails if any unit misses. The verdict of each unit is collected in
# $(PNR_WORK)/summary.txt.
.PHONY: pnr pnr-unit pnr-report
pnr:
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/summary.txt
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	  verdict=$(PNR_WORK)/reports/asap7/dl_$$unit/reduced/pnr_verdict.txt; \
	  if [ -f $$verdict ]; then cat $$verdict >> $(PNR_WORK)/summary.txt; \
	  else echo "dl_$$unit fail: no verdict" >> $(PNR_WORK)/summary.txt; fi; \
	done; \
	echo "pnr summary ($(PNR_WORK)/summary.txt):"; \
	cat $(PNR_WORK)/summary.txt; \
	exit $$status

# The lock is the one the synthesis targets hold, so one synthesis or layout
# run is on the machine at a time, because a routed unit of 60,000 cells
# takes 18 GB. The address space of every process of the run is capped, the
# run is stopped after PNR_LIMIT seconds, and the wall time and peak memory
# close pnr_run.log. The peak is the larger of the timer's figure and the
# sampled sum over the process tree. The layout starts from the netlist of
# make synth, which must be newer than every RTL file. The report and the
# verdict are written whether or not the flow finished.
PNR_LOG_DIR    = $(PNR_WORK)/logs/$(PNR_DIRS)
PNR_REPORT_DIR = $(PNR_WORK)/reports/$(PNR_DIRS)

pnr-unit:
	@mkdir -p $(PNR_LOG_DIR) $(PNR_REPORT_DIR)
	@rm -f $(PNR_REPORT_DIR)/pnr_verdict.txt $(PNR_REPORT_DIR)/pnr_summary.txt
	@if [ ! -f $(PNR_NETLIST) ]; then \
	  echo "dl_$(UNIT) fail: no synthesis netlist $(PNR_NETLIST), run make synth" \
	    | tee $(PNR_REPORT_DIR)/pnr_verdict.txt; exit 1; \
	fi; \
	newer=$$(find rtl -type f -newer $(PNR_NETLIST) | head -1); \
	if [ -n "$$newer" ]; then \
	  echo "dl_$(UNIT) fail: synthesis netlist older than $$newer, run make synth" \
	    | tee $(PNR_REPORT_DIR)/pnr_verdict.txt; exit 1; \
	fi
	@status=0; \
	flock /tmp/dl_synth.lock syn/peak_rss.sh $(PNR_LOG_DIR)/pnr_rss.txt \
	  /usr/bin/time -v -o $(PNR_LOG_DIR)/pnr_time.txt timeout $(PNR_LIMIT) \
	  prlimit --as=$$(( $(PNR_MEM_GB) * 1024 * 1024 * 1024 )) nice -n 10 \
	  $(PNR_FLOW) $(PNR_TARGETS) > $(PNR_LOG_DIR)/pnr_run.log 2>&1 || status=$$?; \
	peak=$$(awk -F': ' '/Maximum resident set size/ {print int($$2 / 1024)}' $(PNR_LOG_DIR)/pnr_time.txt); \
	sampled=$$(cat $(PNR_LOG_DIR)/pnr_rss.txt 2>/dev/null || echo 0); \
	[ "$${peak:-0}" -ge "$$sampled" ] || peak=$$sampled; \
	wall=$$(awk -F'): ' '/Elapsed \(wall clock\)/ {print $$2}' $(PNR_LOG_DIR)/pnr_time.txt); \
	echo "pnr: wall time $$wall, peak memory $$peak MB, exit status $$status" \
	  | tee -a $(PNR_LOG_DIR)/pnr_run.log; \
	cat $(PNR_LOG_DIR)/pnr_time.txt >> $(PNR_LOG_DIR)/pnr_run.log; \
	$(MAKE) --no-print-directory pnr-report UNIT=$(UNIT) PNR_STATUS=$$status \
	  "PNR_RUN=wall time $$wall, peak memory $$peak MB" || status=1; \
	exit $$status

PNR_STATUS ?= 0
PNR_RUN    ?=
pnr-report:
	$(PYTHON) syn/pnr/report.py --flow "$(PNR_FLOW)" --design dl_$(UNIT) \
	  --flow-status $(PNR_STATUS) --run "$(PNR_RUN)" \
	  --results $(PNR_WORK)/results/$(PNR_DIRS) \
	  --reports $(PNR_REPORT_DIR) \
	  --logs $(PNR_LOG_DIR)

# -----------------------------------------------------------------------------
# Netlist check
# -----------------------------------------------------------------------------
# The top-level test runs on the RTL with a recorder bound to the unit, and
# Icarus replays the recorded inputs into the unit netlist. Every output must
# be known on the first cycle out of reset and match the recording on every
# cycle after it. make gate checks the layout netlist of UNIT. make
# gate-units checks the synthesis netlists of every unit in GATE_UNITS
# against one recording, in four steps that can also be run alone, so that
# only gate-units-build takes a build slot.
#
# The netlist starts from X, and every flop and latch output is held at 0
# through reset in one replay and at 1 in a second. Synthesis folds a
# synchronous reset into the next-state logic, sometimes over the flop's own
# output, and that form clears the flop in silicon but keeps an X in
# simulation. A flop that the reset does not clear keeps the held value, so
# one of the two replays shows it.
GATE_TEST     ?= regs
GATE_NETLIST  ?= $(PNR_WORK)/results/$(PNR_DIRS)/6_final.v
GATE_WORK      = $(abspath $(BUILD))/gate/$(UNIT)
GATE_UNITS    ?= $(SYN_UNITS)
GATE_ALL_WORK  = $(abspath $(BUILD))/gate/units
GATE_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
                 $(wildcard rtl/common/asap7/*.sv)
GATE_REPLAY    = iverilog -g2012 -s tb_gate -o $(1)/replay $(1)/tb_gate.v $(2) $(GATE_CELLS) && \
                 cd $(1) && vvp -n replay +hold=0 > replay_hold0.log 2>&1; vvp -n replay +hold=1 > replay_hold1.log 2>&1; \
                 grep -E '^(MISMATCH|UNKNOWN|FAIL|PASS|gate replay)' $(1)/replay_hold0.log $(1)/replay_hold1.log; \
                 grep -q '^PASS tb_gate' $(1)/replay_hold0.log && grep -q '^PASS tb_gate' $(1)/replay_hold1.log

.PHONY: gate gate-units gate-units-bench gate-units-build gate-units-record gate-units-replay
gate:
	$(PYTHON) syn/gate/gen_gate_bench.py --netlist $(GATE_NETLIST) --design dl_$(UNIT) \
	  --out $(GATE_WORK)
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(GATE_WORK)/top -f dv/top/reduced.f \
	  $(GATE_WORK)/gate_trace.sv --top-module tb_top -o sim > $(GATE_WORK)/build.log 2>&1 || \
	  { tail -40 $(GATE_WORK)/build.log; exit 1; }
	cd $(GATE_WORK) && top/sim $(VRUN_FLAGS) +test=$(GATE_TEST) +root=$(CURDIR) \
	  +regs=$(CURDIR)/sw/dl_regs.h +outdir=. > top.log 2>&1 || { tail -20 top.log; exit 1; }
	$(call GATE_REPLAY,$(GATE_WORK),$(GATE_NETLIST))

gate-units: gate-units-bench gate-units-build gate-units-record gate-units-replay

gate-units-bench:
	for unit in $(GATE_UNITS); do \
	  $(PYTHON) syn/gate/gen_gate_bench.py --design dl_$$unit --out $(GATE_ALL_WORK)/$$unit \
	    --netlist $(SYN_WORK)/results/asap7/dl_$$unit/$(SYN_BUILD)/1_2_yosys.v || exit 1; \
	done

gate-units-build:
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(GATE_ALL_WORK)/top -f dv/top/reduced.f \
	  $(foreach unit,$(GATE_UNITS),$(GATE_ALL_WORK)/$(unit)/gate_trace.sv) \
	  --top-module tb_top -o sim > $(GATE_ALL_WORK)/build.log 2>&1 || \
	  { tail -40 $(GATE_ALL_WORK)/build.log; exit 1; }

gate-units-record:
	cd $(GATE_ALL_WORK) && top/sim $(VRUN_FLAGS) +test=$(GATE_TEST) +root=$(CURDIR) \
	  +regs=$(CURDIR)/sw/dl_regs.h +outdir=. > top.log 2>&1 || { tail -20 top.log; exit 1; }

# Every unit is replayed even if an earlier one fails, and the target then
# fails.
gate-units-replay:
	@status=0; \
	for unit in $(GATE_UNITS); do \
	  echo "dl_$$unit"; \
	  ( $(call GATE_REPLAY,$(GATE_ALL_WORK)/$$unit,$(SYN_WORK)/results/asap7/dl_$$unit/$(SYN_BUILD)/1_2_yosys.v) ) \
	    || status=1; \
	done; \
	exit $$status
