SIM_COMMAND := poppy

# $(call sim_run,FILE_LISTS,TOP,SEED,DEFINES_AND_PLUSARGS,RANDOM_INIT_MODULE,MODEL_FOLDER)
# with RANDOM_INIT_MODULE set, that module and everything below it start from random two-state values.
# With MODEL_FOLDER set, the compiled model is kept there, and a later run with the same sources, defines
# and options loads it instead of compiling again. Plusargs and the seed are not part of the model. The
# simulator checks the sources before it loads a kept model and writes a new one by renaming, so runs
# may share the folder. poppy keeps no model of a build with C sources (DPI-C), so those compile at every
# run. At the maximal build it wrote a .slow mark beside the kept image and compiled again at every run.
sim_run = poppy sim $(foreach list,$(1),-f $(list)) --timescale 1ns/1ps --top $(2) --seed $(3) $(4) \
  $(if $(5),--two-state=random:$(3) --two-state-module $(5)) $(if $(6),--cache $(6))
SIM_BUILD_ERROR_PATTERN := ^([^ ]+:[0-9]+|poppy): error:
# a failed check in a run's log: an $error, a $fatal or a failed assertion
SIM_CHECK_PATTERN := ^(ERROR|FATAL): [^ ]+:[0-9]+:
# the simulator's own faults, also those it mends by starting the run anew, and a memory file that
# it could not open, which it only warns of
SIM_NO_VERDICT_PATTERN := ^poppy: .*internal fault|^[^ ]+:[0-9]+: warning: .*Unable to open
export SIM_CHECK_PATTERN SIM_NO_VERDICT_PATTERN

# specify blocks of cell models off
SIM_NO_SPECIFY := -nospecify
