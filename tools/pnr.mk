# Release flow commands, included by the Makefile

ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Units of a block laid out one by one, each checked against its RTL: $(PNR_COMMAND) BLOCK BUILD_DIR
PNR_COMMAND = bash tools/pnr.sh

# The synthesized netlist under the simulator, timing checks of the cell models off
GATE_SIM_COMMAND = poppy sim -f {files} --top {top} --timescale 1ns/1ps -nospecify \
	-vpi $$(cocotb-config --lib-name-path vpi icarus)
