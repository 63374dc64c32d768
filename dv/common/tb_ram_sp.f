-I../../rtl/include
../../rtl/common/mtn_ram_sp.sv
ram_sp_checker.sv
tb_ram_sp.sv
