// Intermediate build for whole-block synthesis: 64 channels x 8 depths
+define+CBF_CHANNELS_64
-F cbf_files.f
