-F harness.f
tb_top_cell.sv
