-I../../rtl/include
../../rtl/common/mtn_clock_gate.sv
tb_clock_gate.sv
