-I../../rtl/include
../../rtl/common/mtn_ram_1r1w.sv
ram_1r1w_checker.sv
tb_ram_1r1w.sv
