// Full build: 128 channels x 8 depths
-F cbf_files.f
