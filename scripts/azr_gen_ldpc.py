#!/usr/bin/env python3
# ============================================================================
# azr_gen_ldpc.py : LDPC code design, proof and table output
# ============================================================================

import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np

from azr_gen_common import HERE, ROOT, CheckFailed, require

ROWS = 16
COLS = 145
INFO_COLS = 129
WEIGHT = 4
Z = 256
N_BITS = Z * COLS
CHECKS = Z * ROWS
PARITY_START = Z * INFO_COLS
SEED = 1
MAX_STEPS = 2000000


# ----------------------------------------------------------------------------
# Search
# ----------------------------------------------------------------------------

def run_search(build_dir):
    source = os.path.join(HERE, "azr_ldpc_search.cpp")
    binary = os.path.join(build_dir, "azr_ldpc_search")
    compiler = os.environ.get("CXX", "g++")
    subprocess.run([compiler, "-O2", "-std=c++17", "-o", binary, source], check=True)
    result = subprocess.run([binary, str(SEED), str(MAX_STEPS)], check=True,
                            capture_output=True, text=True)
    rows = np.zeros((COLS, WEIGHT), dtype=np.int64)
    shifts = np.zeros((COLS, WEIGHT), dtype=np.int64)
    seen = set()
    for line in result.stdout.splitlines():
        fields = line.split()
        if fields[0] in ("violated", "parity_rank"):
            print(f"search reports {fields[0]} {fields[1]}")
            continue
        col = int(fields[0])
        values = [int(x) for x in fields[1:]]
        require(len(values) == 2 * WEIGHT, f"search output line for column {col} malformed")
        rows[col] = values[0::2]
        shifts[col] = values[1::2]
        seen.add(col)
    require(seen == set(range(COLS)), "search output does not cover every column")
    return rows, shifts


# ----------------------------------------------------------------------------
# Structure
# ----------------------------------------------------------------------------

def check_structure(rows, shifts):
    base = np.zeros((ROWS, COLS), dtype=np.int64)
    for c in range(COLS):
        require(len(set(rows[c])) == WEIGHT, f"column {c} repeats a layer")
        for r in rows[c]:
            require(0 <= r < ROWS, f"column {c} layer {r} out of range")
            base[r, c] = 1
        for a in rows[c]:
            for b in rows[c]:
                d = (a - b) % ROWS
                require(d not in (1, ROWS - 1), f"column {c} in adjacent layers {a} and {b}")
    require(np.all((shifts >= 0) & (shifts < Z)), "shift out of range")
    require(np.all(base.sum(axis=0) == WEIGHT), "column weight is not 4")
    sizes = base.sum(axis=1)
    require(sorted(sizes.tolist()) == [36] * 14 + [38] * 2,
            f"layer sizes {sizes.tolist()} are not 14 x 36 and 2 x 38")
    require(sizes.sum() == 580, "circulant count is not 580")
    print(f"layer sizes {sizes.tolist()}, {sizes.sum()} circulants, "
          f"{sizes.sum() // 2} clocks per iteration at two per clock")
    return base, sizes


# ----------------------------------------------------------------------------
# Lifted graph
# ----------------------------------------------------------------------------

def variable_checks(rows, shifts):
    """Check index of each variable in each of its four layers."""
    checks = np.zeros((N_BITS, WEIGHT), dtype=np.int64)
    lane = np.arange(Z)
    for c in range(COLS):
        for k in range(WEIGHT):
            # row 256 r + i holds column 256 c + (i + s) mod 256
            checks[Z * c + lane, k] = Z * rows[c, k] + (lane - shifts[c, k]) % Z
    return checks


def check_variables(var_checks):
    lists = [[] for _ in range(CHECKS)]
    for v in range(N_BITS):
        for a in var_checks[v]:
            lists[a].append(v)
    return lists


def shared_matrix(var_checks):
    shared = np.zeros((CHECKS, CHECKS), dtype=np.int32)
    for i in range(WEIGHT):
        for j in range(WEIGHT):
            if i != j:
                np.add.at(shared, (var_checks[:, i], var_checks[:, j]), 1)
    return shared


def count_four_cycles(shared):
    upper = np.triu(shared, k=1).astype(np.int64)
    return int((upper * (upper - 1) // 2).sum())


def count_six_cycles(var_checks, check_vars, shared):
    layer_of_check = np.arange(CHECKS) // Z
    total = 0
    for layer in range(ROWS):
        members = np.array(check_vars[layer * Z:(layer + 1) * Z], dtype=np.int64)
        degree = members.shape[1]
        vc = var_checks[members]                                   # (256, n, 4)
        others = np.where(layer_of_check[vc] != layer, vc, -1)
        others = np.sort(others, axis=2)[:, :, 1:]                 # (256, n, 3)
        first, second = np.nonzero(~np.eye(degree, dtype=bool))
        b = others[:, first, :]                                    # checks of v1
        c = others[:, second, :]                                   # checks of v3
        bb = b[:, :, :, None]
        cc = c[:, :, None, :]
        paths = shared[bb, cc].astype(np.int64)
        # v1 is also a variable of c, or v3 also one of b
        v1_in_c = (c[:, :, :, None] == b[:, :, None, :]).any(axis=3)[:, :, None, :]
        v3_in_b = (b[:, :, :, None] == c[:, :, None, :]).any(axis=3)[:, :, :, None]
        count = paths - v1_in_c - v3_in_b
        count = np.where(bb == cc, 0, count)
        total += int(count.sum())
    require(total % 6 == 0, "six-cycle path count is not a multiple of 6")
    return total // 6


def base_cycle_counts(rows, shifts):
    """Short lifted cycles predicted from the shift sums of base cycles."""
    shift_of = {}
    for c in range(COLS):
        for k in range(WEIGHT):
            shift_of[(rows[c, k], c)] = shifts[c, k]
    cols_of_pair = {}
    for c in range(COLS):
        for a in rows[c]:
            for b in rows[c]:
                if a < b:
                    cols_of_pair.setdefault((a, b), []).append(c)
    fours = 0
    for (a, b), cols in cols_of_pair.items():
        diff = np.array([shift_of[(a, c)] - shift_of[(b, c)] for c in cols]) % Z
        fours += int(sum((diff[i] == diff[j]) for i in range(len(cols)) for j in range(i)))
    sixes = 0
    for a in range(ROWS):
        for b in range(a + 1, ROWS):
            for c in range(b + 1, ROWS):
                ab = cols_of_pair.get((a, b), [])
                bc = cols_of_pair.get((b, c), [])
                ac = cols_of_pair.get((a, c), [])
                if not ab or not bc or not ac:
                    continue
                d1 = np.array([shift_of[(a, x)] - shift_of[(b, x)] for x in ab])
                d2 = np.array([shift_of[(b, x)] - shift_of[(c, x)] for x in bc])
                d3 = np.array([shift_of[(c, x)] - shift_of[(a, x)] for x in ac])
                total = (d1[:, None, None] + d2[None, :, None] + d3[None, None, :]) % Z
                distinct = ((np.array(ab)[:, None, None] != np.array(bc)[None, :, None])
                            & (np.array(bc)[None, :, None] != np.array(ac)[None, None, :])
                            & (np.array(ab)[:, None, None] != np.array(ac)[None, None, :]))
                sixes += int(((total == 0) & distinct).sum())
    return fours * Z, sixes * Z


def lifted_cycles(rows, shifts):
    var_checks = variable_checks(rows, shifts)
    check_vars = check_variables(var_checks)
    shared = shared_matrix(var_checks)
    return count_four_cycles(shared), count_six_cycles(var_checks, check_vars, shared)


def self_test_counter(rows):
    """The lifted counter must agree with base-cycle algebra on a poor code."""
    rng = np.random.default_rng(12345)
    shifts = rng.integers(0, Z, size=(COLS, WEIGHT))
    fours, sixes = lifted_cycles(rows, shifts)
    expect_fours, expect_sixes = base_cycle_counts(rows, shifts)
    print(f"counter self-test on random shifts: 4-cycles {fours} (algebra {expect_fours}), "
          f"6-cycles {sixes} (algebra {expect_sixes})")
    require(fours == expect_fours and sixes == expect_sixes,
            "lifted cycle counter disagrees with base-cycle algebra")
    require(fours > 0 and sixes > 0, "counter self-test found no cycles to compare")


# ----------------------------------------------------------------------------
# Rank over GF(2)
# ----------------------------------------------------------------------------

def parity_matrix(rows, shifts, skip=None):
    """Packed parity part, one uint64 row per check, optional column removed."""
    dense = np.zeros((CHECKS, CHECKS), dtype=np.uint8)
    lane = np.arange(Z)
    for c in range(INFO_COLS, COLS):
        for k in range(WEIGHT):
            dense[Z * rows[c, k] + lane, Z * (c - INFO_COLS) + (lane + shifts[c, k]) % Z] ^= 1
    if skip is not None:
        dense[:, skip] = 0
    return dense


def gauss_jordan(dense):
    """Reduced row echelon form; returns the packed matrix, pivots and rank."""
    rows_, cols_ = dense.shape
    packed = np.packbits(dense, axis=1, bitorder="little").view(np.uint64).copy()
    pivots = []
    rank = 0
    for col in range(cols_):
        word, bit = divmod(col, 64)
        mask = np.uint64(1) << np.uint64(bit)
        hits = np.nonzero(packed[rank:, word] & mask)[0]
        if hits.size == 0:
            continue
        pivot = rank + hits[0]
        if pivot != rank:
            packed[[rank, pivot]] = packed[[pivot, rank]]
        others = np.nonzero(packed[:, word] & mask)[0]
        others = others[others != rank]
        packed[others] ^= packed[rank]
        pivots.append(col)
        rank += 1
        if rank == rows_:
            break
    return packed, pivots, rank


def packed_bit(packed, row, col):
    return int((packed[row, col // 64] >> np.uint64(col % 64)) & np.uint64(1))


def choose_free_parity(rows, shifts):
    dense = parity_matrix(rows, shifts)
    packed, pivots, rank = gauss_jordan(dense)
    print(f"rank of the parity part: {rank} of {CHECKS}")
    require(rank == CHECKS - 1, "parity part rank is not 4,095")
    free_cols = sorted(set(range(CHECKS)) - set(pivots))
    require(len(free_cols) == 1, "parity part has more than one free column")
    free = free_cols[0]

    # null vector of the parity part
    null = np.zeros(CHECKS, dtype=np.uint8)
    null[free] = 1
    for i, p in enumerate(pivots):
        null[p] = packed_bit(packed, i, free)
    require(not np.any((dense.astype(np.int64) @ null) % 2), "null vector check failed")

    # any position of the null vector's support leaves the rest independent
    support = np.nonzero(null)[0]
    position = int(support[-1])
    _, _, rank_without = gauss_jordan(parity_matrix(rows, shifts, skip=position))
    print(f"free parity position {PARITY_START + position}, rank without it {rank_without}, "
          f"null vector weight {support.size}")
    require(rank_without == CHECKS - 1, "parity columns without the free position are dependent")
    return PARITY_START + position


def check_encoding(rows, shifts, free_pos):
    """Encodes one random word through the free position and checks H c = 0."""
    rng = np.random.default_rng(777)
    info = rng.integers(0, 2, size=PARITY_START).astype(np.int64)
    syndrome = np.zeros(CHECKS, dtype=np.int64)
    lane = np.arange(Z)
    for c in range(INFO_COLS):
        for k in range(WEIGHT):
            syndrome[Z * rows[c, k] + lane] ^= info[Z * c + (lane + shifts[c, k]) % Z]
    dense = parity_matrix(rows, shifts, skip=free_pos - PARITY_START)
    augmented = np.concatenate([dense, syndrome.astype(np.uint8)[:, None],
                                np.zeros((CHECKS, 63), dtype=np.uint8)], axis=1)
    packed, pivots, rank = gauss_jordan(augmented)
    require(rank == CHECKS - 1 and CHECKS not in pivots, "encoder system is inconsistent")
    parity = np.zeros(CHECKS, dtype=np.int64)
    for i, p in enumerate(pivots):
        parity[p] = packed_bit(packed, i, CHECKS)
    require(parity[free_pos - PARITY_START] == 0, "free parity position not zero")
    word = np.concatenate([info, parity])
    check = np.zeros(CHECKS, dtype=np.int64)
    for c in range(COLS):
        for k in range(WEIGHT):
            check[Z * rows[c, k] + lane] ^= word[Z * c + (lane + shifts[c, k]) % Z]
    require(not np.any(check), "encoded word fails H c = 0")
    print("encoded a random word with the free position at zero: H c = 0")


# ----------------------------------------------------------------------------
# Layer order
# ----------------------------------------------------------------------------

def order_layers(rows, shifts):
    layers_of = [set(rows[c].tolist()) for c in range(COLS)]
    order = []
    for layer in range(ROWS):
        members = [c for c in range(COLS) if layer in layers_of[c]]
        ahead = (layer + 2) % ROWS
        behind = (layer - 2) % ROWS
        early = [c for c in members if ahead in layers_of[c] and behind not in layers_of[c]]
        late = [c for c in members if behind in layers_of[c] and ahead not in layers_of[c]]
        both = [c for c in members if ahead in layers_of[c] and behind in layers_of[c]]
        plain = [c for c in members if ahead not in layers_of[c] and behind not in layers_of[c]]
        half = len(plain) // 2
        order.append(early + plain[:half] + both + plain[half:] + late)
    circ = []
    for layer in range(ROWS):
        for c in order[layer]:
            k = list(rows[c]).index(layer)
            circ.append((layer, c, int(shifts[c, k])))
    return order, circ


def ordering_report(order):
    sizes = [len(x) for x in order]
    stats = {}
    for per_clock in (2, 1):
        slacks = []
        bad = 0
        for layer in range(ROWS):
            later = (layer + 2) % ROWS
            middle = (layer + 1) % ROWS
            for p, c in enumerate(order[layer]):
                if c in order[later]:
                    q = order[later].index(c)
                    # clocks from the layer-l read slot to the layer-(l+2) read slot,
                    # less layer l's own length; the write-back depth must fit in it
                    slack = sizes[middle] // per_clock + q // per_clock - p // per_clock
                    slacks.append(slack)
                    bad += q // per_clock < p // per_clock
        stats[per_clock] = (len(slacks), bad, min(slacks), int(np.median(slacks)))
    return stats


def bad_positions(order):
    """Shared columns of l and l+2 outside the first group of l or the last of l+2."""
    count = 0
    shared = 0
    for layer in range(ROWS):
        later = (layer + 2) % ROWS
        earlier = (layer - 2) % ROWS
        for c in order[layer]:
            if c not in order[later]:
                continue
            shared += 1
            in_earlier = c in order[earlier]
            in_after_later = c in order[(later + 2) % ROWS]
            count += in_earlier or in_after_later
    return shared, count


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def sv_list(values, width, indent):
    lines = []
    for i in range(0, len(values), 16):
        chunk = ", ".join(f"{v:{width}d}" for v in values[i:i + 16])
        lines.append(indent + chunk)
    return ",\n".join(lines)


def write_sv(path, order, circ, free_pos, col_layers, col_circ):
    sizes = [len(x) for x in order]
    starts = np.concatenate([[0], np.cumsum(sizes)[:-1]]).tolist()
    text = []
    text.append("// " + "=" * 76)
    text.append("// azr_ldpc_code_pkg.sv : LDPC parity-check matrix and layer schedule")
    text.append("// " + "=" * 76)
    text.append("// Generated by scripts/azr_gen_ldpc.py. Do not edit.")
    text.append("")
    text.append("package azr_ldpc_code_pkg;")
    text.append("")
    text.append("  // The formatter would put every table value on a line of its own.")
    text.append("  // verilog_format: off")
    text.append("")
    text.append("  localparam int NUM_LAYERS      = 16;")
    text.append("  localparam int NUM_CIRC        = 580;")
    text.append("  localparam int NUM_COLS        = 145;")
    text.append(f"  localparam int MAX_LAYER_SIZE  = {max(sizes)};")
    text.append(f"  localparam int FREE_PARITY_POS = {free_pos};")
    text.append("")
    text.append("  // Circulants of each layer and the first one in the flat list")
    text.append("  localparam int LAYER_SIZE[NUM_LAYERS] = '{")
    text.append(sv_list(sizes, 3, "    "))
    text.append("  };")
    text.append("  localparam int LAYER_START[NUM_LAYERS] = '{")
    text.append(sv_list(starts, 3, "    "))
    text.append("  };")
    text.append("")
    text.append("  // Flat list, layer 0 to 15, each layer in processing order")
    text.append("  localparam int CIRC_COL[NUM_CIRC] = '{")
    text.append(sv_list([c for _, c, _ in circ], 3, "    "))
    text.append("  };")
    text.append("  localparam int CIRC_SHIFT[NUM_CIRC] = '{")
    text.append(sv_list([s for _, _, s in circ], 3, "    "))
    text.append("  };")
    text.append("")
    text.append("  // Layers of each block column, ascending, and their flat indices")
    text.append("  localparam int COL_LAYERS[NUM_COLS][4] = '{")
    text.append(",\n".join("    '{" + ", ".join(f"{v:2d}" for v in x) + "}" for x in col_layers))
    text.append("  };")
    text.append("  localparam int COL_CIRC[NUM_COLS][4] = '{")
    text.append(",\n".join("    '{" + ", ".join(f"{v:3d}" for v in x) + "}" for x in col_circ))
    text.append("  };")
    text.append("")
    text.append("  // verilog_format: on")
    text.append("")
    text.append("endpackage")
    text.append("")
    with open(path, "w") as f:
        f.write("\n".join(text))


def c_list(values, width, indent):
    lines = []
    for i in range(0, len(values), 16):
        lines.append(indent + ", ".join(f"{v:{width}d}" for v in values[i:i + 16]))
    return ",\n".join(lines)


def write_header(path, order, circ, free_pos, col_layers, col_circ):
    sizes = [len(x) for x in order]
    starts = np.concatenate([[0], np.cumsum(sizes)[:-1]]).tolist()
    text = []
    text.append("// " + "=" * 76)
    text.append("// azr_ldpc_code.h : LDPC parity-check matrix and layer schedule")
    text.append("// " + "=" * 76)
    text.append("// Generated by scripts/azr_gen_ldpc.py. Do not edit.")
    text.append("")
    text.append("#ifndef AZR_LDPC_CODE_H")
    text.append("#define AZR_LDPC_CODE_H")
    text.append("")
    text.append("#define AZR_LDPC_NUM_LAYERS      16")
    text.append("#define AZR_LDPC_NUM_CIRC        580")
    text.append("#define AZR_LDPC_NUM_COLS        145")
    text.append(f"#define AZR_LDPC_MAX_LAYER_SIZE  {max(sizes)}")
    text.append(f"#define AZR_LDPC_FREE_PARITY_POS {free_pos}")
    text.append("")
    text.append("static const int azr_ldpc_layer_size[AZR_LDPC_NUM_LAYERS] = {")
    text.append(c_list(sizes, 3, "  "))
    text.append("};")
    text.append("")
    text.append("static const int azr_ldpc_layer_start[AZR_LDPC_NUM_LAYERS] = {")
    text.append(c_list(starts, 3, "  "))
    text.append("};")
    text.append("")
    text.append("static const int azr_ldpc_circ_col[AZR_LDPC_NUM_CIRC] = {")
    text.append(c_list([c for _, c, _ in circ], 3, "  "))
    text.append("};")
    text.append("")
    text.append("static const int azr_ldpc_circ_shift[AZR_LDPC_NUM_CIRC] = {")
    text.append(c_list([s for _, _, s in circ], 3, "  "))
    text.append("};")
    text.append("")
    text.append("static const int azr_ldpc_col_layers[AZR_LDPC_NUM_COLS][4] = {")
    text.append(",\n".join("  {" + ", ".join(f"{v:2d}" for v in x) + "}" for x in col_layers))
    text.append("};")
    text.append("")
    text.append("static const int azr_ldpc_col_circ[AZR_LDPC_NUM_COLS][4] = {")
    text.append(",\n".join("  {" + ", ".join(f"{v:3d}" for v in x) + "}" for x in col_circ))
    text.append("};")
    text.append("")
    text.append("#endif")
    text.append("")
    with open(path, "w") as f:
        f.write("\n".join(text))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Design and verify the LDPC code tables.")
    parser.add_argument("--build", help="folder for the search helper (default: a temporary one)")
    parser.add_argument("--sv", default=os.path.join(ROOT, "rtl", "azr_ldpc_code_pkg.sv"))
    parser.add_argument("--header", default=os.path.join(ROOT, "dv", "model", "azr_ldpc_code.h"))
    args = parser.parse_args()

    try:
        if args.build:
            os.makedirs(args.build, exist_ok=True)
            rows, shifts = run_search(args.build)
        else:
            with tempfile.TemporaryDirectory() as build_dir:
                rows, shifts = run_search(build_dir)

        check_structure(rows, shifts)

        self_test_counter(rows)
        fours, sixes = lifted_cycles(rows, shifts)
        print(f"lifted Tanner graph: {N_BITS} variables, {CHECKS} checks, "
              f"{fours} 4-cycles, {sixes} 6-cycles")
        girth_ok = fours == 0 and sixes == 0

        free_pos = choose_free_parity(rows, shifts)
        # every column has even weight, so the 4,096 rows sum to zero and
        # rank(H) <= 4,095, while the parity part alone reaches 4,095
        print("rank of H: 4095 (parity part 4,095, rows sum to zero)")
        check_encoding(rows, shifts, free_pos)

        order, circ = order_layers(rows, shifts)
        require([len(x) for x in order] == [int(sum(r == l for r in rows.flatten()))
                                            for l in range(ROWS)], "ordering lost a circulant")
        shared, bad = bad_positions(order)
        print(f"columns shared by layers l and l+2: {shared}, in bad positions: {bad}")
        for per_clock, (pairs, late, slack_min, slack_median) in ordering_report(order).items():
            print(f"{per_clock} circulant(s) per clock: {pairs} shared columns, "
                  f"{late} read earlier in l+2 than in l, slack min {slack_min} "
                  f"median {slack_median} clocks")

        col_layers = [sorted(rows[c].tolist()) for c in range(COLS)]
        flat = {(l, c): i for i, (l, c, _) in enumerate(circ)}
        col_circ = [[flat[(l, c)] for l in col_layers[c]] for c in range(COLS)]

        write_sv(args.sv, order, circ, free_pos, col_layers, col_circ)
        write_header(args.header, order, circ, free_pos, col_layers, col_circ)
        print(f"wrote {args.sv} and {args.header}")

        if not girth_ok:
            print("*** GIRTH BELOW 8: the tables were written, but the code misses the "
                  "girth requirement ***", file=sys.stderr)
            return 2
    except CheckFailed as failure:
        print(f"FAILED: {failure}", file=sys.stderr)
        return 1
    print("all LDPC checks passed, girth at least 8")
    return 0


if __name__ == "__main__":
    sys.exit(main())
