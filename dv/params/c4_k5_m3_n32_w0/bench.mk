PARAMETERS := NUM_CHANNELS=4 POLY_ORDER=5 MEMORY_DEPTH=3 LUT_NODES=32 CROSS_TERMS=2 WIDE_MODE=0
# The default build's tables saturate and skip peaks only in the longer traffic of dv/top
export HDP_RANDOM_CYCLES := 4000
include dv/params/params.mk
