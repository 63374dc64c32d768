-F harness.f
tb_top_tsfifo.sv
