#!/usr/bin/env python3
"""Writes the solver's microcode ROM and constant ROMs (rtl/hdp_solve_ucode.sv, rtl/hdp_solve_rom.sv)."""

import math
import struct
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# INSTRUCTION FIELDS, MSB FIRST, AS IN hdp_solve_pkg
OPERAND_FIELDS = [("from_const", 1), ("konst", 4), ("mode", 2), ("row_sel", 2), ("row", 6),
                  ("col_sel", 2), ("col", 6)]
OPERAND_W = sum(width for _, width in OPERAND_FIELDS)
INSTR_FIELDS = [("kind", 4), ("a", OPERAND_W), ("a_conj", 1), ("a_real", 1), ("b", OPERAND_W),
                ("b_neg", 1), ("b_real", 1), ("c", OPERAND_W), ("c_first_zero", 1),
                ("d", OPERAND_W), ("write", 1), ("wb", 2), ("cmp", 3), ("k_lo", 4), ("k_hi", 4),
                ("k_down", 1), ("i_lo", 4), ("i_hi", 4), ("pad", 1), ("branch", 3),
                ("target", 8), ("flag", 1), ("basis_on_x", 1), ("lut", 1), ("xterm", 1)]
INSTR_W = sum(width for _, width in INSTR_FIELDS)

KIND = dict(VEC=0, JSET=1, JNEXT=2, BRANCH=3, PASS=4, LOAD=5, TABLE=6, STORE=7, DONE_OK=8,
            DONE_SINGULAR=9, DONE_ROLLED_BACK=10, LMS=11)
SEL = dict(FIX=0, I=1, J=2, K=3)
MODE = dict(RC=0, NODE_TAP=1, KM=2, NODE=3)
CONST = dict(ZERO=0, ONE=1, HALF=2, NEG_ONE=3, LAMBDA=4, SINGULAR=5, MIN_NORM=6, EP_BASE=7,
             MARGIN=8, EP_PREV=9, CONV=10, QCOEF=11, NODE=12, FLOOR=13, RANGE=14)
BOUND = dict(ZERO=0, J=1, J_INC=2, J_DEC=3, K_INC=4, N_DEC=5, KO_DEC=6, KO_SUB2=7, NODES=8,
             LUT_DEC=9, KM_DEC=10, ONE=11)
WB = dict(NONE=0, RSQRT=1, RECIP=2)
CMP = dict(NONE=0, SING_GE=1, DEN=2, ROSE=3, CLOSE=4, RANGE=5)
BRANCH = dict(ALWAYS=0, SINGULAR=1, ROSE=2, NOT_VERIFY=3, ILA=4, NO_TERMS=5)

# The vector rows and their scalar columns sit at the top of the six-bit row and column space,
# above the largest n of 52.
ROW_P, ROW_INV, ROW_D, ROW_T = 60, 61, 62, 63
COL_S0, COL_S1, COL_S2, COL_S3 = 60, 61, 62, 63
ROW_LMS_D, ROW_LMS_F = 0, 2


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def ws(row, col):
    """Working-store operand; row and col are an index name or a number."""
    values = {"mode": MODE["RC"]}
    for key, sel_key, item in (("row", "row_sel", row), ("col", "col_sel", col)):
        if isinstance(item, str):
            values[sel_key] = SEL[item]
        else:
            values[key] = item
    return values


def const(name):
    return {"from_const": 1, "konst": CONST[name]}


NODE_TAP = {"mode": MODE["NODE_TAP"]}


def km(row):
    return {"mode": MODE["KM"], "row": row}


def node(row):
    """Table node i in rows row and row + 1."""
    return {"mode": MODE["NODE"], "row": row}


class Program:
    def __init__(self):
        self.code = []
        self.labels = {}
        self.fixups = []

    def label(self, name):
        assert name not in self.labels
        self.labels[name] = len(self.code)

    def emit(self, text, **fields):
        self.code.append((text, fields))

    def vec(self, text, a, b, c, d=None, i=("ZERO", "N_DEC"), k=("ZERO", "ZERO"), **extra):
        fields = dict(kind=KIND["VEC"], a=pack(OPERAND_FIELDS, a), b=pack(OPERAND_FIELDS, b),
                      c=pack(OPERAND_FIELDS, c), i_lo=BOUND[i[0]], i_hi=BOUND[i[1]],
                      k_lo=BOUND[k[0]], k_hi=BOUND[k[1]])
        if d is not None:
            fields["d"] = pack(OPERAND_FIELDS, d)
            fields["write"] = 1
        for name, value in extra.items():
            if name == "wb":
                value = WB[value]
            elif name == "cmp":
                value = CMP[value]
            fields[name] = value
        self.emit(text, **fields)

    def branch(self, condition, target):
        self.emit(f"branch {condition.lower()} {target}", kind=KIND["BRANCH"],
                  branch=BRANCH[condition], target=target)

    def resolve(self):
        words = []
        for text, fields in self.code:
            if isinstance(fields.get("target"), str):
                fields["target"] = self.labels[fields["target"]]
            words.append((text, pack(INSTR_FIELDS, fields)))
        return words


# PROGRAM FRAGMENTS
def newton_rsqrt(prog, x, y, t, i):
    """Two steps of y = y + y (1 - x y^2) / 2."""
    for _ in range(2):
        prog.vec("t = y * y", a=ws(*y), b=ws(*y), c=const("ZERO"), d=ws(*t), i=i)
        prog.vec("t = 1 - x * t", a=ws(*x), b=ws(*t), c=const("ONE"), d=ws(*t), i=i,
                 a_real=1, b_neg=1)
        prog.vec("t = y * t", a=ws(*y), b=ws(*t), c=const("ZERO"), d=ws(*t), i=i)
        prog.vec("y = t / 2 + y", a=ws(*t), b=const("HALF"), c=ws(*y), d=ws(*y), i=i)


def error_power(prog):
    num, den = (ROW_P, COL_S0), (ROW_P, COL_S1)
    recip, step, ep = (ROW_P, COL_S2), (ROW_INV, COL_S0), (ROW_P, COL_S3)
    scalar = ("ZERO", "ZERO")
    prog.vec("den usable when den > 0", a=ws(*den), b=const("ZERO"), c=const("ZERO"), i=scalar,
             cmp="DEN")
    prog.vec("recip = seed(den)", a=ws(*den), b=const("ONE"), c=const("ZERO"), d=ws(*recip),
             i=scalar, wb="RECIP")
    for _ in range(2):
        prog.vec("e = 1 - den * recip", a=ws(*den), b=ws(*recip), c=const("ONE"), d=ws(*step),
                 i=scalar, b_neg=1)
        prog.vec("recip = recip * e + recip", a=ws(*recip), b=ws(*step), c=ws(*recip),
                 d=ws(*recip), i=scalar)
    prog.vec("ep = num * recip", a=ws(*num), b=ws(*recip), c=const("ZERO"), d=ws(*ep), i=scalar)


def rose_check(prog):
    limit = (ROW_INV, COL_S1)
    scalar = ("ZERO", "ZERO")
    prog.vec("limit = base * margin + base", a=const("EP_BASE"), b=const("MARGIN"),
             c=const("EP_BASE"), d=ws(*limit), i=scalar)
    prog.vec("limit = limit + floor", a=ws(*limit), b=const("ONE"), c=const("FLOOR"),
             d=ws(*limit), i=scalar)
    prog.vec("rose when ep > limit", a=ws(ROW_P, COL_S3), b=ws(*limit), c=const("ZERO"), i=scalar,
             cmp="ROSE")


def close_check(prog):
    diff = (ROW_INV, COL_S2)
    scalar = ("ZERO", "ZERO")
    prog.vec("diff = ep - ep_prev", a=const("EP_PREV"), b=const("NEG_ONE"), c=ws(ROW_P, COL_S3),
             d=ws(*diff), i=scalar)
    prog.vec("close when |diff| < conv", a=ws(*diff), b=const("CONV"), c=const("ZERO"),
             i=scalar, cmp="CLOSE")


def convert(prog, replica):
    """Coefficients in ROW_P to node values in rows 0-7, then table writes."""
    prog.vec("c(l,m) = sum_k Q(k,l) a(k,m)", a=const("QCOEF"), b=km(ROW_P), c=ws(ROW_INV, "I"),
             d=ws(ROW_INV, "I"), i=("ZERO", "KM_DEC"), k=("ZERO", "KO_DEC"), c_first_zero=1,
             pad=1)
    prog.vec("g = c(K,m)", a=km(ROW_INV), b=const("ONE"), c=const("ZERO"), d=NODE_TAP,
             i=("ZERO", "NODES"), k=("KO_DEC", "KO_DEC"))
    prog.vec("g = g * r + c(l,m)", a=NODE_TAP, b=const("NODE"), c=km(ROW_INV), d=NODE_TAP,
             i=("ZERO", "NODES"), k=("ZERO", "KO_SUB2"), k_down=1, pad=1)
    prog.emit(f"table writes, replica {replica}", kind=KIND["TABLE"], flag=replica)


def convert_cross(prog, replica, tag):
    """Cross coefficients in ROW_P, orders 2 to K of each term, to the node values of every cross
    table. A fit packs the enabled terms, and the active copy after LOAD keeps every term in its own
    columns. When the pairing of the coefficients enables no term, the branch goes straight to the
    table writes, which write a disabled term's table as zero and then the pairing."""
    prog.branch("NO_TERMS", f"cross_tables_{tag}")
    prog.vec("cx(l,j) = sum_k Q(k,l) ax(k,j), k from 2", a=const("QCOEF"), b=km(ROW_P),
             c=ws(ROW_INV, "I"), d=ws(ROW_INV, "I"), i=("ZERO", "KM_DEC"), k=("ONE", "KO_DEC"),
             c_first_zero=1, pad=1, xterm=1)
    prog.vec("x = cx(K,j)", a=km(ROW_INV), b=const("ONE"), c=const("ZERO"), d=NODE_TAP,
             i=("ZERO", "NODES"), k=("KO_DEC", "KO_DEC"), xterm=1)
    prog.vec("x = x * r + cx(l,j)", a=NODE_TAP, b=const("NODE"), c=km(ROW_INV), d=NODE_TAP,
             i=("ZERO", "NODES"), k=("ZERO", "KO_SUB2"), k_down=1, pad=1, xterm=1)
    prog.label(f"cross_tables_{tag}")
    prog.emit(f"cross table and pairing writes, replica {replica}", kind=KIND["TABLE"],
              flag=replica, xterm=1)


def conversion(prog, replica, cross, tag):
    convert(prog, replica)
    if cross:
        convert_cross(prog, replica, tag)


def solve_core(prog, tag):
    every = ("ZERO", "N_DEC")
    prog.vec("singular unless R(i,i) >= min normal", a=ws("I", "I"), b=const("MIN_NORM"),
             c=const("ZERO"), i=every, a_real=1, cmp="SING_GE")
    prog.branch("SINGULAR", "singular")
    prog.vec("d = seed(R(i,i))", a=ws("I", "I"), b=const("ONE"), c=const("ZERO"),
             d=ws(ROW_D, "I"), i=every, a_real=1, wb="RSQRT")
    newton_rsqrt(prog, x=("I", "I"), y=(ROW_D, "I"), t=(ROW_T, "I"), i=every)
    below = ("K_INC", "N_DEC")
    columns = ("ZERO", "N_DEC")
    prog.vec("R(i,k) *= d(k)", a=ws("I", "K"), b=ws(ROW_D, "K"), c=const("ZERO"), d=ws("I", "K"),
             i=below, k=columns, b_real=1)
    prog.vec("R(i,k) *= d(i)", a=ws("I", "K"), b=ws(ROW_D, "I"), c=const("ZERO"), d=ws("I", "K"),
             i=below, k=columns, b_real=1)
    prog.vec("R(i,i) = 1 + lambda", a=const("LAMBDA"), b=const("ONE"), c=const("ONE"),
             d=ws("I", "I"), i=every)
    prog.vec("p(i) *= d(i)", a=ws(ROW_P, "I"), b=ws(ROW_D, "I"), c=const("ZERO"),
             d=ws(ROW_P, "I"), i=every, b_real=1)

    # Cholesky, column by column
    prog.emit("j = 0", kind=KIND["JSET"])
    prog.label(f"column_{tag}")
    prog.vec("A(i,j) -= L(i,k) conj(L(j,k))", a=ws("J", "K"), b=ws("I", "K"), c=ws("I", "J"),
             d=ws("I", "J"), i=("J", "N_DEC"), k=("ZERO", "J_DEC"), a_conj=1, b_neg=1, pad=1)
    pivot = ("J", "J")
    prog.vec("singular unless pivot >= threshold", a=ws("J", "J"), b=const("SINGULAR"),
             c=const("ZERO"), i=pivot, a_real=1, cmp="SING_GE")
    prog.branch("SINGULAR", "singular")
    prog.vec("inv(j) = seed(pivot)", a=ws("J", "J"), b=const("ONE"), c=const("ZERO"),
             d=ws(ROW_INV, "J"), i=pivot, a_real=1, wb="RSQRT")
    newton_rsqrt(prog, x=("J", "J"), y=(ROW_INV, "J"), t=(ROW_T, COL_S0), i=pivot)
    prog.vec("L(i,j) = A(i,j) inv(j)", a=ws("I", "J"), b=ws(ROW_INV, "J"), c=const("ZERO"),
             d=ws("I", "J"), i=("J_INC", "N_DEC"), b_real=1)
    prog.emit("j += 1", kind=KIND["JNEXT"], target=f"column_{tag}")

    # forward solve L y = p
    prog.emit("j = 0", kind=KIND["JSET"])
    prog.label(f"forward_{tag}")
    prog.vec("y(j) *= inv(j)", a=ws(ROW_P, "J"), b=ws(ROW_INV, "J"), c=const("ZERO"),
             d=ws(ROW_P, "J"), i=pivot, b_real=1)
    prog.vec("y(i) -= L(i,j) y(j)", a=ws("I", "J"), b=ws(ROW_P, "J"), c=ws(ROW_P, "I"),
             d=ws(ROW_P, "I"), i=("J_INC", "N_DEC"), b_neg=1)
    prog.emit("j += 1", kind=KIND["JNEXT"], target=f"forward_{tag}")

    # back solve L^H z = y
    prog.emit("j = n - 1", kind=KIND["JSET"], flag=1)
    prog.label(f"back_{tag}")
    prog.vec("z(j) *= inv(j)", a=ws(ROW_P, "J"), b=ws(ROW_INV, "J"), c=const("ZERO"),
             d=ws(ROW_P, "J"), i=pivot, b_real=1)
    prog.vec("z(i) -= conj(L(j,i)) z(j)", a=ws("J", "I"), b=ws(ROW_P, "J"), c=ws(ROW_P, "I"),
             d=ws(ROW_P, "I"), i=("ZERO", "J_DEC"), a_conj=1, b_neg=1)
    prog.emit("j -= 1", kind=KIND["JNEXT"], target=f"back_{tag}", flag=1)

    prog.vec("a(i) = d(i) z(i)", a=ws(ROW_P, "I"), b=ws(ROW_D, "I"), c=const("ZERO"),
             d=ws(ROW_P, "I"), i=every, b_real=1)


def build(cross):
    """The program of a build without cross terms, or with them."""
    prog = Program()

    # JOB_EP starts at 0
    prog.emit("pass: EP only", kind=KIND["PASS"], flag=1, pad=1)
    error_power(prog)
    prog.branch("NOT_VERIFY", "ep_close")
    rose_check(prog)
    prog.label("ep_close")
    close_check(prog)
    prog.emit("done ok", kind=KIND["DONE_OK"])

    # JOB_SOLVE
    prog.label("solve")
    prog.branch("NOT_VERIFY", "fit")
    prog.emit("pass: EP only", kind=KIND["PASS"], flag=1, pad=1)
    error_power(prog)
    rose_check(prog)
    prog.branch("ROSE", "rolled_back")

    prog.label("fit")
    prog.emit("load active coefficients", kind=KIND["LOAD"])
    conversion(prog, replica=1, cross=cross, tag="active")
    prog.emit("passes: R, p, EP", kind=KIND["PASS"], flag=1)
    error_power(prog)
    solve_core(prog, "first")
    prog.branch("ILA", "finish")
    conversion(prog, replica=1, cross=cross, tag="first")
    prog.emit("passes: R, p on x", kind=KIND["PASS"], basis_on_x=1)
    solve_core(prog, "second")

    prog.label("finish")
    close_check(prog)
    conversion(prog, replica=0, cross=cross, tag="shadow")
    prog.emit("store coefficients", kind=KIND["STORE"])
    prog.emit("done ok", kind=KIND["DONE_OK"])

    # JOB_LMS
    prog.label("lms")
    prog.emit("pass: EP only", kind=KIND["PASS"], flag=1, pad=1)
    error_power(prog)
    prog.branch("NOT_VERIFY", "lms_close")
    rose_check(prog)
    prog.branch("ROSE", "rolled_back")
    prog.label("lms_close")
    close_check(prog)
    every_node = ("ZERO", "LUT_DEC")
    prog.emit("load active table copy", kind=KIND["LOAD"], lut=1)
    prog.vec("D(i) = 0", a=const("ZERO"), b=const("ZERO"), c=const("ZERO"), d=node(ROW_LMS_D),
             i=every_node)
    prog.emit("update loop", kind=KIND["LMS"])
    prog.vec("F(i) = D(i) + F0(i)", a=node(ROW_LMS_D), b=const("ONE"), c=node(ROW_LMS_F),
             d=node(ROW_LMS_F), i=every_node)
    prog.vec("singular unless |F(i)| < 4 in both parts", a=node(ROW_LMS_F),
             b=const("RANGE"), c=const("ZERO"), i=every_node, cmp="RANGE")
    prog.branch("SINGULAR", "singular")
    prog.emit("table writes, gain table", kind=KIND["TABLE"], lut=1)
    prog.emit("store table", kind=KIND["STORE"], lut=1)
    prog.emit("done ok", kind=KIND["DONE_OK"])

    prog.label("singular")
    prog.emit("done singular", kind=KIND["DONE_SINGULAR"])
    prog.label("rolled_back")
    prog.emit("done rolled back", kind=KIND["DONE_ROLLED_BACK"])
    return prog


# CONSTANT TABLES
def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def rsqrt_seed(index):
    parity, top = index >> 6, index & 63
    mantissa = (1 + (top + 0.5) / 64) * (2 if parity else 1)
    value = 1 / math.sqrt(mantissa)
    return round((2 * value - 1) * (1 << 23)) & 0x7FFFFF


def recip_seed(index):
    value = 1 / (1 + (index + 0.5) / 64)
    return round((2 * value - 1) * (1 << 23)) & 0x7FFFFF


def qcoef(order, power):
    if power > order:
        return 0.0
    sign = -1 if (power + order) % 2 else 1
    return sign * math.factorial(order + power) / (
        math.factorial(power - 1) * math.factorial(power + 1) * math.factorial(order - power))


def program_lines(prog, indent):
    words = prog.resolve()
    assert len(words) <= 256
    width_hex = (INSTR_W + 3) // 4
    lines = [f"{indent}assign upc_solve = {UPC_BITS}'d{prog.labels['solve']};",
             f"{indent}assign upc_lms = {UPC_BITS}'d{prog.labels['lms']};",
             "",
             f"{indent}always_comb begin",
             f"{indent}  unique case (upc)"]
    for address, (text, word) in enumerate(words):
        lines.append(f"{indent}    {UPC_BITS}'d{address}: instr = {INSTR_W}'h{word:0{width_hex}x};  // {text}")
    lines += [f"{indent}    default: instr = '0;",
              f"{indent}  endcase",
              f"{indent}end"]
    return lines


def write_ucode(plain, cross, path):
    """One module with both programs; a build with cross terms converts their tables as well."""
    lines = ["// Microcode of the least-squares engine, generated by scripts/gen_solve_roms.py.",
             "module hdp_solve_ucode",
             "  import hdp_solve_pkg::*;",
             "#(",
             "    parameter bit CROSS = 1'b0",
             ") (",
             "    input  logic [UPC_W-1:0] upc,",
             "    output uinstr_t          instr,",
             "    output logic [UPC_W-1:0] upc_solve,  // entry of JOB_SOLVE, JOB_EP starts at 0",
             "    output logic [UPC_W-1:0] upc_lms  // entry of JOB_LMS",
             ");",
             "",
             "  // PROGRAM WITH CROSS TERMS",
             "  if (CROSS) begin : g_cross"]
    lines += program_lines(cross, "    ")
    lines += ["", "    // PROGRAM WITHOUT CROSS TERMS", "  end else begin : g_plain"]
    lines += program_lines(plain, "    ")
    lines += ["  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))


UPC_BITS = 8


def write_rom(path):
    lines = ["// Seed, basis and node constants of the least-squares engine, generated by",
             "// scripts/gen_solve_roms.py.",
             "module hdp_solve_rom",
             "  import hdp_pkg::*;",
             "(",
             "    input  logic [6:0]      rsqrt_index,  // exponent parity, top fraction bits",
             "    input  logic [5:0]      recip_index,",
             "    input  logic [2:0]      q_order,  // order - 1",
             "    input  logic [2:0]      q_power,  // power of r plus one, less one",
             "    input  logic [5:0]      node,",
             "    output logic [22:0]     rsqrt_frac,",
             "    output logic [22:0]     recip_frac,",
             "    output logic [FP_W-1:0] q_value,",
             "    output logic [FP_W-1:0] node_value",
             ");",
             "",
             "  // RECIPROCAL SQUARE ROOT SEED",
             "  always_comb begin",
             "    unique case (rsqrt_index)"]
    for index in range(128):
        lines.append(f"      7'd{index}: rsqrt_frac = 23'h{rsqrt_seed(index):06x};")
    lines += ["      default: rsqrt_frac = '0;", "    endcase", "  end", "",
              "  // RECIPROCAL SEED", "  always_comb begin", "    unique case (recip_index)"]
    for index in range(64):
        lines.append(f"      6'd{index}: recip_frac = 23'h{recip_seed(index):06x};")
    lines += ["      default: recip_frac = '0;", "    endcase", "  end", "",
              "  // BASIS POLYNOMIAL COEFFICIENTS", "  always_comb begin",
              "    unique case ({q_order, q_power})"]
    for order in range(1, 8):
        for power in range(1, 8):
            value = qcoef(order, power)
            lines.append(f"      6'o{order - 1}{power - 1}: q_value = 32'h{f32_bits(value):08x};"
                         f"  // {value:g}")
    lines += ["      default: q_value = '0;", "    endcase", "  end", "",
              "  // NODE ENVELOPES", "  always_comb begin", "    unique case (node)"]
    for node in range(64):
        lines.append(f"      6'd{node}: node_value = 32'h{f32_bits(node / 63):08x};")
    lines += ["      default: node_value = '0;", "    endcase", "  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))


def main():
    plain, cross = build(cross=False), build(cross=True)
    write_ucode(plain, cross, ROOT / "rtl" / "hdp_solve_ucode.sv")
    write_rom(ROOT / "rtl" / "hdp_solve_rom.sv")
    for name, prog in (("without", plain), ("with", cross)):
        print(f"{len(prog.code)} microinstructions of {INSTR_W} bits {name} cross terms, solve at "
              f"{prog.labels['solve']}, lms at {prog.labels['lms']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
