// Intermediate build for whole-block synthesis: 32 channels x 8 depths
+define+CBF_CHANNELS_32
-F cbf_files.f
