# layout, unit by unit
# Every unit is synthesized on its own, taken through the OpenROAD flow scripts
# with laypnr as the OpenROAD binary, judged from the flow's reports and proved
# equal to its RTL by eqcheck.
PNR_DIR = $(BUILD_DIR)/pnr
PNR_CONFIG = syn/pnr/config.mk
PNR_SDC = syn/pnr/constraint.sdc
PNR_UNIT_TABLE = syn/pnr/units.txt
PNR_UNITS ?= dmt_cpl_tx dmt_csr dmt_cmd_rx dmt_key_builder dmt_bundle_ctrl dmt_em_engine dmt_buddy_alloc
PNR_JOBS ?= $(JOBS)
PNR_EQ_BUDGET ?= 3600
PNR_CELL_LIBS = $(SYNTH_CELL_LIBS)
PNR_MACRO_LIBS = $(SYNTH_MACRO_LIBS)
PNR_DONT_USE = $(SYNTH_DONT_USE)

PNR_ENV = PNR_CONFIG='$(PNR_CONFIG)' PNR_SDC='$(PNR_SDC)' PNR_UNIT_TABLE='$(PNR_UNIT_TABLE)' \
	RTL_FILELIST='$(RTL_FILELIST)' \
	PNR_JOBS='$(PNR_JOBS)' PNR_CELL_LIBS='$(PNR_CELL_LIBS)' PNR_MACRO_LIBS='$(PNR_MACRO_LIBS)' \
	PNR_DONT_USE='$(PNR_DONT_USE)' FLOW_HOME='$(FLOW_HOME)' PNR_EQ_BUDGET='$(PNR_EQ_BUDGET)'
PNR_UNIT_CMD = $(PNR_ENV) tools/pnr_unit.sh

# gate-level test of the full-size netlist of make synth
PNR_GATE_DIR = $(PNR_DIR)/gate
PNR_GATE_TEST ?= top_smoke
PNR_GATE_TIMEOUT ?= 7200
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_GATE_SIM_CMD = poppy sim --threads $(PNR_JOBS) -nospecify \
	-f $(PNR_GATE_DIR)/gate.f --top {top} --seed {seed} {plusargs}
PNR_GATE_FILES = $(SYNTH_DIR)/$(TOP).v $(ASAP7_CELL_MODELS)

FLOW_PNR_VERSIONS = laypnr -version; eqcheck --version
