sim_models/fakeram7_256x256.sv
-F cover/cbf_cover.f
