cbf_pkg.sv
cbf_axi_pkg.sv
cbf_ram_flop.sv
cbf_chbuf.sv
cbf_interp_slice.sv
cbf_interp_array.sv
cbf_ram_sp.sv
cbf_sum_net.sv
cbf_compound.sv
cbf_delay_sqrt.sv
cbf_delay_setup.sv
cbf_delay_build.sv
cbf_delay_table.sv
cbf_delay_tx.sv
cbf_delay_gen.sv
cbf_sync.sv
cbf_sync_bus.sv
cbf_ram_2clk.sv
cbf_capture_fifo.sv
cbf_capture_frame.sv
cbf_capture.sv
cbf_window_ctrl.sv
cbf_acq_ring.sv
cbf_counter_split.sv
cbf_regs.sv
cbf_out_buf.sv
cbf_out.sv
cbf_sched_pkg.sv
cbf_sched_fifo.sv
cbf_sched_range.sv
cbf_sched_front.sv
cbf_sched_fetch.sv
cbf_sched_band.sv
cbf_sched_track.sv
cbf_axi_rf_rd.sv
cbf_sched.sv
cbf_axi_rf_wr.sv
cbf_capture_writer.sv
cbf_datapath.sv
cbf_desc_pkg.sv
cbf_desc_check.sv
cbf_desc_seq.sv
cbf_desc_record.sv
cbf_desc.sv
cbf_axi_img.sv
cbf_top.sv
