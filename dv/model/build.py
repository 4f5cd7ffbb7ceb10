from dataclasses import dataclass

LAT_INGRESS = 1
LAT_CFR_STAGE = 44
LAT_CFR = 2 * LAT_CFR_STAGE
LAT_MAG = 9
LAT_LUT = 15
LAT_MPOLY = 17
LAT_PROT = 4
LAT_EGRESS = 1
LAT_TOTAL = LAT_INGRESS + LAT_CFR + LAT_LUT + LAT_MPOLY + LAT_PROT + LAT_EGRESS

SAMPLE_W = 16
SAMPLE_ONE = 1 << 15
COEF_W = 18
COEF_ONE = 1 << 15
FRAC_W = 12
FRAC_ONE = 1 << FRAC_W
POLY_NODES = 64

CFR_STAGES = 2
CFR_TAPS = 63
CFR_CENTRE = 31
CFR_GENERATORS = 4


@dataclass(frozen=True)
class Build:
    num_channels: int = 4
    poly_order: int = 5
    memory_depth: int = 3
    lut_nodes: int = 32

STAGE_POLY = 0
STAGE_LUT = 1

EP_PEAK_RESET = 0x2E00  # EP leaves out samples near |x_al| above this, 2^15 is full scale
