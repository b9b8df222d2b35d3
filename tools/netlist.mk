# Gate-level test of the 2x2 array (make netlist-smoke), included by the top Makefile

# Cell models of the platform, regular threshold voltage, and the empty models of tap and fill cells.
# The models carry specify blocks, which are turned off, so the netlist runs with zero delays.
GATE_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS  = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v

# $(call GATE_SIM_RUN,file list,netlists,top,seed,plusargs,work folder)
# Four states and no start values, so every register of the netlist starts at X.
GATE_SIM_RUN = $(SIM) sim --timescale 1ns/1ps -nospecify --threads $(SIM_THREADS) --stop-after-errors 10 \
	--cache $(6)/cache $(addprefix -v ,$(GATE_CELL_MODELS)) $(2) -f $(1) --top $(3) --seed $(4) $(5)
