cbf_pkg.sv
cbf_delay_sqrt.sv
cbf_delay_setup.sv
cbf_delay_build.sv
cbf_delay_table.sv
cbf_delay_tx.sv
cbf_delay_gen.sv
