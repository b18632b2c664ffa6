# damage campaign: seeded damaged streams run at the top level, scored against the reference model and ffmpeg

DAMAGE_DIR   := $(BUILD)/damage
DAMAGE_SEED  ?= 1
DAMAGE_COUNT ?= 1000
# three simulations at a time keep the campaign near 4 GB of memory (tools/README.rst)
DAMAGE_SIMS  ?= 3
# the subset runs beside nothing else in CI, at two simulations so that its memory stays well inside the machine's
DAMAGE_CI_SIMS ?= 2

.PHONY: damage-campaign damage-ci

# all streams; prints the figures beside their targets and the misses, and fails on a missed target
damage-campaign: top-refs $(MODEL_BIN)
	SIM="$(DAMAGE_SIM)" dv/damage/campaign.py --seed $(DAMAGE_SEED) --count $(DAMAGE_COUNT) --out $(DAMAGE_DIR) --sims $(DAMAGE_SIMS) \
	  --name campaign

# the first five streams of each damage kind of the same draw, for CI; a miss listed as damage/ci does not fail
damage-ci: top-refs $(MODEL_BIN)
	SIM="$(DAMAGE_SIM)" dv/damage/campaign.py --seed $(DAMAGE_SEED) --count $(DAMAGE_COUNT) --out $(DAMAGE_DIR)-ci \
	  --sims $(DAMAGE_CI_SIMS) --per-kind 5 --name ci --known damage/ci
