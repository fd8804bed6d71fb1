#!/usr/bin/env python3
# =============================================================================
# check_model.py : recomputes the reference model's results with NumPy
# =============================================================================
import argparse
import pathlib
import subprocess
import sys

import numpy as np
from scipy import ndimage

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import make_phantoms  # noqa: E402  region masks of the speckle phantoms

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
RUNS = ("clean16", "clean8", "single", "motion", "motion8", "errors8", "errors16", "shapes",
        "warp", "median")
EPS = 1e-6
TRUE_MOTION = {"texture_subpixel": (-1, 2)}  # quarter pixels from frame t to t-1
MOTION_TARGET = 0.95
SPECKLE_CASES = {"speckle_static": (lambda n: (0, 0), "clean16"),      # region offsets, run
                 "speckle_motion": (lambda n: (n, n // 2), "motion")}
SPECKLE_TARGET = 1.6
COUNT = {"passed": 0, "failed": 0}
COARSE_COLUMNS_B8 = 8  # decimated support columns at 8x8, as the model's default

def check(ok, what):
    COUNT["passed" if ok else "failed"] += 1
    if not ok:
        print(f"FAIL {what}")
    return ok

def compare(tag, got, want):
    """One check per key of want. A flat dump is compared in the expected shape."""
    for key, value in want.items():
        value, actual = np.asarray(value), np.asarray(got[key])
        if actual.size != value.size:
            check(False, f"{tag}: {key} has {actual.size} values, expected {value.size}")
        elif (wrong := np.argwhere(actual.reshape(value.shape) != value)).size:
            at = tuple(int(i) for i in wrong[0])
            check(False, f"{tag}: {key}, {len(wrong)} differ, first at {at} expected {value[at]} "
                         f"got {actual.reshape(value.shape)[at]}")
        else:
            check(True, key)

def compare_frames(name, frames, expected):
    check(len(frames) == len(expected), f"{name}: {len(frames)} frames, expected {len(expected)}")
    for n, (frame, want) in enumerate(zip(frames, expected)):
        compare(f"{name} frame {n}", frame, want)

def execute(command, case=None):
    """Runs the build, or the driver on a case, printing the end of the output on a failure."""
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=case and 120)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(error)
        return False
    ok = result.returncode == 0 and ("TEST PASSED" if case else "") in result.stdout
    if not ok:
        print(result.stdout[-3000:], result.stderr[-3000:], sep="\n")
    return ok

# =============================================================================
# Dumps and arithmetic
# =============================================================================

def pairs(words):
    return dict(zip(words[0::2], (int(w) for w in words[1::2])))

def read_run(path):
    """Header of a dump, with its other leading lines gathered per key, and its frames."""
    frames = []
    with open(path, encoding="ascii") as handle:
        header = pairs(handle.readline().split()[1:])
        for key, *values in (line.split() for line in handle if line.strip()):
            if key == "frame":
                frames.append(pairs([key, *values]))
            elif frames:
                values = np.array(values, dtype=np.int64)
                frames[-1][key] = np.where(values > 127, values - 256, values) \
                    if key == "vectors" else values
            else:
                header.setdefault(key + "s", []).extend(int(w) for w in values)
    return header, frames

def decimate(image):
    height, width = image.shape
    rows = np.minimum(np.arange((height + 3) // 4 * 4), height - 1)
    cols = np.minimum(np.arange((width + 3) // 4 * 4), width - 1)
    sums = image[np.ix_(rows, cols)].reshape(len(rows) // 4, 4, len(cols) // 4, 4).sum(axis=(1, 3))
    return (sums + 8) >> 4

def blend(median, cur, weight):
    return (weight * median + (256 - weight) * cur + 128) >> 8

def rounded_median(stack):
    """numpy.median, then half up, because an even count rounds the mean of the middle pair up."""
    return np.floor(np.nanmedian(stack, axis=0) + 0.5).astype(np.int64)

def bilinear(ref, xs, ys, vx, vy):
    """Integer quarter-pixel warp with clamped reads, and where all four taps are inside."""
    height, width = ref.shape
    ix, iy, fx, fy = xs + (vx >> 2), ys + (vy >> 2), vx & 3, vy & 3

    def at(dx, dy):
        return ref[np.clip(iy + dy, 0, height - 1), np.clip(ix + dx, 0, width - 1)]

    warped = ((4 - fx) * (4 - fy) * at(0, 0) + fx * (4 - fy) * at(1, 0)
              + (4 - fx) * fy * at(0, 1) + fx * fy * at(1, 1) + 8) >> 4
    inside = (ix >= 0) & (iy >= 0) & (ix + (fx > 0) <= width - 1) & (iy + (fy > 0) <= height - 1)
    return warped, inside

# =============================================================================
# Frames without motion
# =============================================================================

def check_clean(name, header, frames, stored):
    block, depth = 16 if header["block16"] else 8, min(header["hist"] - 1, 4)
    blocks = -(-header["width"] // block) * -(-header["height"] // block)
    compare_frames(name, frames, [{
        "refs": min(n, depth), "events": 1, "stored": stored[n], "dec": decimate(stored[n]),
        "out": blend(rounded_median(stored[max(n - depth, 0):n + 1]), stored[n], header["weight"]),
        "valid": np.full(blocks, (1 << min(n, depth)) - 1),
        "keep": np.full(blocks, (1 << min(n, depth)) - 1), "vectors": np.zeros(8 * blocks)}
        for n in range(len(stored))])

def check_shapes(name, header, frames, beats):
    """Frame repair of malformed input, replayed beat by beat."""
    width, height, mask = header["width"], header["height"], (1 << header["depth"]) - 1
    expected, cur, x, y, complete = [], None, 0, 0, False
    for data, user, last in beats:
        if cur is None or complete or user and x < width:
            if not user:
                if cur is not None:
                    cur["extra"] = 1
                continue
            if cur is not None and not complete:
                cur["malformed"] = 1  # incomplete line, the rest of the frame stays zero
            cur, x, y, complete = {"stored": np.zeros((height, width), dtype=np.int64),
                                   "malformed": 0, "extra": 0}, 0, 0, False
            expected.append(cur)
        if x >= width:
            cur["malformed"] = 1
        else:
            cur["stored"][y, x] = data & mask
            x += 1
            cur["malformed"] |= last and x < width
        if last:
            x, y = 0, y + 1
            complete = y == height
    if expected and not complete and not (y == height - 1 and x >= width):
        expected.pop()

    history = []
    for want in expected:
        pixels, dropped = want["stored"], want["malformed"] | want["extra"]
        want.update(refs=len(history), events=1 | 4 * dropped,
                    out=blend(rounded_median(np.stack([pixels] + history)), pixels, 256))
        history = [] if dropped else [pixels] + history[:3]
    compare_frames(name, frames, expected)

# The integer warp adds 8 to a sum with four fraction bits and shifts, so it lies in
# (s - 0.5, s + 0.5] around the exact value s. Quarter-pixel weights are exact, hence EPS.
def check_warp(name, header, reference):
    height, width = reference.shape
    yy, xx = np.mgrid[0:height, 0:width]
    vectors = np.reshape(header.get("warps", []), (-1, 2))
    check(len(vectors) > 0, f"{name}: no vectors")
    for (vx, vy), got in zip(vectors, np.reshape(header.get("values", []), (-1, height, width))):
        tag = f"{name} vector ({vx}, {vy})"
        valid = bilinear(reference, xx, yy, vx, vy)[1]
        if not check(np.array_equal(got >= 0, valid), f"{tag}: valid map differs"):
            continue
        exact = ndimage.map_coordinates(reference.astype(np.float64),
                                        [yy + vy / 4.0, xx + vx / 4.0], order=1, mode="nearest")
        bad = np.argwhere(valid & ((got - exact <= -0.5 + EPS) | (got - exact > 0.5 + EPS)))
        y, x = bad[0] if bad.size else (0, 0)
        check(not bad.size, f"{tag}: pixel ({x}, {y}) expected {exact[y, x]:.4f} got {got[y, x]}")

def check_median(name, rows):
    valid = rows[:, 5:6] >> np.arange(4) & 1
    median = rounded_median(np.column_stack([rows[:, 0], np.where(valid, rows[:, 1:5], np.nan)]).T)
    compare(name, {"median and blend": rows[:, 7:9]},
            {"median and blend": np.column_stack([median, blend(median, rows[:, 0], rows[:, 6])])})

# =============================================================================
# Motion chain
# =============================================================================

def parabola(minus, winner, plus):
    """Four times the vertex offset, rounded to nearest with ties toward zero."""
    den, n = minus + plus - 2 * winner, abs(minus - plus)
    if winner > min(minus, plus) or den <= 0:
        return 0
    return int(np.sign(minus - plus)) * (int(4 * n > den) + int(4 * n > 3 * den))

def predict_coarse(left, above, bx, by):
    """Left neighbour in the first row, else the median of left, above and above-right."""
    if by == 0:
        return left
    last = len(above) - 1
    trio = [above[bx] if bx == 0 else left, above[bx], above[min(bx + 1, last)]]
    return tuple(int(np.median([vector[i] for vector in trio])) for i in (0, 1))

def expected_motion_run(header, phantom):
    """Every frame of a sequence with the estimators present, read errors included."""
    count, height, width = phantom.shape
    reach, limit, span = header["range"], 4 * header["range"], (header["range"] + 3) // 4
    block = 16 if header["block16"] else 8
    blocks_x, blocks_y, shift = -(-width // block), -(-height // block), 4 if block == 16 else 3
    dec_h, dec_w, height_pad = (height + 3) // 4, (width + 3) // 4, (height + 15) // 16 * 16
    dec_bytes, field_bytes = (dec_w + 15) // 16 * 32, blocks_x * 16
    frame_pages = -(-((width + 15) // 16) * height_pad * 32 // 4096)
    dec_at, field_at = frame_pages * 4096, (frame_pages - (-dec_h * dec_bytes // 4096)) * 4096
    yy, xx = np.mgrid[0:height, 0:width]
    block_of = yy // block * blocks_x + xx // block
    offset_y, offset_x = np.mgrid[-span:span + 1, -span:span + 1].reshape(2, -1)
    columns = 4 if block == 16 else COARSE_COLUMNS_B8
    pen = (header["penalty"] << (header["depth"] - 8)) * 4 * columns // 16

    # A tile burst covers 8 strip lines. A decimated line or a field row is read
    # as bursts that cover exactly its own bytes.
    def lost(frame, offset, size):
        low = header.get("base", 0) + header.get("step", 0) * (frame % 6) + offset
        return any(low <= e < low + size for e in header.get("errors", []))

    def tiles_lost(frame, x0, x1, y0, y1, clamp=True):
        """Tiles of a window clamped into the frame, or with clamp off, cut to it."""
        if not clamp and (x1 < 0 or y1 < 0 or x0 >= width or y0 >= height):
            return False
        x0, x1 = (min(max(x, 0), width - 1) for x in (x0, x1))
        y0, y1 = (min(max(y, 0), height - 1) for y in (y0, y1))
        return any(lost(frame, (s * height_pad + 8 * t) * 32, 256)
                   for s in range(x0 // 16, x1 // 16 + 1) for t in range(y0 // 8, y1 // 8 + 1))

    def best(costs, vx, vy):
        """Lowest cost, then smallest |vx| + |vy|, then first in raster order."""
        first = np.lexsort((vx, vy, np.abs(vx) + np.abs(vy), costs))[0]
        return (int(vx[first]), int(vy[first])), int(costs[first])

    def search(ref, candidates):
        vx, vy = np.array(candidates).T
        warped = bilinear(ref, xs, ys, vx[:, None, None], vy[:, None, None])[0]
        return best(np.abs(pixels - warped).sum(axis=(1, 2)), vx, vy)

    def around(vx, vy, step):
        return [(vx + step * i, vy + step * j) for j in (-1, 0, 1) for i in (-1, 0, 1)
                if abs(vx + step * i) <= limit and abs(vy + step * j) <= limit]

    def clip(vector, bound):
        return tuple(int(np.clip(c, -bound, bound)) for c in vector)

    history, results = [], []
    for n in range(count):
        cur = phantom[n]
        if n >= 2 and results[n - 2]["scene"]:  # frames older than a cut at n - 2 leave the list
            history = [h for h in history if h >= n - 2]
        ref_ids = history[:header["hist"] - 1]
        refs, num_refs = [phantom[i] for i in ref_ids], len(ref_ids)
        prev_cut = n >= 1 and results[n - 1]["scene"]
        dec_cur, dec_ref = decimate(cur), decimate(refs[0]) if refs else None
        failed = [-1] * 4  # first block of each failed reference
        devs, keeps, valids = np.zeros((3, blocks_x * blocks_y), dtype=np.int64)
        vectors, sads = np.zeros((len(devs), 4, 2), np.int64), np.zeros((len(devs), 4), np.int64)

        def charge(k, fails):
            if k < num_refs and fails and failed[k] < 0:
                failed[k] = b

        above = [(0, 0)] * blocks_x
        for by in range(blocks_y):
            left, good_v1 = (0, 0), None
            for bx in range(blocks_x):
                b, x0, y0 = by * blocks_x + bx, bx * block, by * block
                ys, xs = np.mgrid[y0:y0 + block, x0:x0 + block]
                pixels = cur[np.minimum(ys, height - 1), np.minimum(xs, width - 1)]
                mean = (int(pixels.sum()) + block * block // 2) >> (2 * shift)
                devs[b] = int(np.abs(pixels - mean).sum())
                vec, sad = [(0, 0)] * 4, [0] * 4
                if refs:
                    # coarse search and its decimated band, lines s_0 - C to s_3 + C
                    origin, first = ((4 * bx, 4 * by) if block == 16 else
                                     (2 * bx - (columns - 2) // 2, 2 * by - 2))
                    low = max(min(max(first, 0), dec_h - 1) - span, 0)
                    high = min(min(max(first + 3, 0), dec_h - 1) + span, dec_h - 1)
                    band_lost = any(lost(ref_ids[0], dec_at + line * dec_bytes, dec_bytes)
                                    for line in range(low, high + 1))
                    charge(0, band_lost)
                    xd = np.clip(origin + np.arange(columns), 0, dec_w - 1)
                    yd = np.clip(first + np.arange(4), 0, dec_h - 1)
                    moved = dec_ref[np.clip(yd[:, None] + offset_y[:, None, None], 0, dec_h - 1),
                                    np.clip(xd + offset_x[:, None, None], 0, dec_w - 1)]
                    px, py = predict_coarse(left, above, bx, by)
                    distance = np.abs(offset_x - px) + np.abs(offset_y - py)
                    plain = np.abs(dec_cur[np.ix_(yd, xd)] - moved).sum(axis=(1, 2))
                    cx, cy = best(plain + pen * distance, offset_x, offset_y)[0]
                    left = above[bx] = (0, 0) if band_lost else (cx, cy)

                    # sub-sample offset per axis from the plain SADs, then the clamped centre
                    surface, i, j = plain.reshape(2 * span + 1, -1), cy + span, cx + span
                    ox = parabola(*surface[i, j - 1:j + 2]) if abs(cx) < span else 0
                    oy = parabola(*surface[i - 1:i + 2, j]) if abs(cy) < span else 0

                    # fine search and its window, c - 3 to c + B + 2 around the block origin
                    fx, fy = clip((4 * cx + ox, 4 * cy + oy), reach)
                    window_lost = tiles_lost(ref_ids[0], x0 + fx - 3, x0 + fx + block + 2,
                                             y0 + fy - 3, y0 + fy + block + 2)
                    charge(0, window_lost)
                    vec[0], sad[0] = search(refs[0], [
                        (4 * (fx + dx), 4 * (fy + dy)) for dy in range(-2, 3) for dx in range(-2, 3)
                        if abs(fx + dx) <= reach and abs(fy + dy) <= reach])
                    for step in (2, 1):
                        vec[0], sad[0] = search(refs[0], around(*vec[0], step))

                    # a lost v1 is replaced by the row's last good v1, the centre or zero
                    if not (band_lost or window_lost):
                        good_v1 = vec[0]
                    ux, uy = clip(good_v1 or ((0, 0) if band_lost else (4 * fx, 4 * fy)), limit)

                    # field row of the entry under the moved centre
                    row_failed = False
                    if num_refs >= 2:
                        px = min(max(x0 + block // 2 + (ux >> 2), 0), width - 1)
                        py = min(max(y0 + block // 2 + (uy >> 2), 0), height - 1)
                        row, field = py // block, results[ref_ids[0]]
                        entry = row * blocks_x + px // block
                        row_failed = lost(ref_ids[0], field_at + row * field_bytes, field_bytes)
                        charge(0, row_failed)

                    # older references, predicted from the field of reference 1
                    for k in range(2, num_refs + 1):
                        if not row_failed and field["valid"][entry] >> (k - 2) & 1:
                            ex, ey = field["vectors"][entry, k - 2]
                            qx, qy = clip((ux + ex, uy + ey), limit)
                        else:
                            qx, qy = clip((k * ux, k * uy), limit)
                        charge(k - 1, tiles_lost(ref_ids[k - 1], x0 + ((qx - 1) >> 2),
                                                 x0 + ((qx + 1) >> 2) + block, y0 + ((qy - 1) >> 2),
                                                 y0 + ((qy + 1) >> 2) + block))
                        vec[k - 1], sad[k - 1] = search(refs[k - 1], around(qx, qy, 1))

                # warp sources, weighted samples in the frame for block pixels in the frame
                x1, y1 = min(x0 + block, width), min(y0 + block, height)
                for k, (vx, vy) in enumerate(vec[:num_refs]):
                    charge(k, tiles_lost(ref_ids[k], x0 + (vx >> 2), x1 + (vx >> 2) - (vx & 3 == 0),
                                         y0 + (vy >> 2), y1 + (vy >> 2) - (vy & 3 == 0), False))

                # field entry and exclusion, a failed reference reading zero
                for k in (k for k in range(num_refs) if failed[k] < 0):
                    vectors[b, k], sads[b, k], valids[b] = vec[k], sad[k], valids[b] | 1 << k
                    if 16 * sad[k] <= header["excl"] * devs[b] and not (k >= 1 and prev_cut):
                        keeps[b] |= 1 << k

        # warp, median and blend
        stack = [cur] + [np.where(inside & (keeps[block_of] >> k & 1 == 1), warped, np.nan)
                         for k in range(num_refs) for warped, inside in
                         [bilinear(refs[k], xx, yy, *np.moveaxis(vectors[block_of, k], -1, 0))]]
        out = blend(rounded_median(np.stack(stack)), cur, header["weight"])

        # statistics and events
        counted = int(np.sum(valids & 1))
        excluded = int(np.sum((valids & 1) * (16 * sads[:, 0] > header["excl"] * devs)))
        scene = 256 * excluded > header["cut"] * counted
        stats = np.zeros(256, dtype=np.int64)
        stats[0:64] = np.bincount(np.minimum(63, (sads[valids & 1 == 1, 0] >> (2 * shift))
                                             >> (header["depth"] - 8)), minlength=64)
        stats[64:68] = [np.sum((valids & ~keeps) >> k & 1) for k in range(4)]
        stats[68] = sum((int(np.trunc(vectors[:, 0, i].sum() / counted)) & 0xFFFF) << 16 * i
                        for i in (0, 1)) if counted else 0
        stats[69:72] = int(scene) | (n & 0xFFFF) << 16, counted, 0
        read_err = failed[0] >= 0 or not prev_cut and max(failed) >= 0
        results.append({"out": out, "vectors": vectors, "sad": sads, "keep": keeps, "valid": valids,
                        "dev": devs, "scene": scene, "stats": stats, "refs": num_refs,
                        "events": 0x41 | (0x02 if scene else 0) | (0x08 if read_err else 0),
                        "failed": [sum(1 << k for k in range(4) if failed[k] >= 0)] + failed})
        history = [n] + history[:3]
    return results

def check_motion_chain(name, header, frames, stored):
    expected = expected_motion_run(header, stored)
    for frame, want in zip(frames, expected):
        # optional events, which the model may raise without the engine having to, are ignored
        frame["events"] &= ~(int(frame["optional"][0]) & ~want["events"])
        frame["failed"] = [f if k < 0 or want["failed"][0] >> k & 1 else -1
                           for k, f in enumerate(frame["failed"], -1)]
    compare_frames(name, frames, expected)

def check_motion(name, header, frames, truth):
    """Vectors to t-1 of blocks clear of the border, against the known shift."""
    block = 16 if header["block16"] else 8
    shape = (-(-header["height"] // block), -(-header["width"] // block), 4, 2)
    vectors = np.array([f["vectors"].reshape(shape)[1:-1, 1:-1, 0] for f in frames[1:]])
    vectors = vectors.reshape(-1, 2)
    total, hits = len(vectors), int(np.sum(np.all(np.abs(vectors - truth) <= 1, axis=1)))
    share = hits / total if total else 0.0
    print(f"{name}: {hits} of {total} inner blocks within a quarter pixel ({100 * share:.1f}%)")
    check(total > 0 and share >= MOTION_TARGET, f"{name}: {100 * share:.1f}% within a quarter "
                                               f"pixel, target {100 * MOTION_TARGET:.0f}%")

def check_speckle(name, phantom, frames, offsets):
    """Standard deviation inside each uniform region, input over output, once history is full."""
    count, height, width = phantom.shape
    ratios = []
    for n in range(4, min(count, len(frames))):
        levels = make_phantoms.region_levels(width, height, *offsets(n))
        out = frames[n]["out"].reshape(height, width)
        for level in np.unique(levels):
            inside = ndimage.binary_erosion(levels == level, iterations=3)
            if inside.sum() >= 64:
                ratios.append(phantom[n][inside].std() / max(out[inside].std(), 1e-9))
    if check(len(ratios) > 0, f"{name}: no region to measure"):
        print(f"{name}: speckle deviation falls by {min(ratios):.2f} at least, "
              f"{np.mean(ratios):.2f} on average")
        check(min(ratios) >= SPECKLE_TARGET,
              f"{name}: deviation falls by {min(ratios):.2f}, target {SPECKLE_TARGET}")

# =============================================================================
# One phantom
# =============================================================================

def check_case(path, seed, binary):
    out_dir = binary.parent.parent / "check" / path.stem
    out_dir.mkdir(parents=True, exist_ok=True)
    if not check(execute([str(binary), "+verilator+rand+reset+2", f"+seed={seed}", f"+case={path}",
                          f"+out={out_dir}", *spatial_args(path.stem)], path),
                 f"{path.name}: driver run"):
        return
    with open(path, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    header = pairs(lines[1].split()[1:])
    phantom = np.array([int(line, 16) for line in lines[2:] if line.strip()], dtype=np.int64)
    phantom = phantom.reshape(header["frames"], header["height"], header["width"])
    stored = phantom & ((1 << header["depth"]) - 1)

    beats = out_dir / "shapes_beats.txt"
    for name in RUNS if path.stem not in SPATIAL_ONLY else ():
        tag, dump = f"{path.stem}/{name}", out_dir / f"{name}.txt"
        if not check(dump.exists() and (name != "shapes" or beats.exists()),
                     f"{tag}: dump missing"):
            continue
        if name == "median":
            rows = np.loadtxt(dump, dtype=np.int64, ndmin=2)
            check(len(rows) == stored[0].size, f"{tag}: rows")
            check_median(tag, rows)
            continue
        run_header, frames = read_run(dump)
        if name == "warp":
            check_warp(tag, run_header, stored[1 if len(stored) > 1 else 0])
        elif name == "shapes":
            check_shapes(tag, run_header, frames, np.loadtxt(beats, np.int64, ndmin=2).tolist())
        elif name in ("clean16", "clean8", "single"):
            check_clean(tag, run_header, frames, stored)
        else:
            if name == "motion":
                check(all(np.array_equal(f["stored"], pixels.ravel())
                          for f, pixels in zip(frames, stored)), f"{tag}: stored pixels")
                if path.stem in TRUE_MOTION:
                    check_motion(tag, run_header, frames, TRUE_MOTION[path.stem])
            check_motion_chain(tag, run_header, frames, stored)
        if SPECKLE_CASES.get(path.stem, (None, None))[1] == name:
            check_speckle(f"{tag} speckle", phantom, frames, SPECKLE_CASES[path.stem][0])
    if path.stem in SPATIAL_CASES:
        check_spatial_case(path.stem, out_dir, stored)
    if header.get("angles", 1) > 1:
        check_steered_case(path.stem, out_dir, stored, header["angles"])

def main():
    parser = argparse.ArgumentParser(description="Recompute the reference model's results.")
    parser.add_argument("--no-build", action="store_true", help="reuse the built driver")
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="phantom names, all when none")
    args = parser.parse_args()

    binary = args.build_dir.resolve() / "check_obj" / "Vtb_model_check"
    binary.parent.mkdir(parents=True, exist_ok=True)
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
             "--top-module", "tb_model_check", "-f", "dv/model/tb_model_check.f",
             "-Mdir", str(binary.parent)]
    paths = [CASES / f"{name}.hex" for name in args.cases] or sorted(CASES.glob("*.hex"))
    if args.no_build or check(execute(build) and binary.exists(), "driver build"):
        if binary.exists() or check(False, f"driver binary {binary} missing"):
            check(len(paths) > 0, "no phantoms found")
            for index, path in enumerate(paths):
                if check(path.exists(), f"{path}: missing"):
                    check_case(path, args.seed + index, binary)
    print(f"{COUNT['passed']} passed, {COUNT['failed']} failed")
    return 0 if COUNT["failed"] == 0 else 1

# =============================================================================
# Spatial filter
# =============================================================================

SPATIAL_CASES = {"speckle_motion": "motion", "edge_speckle8": "edge", "edge_speckle16": "edge",
                 "thin_lines8": "lines", "thin_lines16": "lines"}
SPATIAL_ONLY = ("edge_speckle8", "edge_speckle16", "thin_lines8", "thin_lines16")
SPATIAL_DIRECTIONS = ((1, 0), (1, -1), (0, 1), (1, 1))
SPATIAL_SPECKLE_TARGET = 1.3
SPATIAL_EDGE_LIMIT = 1.0

def spatial_args(stem):
    return ([f"+spatial={SPATIAL_CASES[stem]}"] if stem in SPATIAL_CASES else []) \
        + (["+spatial_only"] if stem in SPATIAL_ONLY else [])

def spatial_filter(q, strength, threshold, gain):
    """Output, direction and edge weight of every pixel, with floor divisions."""
    height, width = q.shape
    yy, xx = np.mgrid[0:height, 0:width]

    def at(dx, dy):
        return q[np.clip(yy + dy, 0, height - 1), np.clip(xx + dx, 0, width - 1)]

    taps = np.array([1, 4, 6, 4, 1])
    iso = (sum(taps[i + 2] * taps[j + 2] * at(i, j) for i in range(-2, 3) for j in range(-2, 3))
           + 128) // 256
    lines = [[at(n * dx, n * dy) for n in range(-2, 3)] for dx, dy in SPATIAL_DIRECTIONS]
    activity = np.array([sum(np.abs(s[n + 1] - s[n]) for n in range(4)) for s in lines])
    means = np.array([(s[0] + 2 * (s[1] + s[2] + s[3]) + s[4] + 4) // 8 for s in lines])
    direction = np.argmin(activity, axis=0)
    excess = np.clip(activity.max(axis=0) - activity.min(axis=0) - threshold, 0, 4096)
    weight = np.minimum(256, excess * gain // 16)
    along = np.take_along_axis(means, direction[None], axis=0)[0]
    shaped = iso + ((along - iso) * weight + 128) // 256
    return q + ((shaped - q) * strength + 128) // 256, direction, weight

def edge_width(image):
    """10% to 90% width of the rising step across the columns, rows averaged."""
    profile = image[4:-4].mean(axis=0)
    width = len(profile)
    low, high = profile[4:width // 2 - 8].mean(), profile[width // 2 + 8:-4].mean()

    def crossing(fraction):
        level = low + fraction * (high - low)
        i = int(np.argmax(profile >= level))
        return i - 1 + (level - profile[i - 1]) / (profile[i] - profile[i - 1])

    return crossing(0.9) - crossing(0.1)

def region_ratios(before, after, frame):
    """Standard deviation before the filter over that after it, per uniform region."""
    height, width = before.shape
    levels = make_phantoms.region_levels(width, height, frame, frame // 2)
    ratios = []
    for level in np.unique(levels):
        inside = ndimage.binary_erosion(levels == level, iterations=3)
        if inside.sum() >= 64:
            ratios.append(before[inside].std() / max(after[inside].std(), 1e-9))
    return ratios

def check_spatial_case(stem, out_dir, stored):
    """Every setting against NumPy, then the filtered runs and their figures."""
    path = out_dir / "spatial.txt"
    if not check(path.exists(), f"{stem}/spatial: dump missing"):
        return
    with open(path, encoding="ascii") as handle:
        rows = [line.split() for line in handle if line.strip()]
    check(len(rows) > 0 and len(rows) % 4 == 0, f"{stem}/spatial: {len(rows)} lines")
    for setting, *maps in zip(rows[0::4], rows[1::4], rows[2::4], rows[3::4]):
        values = pairs(setting[1:])
        got = dict(zip(("out", "direction", "weight"), (np.array(m[1:], np.int64) for m in maps)))
        want = spatial_filter(stored[values["frame"]], values["strength"], values["threshold"],
                              values["gain"])
        compare(f"{stem}/spatial {' '.join(setting[1:])}", got,
                dict(zip(("out", "direction", "weight"), want)))

    runs = {"motion": ("spatial_motion16", "spatial_motion8"),
            "edge": ("spatial_edge", "spatial_edge_gain0", "spatial_edge_reset")}.get(
                SPATIAL_CASES[stem], ())
    widths = {}
    for name in runs:
        tag, dump = f"{stem}/{name}", out_dir / f"{name}.txt"
        if not check(dump.exists(), f"{tag}: dump missing"):
            continue
        header, frames = read_run(dump)
        shape = (header["height"], header["width"])
        compare_frames(tag, frames, [{"out": spatial_filter(
            f["blend"].reshape(shape), header["strength"], header["threshold"],
            header["gain"])[0]} for f in frames])

        # figures on the frames with four references
        before = [f["blend"].reshape(shape) for f in frames[4:]]
        after = [f["out"].reshape(shape) for f in frames[4:]]
        if not check(len(before) > 0, f"{tag}: no frame with four references"):
            continue
        settings = f"threshold {header['threshold']} gain {header['gain']}"
        if name.startswith("spatial_motion"):
            ratios = [r for n, (b, a) in enumerate(zip(before, after), 4)
                      for r in region_ratios(b, a, n)]
            if check(len(ratios) > 0, f"{tag}: no region to measure"):
                print(f"{tag}: filter lowers the deviation by {min(ratios):.2f} at least, "
                      f"{np.mean(ratios):.2f} on average ({settings})")
                check(min(ratios) >= SPATIAL_SPECKLE_TARGET, f"{tag}: deviation falls by "
                      f"{min(ratios):.2f}, target {SPATIAL_SPECKLE_TARGET}")
        else:
            widths[name] = np.mean([edge_width(a) - edge_width(b) for b, a in zip(before, after)])
            print(f"{tag}: edge widened by {widths[name]:.2f} pixels ({settings})"
                  + (", reported only" if name == "spatial_edge_reset" else ""))
    if len(widths) == 3:
        check(widths["spatial_edge"] <= SPATIAL_EDGE_LIMIT, f"{stem}: edge widened by "
              f"{widths['spatial_edge']:.2f} pixels, limit {SPATIAL_EDGE_LIMIT}")
        check(widths["spatial_edge_gain0"] > SPATIAL_EDGE_LIMIT, f"{stem}: edge at GAIN 0 "
              f"widened by {widths['spatial_edge_gain0']:.2f} pixels, not past the limit")

    # the filter leaves the frame before it unchanged
    plain, filtered = out_dir / "motion.txt", out_dir / "spatial_motion16.txt"
    if SPATIAL_CASES[stem] == "motion" and plain.exists() and filtered.exists():
        plain, filtered = read_run(plain)[1], read_run(filtered)[1]
        check(len(plain) == len(filtered) and all(np.array_equal(p["out"], f["blend"])
                                                  for p, f in zip(plain, filtered)),
              f"{stem}: frames before the filter differ from the run without it")

# =============================================================================
# Steered-angle compounding
# =============================================================================

STEERED_RUNS = ("steered16", "steered8")
STEERED_SPECKLE_FACTOR = 0.9        # times sqrt(K)
STEERED_SHADOW_FACTOR = 1.25        # over K
SURROUND_GAP = 2
EDGE_MARGIN = 16                    # pixels, blocks at the frame edge lose warp candidates

def rounded_mean(stack):
    """floor((2S + n) / (2n)) over the candidates that are not NaN."""
    valid = ~np.isnan(stack)
    count = valid.sum(axis=0)
    total = np.where(valid, stack, 0).sum(axis=0).astype(np.int64)
    return (2 * total + count) // (2 * count)

def steered_out(header, frame, stored, n, refs):
    """Mean and blend of every pixel from the model's kept vectors."""
    height, width = stored[n].shape
    block = 16 if header["block16"] else 8
    blocks_x = -(-width // block)
    yy, xx = np.mgrid[0:height, 0:width]
    block_of = (yy // block) * blocks_x + xx // block
    vectors = frame["vectors"].reshape(-1, 4, 2)
    keeps = frame["keep"]
    kept = np.array([[keeps[b] >> k & 1 for k in range(4)] for b in range(len(keeps))], dtype=bool)
    moving = np.any(kept & np.any(vectors != 0, axis=2), axis=1)
    stack = [stored[n].astype(np.float64)]
    for k in range(refs):
        warped, inside = bilinear(stored[n - 1 - k], xx, yy, *np.moveaxis(vectors[block_of, k], -1, 0))
        usable = kept[block_of, k] & (inside | ~moving[block_of])
        plain = stored[n - 1 - k]
        stack.append(np.where(usable, np.where(moving[block_of], warped, plain), np.nan))
    return blend(rounded_mean(np.stack(stack)), stored[n], header["weight"])

def steered_masks(stem, n, width, height, angles):
    return make_phantoms.steered_masks(width, height, angles,
                                       *make_phantoms.steered_shift(n, stem.endswith("_sub")))

def band_depths(image, band, surround):
    return image[surround].mean() - image[band].mean()

def steered_figures(tag, stem, frames, stored, angles):
    """Speckle and shadow figures of the whole-pixel phantom at full weight."""
    count, height, width = stored.shape
    ratios, shadows = [], []
    inner = np.zeros((height, width), dtype=bool)
    inner[EDGE_MARGIN:-EDGE_MARGIN, EDGE_MARGIN:-EDGE_MARGIN] = True
    for n in range(angles - 1, count):
        out = frames[n]["out"].reshape(height, width)
        reflector, bands = steered_masks(stem, n, width, height, angles)
        shaded = ndimage.binary_dilation(reflector | np.any(bands, axis=0), iterations=2) | ~inner
        levels = make_phantoms.steered_levels(width, height)
        for level in np.unique(levels):
            inside = ndimage.binary_erosion(levels == level, iterations=3) & ~shaded
            if inside.sum() >= 64:
                ratios.append(stored[n][inside].std() / max(out[inside].std(), 1e-9))
        band = ndimage.binary_erosion(bands[n % angles], structure=np.ones((1, 3))) & inner
        wide = ndimage.binary_dilation(bands[n % angles], structure=np.ones((1, 2 * 6 + 1)))
        surround = wide & ~shaded & ~ndimage.binary_dilation(band, iterations=SURROUND_GAP)
        if band.sum() >= 32 and surround.sum() >= 32:
            before = band_depths(stored[n].astype(np.float64), band, surround)
            shadows.append(band_depths(out.astype(np.float64), band, surround) / before)
    speckle_target = STEERED_SPECKLE_FACTOR * np.sqrt(angles)
    if check(len(ratios) > 0, f"{tag}: no region to measure"):
        print(f"RESULT steered_speckle K={angles} {tag} deviation falls by {min(ratios):.2f} at "
              f"least, {np.mean(ratios):.2f} on average, limit {speckle_target:.2f} "
              f"{'PASS' if min(ratios) >= speckle_target else 'FAIL'}")
        check(min(ratios) >= speckle_target,
              f"{tag}: deviation falls by {min(ratios):.2f}, target {speckle_target:.2f}")
    shadow_limit = STEERED_SHADOW_FACTOR / angles
    if check(len(shadows) > 0, f"{tag}: no shadow band to measure"):
        print(f"RESULT steered_shadow K={angles} {tag} band depth kept {max(shadows):.3f} at "
              f"most, {np.mean(shadows):.3f} on average, limit {shadow_limit:.3f} "
              f"{'PASS' if max(shadows) <= shadow_limit else 'FAIL'}")
        check(max(shadows) <= shadow_limit,
              f"{tag}: shadow depth kept {max(shadows):.3f}, limit {shadow_limit:.3f}")

def steered_registration(tag, stem, header, frames, stored, angles):
    """Vectors to t-1 of inner blocks against the known shift, inside and outside the bands."""
    count, height, width = stored.shape
    block = 16 if header["block16"] else 8
    rows, cols = -(-height // block), -(-width // block)
    hits = {"inside": [0, 0], "outside": [0, 0]}
    for n in range(1, count):
        reflector, bands = steered_masks(stem, n, width, height, angles)
        vectors = frames[n]["vectors"].reshape(rows, cols, 4, 2)[:, :, 0]
        valid = frames[n]["valid"].reshape(rows, cols) & 1
        for by in range(1, rows - 1):
            for bx in range(1, cols - 1):
                area = np.s_[by * block:(by + 1) * block, bx * block:(bx + 1) * block]
                if not valid[by, bx]:
                    continue
                shadow = bands[n % angles][area].mean()
                if shadow >= 0.5:
                    where = "inside"
                elif not (reflector[area].any() or np.any(bands, axis=0)[area].any()):
                    where = "outside"
                else:
                    continue
                hits[where][1] += 1
                hits[where][0] += int(np.all(np.abs(vectors[by, bx] - TRUE_MOTION_STEERED) <= 1))
    for where, (hit, total) in hits.items():
        share = 100.0 * hit / total if total else 0.0
        print(f"RESULT steered_registration K={angles} {tag} {where} the bands {hit} of {total} "
              f"blocks within a quarter pixel ({share:.1f}%) REPORTED")
    check(hits["outside"][1] > 0, f"{tag}: no block outside the bands to measure")

TRUE_MOTION_STEERED = (-1, 2)

def check_steered_case(stem, out_dir, stored, angles):
    """Reference choice, sequence fields and the mean against NumPy, then the figures."""
    for name in STEERED_RUNS:
        tag, dump = f"{stem}/{name}", out_dir / f"{name}.txt"
        if not check(dump.exists(), f"{tag}: dump missing"):
            continue
        header, frames = read_run(dump)
        check(header.get("angless", [0])[0] == angles, f"{tag}: run at K = {angles}")
        check(len(frames) == len(stored), f"{tag}: {len(frames)} frames, expected {len(stored)}")
        for n, frame in enumerate(frames):
            refs = min(n, angles - 1)
            compare(f"{tag} frame {n}", frame, {
                "refs": refs, "steer": n % angles, "angle_err": 0,
                "out": steered_out(header, frame, stored, n, refs).ravel(),
                "stats": np.concatenate([frame["stats"][:71],
                                         [angles << 4 | n % angles], frame["stats"][72:]])})
        if stem.endswith("_sub"):
            steered_registration(tag, stem, header, frames, stored, angles)
        elif name == "steered16":
            steered_figures(tag, stem, frames, stored, angles)

if __name__ == "__main__":
    sys.exit(main())
