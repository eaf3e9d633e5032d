# layout, unit by unit
# Every unit is synthesized on its own, taken through the OpenROAD flow scripts
# with laypnr as the OpenROAD binary, judged from the flow's reports and proved
# equal to its RTL by eqcheck.
PNR_DIR = $(BUILD_DIR)/pnr
PNR_CONFIG = syn/pnr/config.mk
PNR_SDC = syn/pnr/constraint.sdc
PNR_UNIT_TABLE = syn/pnr/units.txt
PNR_PORT_TABLE = syn/pnr/ports.txt
# The largest units come first, so that two side by side end at about the same
# time, and the two largest, which take 7 to 10 GB each, run beside each other
# and not beside a third large one.
PNR_UNITS ?= dmt_acl_update dmt_em_engine_t2 dmt_em_maint dmt_lpm_update dmt_sequencer \
	dmt_em_engine_t4 dmt_em_engine dmt_acl_stash \
	dmt_lpm_root_table dmt_lpm_result_table $(foreach level,0 1 2 3 4 5 6 7,dmt_lpm_level_$(level)) \
	dmt_acl_control dmt_acl_memory $(foreach memory,1 2 3 4 5 6 7 8 9 10 11 12 13 14 15,dmt_acl_memory_$(memory)) \
	dmt_acl_priority dmt_bundle_ctrl dmt_upd_status dmt_upd_command \
	dmt_key_builder dmt_key_builder_t1 dmt_key_builder_t2 dmt_key_builder_t3 dmt_key_builder_t4 \
	dmt_cpl_tx dmt_csr dmt_cmd_rx dmt_reset_sync
# units laid out side by side, each with PNR_JOBS threads
PNR_PARALLEL ?= 2
PNR_JOBS ?= $(shell echo $$(( $(JOBS) / $(PNR_PARALLEL) > 0 ? $(JOBS) / $(PNR_PARALLEL) : 1 )))
# RTL revision to lay out, as a git revision; empty takes the working tree
PNR_RTL_REV ?=
# Largest difference in ps between the measured insertion delay of a unit at
# WC or BC and its latency for that corner in syn/pnr/units.txt. One buffer level of the clock tree
# takes 27 to 51 ps at WC (dmt_cpl_tx), while the insertion delay of that unit
# moved by 3 ps when its assumed latency went from 150 to 70 ps, so 50 ps passes
# a repeat run and fails a tree that gained or lost a level.
PNR_LATENCY_MARGIN ?= 50
PNR_EQ_BUDGET ?= 3600
# 1 keeps the flow's databases of every stage
PNR_KEEP_STAGES ?= 0
PNR_CELL_LIBS = $(SYNTH_CELL_LIBS)
PNR_MACRO_LIBS = $(SYNTH_MACRO_LIBS)
PNR_DONT_USE = $(SYNTH_DONT_USE)

PNR_ENV = PNR_CONFIG='$(PNR_CONFIG)' PNR_SDC='$(PNR_SDC)' PNR_UNIT_TABLE='$(PNR_UNIT_TABLE)' \
	PNR_PORT_TABLE='$(PNR_PORT_TABLE)' \
	RTL_FILELIST='$(RTL_FILELIST)' PNR_LATENCY_MARGIN='$(PNR_LATENCY_MARGIN)' \
	PNR_RTL_REV='$(PNR_RTL_REV)' \
	PNR_JOBS='$(PNR_JOBS)' PNR_CELL_LIBS='$(PNR_CELL_LIBS)' PNR_MACRO_LIBS='$(PNR_MACRO_LIBS)' \
	PNR_DONT_USE='$(PNR_DONT_USE)' FLOW_HOME='$(FLOW_HOME)' PNR_EQ_BUDGET='$(PNR_EQ_BUDGET)' \
	PNR_KEEP_STAGES='$(PNR_KEEP_STAGES)'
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
