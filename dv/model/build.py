import os
from dataclasses import dataclass

LAT_INGRESS = 1
LAT_CFR_STAGE = 44
LAT_CFR = 2 * LAT_CFR_STAGE
LAT_MAG = 9
LAT_LUT = 15
LAT_MPOLY_BASE = 17
LAT_PROT = 4
LAT_EGRESS = 1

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


# CROSS TERMS
CROSS_TERMS_MAX = 4
XTERM_LEAD = 1
XTERM_LAG_MAX = 3
XTERM_OFFSETS = (-1, 1, 2, 3)


def lat_mpoly(cross_terms):
    """The leading cross term needs |v(n+1)|, which costs one cycle in every build that has cross terms."""
    return LAT_MPOLY_BASE + (XTERM_LEAD if cross_terms else 0)


def lat_total(cross_terms):
    return LAT_INGRESS + LAT_CFR + LAT_LUT + lat_mpoly(cross_terms) + LAT_PROT + LAT_EGRESS


@dataclass(frozen=True)
class Build:
    num_channels: int = 4
    poly_order: int = 5
    memory_depth: int = 3
    lut_nodes: int = 32
    cross_terms: int = 2
    wide_mode: int = 1

    @property
    def wide(self):
        """Wide mode is built only where a channel has a partner."""
        return int(self.wide_mode != 0 and self.num_channels > 1)

    @property
    def mpoly_latency(self):
        return lat_mpoly(self.cross_terms)

    @property
    def latency(self):
        return lat_total(self.cross_terms)

    @property
    def coefficients_max(self):
        return self.poly_order * self.memory_depth + (self.poly_order - 1) * self.cross_terms


PARAMETER_NAMES = {
    "NUM_CHANNELS": "num_channels",
    "POLY_ORDER": "poly_order",
    "MEMORY_DEPTH": "memory_depth",
    "LUT_NODES": "lut_nodes",
    "CROSS_TERMS": "cross_terms",
    "WIDE_MODE": "wide_mode",
}


def simulated_build():
    """Build of the running bench, from its PARAMETERS (HDP_PARAMETERS or HDP_<NAME>), else the default."""
    settings = {}
    for word in os.environ.get("HDP_PARAMETERS", "").split():
        name, _, value = word.partition("=")
        if name in PARAMETER_NAMES:
            settings[PARAMETER_NAMES[name]] = int(value)
    for name, field_name in PARAMETER_NAMES.items():
        if f"HDP_{name}" in os.environ:
            settings[field_name] = int(os.environ[f"HDP_{name}"])
    return Build(**settings)


# Latencies of the build under test, for the benches that take them at import
LAT_MPOLY = simulated_build().mpoly_latency
LAT_TOTAL = simulated_build().latency

STAGE_POLY = 0
STAGE_LUT = 1

EP_PEAK_RESET = 0x2E00  # EP leaves out samples near |x_al| above this, 2^15 is full scale
