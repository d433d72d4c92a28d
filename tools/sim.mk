# the simulator for the top-level tests; it compiles and runs in one call
SIM_CACHE = $(BUILD)/tb/sim/cache
SIM_RUN = poppy sim --timescale 1ns/1ps --cache $(SIM_CACHE) --top $(1) -f $(2) --seed $(SEED)
SIM_RANDOM_INIT = --two-state=random:$(SEED) --two-state-module $(1)
