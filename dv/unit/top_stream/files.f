../../top/tb_top_harness.sv
tb_top_stream.sv
