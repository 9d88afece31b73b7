# =============================================================================
# synth.mk : per-unit ASAP7 synthesis and timing targets
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SYN_UNITS   := ingress ted interp mimo err grad foe cpr frame demap mon csr
SYN_BUILD   ?= reduced
SYN_LIMIT   ?= 3600
SYN_WORK     = $(BUILD)/syn

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# Units run one after another, and each holds the synthesis lock, because a
# single run can take several gigabytes at full size. dl_cpr is built bottom
# up from its parts (synth-cpr-parts), because the whole unit does not map
# within the limit. Results land in
# $(SYN_WORK)/reports/asap7/dl_<unit>/$(SYN_BUILD)/summary.txt, and the
# target fails if a unit has no summary, a failing endpoint or a negative
# worst slack.
.PHONY: synth synth-summary synth-check
synth:
	@status=0; \
	for unit in $(filter-out cpr,$(SYN_UNITS)); do \
	  flock /tmp/dl_synth.lock syn/run_unit.sh $$unit $(SYN_BUILD) $(SYN_WORK) $(SYN_LIMIT) || status=1; \
	done; \
	syn/top/run_top.sh cpr $(SYN_BUILD) $(SYN_WORK) $(SYN_LIMIT) || status=1; \
	$(MAKE) --no-print-directory synth-check || status=1; \
	exit $$status

synth-check:
	@status=0; \
	for unit in $(SYN_UNITS); do \
	  summary=$(SYN_WORK)/reports/asap7/dl_$$unit/$(SYN_BUILD)/summary.txt; \
	  if [ ! -f $$summary ]; then echo "dl_$$unit: no summary"; status=1; continue; fi; \
	  cat $$summary; \
	  awk '{for (i = 1; i < NF; i++) { if ($$i == "slack_ps") slack = $$(i + 1); if ($$i == "failing") failing = $$(i + 1) }} \
	       END {exit !(slack != "" && slack + 0 >= 0 && failing == "0")}' $$summary \
	    || { echo "dl_$$unit: misses timing or has no slack"; status=1; }; \
	done; \
	exit $$status

synth-summary:
	@cat $(SYN_WORK)/reports/asap7/dl_*/$(SYN_BUILD)/summary.txt 2>/dev/null

# Bottom-up builds: the glue is synthesized over the part stubs and linked
# with the part netlists of the same build for flat timing. The parts of
# dl_top are the unit netlists of make synth, and those of dl_cpr are
# synthesized first. The script takes the lock for each step itself.
.PHONY: synth-top synth-cpr-parts
synth-top:
	syn/top/run_top.sh top $(SYN_BUILD) $(SYN_WORK) $(SYN_LIMIT)

synth-cpr-parts:
	syn/top/run_top.sh cpr $(SYN_BUILD) $(SYN_WORK) $(SYN_LIMIT)

synth-%:
	flock /tmp/dl_synth.lock syn/run_unit.sh $* $(SYN_BUILD) $(SYN_WORK) $(SYN_LIMIT)

# -----------------------------------------------------------------------------
# Unit outputs without a flop
# -----------------------------------------------------------------------------
# The boundary budgets of constraints.sdc hold only for outputs that leave a
# flop. Each unit is read at RTL with the RAM models and the latch model of the
# clock gate, and syn/unit_outputs.ys lists every output bit that is driven
# by logic or straight from an input. The target fails if any unit has one
# or if a unit could not be read.
OUTPUT_UNITS    ?= $(SYN_UNITS)
OUTPUT_WORK      = $(abspath $(BUILD))/syn/outputs/$(SYN_BUILD)
OUTPUT_MEM_GB   ?= 3
OUTPUT_DEFINES   = $(if $(filter reduced,$(SYN_BUILD)),-D DL_REDUCED,$(if $(filter slice,$(SYN_BUILD)),-D DL_SLICE))

.PHONY: unit-outputs
unit-outputs:
	@mkdir -p $(OUTPUT_WORK)
	@rm -f $(OUTPUT_WORK)/summary.txt
	@status=0; \
	for unit in $(OUTPUT_UNITS); do \
	  dir=$(OUTPUT_WORK)/dl_$$unit; rm -rf $$dir; mkdir -p $$dir; \
	  lists="rtl/dl_common.f $$(sed -n 's/^UNIT_LISTS *= *//p' syn/$$unit/config.mk)"; \
	  files=$$(cat $$lists | sed 's|^|$(CURDIR)/|' | tr '\n' ' '); \
	  ( cd $$dir && prlimit --as=$$(( $(OUTPUT_MEM_GB) * 1024 * 1024 * 1024 )) \
	    $(YOSYS) -q -m slang -l yosys.log \
	    -p "read_slang -D SYNTHESIS $(OUTPUT_DEFINES) --compat=vcs --ignore-assertions \
	        --allow-toplevel-iface-ports --unroll-limit 1000000 $$files --top dl_$$unit; \
	        script $(CURDIR)/syn/unit_outputs.ys" > /dev/null 2>&1 ); \
	  if [ ! -f $$dir/logic_outputs.txt ]; then \
	    echo "dl_$$unit: not checked, see $$dir/yosys.log" | tee -a $(OUTPUT_WORK)/summary.txt; \
	    status=1; continue; \
	  fi; \
	  ports=$$(sed 's|^[^/]*/||; s/\[[0-9]*\]$$//' $$dir/logic_outputs.txt | sort | uniq -c | awk '{printf " %s (%s)", $$2, $$1}'); \
	  sources=$$(sed 's|^[^/]*/||; s/\[[0-9]*\]$$//' $$dir/logic_sources.txt | sort -u | tr '\n' ' '); \
	  if [ -n "$$ports" ]; then \
	    echo "dl_$$unit: outputs without a flop:$$ports; from inputs: $$sources" | tee -a $(OUTPUT_WORK)/summary.txt; \
	    status=1; \
	  else \
	    echo "dl_$$unit: every output leaves a flop" | tee -a $(OUTPUT_WORK)/summary.txt; \
	  fi; \
	done; \
	exit $$status
