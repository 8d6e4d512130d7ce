# synthesis of one core and of the whole cluster at the default build, timed at the ASAP7 slow corner

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PRECIOUS: $(BUILD)/syn/%.v

SYNTH_JOBS ?= 8
SYNTH_FILES_pg_core := rtl/core/pg_core.f
SYNTH_PARAMS_pg_core := -G UNIT_OPS=18\'o157757
SYNTH_FILES_pg_engine := rtl/cluster/pg_engine.f
SYNTH_PARAMS_pg_engine := -G NUM_UNITS=$(or $(ENGINE_UNITS),6)

$(BUILD)/syn/%.v: $(RTL_F) syn/pg_core.sdc $(wildcard rtl/*/*.v)
	@mkdir -p $(BUILD)/syn
	gatesyn --top $* $(foreach l,$(ASAP7_SLOW_LIBS),--lib $(l)) \
	  $(foreach c,$(ASAP7_DONT_USE),--dont-use '$(c)') \
	  --sdc syn/pg_core.sdc --same-polarity --threads $(SYNTH_JOBS) $(SYNTH_PARAMS_$*) \
	  -D PG_ASAP7_MACROS --stat $(BUILD)/syn/$*_cells.txt \
	  -f $(SYNTH_FILES_$*) -o $@ > $(BUILD)/syn/$*_synth.log 2>&1 \
	  || { tail -40 $(BUILD)/syn/$*_synth.log; exit 1; }

$(BUILD)/syn/%_timing.txt: $(BUILD)/syn/%.v syn/timing.tcl syn/core_stages.tcl
	NETLIST=$< TOP=$* SDC=syn/pg_core.sdc LIBS="$(ASAP7_SLOW_LIBS)" REPORT=$@ \
	  sta -no_init -exit syn/timing.tcl > $(BUILD)/syn/$*_sta.log 2>&1
	@head -3 $@

# whole cluster at the default build and mix, timed per unit
SYNTH_PARAMS_pg_cluster := $(foreach p,$(PARAMS_default),-G $(p))

$(BUILD)/syn/pg_cluster.v: $(RTL_F) syn/pg_cluster.sdc $(wildcard rtl/*/*.v)
	@mkdir -p $(BUILD)/syn
	gatesyn --top pg_cluster $(foreach l,$(ASAP7_SLOW_LIBS),--lib $(l)) \
	  $(foreach c,$(ASAP7_DONT_USE),--dont-use '$(c)') \
	  --sdc syn/pg_cluster.sdc --same-polarity --threads $(SYNTH_JOBS) $(SYNTH_PARAMS_pg_cluster) \
	  -D PG_ASAP7_MACROS --stat $(BUILD)/syn/pg_cluster_cells.txt \
	  -f $(RTL_F) -o $@ > $(BUILD)/syn/pg_cluster_synth.log 2>&1 \
	  || { tail -40 $(BUILD)/syn/pg_cluster_synth.log; exit 1; }

$(BUILD)/syn/pg_cluster_report.txt: $(BUILD)/syn/pg_cluster.v syn/pg_cluster.sdc syn/cluster_timing.tcl syn/core_stages.tcl
	NETLIST=$< TOP=pg_cluster SDC=syn/pg_cluster.sdc LIBS="$(ASAP7_SLOW_LIBS)" REPORT=$@.part \
	  sta -no_init -exit syn/cluster_timing.tcl > $(BUILD)/syn/pg_cluster_sta.log 2>&1 \
	  && grep -q '^== worst hold path' $@.part && ! grep -q '^Error' $(BUILD)/syn/pg_cluster_sta.log \
	  || { tail -20 $(BUILD)/syn/pg_cluster_sta.log; exit 1; }
	mv $@.part $@
	@sed -n '/^unit/,/^$$/p' $@

.PHONY: synth
synth: $(BUILD)/syn/pg_cluster_report.txt
