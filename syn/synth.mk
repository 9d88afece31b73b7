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
# single run can take several gigabytes at full size. Results land in
# $(SYN_WORK)/reports/asap7/dl_<unit>/$(SYN_BUILD)/summary.txt.
.PHONY: synth synth-summary
synth:
	@for unit in $(SYN_UNITS); do \
	  flock /tmp/dl_synth.lock syn/run_unit.sh $$unit $(SYN_BUILD) $(SYN_WORK) $(SYN_LIMIT) || true; \
	done
	@cat $(SYN_WORK)/reports/asap7/dl_*/$(SYN_BUILD)/summary.txt 2>/dev/null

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
