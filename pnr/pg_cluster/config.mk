export DESIGN_NAME = pg_cluster
export DESIGN_NICKNAME = pg_cluster
export SDC_FILE = $(PNR_SOURCE)/syn/pg_cluster.sdc

include $(PNR_HOME)/asap7.mk

# whole default cluster only
ifeq ($(PNR_BUILD),default)
include $(PNR_HOME)/pg_cluster/default.mk
endif
