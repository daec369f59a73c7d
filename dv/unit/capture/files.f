+define+CBF_SYNC_JITTER
tb_capture.sv
