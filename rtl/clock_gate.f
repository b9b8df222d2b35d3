rtl/common/chw_clock_gate.sv
