#!/usr/bin/env python3
# =============================================================================
# gen_dpc_tables.py: generates the differential-phase constant tables
# =============================================================================

"""Write rtl/adapt/wsc_dpc_tables_pkg.sv.

The package holds the CORDIC angles, the plain-CMA modulus of every format
and the test phases of every pair of ring classes, with the arc to each
neighbouring test phase that the selection uses. Angles are binary angles,
2^12 per turn for the test phases and 2^16 per turn inside the CORDIC.
round() is taken half away from zero.

With --accuracy it prints the largest error of the CORDIC angle of the
specification on circles of magnitude 3000 and more. With --check it also
confirms, for every table and every angle, that
the neighbour rule of the hardware picks the same difference as the
definition (smallest magnitude, the positive one on a tie), and with --list
it prints the tables in degrees and binary angles for the specification.
"""

import argparse
import math
import pathlib

ANGLE_BITS = 12
TURN = 1 << ANGLE_BITS
QUARTER = TURN // 4
HALF_QUARTER = QUARTER // 2
CORDIC_BITS = 16
CORDIC_STEPS = 9
RING_FRAC = 14
RING_MAX = 6
NO_NEIGHBOUR = 2047
# The table is indexed by the whole format and class codes; codes that no
# format uses hold the single test phase 0
FORMAT_SLOTS = 4
CLASS_SLOTS = 8

# Ring classes by squared radius, levels odd integers, lowest power first
FORMATS = (
    ("QPSK", 2, ((2,),)),
    ("QAM16", 4, ((2,), (10,), (18,))),
    ("QAM64", 8, ((2,), (10, 18), (26, 34), (50, 58), (74,), (98,))),
)

OUTPUT = pathlib.Path("rtl/adapt/wsc_dpc_tables_pkg.sv")


def round_away(value):
    magnitude = math.floor(abs(value) + 0.5)
    return magnitude if value >= 0 else -magnitude


def checked_round(value, what):
    fraction = abs(value) - math.floor(abs(value))
    if abs(fraction - 0.5) < 1e-6:
        raise SystemExit(f"{what}: {value} is too close to a rounding tie")
    return round_away(value)


def levels(points):
    return [2 * n - (points - 1) for n in range(points)]


def class_angles(points, radii):
    """Angles of the first-quadrant points of a class, in radians."""
    positive = [level for level in levels(points) if level > 0]
    return [
        math.atan2(b, a) for a in positive for b in positive if a * a + b * b in radii
    ]


def wrap_quarter(value):
    """Binary angle modulo a quarter turn, in [-QUARTER/2, QUARTER/2)."""
    return ((value + HALF_QUARTER) % QUARTER) - HALF_QUARTER


def test_phases(points, classes, first, second):
    phases = set()
    for theta_1 in class_angles(points, classes[first]):
        for theta_2 in class_angles(points, classes[second]):
            raw = checked_round(TURN * (theta_1 - theta_2) / (2 * math.pi), "test phase")
            phases.add(wrap_quarter(raw))
    return sorted(phases)


def neighbour_arcs(phases):
    """Arc to the next lower and next higher test phase, modulo a quarter."""
    if len(phases) == 1:
        return [(NO_NEIGHBOUR, NO_NEIGHBOUR)]
    arcs = []
    count = len(phases)
    for index, phase in enumerate(phases):
        lower = (phase - phases[index - 1]) % QUARTER
        upper = (phases[(index + 1) % count] - phase) % QUARTER
        arcs.append((lower, upper))
    return arcs


def class_power(points, radii):
    positive = [level for level in levels(points) if level > 0]
    powers = [a * a + b * b for a in positive for b in positive if a * a + b * b in radii]
    mean = 2 * (points * points - 1) / 3
    return sum(powers) / len(powers) / mean


def cma_modulus(points):
    values = levels(points)
    second = 0.0
    fourth = 0.0
    for a in values:
        for b in values:
            power = a * a + b * b
            second += power
            fourth += power * power
    return fourth / second / (second / len(values) ** 2)


def cordic_angles():
    return [
        checked_round((1 << CORDIC_BITS) * math.atan(2.0 ** -step) / (2 * math.pi), "atan")
        for step in range(CORDIC_STEPS)
    ]


def build_tables():
    tables = []
    for name, points, classes in FORMATS:
        rows = []
        for first in range(CLASS_SLOTS):
            row = []
            for second in range(CLASS_SLOTS):
                if first < len(classes) and second < len(classes):
                    phases = test_phases(points, classes, first, second)
                else:
                    phases = [0]
                row.append(phases)
            rows.append(row)
        tables.append((name, points, classes, rows))
    return tables


def padded_rows():
    return [[[0] for _ in range(CLASS_SLOTS)] for _ in range(CLASS_SLOTS)]


def cordic_angle(u, w):
    """Phase difference of the specification from u + jw = X1*conj(X2)."""
    angles = cordic_angles()
    if all(-(1 << 15) <= v < (1 << 15) for v in (u, w)):
        shift = 0
    elif all(-(1 << 19) <= v < (1 << 19) for v in (u, w)):
        shift = 4
    else:
        shift = 8
    u >>= shift
    w >>= shift
    if w >= 0:
        x, y, z = w, -u - 1, (1 << 14) + 8
    else:
        x, y, z = -w - 1, u, (3 << 14) + 8
    for step in range(CORDIC_STEPS - 1):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + angles[step]
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - angles[step]
    z += angles[-1] if y >= 0 else -angles[-1]
    return (z % (1 << CORDIC_BITS)) >> (CORDIC_BITS - ANGLE_BITS)


def accuracy():
    """Largest error of the CORDIC angle on circles of the given magnitudes."""
    worst = 0.0
    for magnitude in (3000, 5000, 16384, 60000, 1 << 19, 1 << 22, 8000000):
        for index in range(TURN * 4):
            theta = 2 * math.pi * index / (TURN * 4)
            u = round_away(magnitude * math.cos(theta))
            w = round_away(magnitude * math.sin(theta))
            exact = math.atan2(w, u) * TURN / (2 * math.pi)
            error = (cordic_angle(u, w) - exact + TURN / 2) % TURN - TURN / 2
            worst = max(worst, abs(error))
    return worst


def select_difference(angle, phases):
    """Definition: the wrapped difference of smallest magnitude, positive on a tie."""
    best = None
    for phase in phases:
        value = wrap_quarter(angle - phase)
        if best is None or abs(value) < abs(best) or (abs(value) == abs(best) and value > 0):
            best = value
    return best


def neighbour_select(angle, phases):
    """Rule of the hardware: each test phase decides alone from its two arcs."""
    winners = []
    for phase, (lower, upper) in zip(phases, neighbour_arcs(phases)):
        value = wrap_quarter(angle - phase)
        wins = (2 * value <= upper) if value >= 0 else (-2 * value < lower)
        if wins:
            winners.append(value)
    return winners


def check(tables):
    for name, _, _, rows in tables:
        for first, row in enumerate(rows):
            for second, phases in enumerate(row):
                for angle in range(QUARTER):
                    winners = neighbour_select(angle, phases)
                    wanted = select_difference(angle, phases)
                    if winners != [wanted]:
                        raise SystemExit(
                            f"{name} ({first},{second}) angle {angle}: {winners} != {wanted}"
                        )


def max_phases(tables):
    return max(len(phases) for _, _, _, rows in tables for row in rows for phases in row)


def signed(value, width):
    if value < 0:
        return f"-{width}'sd{-value}"
    return f"{width}'sd{value}"


def emit(tables, path):
    count = max_phases(tables)
    lines = []
    put = lines.append
    put("// " + "=" * 77)
    put("// wsc_dpc_tables_pkg.sv: constant tables of the differential phase")
    put("// " + "=" * 77)
    put("")
    put("// Generated by scripts/gen_dpc_tables.py. Edit the script, not this file.")
    put("")
    put("// Each unit uses its own subset of these tables")
    put("/* verilator lint_off UNUSEDPARAM */")
    put("package wsc_dpc_tables_pkg;")
    put("")
    put("  import wsc_pkg::*;")
    put("")
    put("  // " + "=" * 75)
    put("  // Sizes")
    put("  // " + "=" * 75)
    put("")
    put(f"  localparam int unsigned DPC_TEST_MAX   = {count};")
    put(f"  localparam int unsigned DPC_CLASS_MAX  = {RING_MAX};")
    put(f"  localparam int unsigned DPC_FORMATS    = {len(tables)};")
    put(f"  localparam int unsigned DPC_FORMAT_SLOTS = {FORMAT_SLOTS};")
    put(f"  localparam int unsigned DPC_CLASS_SLOTS  = {CLASS_SLOTS};")
    put(f"  localparam int unsigned DPC_TEST_W     = {ANGLE_BITS - 2};")
    put(f"  localparam int unsigned DPC_ARC_W      = {ANGLE_BITS - 1};")
    put(f"  localparam int unsigned CORDIC_ANGLE_W = {CORDIC_BITS};")
    put(f"  localparam int unsigned CORDIC_STEPS   = {CORDIC_STEPS};")
    put("")
    put("  // " + "=" * 75)
    put("  // CORDIC angles")
    put("  // " + "=" * 75)
    put("")
    put("  // round(2^16*atan(2^-i)/(2*pi))")
    put("  localparam logic [CORDIC_ANGLE_W-1:0] CORDIC_ATAN[CORDIC_STEPS] = '{")
    angles = cordic_angles()
    put(",\n".join(f"      16'd{value}" for value in angles))
    put("  };")
    put("")
    put("  // " + "=" * 75)
    put("  // Plain-CMA modulus E|a|^4/E|a|^2 at unit mean power, unity 2^14")
    put("  // " + "=" * 75)
    put("")
    put(f"  localparam logic [RING_W-1:0] CMA_MODULUS[DPC_FORMATS] = '{{")
    moduli = [
        checked_round((1 << RING_FRAC) * cma_modulus(points), "modulus")
        for _, points, _, _ in tables
    ]
    put(",\n".join(f"      16'd{value}" for value in moduli))
    put("  };")
    put("")
    put("  // " + "=" * 75)
    put("  // Test phases by format and ring classes (row 0, row 1)")
    put("  // " + "=" * 75)
    put("")
    put("  // Test phases are ascending binary angles modulo a quarter turn, in")
    put("  // [-512, 511]. The arcs give the distance to the next lower and next")
    put(f"  // higher test phase, {NO_NEIGHBOUR} where a set holds one phase.")
    put("  typedef struct packed {")
    put("    logic [DPC_TEST_MAX-1:0]                       used;")
    put("    logic [DPC_TEST_MAX-1:0][DPC_TEST_W-1:0]       phase;")
    put("    logic [DPC_TEST_MAX-1:0][DPC_ARC_W-1:0]        lower;")
    put("    logic [DPC_TEST_MAX-1:0][DPC_ARC_W-1:0]        upper;")
    put("  } dpc_test_set_t;")
    put("")
    put("  localparam dpc_test_set_t DPC_TEST_SET[DPC_FORMAT_SLOTS][DPC_CLASS_SLOTS][DPC_CLASS_SLOTS] = '{")
    format_items = []
    slots = [(name, rows) for name, _, _, rows in tables]
    slots += [("unused", padded_rows())] * (FORMAT_SLOTS - len(tables))
    for name, rows in slots:
        row_items = []
        for first, row in enumerate(rows):
            col_items = []
            for second, phases in enumerate(row):
                arcs = neighbour_arcs(phases)
                used = ["1'b1"] * len(phases) + ["1'b0"] * (count - len(phases))
                phase_words = [
                    f"10'd{phase % (1 << (ANGLE_BITS - 2))}" for phase in phases
                ] + ["10'd0"] * (count - len(phases))
                lower = [f"11'd{arc[0]}" for arc in arcs] + ["11'd0"] * (count - len(phases))
                upper = [f"11'd{arc[1]}" for arc in arcs] + ["11'd0"] * (count - len(phases))
                # Packed arrays list the highest index first
                text = (
                    f"          // {name} classes {first}, {second}: "
                    + (", ".join(str(phase) for phase in phases))
                    + "\n          '{\n"
                    + "              {" + ", ".join(reversed(used)) + "},\n"
                    + "              {" + ", ".join(reversed(phase_words)) + "},\n"
                    + "              {" + ", ".join(reversed(lower)) + "},\n"
                    + "              {" + ", ".join(reversed(upper)) + "}\n"
                    + "          }"
                )
                col_items.append(text)
            row_items.append("        '{\n" + ",\n".join(col_items) + "\n        }")
        format_items.append("      '{\n" + ",\n".join(row_items) + "\n      }")
    put(",\n".join(format_items))
    put("  };")
    put("")
    put("endpackage")
    put("/* verilator lint_on UNUSEDPARAM */")
    path.write_text("\n".join(lines) + "\n")


def listing(tables):
    print("CORDIC angles (2^16 per turn):", cordic_angles())
    for name, points, classes, rows in tables:
        modulus = cma_modulus(points)
        print(
            f"{name}: CMA modulus {modulus:.6f} -> "
            f"{checked_round((1 << RING_FRAC) * modulus, 'modulus')}"
        )
        for index, radii in enumerate(classes):
            power = class_power(points, radii)
            print(f"  class {index} radii^2 {radii} power {power:.6f} -> {round_away(power * (1 << RING_FRAC))}")
        for first in range(len(classes)):
            for second in range(len(classes)):
                phases = rows[first][second]
                print(f"  ({first},{second}) n={len(phases)}: {phases}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", type=pathlib.Path, default=OUTPUT)
    parser.add_argument("--check", action="store_true", help="check the neighbour rule")
    parser.add_argument("--list", action="store_true", help="print the tables")
    parser.add_argument("--accuracy", action="store_true", help="print the CORDIC error")
    arguments = parser.parse_args()
    tables = build_tables()
    if arguments.accuracy:
        print(f"largest CORDIC error: {accuracy():.3f} binary angles")
        return
    if arguments.check:
        check(tables)
    if arguments.list:
        listing(tables)
        return
    emit(tables, arguments.output)


if __name__ == "__main__":
    main()
