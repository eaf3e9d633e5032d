# simulator
# dv/run_tests.py fills in the fields of one test. One thread a run keeps a seed
# repeatable, and the runner already runs one test per core.
SIM_CMD = poppy sim --threads 1 -f {filelist} --top {top} --seed {seed} {options} {plusargs}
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
SYNTH_CMD = gatesyn --top $(TOP) --threads $(JOBS) --reset rst_n --same-polarity \
	$(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	$(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	--sdc $(SDC) \
	--stat $(SYNTH_DIR)/$(TOP).stat \
	-o $(SYNTH_DIR)/$(TOP).v \
	-f $(RTL_FILELIST)
# FLOW-040 gives cells, area and slack and must say the clock is met; FLOW-042
# means the clock was out of reach, FLOW-044 that it was missed by a little
SYNTH_REPORT = grep -h 'FLOW-04[0246]' $(SYNTH_DIR)/synth.log || true
SYNTH_TIMING_CHECK = grep -q 'FLOW-040.*is met' $(SYNTH_DIR)/synth.log && \
	! grep -q 'FLOW-04[24]' $(SYNTH_DIR)/synth.log

# tools that make ci needs, with their versions
FLOW_CI_TOOLS = poppy gatesyn
FLOW_CI_VERSIONS = poppy --version; gatesyn --version
include tools/pnr.mk
