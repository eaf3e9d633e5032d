# simulator
# dv/run_tests.py fills in the fields of one test. One thread a run keeps a seed
# repeatable, and the runner already runs one test per core. The first row of a
# design compiles into {cache}, and the other rows of that design start from a
# copy of it. A design of one row compiles with one build thread, which costs no
# more processor time but leaves too little in the cache for other rows.
SIM_CMD = poppy sim --threads 1 --cache {cache} -f {filelist} --top {top} --seed {seed} \
	{options} {plusargs}
SIM_ALONE_CMD = poppy sim --threads 1 --build-threads 1 -f {filelist} --top {top} --seed {seed} \
	{options} {plusargs}
SIM_RANDOM_STATE = --two-state=random:{seed} --two-state-module {module}

# synthesis lint
# macros are declared by their simulation models, which are trusted and kept as black boxes
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --threads $(JOBS) \
	$(addprefix --ours ,$(MACRO_MODEL_FILES)) \
	$(addprefix --blackbox ,$(MACRO_NAMES)) \
	-f $(RTL_FILELIST)

# synthesis, slow corner
# the cell libraries come first because the first library sets the time unit
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_REGISTER_CELLS = DFF* SDF* DHL* DLL*
SYNTH_MACRO_CELLS = fakeram*

# modules whose instances get a row of cells, registers, macros and slack
SYNTH_REPORT_MODULES = dmt_sequencer dmt_seq_slot dmt_key_builder dmt_em_engine dmt_acl_engine \
	dmt_lpm_engine dmt_lpm_level dmt_update_engine dmt_upd_command dmt_em_update dmt_upd_router \
	dmt_acl_update dmt_lpm_update dmt_buddy_alloc dmt_bundle_ctrl dmt_cmd_rx dmt_cpl_tx dmt_csr

# the script takes its settings from the environment; the unit runs below pass
# their own top, constraints and folder
SYNTH_ENV = SYNTH_FILELIST='$(RTL_FILELIST)' SYNTH_THREADS='$(JOBS)' SYNTH_RESET=rst_n \
	SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_REPORT_MODULES='$(SYNTH_REPORT_MODULES)'
SYNTH_CMD = $(SYNTH_ENV) SYNTH_TOP=$(TOP) SYNTH_SDC=$(SDC) SYNTH_OUT_DIR=$(SYNTH_DIR) \
	gatesyn tools/synth.tcl
SYNTH_INSTANCES_CMD = $(PYTHON) tools/synth_instances.py \
	--registers $(foreach cell,$(SYNTH_REGISTER_CELLS),'$(cell)') \
	--macros $(foreach cell,$(SYNTH_MACRO_CELLS),'$(cell)') \
	--modules $(SYNTH_REPORT_MODULES)
SYNTH_INSTANCES = $(SYNTH_INSTANCES_CMD) --dir $(SYNTH_DIR) --top $(TOP) --log $(SYNTH_DIR)/synth.log \
	| tee $(SYNTH_DIR)/$(TOP).by_instance
# FLOW-040 gives cells, area and slack and must say the clock is met; FLOW-042
# means the clock was out of reach, FLOW-044 that it was missed by a little
SYNTH_REPORT = { grep -h 'FLOW-04[0246]' $(SYNTH_DIR)/synth.log || true; } && $(SYNTH_INSTANCES)
SYNTH_TIMING_CHECK = grep -q 'FLOW-040.*is met' $(SYNTH_DIR)/synth.log && \
	! grep -q 'FLOW-04[24]' $(SYNTH_DIR)/synth.log

# one unit alone at full size, under the clock and port delays of the top;
# UNIT_PARAMETERS gives its parameters as name=value words
UNIT ?=
UNIT_PARAMETERS ?=
UNIT_DIR = $(BUILD_DIR)/synth_unit/$(UNIT)

.PHONY: synth-unit
synth-unit:
	@test -n '$(UNIT)' || { echo "synth-unit: name the module, as in UNIT=dmt_lpm_engine" >&2; exit 1; }
	@mkdir -p $(UNIT_DIR)
	sed -e '/^current_design/d' $(SDC) > $(UNIT_DIR)/$(UNIT).sdc
	$(SYNTH_ENV) SYNTH_TOP=$(UNIT) SYNTH_SDC=$(UNIT_DIR)/$(UNIT).sdc SYNTH_OUT_DIR=$(UNIT_DIR) \
	  SYNTH_PARAMETERS='$(UNIT_PARAMETERS)' gatesyn tools/synth.tcl 2>&1 | tee $(UNIT_DIR)/synth.log
	@grep -h 'FLOW-04[0246]' $(UNIT_DIR)/synth.log || true
	@$(SYNTH_INSTANCES_CMD) --dir $(UNIT_DIR) --top $(UNIT) --log $(UNIT_DIR)/synth.log \
	  | tee $(UNIT_DIR)/$(UNIT).by_instance

# paths through one unit synthesized as in synth-unit; PATHS holds FROM:TO words
# of port names, where an empty side stands for every register of the unit
PATHS ?=
PATHS_DIR ?= $(BUILD_DIR)/synth_paths/$(UNIT)

.PHONY: synth-paths
synth-paths:
	@test -n '$(UNIT)' -a -n '$(PATHS)' || { echo "synth-paths: name the module and the paths, as in UNIT=dmt_csr PATHS=upd_csr_occupancy:" >&2; exit 1; }
	@mkdir -p $(PATHS_DIR)
	sed -e '/^current_design/d' $(SDC) > $(PATHS_DIR)/$(UNIT).sdc
	$(SYNTH_ENV) SYNTH_TOP=$(UNIT) SYNTH_SDC=$(PATHS_DIR)/$(UNIT).sdc SYNTH_OUT_DIR=$(PATHS_DIR) \
	  SYNTH_PARAMETERS='$(UNIT_PARAMETERS)' SYNTH_PATHS='$(PATHS)' gatesyn tools/synth_paths.tcl 2>&1 \
	  | tee $(PATHS_DIR)/synth.log
	@grep -h 'FLOW-04[0246]' $(PATHS_DIR)/synth.log || true
	@cat $(PATHS_DIR)/$(UNIT).path_shares

# tools that make ci needs, with their versions
FLOW_CI_TOOLS = poppy gatesyn
FLOW_CI_VERSIONS = poppy --version; gatesyn --version
include tools/pnr.mk
