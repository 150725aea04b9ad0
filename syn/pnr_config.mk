include $(PROJECT_ROOT)/syn/top_config.mk

export SDC_FILE = $(PROJECT_ROOT)/syn/pnr.sdc

export NUM_CORES ?= 3
export PLACE_DENSITY_LB_ADDON = 0.10
export TNS_END_PERCENT = 100

# sub-module builds have a pin on every bit of their ports, so pins go on every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
