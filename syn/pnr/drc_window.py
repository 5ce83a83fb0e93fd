"""Window of the routed layout for the PDK's DRC, and the count of DRC markers in a window or on the die."""

import argparse
import sys
from pathlib import Path


def parse_box(text):
    values = [float(value) for value in text.split(",")]
    if len(values) != 4 or values[0] >= values[2] or values[1] >= values[3]:
        raise argparse.ArgumentTypeError(f"window {text}: give x0,y0,x1,y1 in um")
    return values


def clip(args):
    import klayout.db as db

    x0, y0, x1, y1 = args.window
    border = args.border
    layout = db.Layout()
    layout.read(str(args.gds))
    top = layout.cell(args.top)
    if top is None:
        print(f"drc window: no cell {args.top} in {args.gds}", file=sys.stderr)
        return 1
    box = db.DBox(x0 - border, y0 - border, x1 + border, y1 + border)
    window = layout.clip(top.cell_index(), box.to_itype(layout.dbu))
    layout.cell(window).name = f"{args.top}_window"
    options = db.SaveLayoutOptions()
    options.select_cell(window)
    layout.write(str(args.output), options)
    return 0


# Shapes cut at the edge of the clip give false width, spacing, enclosure and latch-up
# markers, so a marker counts only where its box lies wholly inside the window, and the band of
# the border around it is only checked as the surroundings of the window. A deep run reports a
# marker once in its cell, so it is counted at every placement of that cell in the window.
# Without a window every marker of the die is counted.
def count(args):
    import klayout.db as db
    import klayout.rdb as rdb

    window = db.DBox(*args.window) if args.window else None
    waivers = read_waivers(args.waivers) if args.waivers else {}
    waived = {}
    databases = []
    for folder in args.folder:
        found = sorted(folder.glob("*.lyrdb"))
        if not found:
            print(f"drc count: no DRC database in {folder}", file=sys.stderr)
            return 1
        databases.extend(found)
    rules = {}
    outside = 0
    for database in databases:
        report = rdb.ReportDatabase("")
        report.load(str(database))
        placements = {}

        def place(cell_id):
            if cell_id not in placements:
                cell = report.cell_by_id(cell_id)
                references = list(cell.each_reference())
                if cell.name() == report.top_cell_name:
                    placements[cell_id] = [db.DCplxTrans()]
                elif not references:
                    raise ValueError(f"cell {cell.name()} is not placed in the top cell")
                else:
                    placements[cell_id] = [parent * reference.trans
                                           for reference in references
                                           for parent in place(reference.parent_cell_id)]
            return placements[cell_id]

        for item in report.each_item():
            rule = report.category_by_id(item.category_id()).name().strip("'")
            boxes = [shape_box(value) for value in item.each_value()]
            boxes = [box for box in boxes if box is not None]
            if not boxes:
                print(f"drc count: {database.name}: item of {rule} without a shape", file=sys.stderr)
                return 1
            local = db.DBox()
            for box in boxes:
                local += box
            try:
                transforms = place(item.cell_id())
            except ValueError as error:
                print(f"drc count: {database.name}: {error}", file=sys.stderr)
                return 1
            cell = report.cell_by_id(item.cell_id()).name()
            for transform in transforms:
                placed = transform * local
                if window and not (window.contains(placed.p1) and window.contains(placed.p2)):
                    outside += 1
                elif (cell, rule) in waivers:
                    waived[(rule, cell)] = waived.get((rule, cell), 0) + 1
                else:
                    rules[rule] = rules.get(rule, 0) + 1
    if window:
        x0, y0, x1, y1 = args.window
        lines = [f"window {x0:g} {y0:g} {x1:g} {y1:g}", f"border {args.border:g} {outside}"]
    else:
        lines = ["die"]
    lines.extend(f"rule {rule} {rules[rule]}" for rule in sorted(rules))
    lines.extend(f"waived {rule} {cell} {waived[(rule, cell)]}" for rule, cell in sorted(waived))
    lines.append("end")
    args.output.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


# A marker is waived only by its rule together with the cell it lies in, so a waiver never
# covers the same rule in the placed and routed logic.
def read_waivers(path):
    waivers = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            raise SystemExit(f"drc window: {path.name}: a waiver needs a cell, a rule and a reason")
        waivers[(fields[0], fields[1])] = fields[2]
    return waivers


def shape_box(value):
    for test, shape in (("is_polygon", "polygon"), ("is_edge_pair", "edge_pair"),
                        ("is_box", "box"), ("is_edge", "edge"), ("is_path", "path")):
        if getattr(value, test)():
            shape = getattr(value, shape)()
            return shape if test == "is_box" else shape.bbox()
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=["clip", "count"])
    parser.add_argument("--window", type=parse_box)
    parser.add_argument("--border", type=float, default=30.0)
    parser.add_argument("--gds", type=Path)
    parser.add_argument("--top")
    parser.add_argument("--folder", type=Path, action="append")
    parser.add_argument("--waivers", type=Path)
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()
    if args.step == "clip":
        if args.gds is None or args.top is None or args.window is None:
            parser.error("clip needs --window, --gds and --top")
        return clip(args)
    if args.folder is None:
        parser.error("count needs --folder")
    return count(args)


if __name__ == "__main__":
    sys.exit(main())
