tb_capture_writer.sv
