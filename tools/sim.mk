# simulator command lines used by dv/dv.mk

SIM_COMMAND := poppy

# $(call sim_run,FILE_LISTS,TOP,SEED,DEFINES_AND_PLUSARGS,RANDOM_INIT_MODULE)
# With RANDOM_INIT_MODULE set, that module and everything below it start from random two-state values.
sim_run = poppy sim $(foreach list,$(1),-f $(list)) --timescale 1ns/1ps --top $(2) --seed $(3) $(4) \
  $(if $(5),--two-state=random:$(3) --two-state-module $(5))
SIM_BUILD_ERROR_PATTERN := ^([^ ]+:[0-9]+|poppy): error:
