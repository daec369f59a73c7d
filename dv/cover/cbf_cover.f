// Cover points, each checker bound to the module it observes
cbf_cover_top.sv
cbf_cover_regs.sv
cbf_cover_capture_frame.sv
cbf_cover_capture_writer.sv
cbf_cover_axi.sv
cbf_cover_axi_rf_wr.sv
cbf_cover_axi_rf_rd.sv
cbf_cover_desc_check.sv
cbf_cover_desc_record.sv
cbf_cover_window_ctrl.sv
cbf_cover_sched.sv
cbf_cover_sched_band.sv
cbf_cover_delay_gen.sv
cbf_cover_delay_build.sv
cbf_cover_interp_slice.sv
cbf_cover_compound.sv
cbf_cover_datapath.sv
