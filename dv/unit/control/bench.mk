TOPLEVEL := hdp_control_tb
SOURCES := dv/unit/control/hdp_control.f
CONTROL_CHANNELS ?= 4
export CONTROL_CHANNELS
PARAMETERS := NUM_CHANNELS=$(CONTROL_CHANNELS)
# Each channel count builds in a folder of its own.
BENCH_OUT = $(BUILD)/sim/$(SIM)$(if $(LINE_COVERAGE),-coverage)/unit-control-$(CONTROL_CHANNELS)ch
