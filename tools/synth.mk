ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib
# kept out of mapping besides the flow's own list: AND-OR and OR-AND cells that this library makes
# smaller than the cells of the functions they stand in for (AO32x1 against AO22x1, AO332x1 against
# AO222x2 and AO322x2, OA331x1 with no OA321 at all). Given them, the mapper covered smaller
# functions with tied inputs (.A2(n) and .A3(n) on one AND term, 31% of a core's cells), which carry
# transistors for nothing and whose stuck-at faults no pattern can see. The remaining cells of these
# families were used with one net on two terms. Without them no cell has two inputs on one net, for
# 3.0% more core area (netlist_check.py below checks every netlist).
ASAP7_TIED_CELLS := AO32x1_ASAP7* AO32x2_ASAP7* AO33x2_ASAP7* AO221x1_ASAP7* AO221x2_ASAP7* \
  AO222x2_ASAP7* AO322x2_ASAP7* AO331x1_ASAP7* AO331x2_ASAP7* AO332x1_ASAP7* AO332x2_ASAP7* \
  AOI221x1_ASAP7* OA33x2_ASAP7* OA222x2_ASAP7* OA331x1_ASAP7* OA331x2_ASAP7* OA332x1_ASAP7* \
  OA332x2_ASAP7*
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* $(ASAP7_TIED_CELLS)

# every netlist is checked for cells with two inputs on one net and cells whose outputs nothing reads
NETLIST_CHECK = python3 syn/netlist_check.py --liberty $(ASAP7_SLOW_LIBS) --netlist $(1) --report $(2) \
  || { rm -f $(1); exit 1; }

.PRECIOUS: $(BUILD)/syn/%.v

SYNTH_JOBS ?= 8
SYNTH_FILES_pg_core := rtl/core/pg_core.f
SYNTH_PARAMS_pg_core := -G UNIT_OPS=18\'o557757
SYNTH_FILES_pg_engine := rtl/cluster/pg_engine.f
SYNTH_PARAMS_pg_engine := -G NUM_UNITS=$(or $(ENGINE_UNITS),6)

$(BUILD)/syn/%.v: $(RTL_F) syn/pg_core.sdc $(wildcard rtl/*/*.v) tools/synth.mk syn/netlist_check.py
	@mkdir -p $(BUILD)/syn
	gatesyn --top $* $(foreach l,$(ASAP7_SLOW_LIBS),--lib $(l)) \
	  $(foreach c,$(ASAP7_DONT_USE),--dont-use '$(c)') \
	  --sdc syn/pg_core.sdc --same-polarity --threads $(SYNTH_JOBS) $(SYNTH_PARAMS_$*) \
	  -D PG_ASAP7_MACROS --stat $(BUILD)/syn/$*_cells.txt \
	  -f $(SYNTH_FILES_$*) -o $@ > $(BUILD)/syn/$*_synth.log 2>&1 \
	  || { tail -40 $(BUILD)/syn/$*_synth.log; exit 1; }
	@$(call NETLIST_CHECK,$@,$(BUILD)/syn/$*_check.txt)

$(BUILD)/syn/%_timing.txt: $(BUILD)/syn/%.v syn/timing.tcl syn/core_stages.tcl
	NETLIST=$< TOP=$* SDC=syn/pg_core.sdc LIBS="$(ASAP7_SLOW_LIBS)" REPORT=$@ \
	  sta -no_init -exit syn/timing.tcl > $(BUILD)/syn/$*_sta.log 2>&1
	@head -3 $@

# whole cluster at the default build and mix, timed per unit
SYNTH_PARAMS_pg_cluster := $(foreach p,$(PARAMS_default),-G $(p))

$(BUILD)/syn/pg_cluster.v: $(RTL_F) syn/pg_cluster.sdc $(wildcard rtl/*/*.v) tools/synth.mk syn/netlist_check.py
	@mkdir -p $(BUILD)/syn
	gatesyn --top pg_cluster $(foreach l,$(ASAP7_SLOW_LIBS),--lib $(l)) \
	  $(foreach c,$(ASAP7_DONT_USE),--dont-use '$(c)') \
	  --sdc syn/pg_cluster.sdc --same-polarity --threads $(SYNTH_JOBS) $(SYNTH_PARAMS_pg_cluster) \
	  -D PG_ASAP7_MACROS --stat $(BUILD)/syn/pg_cluster_cells.txt \
	  -f $(RTL_F) -o $@ > $(BUILD)/syn/pg_cluster_synth.log 2>&1 \
	  || { tail -40 $(BUILD)/syn/pg_cluster_synth.log; exit 1; }
	@$(call NETLIST_CHECK,$@,$(BUILD)/syn/pg_cluster_check.txt)

$(BUILD)/syn/pg_cluster_report.txt: $(BUILD)/syn/pg_cluster.v syn/pg_cluster.sdc syn/cluster_timing.tcl syn/core_stages.tcl
	NETLIST=$< TOP=pg_cluster SDC=syn/pg_cluster.sdc LIBS="$(ASAP7_SLOW_LIBS)" REPORT=$@.part \
	  sta -no_init -exit syn/cluster_timing.tcl > $(BUILD)/syn/pg_cluster_sta.log 2>&1 \
	  && grep -q '^== worst hold path' $@.part && ! grep -q '^Error' $(BUILD)/syn/pg_cluster_sta.log \
	  || { tail -20 $(BUILD)/syn/pg_cluster_sta.log; exit 1; }
	mv $@.part $@
	@sed -n '/^unit/,/^$$/p' $@

.PHONY: synth
synth: $(BUILD)/syn/pg_cluster_report.txt
