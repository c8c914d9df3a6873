# Simulator options for the test Makefiles

# Seed the run with $(1)
SIM_SEED_OPTS = --seed $(1)

# Run the modules $(2) in two states from a random start drawn with seed $(1)
SIM_RANDOM_START_OPTS = --two-state=random:$(1) $(addprefix --two-state-module ,$(2))
