#!/usr/bin/env python3
"""Checks syn/drc_summary.py on the four-bank layout and its hand-written report."""
import re
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import drc_summary  # noqa: E402

# Channel widths and facing pin rows, from the bank boxes that place_macro logs
# for this core (M2 tops out at 839.24 um, M3 starts at 979.02 um)
CHANNELS = {
    "column 1, core edge and M1": (158.76 - 22.68, 1),
    "column 1, M1 and M2": (502.78 - 495.22, 0),
    "column 1, M2 and M3": (979.02 - 839.24, 2),
    "column 1, M4 and core edge": (1799.28 - 1659.50, 1),
}


def refused(text):
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / "drc.rpt"
        if text is not None:
            path.write_text(text)
        try:
            drc_summary.read_report(str(path))
        except drc_summary.SummaryError:
            return True
    return False


def main():
    report, dump = sys.argv[1], sys.argv[2]
    layout = drc_summary.read_layout(dump)
    gaps = drc_summary.channels(layout)
    markers = drc_summary.read_report(report)
    expected = re.findall(r"comment: expect (.+)", Path(report).read_text())
    failures = []
    if len(expected) != len(markers):
        failures.append(f"{len(markers)} violations read, {len(expected)} expected")
    for marker, want in zip(markers, expected):
        got = " ".join(drc_summary.classify(marker, layout, gaps)).strip()
        if got != want:
            failures.append(f"{marker['type']} at {marker['box'][:2]} on {marker['layer']}: {got}, expected {want}")

    found = {gap["name"]: gap for gap in gaps}
    for name, (width, rows) in CHANNELS.items():
        gap = found.get(name)
        if gap is None or abs(gap["width"] - width) > 0.01 or len(gap["rows"]) != rows:
            failures.append(f"channel {name}: not {width:.2f} um with {rows} pin rows")

    text = Path(report).read_text()
    broken = {
        "an empty report": "",
        "a missing report": None,
        "an unknown line": text + "\tdetails: none\n",
        "a violation without its bbox": text.rsplit("\tbbox", 1)[0],
        "an unknown source": text.replace("net:clk_i", "pin:clk_i", 1),
        "a bbox before its sources": "violation type: Short\n" + text.splitlines(True)[3],
    }
    for name, broken_text in broken.items():
        if not refused(broken_text):
            failures.append(f"{name} was read without an error")

    for failure in failures:
        print(failure)
    print(f"{'FAIL' if failures else 'PASS'} pnr-drc-test ({len(markers)} violations, {len(broken)} broken reports)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
