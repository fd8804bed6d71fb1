#!/usr/bin/env python3
# =============================================================================
# check_mean_table.py : exhaustive check of the median unit's mean table
# =============================================================================
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl" / "vtnr_median.sv"
PIXEL_MAX = 65535
MAX_COUNT = 5

def constants(text):
    """Widths and the reciprocal of each count, as the design declares them."""
    values = {}
    for name in ("RECIP_W", "RECIP_SHIFT"):
        found = re.search(rf"localparam int unsigned {name} = (\d+);", text)
        if not found:
            sys.exit(f"check_mean_table: {name} not found in {RTL.name}")
        values[name] = int(found.group(1))
    body = re.search(r"function automatic logic \[RECIP_W-1:0\] reciprocal\(.*?endfunction",
                     text, re.S)
    if not body:
        sys.exit(f"check_mean_table: reciprocal table not found in {RTL.name}")
    table = {int(count): int(value) for count, value in
             re.findall(r"COUNT_W'\((\d+)\):\s*return RECIP_W'\((\d+)\);", body.group(0))}
    if sorted(table) != list(range(1, MAX_COUNT + 1)):
        sys.exit(f"check_mean_table: table holds counts {sorted(table)}, expected 1 to 5")
    return values["RECIP_W"], values["RECIP_SHIFT"], table

def main():
    recip_w, shift, table = constants(RTL.read_text())
    half = recip_w // 2
    sums = np.arange(0, MAX_COUNT * PIXEL_MAX + 1, dtype=np.int64)
    failed = 0

    # The product is formed in the design's two halves of the reciprocal, and
    # the whole quotient is compared, since sums above n x 65535 give means
    # wider than a pixel.
    for count, recip in table.items():
        numer = 2 * sums + count
        low = numer * (recip & ((1 << half) - 1))
        high = numer * (recip >> half)
        mean = (low + (high << half)) >> shift
        want = numer // (2 * count)
        wrong = np.nonzero(mean != want)[0]
        if recip >= 1 << recip_w or wrong.size:
            failed += 1
            first = int(sums[wrong[0]]) if wrong.size else 0
            print(f"FAIL n = {count}, reciprocal {recip}: {wrong.size} sums wrong, first S = "
                  f"{first}")
        else:
            print(f"pass n = {count}, reciprocal {recip}: S from 0 to {int(sums[-1])}")

    print(f"mean table: {len(table) - failed} of {len(table)} counts exact")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
