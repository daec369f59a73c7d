tb_chbuf.sv
