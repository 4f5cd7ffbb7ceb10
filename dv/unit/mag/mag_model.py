"""Envelope to table index and fraction, as the actuator note defines it."""

GAIN_Q30 = 1768195293
ITERATIONS = 12
GUARD = 8
FRAC_ONE = 4096


def constants(nodes):
    shift = 16
    while True:
        scale = (((nodes - 1) << (shift + 22)) + GAIN_Q30) // (2 * GAIN_Q30)
        if scale >= 1 << 21:
            break
        shift += 1
    clamp = -(-(((nodes - 1) * FRAC_ONE << shift) - (1 << (shift - 1))) // scale)
    return shift, scale, clamp


def envelope(i, q, nodes):
    shift, scale, clamp = constants(nodes)
    x = abs(i) << GUARD
    y = abs(q) << GUARD
    for step in range(ITERATIONS):
        if y >= 0:
            x, y = x + (y >> step), y - (x >> step)
        else:
            x, y = x - (y >> step), y + (x >> step)
    env = x >> 2
    if env >= clamp:
        return nodes - 2, FRAC_ONE
    position = (env * scale + (1 << (shift - 1))) >> shift
    return position >> 12, position & (FRAC_ONE - 1)
