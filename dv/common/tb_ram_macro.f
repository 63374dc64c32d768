-I../../rtl/include
+define+MTN_ASAP7_MACROS
-F ../../rtl/common/asap7/models.f
../../rtl/common/mtn_ram_sp.sv
../../rtl/common/mtn_ram_1r1w.sv
ram_sp_checker.sv
ram_1r1w_checker.sv
tb_ram_macro.sv
