-D SVL2_FV_MEM_BOUND=2
-D SVL2_FV_L1_BOUND=1
-D SVL2_FV_BOUND=40
