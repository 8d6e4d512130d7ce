PNR_EXE := $(shell command -v laypnr)
PNR_JOBS ?= 4
PNR_STAGE ?= finish
PNR_BLOCKS ?= pg_core pg_cluster

# the whole default cluster takes 10 GB of memory and from a quarter of an hour to
# an hour and a half, depending on the machine,
# so the cluster is laid out at the minimal build, synthesized by the same
# recipe in a folder of its own. PNR_CLUSTER_BUILD=default takes the whole
# cluster, which also reads pnr/pg_cluster/default.mk.
PNR_CLUSTER_BUILD ?= minimal
pnr_build = $(if $(filter pg_cluster,$(1)),$(PNR_CLUSTER_BUILD),default)
pnr_name = $(1)$(if $(filter default,$(call pnr_build,$(1))),,-$(call pnr_build,$(1)))
pnr_syn = $(if $(filter default,$(call pnr_build,$(1))),$(BUILD)/syn,$(BUILD)/$(call pnr_build,$(1))/syn)
pnr_work = $(BUILD)/pnr/$(call pnr_name,$(1))
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base

.PHONY: pnr-force
pnr-force:

$(BUILD)/%/syn/pg_cluster.v: pnr-force
	$(MAKE) BUILD=$(BUILD)/$* SYNTH_PARAMS_pg_cluster="$(foreach p,$(PARAMS_$*),-G $(p))" $@

# port delays count from virtual clocks, which follow the clock tree from the
# placement on: the hook sets this in the placed design that the later steps
# read. A second hook checks the routed wires for opens before the final report.
# A new netlist, constraint file or layout setting starts the flow over: every
# later stage of the old one is removed, because the flow is told that its
# synthesis results are up to date.
# The flow's GDS merge depends on its phony check-klayout, which would merge
# the finished layout again at every call, so that check is marked as done.
define pnr_block
$(call pnr_results,$(1))/1_2_yosys.v: $(call pnr_syn,$(1))/$(1).v syn/$(1).sdc pnr/asap7.mk \
  $(wildcard pnr/$(1)/config.mk pnr/$(1)/$(call pnr_build,$(1)).mk)
	rm -rf $(call pnr_work,$(1))
	mkdir -p $(call pnr_results,$(1))
	cp syn/$(1).sdc $(call pnr_results,$(1))/1_2_yosys.sdc
	cp $(call pnr_syn,$(1))/$(1).v $$@

.PHONY: pnr-$(1)
pnr-$(1): $(call pnr_results,$(1))/1_2_yosys.v
	cd $(call pnr_work,$(1)) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  WORK_HOME=$(CURDIR)/$(call pnr_work,$(1)) DESIGN_CONFIG=$(CURDIR)/pnr/$(1)/config.mk \
	  PNR_HOME=$(CURDIR)/pnr PNR_SOURCE=$(CURDIR) PNR_BUILD=$(call pnr_build,$(1)) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_JOBS) DONT_USE_CELLS="$(ASAP7_DONT_USE)" \
	  POST_DETAIL_PLACE_TCL=$(CURDIR)/tools/pnr_port_clocks.tcl \
	  PRE_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_wiring.tcl \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(call pnr_results,$(1))/1_2_yosys.v \
	  -o $(CURDIR)/$(call pnr_results,$(1))/1_2_yosys.v \
	  -o $(CURDIR)/$(call pnr_results,$(1))/1_2_yosys.sdc -o check-klayout \
	  $(PNR_STAGE) > $(CURDIR)/$(call pnr_work,$(1))/flow.log 2>&1 \
	  || { tail -30 $(CURDIR)/$(call pnr_work,$(1))/flow.log; exit 1; }
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call pnr_block,$(block))))

# gate-level runs of the synthesized default cluster, with the platform's cell models
GATE_BUILD := $(BUILD)/gate
GATE_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_FLAGS = $(SIM_NO_SPECIFY)

$(GATE_BUILD)/netlist.f: $(BUILD)/syn/pg_cluster.v
	@mkdir -p $(@D)
	printf '%s\n' $(GATE_CELL_MODELS) rtl/ram/fakeram7_2048x39.v rtl/ram/fakeram7_256x256.v $< > $@

# every register starts unknown, as the cell models leave it
.PHONY: gate-smoke gate-reset
gate-smoke gate-reset: gate-%: $(GATE_BUILD)/netlist.f
	@test_name=$(if $(filter smoke,$*),smoke,reset_known); \
	if $(call sim_run,dv/tb/tb_gate.f $(GATE_BUILD)/netlist.f,$(DV_TOP),1,$(GATE_SIM_FLAGS) +TEST=$$test_name +SEED=1,,) \
	  > $(GATE_BUILD)/$*.log 2>&1 && grep -Eq '^[0-9]+ passed, 0 failed' $(GATE_BUILD)/$*.log; \
	then echo "gate $*: pass, $$(grep -E '^[0-9]+ passed' $(GATE_BUILD)/$*.log)"; \
	else tail -20 $(GATE_BUILD)/$*.log; echo "gate $*: FAIL, log $(GATE_BUILD)/$*.log"; exit 1; fi

# equivalence of each routed netlist with its RTL, the RAM macros compared at their pins
EQ_JOBS ?= 4
EQ_WALL ?= 3600
EQ_FILES_pg_core := rtl/core/pg_core.f
EQ_PARAMS_pg_core := -G UNIT_OPS=18\'o557757
EQ_FILES_pg_cluster := $(RTL_F)
EQ_PARAMS_pg_cluster := $(foreach p,$(PARAMS_$(PNR_CLUSTER_BUILD)),-G $(p))

# each proof is guided by the inner stages of the block's synthesis. The recipe
# of make synth-core or of the cluster's build runs again with --stages in a
# folder of its own, and its netlist must equal the one that was laid out, byte
# for byte. Without them the minimal cluster's first step left the multiply
# stage of its core undecided after an hour.
EQ_HINTS := pg_core pg_cluster
EQ_STAGES_BUILD := $(BUILD)/eq/stages
eq_stages = $(EQ_STAGES_BUILD)/$(call pnr_build,$(1))

$(call eq_stages,pg_core)/syn/pg_core.v: pnr-force
	$(MAKE) BUILD=$(call eq_stages,pg_core) \
	  SYNTH_PARAMS_pg_core="$(SYNTH_PARAMS_pg_core) --stages $(CURDIR)/$(call eq_stages,pg_core)/pg_core_stages" $@
	cmp $@ $(call pnr_syn,pg_core)/pg_core.v

$(call eq_stages,pg_cluster)/syn/pg_cluster.v: pnr-force
	$(MAKE) BUILD=$(call eq_stages,pg_cluster) \
	  SYNTH_PARAMS_pg_cluster="$(foreach p,$(PARAMS_$(PNR_CLUSTER_BUILD)),-G $(p)) --stages $(CURDIR)/$(call eq_stages,pg_cluster)/pg_cluster_stages" $@
	cmp $@ $(call pnr_syn,pg_cluster)/pg_cluster.v

define eq_block
.PHONY: pnr-equiv-$(1)
pnr-equiv-$(1): $(if $(filter $(1),$(EQ_HINTS)),$(call eq_stages,$(1))/syn/$(1).v)
	rm -rf $(BUILD)/eq/$(1) && mkdir -p $(BUILD)/eq/$(1)/in
	$(if $(filter $(1),$(EQ_HINTS)),cp -r $(call eq_stages,$(1))/$(1)_stages $(BUILD)/eq/$(1)/in/stages)
	gatesyn ref --top $(1) $(foreach l,$(filter %fakeram7_2048x39.lib %fakeram7_256x256.lib,$(ASAP7_SLOW_LIBS)),--lib $(l)) \
	  $(EQ_PARAMS_$(1)) -D PG_ASAP7_MACROS --findings $(BUILD)/eq/$(1)/ref.findings \
	  -f $(EQ_FILES_$(1)) -o $(BUILD)/eq/$(1)/in/ref.v > $(BUILD)/eq/$(1)/ref.log 2>&1 \
	  || { tail -20 $(BUILD)/eq/$(1)/ref.log; exit 1; }
	cp $(call pnr_results,$(1))/$(if $(filter $(1),$(EQ_TWO_STEP)),1_2_yosys.v,6_final.v) $(BUILD)/eq/$(1)/in/net.v
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(1)'" \
	  "verilog_design2_top: '$(1)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(ASAP7_SLOW_LIBS),'$(l)'))]" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: [$(EQ_CLOCKS_$(1))]" \
	  $(EQ_EXTRA_$(1)) \
	  "threads: $(EQ_JOBS)" \
	  "budget_wall_s: $(EQ_WALL)" \
	  "report_json: 'report.json'" \
	  "log_file: 'eqcheck.log'" \
	  $(if $(filter $(1),$(EQ_HINTS)),"hints: ['in/stages']") > $(BUILD)/eq/$(1)/job.yaml
	cd $(BUILD)/eq/$(1) && /usr/bin/time -f 'elapsed %e s' eqcheck --config job.yaml > result.txt 2>&1; \
	  status=$$$$?; tail -5 result.txt; echo "equivalence $(1): exit $$$$status"; exit $$$$status
	$(if $(filter $(1),$(EQ_TWO_STEP)),$(call eq_route_step,$(1)))
endef

# second step of a block proved in two: the netlist that was laid out against the routed one
define eq_route_step
rm -rf $(BUILD)/eq/$(1)/route && mkdir -p $(BUILD)/eq/$(1)/route/in
	cp $(call pnr_results,$(1))/1_2_yosys.v $(BUILD)/eq/$(1)/route/in/syn.v
	cp $(call pnr_results,$(1))/6_final.v $(BUILD)/eq/$(1)/route/in/net.v
	printf '%s\n' \
	  "input_paths:" \
	  "  - 'in/syn.v'" \
	  "  - 'in/net.v'" \
	  "verilog_design1_top: '$(1)'" \
	  "verilog_design2_top: '$(1)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(ASAP7_SLOW_LIBS),'$(l)'))]" \
	  "mode: replace" \
	  "clock: [$(EQ_CLOCKS_$(1))]" \
	  $(EQ_EXTRA_$(1)) \
	  "threads: $(EQ_JOBS)" \
	  "budget_wall_s: $(EQ_WALL)" \
	  "report_json: 'report.json'" \
	  "log_file: 'eqcheck.log'" > $(BUILD)/eq/$(1)/route/job.yaml
	cd $(BUILD)/eq/$(1)/route && /usr/bin/time -f 'elapsed %e s' eqcheck --config job.yaml > result.txt 2>&1; \
	  status=$$$$?; tail -5 result.txt; echo "equivalence $(1), routed against laid-out netlist: exit $$$$status"; exit $$$$status
endef

comma := ,
EQ_CLOCKS_pg_core := 'clk'
EQ_CLOCKS_pg_cluster := 'clk', 'jtag_tck'
# two clocks: the glitch and crossing guards are off, so the TAP crossing is not judged here.
# The cluster is compared from the reset of both domains: the debug crossing's posted flag
# is cleared only by jtag_trst_n through an unreset synchronizer, and from a free power-up
# state eqcheck gave no answer (exit 2 after 25 minutes, no relation between the registers).
# From the reset the routed netlist against the RTL still got no answer within an hour, so the
# cluster is proved in two steps: the RTL against the netlist that was laid out, then that
# netlist against the routed one.
EQ_TWO_STEP := pg_cluster
EQ_EXTRA_pg_cluster := "control_rule: off" "reset: {jtag_trst_n: 0, rst_n: 0}" "reset_cycles: 4"
$(foreach block,$(PNR_BLOCKS),$(eval $(call eq_block,$(block))))
