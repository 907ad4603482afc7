#!/usr/bin/env python3
import argparse
import itertools
import sys

import numpy as np
from scipy.optimize import Bounds, LinearConstraint, milp

PERIOD = 15  # cycles per row
PHASE_SLOTS = 16  # phase counter values, the last one unused
NUM_UNITS = 12
NUM_STAGES = 8
CELL_LATENCY = 17  # cell start to x out
X_DELAY = 2  # registers after the unit select of a cell unit
ROW_DELAY = 1  # registers after the row select of a cell unit
BOUNDARY_X_DELAY = 1  # register after the source select of the boundary
X_LATENCY = CELL_LATENCY + X_DELAY  # cell start to the start of the cell below
BOUNDARY_LATENCY = CELL_LATENCY + BOUNDARY_X_DELAY  # cell start to the start of the boundary below
DISP_COL = 24
LEAD_MAX = PERIOD  # latest cell start after its boundary, while its directions are held
DISP_LEAD_MAX = 5  # latest lead of the last displacement cell
ROW_SELECT = (0, PERIOD - 1)  # cycles in which a stage-0 cell can select its row word
DISP_SELECT = (2, PERIOD + 1)  # the displacement word is summed in two cycles after the rest
COLUMNS = list(range(1, 8)) + [DISP_COL] + [8 + m for m in range(16)]


def stages_of(col):
    return col if col < 8 else NUM_STAGES


def solve(spacing):
    start = [0]
    for gap in spacing:
        start.append(start[-1] + gap)
    if len({s % PERIOD for s in start}) < NUM_STAGES:
        return None
    drift = [0]
    for gap in spacing:
        drift.append(drift[-1] + gap - X_LATENCY)

    # The cells of a column start X_LATENCY apart, so their lead moves by the drift at every stage.
    options = []
    for col in COLUMNS:
        select_first, select_last = DISP_SELECT if col == DISP_COL else ROW_SELECT
        choices = []
        for first_lead in range(1, LEAD_MAX + 1):
            if not select_first <= first_lead - ROW_DELAY <= select_last:
                continue
            residues = []
            for stage in range(stages_of(col)):
                lead = first_lead - drift[stage]
                if not 1 <= lead <= LEAD_MAX:
                    break
                if col < 8 and stage == col - 1 and lead != spacing[stage] - BOUNDARY_LATENCY:
                    break
                if col == DISP_COL and stage == NUM_STAGES - 1 and lead > DISP_LEAD_MAX:
                    break
                residues.append((start[stage] + lead) % PERIOD)
            else:
                choices.append((first_lead, residues))
        if not choices:
            return None
        options.append(choices)

    variables = [(col, choice) for col, choices in enumerate(options) for choice in range(len(choices))]
    rows, low, high = [], [], []
    for col in range(len(options)):
        rows.append([1.0 if var[0] == col else 0.0 for var in variables])
        low.append(1)
        high.append(1)
    for residue in range(PERIOD):
        rows.append([options[c][k][1].count(residue) for c, k in variables])
        low.append(0)
        high.append(NUM_UNITS)
    result = milp(c=np.zeros(len(variables)), constraints=LinearConstraint(np.array(rows), low, high),
                  integrality=np.ones(len(variables)), bounds=Bounds(0, 1))
    if result.status != 0:
        return None
    first = {}
    for value, (col, choice) in zip(result.x, variables):
        if value > 0.5:
            first[COLUMNS[col]] = options[col][choice][0]
    return start, drift, first


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    best = None
    for spacing in itertools.product([BOUNDARY_LATENCY + 1, BOUNDARY_LATENCY + 2], repeat=NUM_STAGES - 1):
        if best and sum(spacing) >= sum(best[0]):
            continue
        found = solve(spacing)
        if found:
            best = (spacing, found)
    if best is None:
        sys.exit("no schedule")
    spacing, (start, drift, first) = best

    tap_of = {}
    table = [[None] * PERIOD for _ in range(NUM_UNITS)]
    for col in COLUMNS:
        cells = []
        for stage in range(stages_of(col)):
            tap_of[(stage, col)] = start[stage] + first[col] - drift[stage]
            cells.append((stage, col, tap_of[(stage, col)] % PERIOD))
        for unit in range(NUM_UNITS):
            if all(table[unit][r] is None for _, _, r in cells):
                for stage, c, r in cells:
                    table[unit][r] = (stage, c)
                break
        else:
            for stage, c, r in cells:
                unit = next(u for u in range(NUM_UNITS) if table[u][r] is None)
                table[unit][r] = (stage, c)

    unit_of = {}
    for unit in range(NUM_UNITS):
        for residue in range(PERIOD):
            if table[unit][residue] is not None:
                unit_of[table[unit][residue]] = unit

    def fmt(values):
        return "'{" + ", ".join(str(v) for v in values) + "}"

    slot_rows = []
    tap_rows = []
    source_rows = []
    for unit in range(NUM_UNITS):
        slots, taps, sources = [], [], []
        for residue in range(PHASE_SLOTS):
            cell = table[unit][residue] if residue < PERIOD else None
            if cell is None:
                slots.append("'{1'b0, 3'd0, 5'd0}")
                taps.append(0)
                sources.append(0)
            else:
                slots.append(f"'{{1'b1, 3'd{cell[0]}, 5'd{cell[1]}}}")
                taps.append(tap_of[cell])
                sources.append(unit_of[(cell[0] - 1, cell[1])] if cell[0] > 0 else 0)
        slot_rows.append("'{" + ", ".join(slots) + "}")
        tap_rows.append(fmt(taps))
        source_rows.append(fmt(sources))
    cell_unit_rows = []
    for stage in range(NUM_STAGES):
        cell_unit_rows.append(fmt(unit_of.get((stage, col), -1) for col in range(25)))
    boundary_stage = [-1] * PHASE_SLOTS
    for stage in range(NUM_STAGES):
        boundary_stage[start[stage] % PERIOD] = stage
    boundary_source = [0] + [unit_of[(stage - 1, stage)] for stage in range(1, NUM_STAGES)]

    def block(rows):
        return "'{\n" + ",\n".join("      " + row for row in rows) + "\n  }"

    with open(args.out, "w") as out:
        out.write(f"""// Static schedule of the QR array cells on the shared cell units, generated by dv/unit/qrd/gen_sched.py.
package tgl_qrd_sched_pkg;

  localparam int PERIOD = {PERIOD};  // cycles per input row
  localparam int NUM_UNITS = {NUM_UNITS};
  localparam int NUM_STAGES = {NUM_STAGES};
  localparam int NUM_COLS = 25;  // 8 R, 16 Q1^H, 1 displacement
  localparam int DISP_COL = {DISP_COL};
  localparam int STAGE_W = 3;
  localparam int COL_W = 5;
  localparam int PHASE_W = 4;
  localparam int PHASE_SLOTS = 1 << PHASE_W;  // tables cover every phase code, the last one idle

  typedef struct packed {{
    logic               valid;
    logic [STAGE_W-1:0] stage;
    logic [COL_W-1:0]   col;
  }} slot_t;

  // The tables below are written by dv/unit/qrd/gen_sched.py, which places every cell. Times
  // count cycles after a row is issued.

  // BOUNDARY
  localparam int STAGE_START[NUM_STAGES] = {fmt(start)};
  localparam int BOUNDARY_STAGE[PHASE_SLOTS] = {fmt(boundary_stage)};  // -1 where no row starts
  localparam int BOUNDARY_SOURCE[NUM_STAGES] = {fmt(boundary_source)};  // unit holding x of the next row

  // CELL UNITS
  localparam slot_t SLOT[NUM_UNITS][PHASE_SLOTS] = {block(slot_rows)};
  localparam int UNIT_TAP[NUM_UNITS][PHASE_SLOTS] = {block(tap_rows)};  // start time of each slot
  localparam int UNIT_SOURCE[NUM_UNITS][PHASE_SLOTS] = {block(source_rows)};  // unit of the cell above

  // CELLS
  localparam int CELL_UNIT[NUM_STAGES][NUM_COLS] = {block(cell_unit_rows)};  // -1 where none

endpackage
""")


if __name__ == "__main__":
    main()
