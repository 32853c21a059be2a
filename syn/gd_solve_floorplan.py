#!/usr/bin/env python3
"""Write the block placement of the solver part (syn/gd_solve_macros.tcl) and print its die."""

import argparse

# block sizes in um, from the abstracts of the block layouts, the smaller ones rounded
LANE = 54.243
SIZES = {
    "u_chol": 410.180,
    "u_store": 144.209,
    "u_coef": 106.0,
    "u_basis": 98.637,
    "u_prep": 68.0,
    "u_update": 73.0,
    "u_arb": 6.0,
}

# lane array, with the broadcast trunk across its middle
NUM_GROUPS = 8
GROUP_LEN = 16
ROWS = GROUP_LEN // 2
CENTER_GAP = 32.0
GROUP_GAP = 8.0
CHAIN_GAP = 4.0
OPERAND_GAP = 16.0
TRUNK = 140.0

# die
SIDE_MARGIN = 20.0
BOTTOM_MARGIN = 25.0
TOP_MARGIN = 20.0
BAND = 240.0
BLOCK_GAP = 40.0
CORE_MARGIN = 2.0


def lane_name(lane):
    group = lane // GROUP_LEN
    return f"u_lanes.g_chain[{group}].g_lane[{lane}].u_lane"


def row_offsets():
    # Rows alternate R0 and MX, so that a chain gap lies between the north edges of a pair
    # and an operand gap, or the trunk, between the south edges of two pairs.
    offsets = []
    y = 0.0
    for row in range(ROWS):
        offsets.append(y)
        if row % 2 == 0:
            y += LANE + CHAIN_GAP
        elif row == ROWS // 2 - 1:
            y += LANE + TRUNK
        else:
            y += LANE + OPERAND_GAP
    return offsets, y - OPERAND_GAP


def trunk_bottom():
    offsets, _ = row_offsets()
    return offsets[ROWS // 2 - 1] + LANE


def lanes(origin_x, origin_y):
    offsets, _ = row_offsets()
    group_width = 2 * LANE + CENTER_GAP + GROUP_GAP
    places = []
    for group in range(NUM_GROUPS):
        left = origin_x + group * group_width
        right = left + LANE + CENTER_GAP
        for index in range(GROUP_LEN):
            lane = group * GROUP_LEN + index

            # up the left column and down the right one, so the tail of each group ends at
            # the bottom of the array; both columns turn their east edge to the center gap
            if index < ROWS:
                row = index
                x = left
                orient = "R0" if row % 2 == 0 else "MX"
            else:
                row = GROUP_LEN - 1 - index
                x = right
                orient = "MY" if row % 2 == 0 else "R180"
            places.append((lane_name(lane), x, origin_y + offsets[row], orient))
    return places, NUM_GROUPS * group_width - GROUP_GAP


def blocks(origin_x, origin_y, strip):
    # prep sits to the west of the factorization, and the update in the band above it,
    # beside the coefficient store
    chol = SIZES["u_chol"]
    x = origin_x
    places = [("u_store", x, origin_y + strip - SIZES["u_store"])]
    x += SIZES["u_store"] + BLOCK_GAP
    places.append(("u_prep", x, origin_y + (strip - SIZES["u_prep"]) / 2))
    x += SIZES["u_prep"] + BLOCK_GAP
    places.append(("u_chol", x, origin_y))
    update_x = x + (chol - SIZES["u_update"]) / 2
    update_y = origin_y + strip + (BAND - SIZES["u_update"]) / 2
    places.append(("u_update", update_x, update_y))
    coef_x = update_x - BLOCK_GAP - SIZES["u_coef"]
    places.append(("u_coef", coef_x, origin_y + strip + (BAND - SIZES["u_coef"]) / 2))
    return [(name, px, py, "R0") for name, px, py in places]


def trunk_blocks(trunk_y):
    # the basis at the west end of the trunk, next to the ports of the aligned streams
    basis = SIZES["u_basis"]
    x = SIDE_MARGIN
    y = trunk_y + (TRUNK - basis) / 2
    places = [("u_basis", x, y, "R0")]
    places.append(("u_arb", x + basis + BLOCK_GAP, trunk_y + TRUNK / 2, "R0"))
    return places


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="Tcl file with the place_macro commands")
    args = parser.parse_args()

    strip = SIZES["u_chol"]
    array_y = BOTTOM_MARGIN + strip + BAND
    lane_places, array_width = lanes(SIDE_MARGIN, array_y)
    _, array_height = row_offsets()
    width = round(2 * SIDE_MARGIN + array_width, 3)
    height = round(array_y + array_height + TOP_MARGIN, 3)
    places = blocks(SIDE_MARGIN, BOTTOM_MARGIN, strip)
    places += trunk_blocks(array_y + trunk_bottom())
    places += lane_places

    with open(args.out, "w", encoding="ascii") as out:
        out.write("# written by syn/gd_solve_floorplan.py\n")
        out.write("# die 0 0 %.3f %.3f\n\n" % (width, height))
        out.write("# netlist names carry escaped brackets, so each block is found by its plain name\n")
        out.write("set gd_insts {}\n")
        out.write("foreach inst [[ord::get_db_block] getInsts] {\n")
        out.write("  dict set gd_insts [string map {\\\\ {}} [$inst getName]] [$inst getName]\n")
        out.write("}\n\n")
        for name, x, y, orient in places:
            out.write(
                "place_macro -macro_name [dict get $gd_insts {%s}] -location {%.3f %.3f} "
                "-orientation %s\n" % (name, x, y, orient)
            )
    print("DIE_AREA  = 0 0 %.3f %.3f" % (width, height))
    print(
        "CORE_AREA = %.3f %.3f %.3f %.3f"
        % (CORE_MARGIN, CORE_MARGIN, width - CORE_MARGIN, height - CORE_MARGIN)
    )


if __name__ == "__main__":
    main()
