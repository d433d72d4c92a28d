# accuracy and acquisition targets, memory build under Verilator
TARGETS_OUT = $(BUILD)/targets
TARGETS_SIM = $(TB_OUT)/verilator/mem/V$(TB_TOP_mem) $(TB_VL_RUN_FLAGS)
# records one at a time, with the loop, controller and stage-0 registers read after each, which
# the model comparison needs once stage 0 is enabled
TARGETS_TEST ?= acq_stages
ACQ_CASES ?= 4
ACQ_FIRST ?= 0
ACQ_JOBS ?= 1
# settings of the twin's acquisition run that replace its defaults, as a JSON object
ACQ_TWIN_SETTINGS ?= {}
# block settings of both accuracy records that replace theirs, as a JSON object
ACC_SETTINGS ?= {}
# oracle run of the twin: cal, freq or both (empty for none)
ACQ_ORACLE ?=
# 1 to print where stage 0 and each stage of each attempt end in the twin
ACQ_STAGES ?= 1

# symbols of each steady-state record of the noise budget
BUDGET_SYMBOLS ?= 40000
# records of the count study, a revision whose resampler model runs beside the present one (none
# when empty), and further options of count_study.py (classes, targets, HOLD, pulses)
COUNT_RECORDS ?= 1200
COUNT_BEFORE ?=
COUNT_FLAGS ?=

.PHONY: accuracy acquisition acquisition-twin timing-twin count-study noise-budget

accuracy: $(TB_OUT)/verilator/mem/stamp
	$(PYTHON) dv/model/vn_targets.py accuracy --simulator "$(TARGETS_SIM)" --test $(TARGETS_TEST) \
	  --out $(TARGETS_OUT) --seed $(SEED) --settings '$(ACC_SETTINGS)'

acquisition: $(TB_OUT)/verilator/mem/stamp
	$(PYTHON) dv/model/vn_targets.py acquisition --simulator "$(TARGETS_SIM)" --test $(TARGETS_TEST) \
	  --out $(TARGETS_OUT) --seed $(SEED) --cases $(ACQ_CASES) --first $(ACQ_FIRST) \
	  --jobs $(ACQ_JOBS)

# the staged acquisition in the double-precision twin, resampler output cached per case
acquisition-twin:
	$(PYTHON) dv/model/vn_twin_acq.py --cases $(ACQ_CASES) --first $(ACQ_FIRST) --jobs $(ACQ_JOBS) \
	  --cache $(TARGETS_OUT)/twin_channels --settings '$(ACQ_TWIN_SETTINGS)' $(if $(ACQ_ORACLE),--oracle $(ACQ_ORACLE)) \
	  $(if $(filter 1,$(ACQ_STAGES)),--stages)

# the timing pull-in of the twin on the front end of the acquisition draws: count within one
# symbol of the channel's ratio and no slip
timing-twin:
	$(PYTHON) dv/model/vn_twin_timing.py --cases $(ACQ_CASES) --first $(ACQ_FIRST) --jobs $(ACQ_JOBS)

# symbol count and final sampling point of the model's timing loop with HOLD clear at five targets
# and with HOLD set, on line-pulse records cut next to a whole symbol count and on random records
# at -230 to +230 ppm and 100 to 40,000 symbols, clean, noisy and impaired, with the pull-in rate
# and the detector's S-curve
count-study:
	mkdir -p $(TARGETS_OUT)
	$(PYTHON) dv/model/count_study.py --records $(COUNT_RECORDS) --jobs $(ACQ_JOBS) \
	  $(if $(COUNT_BEFORE),--before $(COUNT_BEFORE)) $(COUNT_FLAGS) --json $(TARGETS_OUT)/count_study.json

# the fixed-point noise budget of the chain in the steady state, each unit against its unrounded
# twin on the same input and against its share of the accuracy target, 16-QAM at 18 dB and 64-QAM
# at 24 dB, on the accuracy channels and on the same channels at 4 samples per symbol with the
# ingest loops on
noise-budget:
	mkdir -p $(TARGETS_OUT)
	$(PYTHON) dv/model/noise_budget.py --symbols $(BUDGET_SYMBOLS) --json $(TARGETS_OUT)/noise_budget.json
