// Reduced build: 16 channels x 2 depths
+define+CBF_SMALL
-F cbf_files.f
