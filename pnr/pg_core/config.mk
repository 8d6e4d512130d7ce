export DESIGN_NAME = pg_core
export DESIGN_NICKNAME = pg_core
export SDC_FILE = $(PNR_SOURCE)/syn/pg_core.sdc

include $(PNR_HOME)/asap7.mk
