import os

from cocotb_coverage.coverage import CoverPoint, coverage_db

import coverage_model

from model.ingress import AT_NEXT_TDD, AT_NOW, AT_SAMPLE

GAP_PATTERNS = ["none", "random", "bursts", "alternate", "sparse"]
MODES = {AT_NOW: "now", AT_SAMPLE: "sample", AT_NEXT_TDD: "next_tdd"}


@CoverPoint("sample.gap_pattern", vname="pattern", bins=GAP_PATTERNS)
def cover_gap_pattern(pattern):
    pass


@CoverPoint("sample.swap.stages", vname="stages", bins=["both", "lut", "poly"])
def cover_swap_stages(stages):
    pass


@CoverPoint("sample.swap.mode", vname="mode", bins=list(MODES.values()))
def cover_swap_mode(mode):
    pass


@CoverPoint("sample.swap.on_gap", vname="on_gap", bins=[True, False])
def cover_swap_on_gap(on_gap):
    pass


@CoverPoint("sample.saturated", vname="count", rel=lambda count, low: count >= low, bins=[1])
def cover_saturated(count):
    pass


@CoverPoint("sample.cfr.skipped", vname="count", rel=lambda count, low: count >= low, bins=[1])
def cover_skipped(count):
    pass


@CoverPoint("sample.last_node", vname="stage", bins=["lut", "poly"])
def cover_last_node(stage):
    pass


@CoverPoint("sample.reset.length", vname="length", rel=lambda length, kind: (length == 1) == (kind == "one"),
            bins=["one", "several"])
def cover_reset_length(length):
    pass


@CoverPoint("sample.reset.tag_position", vname="position",
            bins=["arm cycle", "tagged cycle", "tag in the CFR", "tag at the gain table",
                  "between the stages", "tag at the polynomial stage", "tag at the output",
                  "after the swap"])
def cover_reset_position(position):
    pass


@CoverPoint("sample.tdd.off_length", vname="length", rel=lambda length, kind: (length == 1) == (kind == "one"),
            bins=["one", "several"])
def cover_tdd_off(length):
    pass


@CoverPoint("sample.cfr.window_code", vname="code",
            rel=lambda code, kind: {"zero": code == 0, "in range": 1 <= code <= 8, "above": code > 8}[kind],
            bins=["zero", "in range", "above"])
def cover_window_code(code):
    pass


@CoverPoint("sample.cfr.disabled", vname="threshold",
            rel=lambda threshold, kind: (threshold == 0x8000) if kind == "full scale" else threshold > 0x8000,
            bins=["full scale", "above"])
def cover_disabled(threshold):
    pass


def sample_run(models, stim):
    """Cover points that the model and the stimulus of one run reach."""
    for channel, model in enumerate(models):
        result = model.last
        arms = sorted((e[0], e[3].at) for e in stim.events if e[1] == channel and e[2] == "arm")
        for cycle, lut, poly in result.swaps:
            cover_swap_stages("both" if lut and poly else "lut" if lut else "poly")
            modes = [at for armed, at in arms if armed < cycle]
            if modes:
                cover_swap_mode(MODES[modes[-1]])
            cover_swap_on_gap(not bool(stim.valid[cycle, channel]))
        coverage_model.sample_swaps(result.swaps, stim.valid[:, channel])
        cover_saturated(result.saturated)
        cover_skipped(result.skipped)
        if result.lut_last_node:
            cover_last_node("lut")
        if result.poly_last_node:
            cover_last_node("poly")
    low = (stim.rst_n == 0).astype(int)
    edges = [k for k in range(1, stim.cycles) if low[k] and not low[k - 1]]
    for start in edges:
        length = 0
        while start + length < stim.cycles and low[start + length]:
            length += 1
        cover_reset_length(length)
    for channel in range(stim.channels):
        tdd = stim.tdd[:, channel]
        k = 1
        while k < stim.cycles:
            if tdd[k] == 0 and tdd[k - 1] == 1:
                length = 0
                while k + length < stim.cycles and tdd[k + length] == 0:
                    length += 1
                cover_tdd_off(length)
                k += length
            k += 1


def covered(name):
    item = coverage_db[name]
    return item.coverage == item.size


def save():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(results) if results else "."
    coverage_db.export_to_xml(filename=os.path.join(folder, "coverage_sample.xml"))
