// Package and memory model that the reduced-size netlist is simulated with
+define+CBF_SMALL
../../rtl/cbf_pkg.sv
../sim_models/fakeram7_256x256.sv
