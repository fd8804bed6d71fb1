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
BUILD = ROOT / "build" / "model"
BINARY = BUILD / "check_obj" / "Vtb_model_check"
EPS = 1e-6
TRUE_MOTION = {"texture_subpixel": (-1, 2)}  # quarter pixels from frame t to t-1
MOTION_TARGET = 0.95
SPECKLE_CASES = {"speckle_static": (lambda n: (0, 0), "clean16"),      # region offsets, run
                 "speckle_motion": (lambda n: (n, n // 2), "motion")}
SPECKLE_TARGET = 1.6
COUNT = {"passed": 0, "failed": 0}

def check(ok, what):
    COUNT["passed" if ok else "failed"] += 1
    if not ok:
        print(f"FAIL {what}")
    return ok

def execute(command, case=None):
    """Runs the build, or the driver on a case, printing the end of the output on a failure."""
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=case and 120)
    except subprocess.TimeoutExpired:
        print(f"{case.name}: driver timed out")
        return False
    passed = "TEST PASSED" if case else ""
    ok = result.returncode == 0 and passed in result.stdout
    if not ok:
        print(result.stdout[-3000:])
        print(result.stderr[-3000:])
    return ok

# =============================================================================
# Dumps
# =============================================================================

def read_phantom(path):
    with open(path, encoding="ascii") as handle:
        handle.readline()
        words = handle.readline().split()
        header = dict(zip(words[1::2], (int(w) for w in words[2::2])))
        values = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)
    shape = (header["frames"], header["height"], header["width"])
    if values.size != np.prod(shape):
        raise ValueError(f"{path.name}: {values.size} samples, header says more")
    return header, values.reshape(shape)

def read_run(path):
    """Header of a run dump and its frames, each a dict of named arrays."""
    frames = []
    with open(path, encoding="ascii") as handle:
        words = handle.readline().split()
        header = dict(zip(words[1::2], (int(w) for w in words[2::2])))
        for words in (line.split() for line in handle):
            if words and words[0] == "frame":
                frames.append(dict(zip(words[0::2], (int(w) for w in words[1::2]))))
            elif words and frames:
                frames[-1][words[0]] = np.array([int(w) for w in words[1:]], dtype=np.int64)
            elif words:
                header.setdefault(words[0] + "s", []).append(int(words[1]))
    return header, frames

# =============================================================================
# Arithmetic
# =============================================================================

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
    inside = (ix >= 0) & (iy >= 0) & (ix + bool(fx) <= width - 1) & (iy + bool(fy) <= height - 1)
    return warped, inside

def compare(tag, what, got, expected):
    """One check of two arrays, naming the first difference."""
    if got.shape != expected.shape:
        return check(False, f"{tag}: {what} shape {got.shape}, expected {expected.shape}")
    wrong = np.argwhere(got != expected)
    first = tuple(wrong[0]) if wrong.size else None
    return check(first is None, f"{tag}: {what} differ" + (
        f" first at {first}: expected {expected[first]} got {got[first]}" if first else ""))

def compare_pixels(tag, got, expected, width):
    if got.size != expected.size:
        return check(False, f"{tag}: {got.size} output pixels, expected {expected.size}")
    wrong = np.flatnonzero(got != expected)
    if wrong.size:
        first = wrong[0]
        return check(False, f"{tag}: {wrong.size} pixels differ, first ({first % width}, "
                            f"{first // width}) expected {expected[first]} got {got[first]}")
    return check(True, tag)

# =============================================================================
# Frames without motion
# =============================================================================

def check_clean(name, header, frames, phantom):
    count, height, width = phantom.shape
    block = 16 if header["block16"] else 8
    blocks = -(-header["width"] // block) * -(-header["height"] // block)
    check(len(frames) == count, f"{name}: {len(frames)} frames, expected {count}")
    for n, frame in enumerate(frames[:count]):
        tag = f"{name} frame {n}"
        stored = phantom[n] & ((1 << header["depth"]) - 1)
        refs = [phantom[n - k] & ((1 << header["depth"]) - 1)
                for k in range(1, min(header["hist"] - 1, n, 4) + 1)]
        check(frame["refs"] == len(refs), f"{tag}: refs {frame['refs']}, expected {len(refs)}")
        check(frame["events"] == 1, f"{tag}: events {frame['events']:#x}, expected FRAME_DONE")
        check(np.array_equal(frame["stored"], stored.ravel()), f"{tag}: stored pixels")
        check(np.array_equal(frame["dec"], decimate(stored).ravel()), f"{tag}: decimated copy")
        expected = blend(rounded_median(np.stack([stored] + refs)), stored, header["weight"])
        compare_pixels(tag, frame["out"], expected.ravel(), width)
        check(frame["valid"].size == blocks and np.all(frame["valid"] == (1 << len(refs)) - 1),
              f"{tag}: field valid flags")
        check(np.array_equal(frame["keep"], frame["valid"]), f"{tag}: keep flags")
        check(not np.any(frame["vectors"]), f"{tag}: vectors not zero")

def replay_shapes(beats, width, height, mask):
    """Frame repair of malformed input, beat by beat."""
    frames, cur, x, y, complete = [], None, 0, 0, False

    def start():
        frames.append({"pix": np.zeros((height, width), dtype=np.int64), "malformed": False,
                       "extra": False})
        return frames[-1], 0, 0

    for data, user, last in beats:
        if cur is None or complete:
            if not user:
                if cur is not None:
                    cur["extra"] = True
                continue
            (cur, x, y), complete = start(), False
        elif user and x < width:
            cur["malformed"] = True  # incomplete line, the rest of the frame stays zero
            cur, x, y = start()
        elif x >= width:
            cur["malformed"] = True
            if last:
                x, y = 0, y + 1
                complete = y == height
            continue
        cur["pix"][y, x] = data & mask
        x += 1
        if last:
            cur["malformed"] |= x < width
            x, y = 0, y + 1
            complete = y == height
    if frames and not complete and not (y == height - 1 and x >= width):
        frames.pop()
    return frames

def check_shapes(name, header, frames, beats):
    width = header["width"]
    expected = replay_shapes(beats, width, header["height"], (1 << header["depth"]) - 1)
    check(len(frames) == len(expected), f"{name}: {len(frames)} frames, expected {len(expected)}")
    history, previous = [], None
    for n, (frame, want) in enumerate(zip(frames, expected)):
        tag = f"{name} frame {n}"
        if previous is not None:
            history = [] if previous["malformed"] or previous["extra"] else \
                [previous["pix"]] + history[:3]
        check(frame["refs"] == len(history), f"{tag}: refs {frame['refs']}, expected {len(history)}")
        for key, label in (("malformed", "malformed"), ("extra", "extra lines")):
            check(frame[key] == int(want[key]), f"{tag}: {label} {frame[key]}, expected {int(want[key])}")
        check(frame["events"] == (1 | (4 if want["malformed"] or want["extra"] else 0)),
              f"{tag}: events {frame['events']:#x}")
        check(np.array_equal(frame["stored"], want["pix"].ravel()), f"{tag}: stored pixels")
        compare_pixels(tag, frame["out"], blend(rounded_median(np.stack([want["pix"]] + history)),
                                               want["pix"], 256).ravel(), width)
        previous = want

# The integer warp adds 8 to a sum with four fraction bits and shifts, so it
# must lie in (s - 0.5, s + 0.5] around the exact bilinear value s. Weights at
# quarter pixels are exact binary fractions, so a margin of EPS is enough.
def check_warp(name, runs, reference):
    height, width = reference.shape
    yy, xx = np.mgrid[0:height, 0:width]
    for vx, vy, got in runs:
        tag = f"{name} vector ({vx}, {vy})"
        got = got.reshape(height, width)
        valid = bilinear(reference, xx, yy, vx, vy)[1]
        if not check(np.array_equal(got >= 0, valid), f"{tag}: valid map differs"):
            continue
        exact = ndimage.map_coordinates(reference.astype(np.float64),
                                        [yy + vy / 4.0, xx + vx / 4.0], order=1, mode="nearest")
        bad = valid & ((got - exact <= -0.5 + EPS) | (got - exact > 0.5 + EPS))
        if np.any(bad):
            y, x = np.argwhere(bad)[0]
            check(False, f"{tag}: pixel ({x}, {y}) expected {exact[y, x]:.4f} got {got[y, x]}")
        else:
            check(True, tag)

def check_median(name, rows):
    wrong = []
    for row in rows:
        want = int(rounded_median([row[0]] + [row[1 + k] for k in range(4) if row[5] >> k & 1]))
        if row[7:9] != [want, blend(want, row[0], row[6])]:
            wrong.append((row, want))
    if not wrong:
        return check(True, name)
    row, want = wrong[0]
    check(False, f"{name}: {len(wrong)} of {len(rows)} wrong, first cur {row[0]} candidates "
                 f"{row[1:5]} valid {row[5]:04b}: expected {want}/{blend(want, row[0], row[6])}, "
                 f"got {row[7]}/{row[8]}")

# =============================================================================
# Motion chain
# =============================================================================

class Estimator:
    """Coarse, fine and refining search of one frame, from the rules of each block."""

    def __init__(self, cur, refs, header):
        self.cur, self.refs = cur, refs
        self.dec_cur, self.dec_ref = decimate(cur), decimate(refs[0])
        self.block = 16 if header["block16"] else 8
        self.range, self.penalty = header["range"], header["penalty"]

    def search(self, ref, bx, by, candidates):
        """Lowest SAD, then smallest |vx| + |vy|, then first in raster order."""
        height, width = self.cur.shape
        ys, xs = np.mgrid[by * self.block:(by + 1) * self.block,
                          bx * self.block:(bx + 1) * self.block]
        pixels = self.cur[np.minimum(ys, height - 1), np.minimum(xs, width - 1)]
        cost, _, vy, vx = min((int(np.abs(pixels - bilinear(ref, xs, ys, vx, vy)[0]).sum()),
                               abs(vx) + abs(vy), vy, vx) for vx, vy in candidates)
        return vx, vy, cost

    def coarse(self, bx, by, left):
        dec_h, dec_w = self.dec_cur.shape
        span = (self.range + 3) // 4
        origin = (4 * bx, 4 * by) if self.block == 16 else (2 * bx - 1, 2 * by - 2)
        xs = np.clip(origin[0] + np.arange(4), 0, dec_w - 1)
        ys = np.clip(origin[1] + np.arange(4), 0, dec_h - 1)
        support = self.dec_cur[np.ix_(ys, xs)]
        _, _, cy, cx = min(
            (int(np.abs(support - self.dec_ref[np.ix_(np.clip(ys + cy, 0, dec_h - 1),
                                                      np.clip(xs + cx, 0, dec_w - 1))]).sum())
             + self.penalty * (abs(cx - left[0]) + abs(cy - left[1])), abs(cx) + abs(cy), cy, cx)
            for cy in range(-span, span + 1) for cx in range(-span, span + 1))
        return cx, cy

    def around(self, vx, vy, step, limit):
        return [(vx + step * i, vy + step * j) for j in (-1, 0, 1) for i in (-1, 0, 1)
                if abs(vx + step * i) <= limit and abs(vy + step * j) <= limit]

    def fine(self, bx, by, coarse):
        centre = [int(np.clip(4 * c, -self.range, self.range)) for c in coarse]
        first = [(4 * (centre[0] + dx), 4 * (centre[1] + dy))
                 for dy in range(-2, 3) for dx in range(-2, 3)
                 if abs(centre[0] + dx) <= self.range and abs(centre[1] + dy) <= self.range]
        vx, vy, cost = self.search(self.refs[0], bx, by, first)
        for step in (2, 1):
            vx, vy, cost = self.search(self.refs[0], bx, by, self.around(vx, vy, step, 4 * self.range))
        return vx, vy, cost

    def refine(self, k, bx, by, predictor):
        px, py = (int(np.clip(c, -4 * self.range, 4 * self.range)) for c in predictor)
        return self.search(self.refs[k - 1], bx, by, self.around(px, py, 1, 4 * self.range))

class Reads:
    """Failed read bursts by address. A tile burst covers 8 strip lines, and a
    decimated line or a field row is read as bursts that cover exactly its own
    bytes. Windows are inclusive ranges per axis, already inside the frame."""

    def __init__(self, header, width, height, block):
        self.errors, self.base, self.step = header.get("errors", []), header.get("base", 0), \
            header.get("step", 0)
        self.width, self.height, self.block = width, height, block
        self.height_pad = (height + 15) // 16 * 16
        self.dec_stride = ((width + 3) // 4 + 15) // 16
        self.blocks_x = (width + block - 1) // block
        frame_pages = -(-((width + 15) // 16) * self.height_pad * 32 // 4096)
        dec_pages = -(-((height + 3) // 4) * self.dec_stride * 32 // 4096)
        self.dec_offset, self.field_offset = frame_pages * 4096, (frame_pages + dec_pages) * 4096

    def hit(self, frame, offset, size):
        low = self.base + self.step * (frame % 6) + offset
        return any(low <= e < low + size for e in self.errors)

    def tiles(self, frame, xs, ys):
        return any(self.hit(frame, (s * self.height_pad + 8 * t) * 32, 256)
                   for s in range(xs[0] // 16, xs[1] // 16 + 1) for t in range(ys[0] // 8, ys[1] // 8 + 1))

    def dec_line(self, frame, line):
        return self.hit(frame, self.dec_offset + line * self.dec_stride * 32, self.dec_stride * 32)

    def field_row(self, frame, row):
        return self.hit(frame, self.field_offset + row * self.blocks_x * 16, self.blocks_x * 16)

    def clamped(self, x0, x1, y0, y1):
        return ((min(max(x0, 0), self.width - 1), min(max(x1, 0), self.width - 1)),
                (min(max(y0, 0), self.height - 1), min(max(y1, 0), self.height - 1)))

    def warp_source(self, frame, bx, by, vx, vy):
        """Weighted samples inside the frame for the block pixels inside the frame."""
        x0, y0 = max(bx * self.block + (vx >> 2), 0), max(by * self.block + (vy >> 2), 0)
        x1 = min(min(bx * self.block + self.block, self.width) - 1 + (vx >> 2) + bool(vx & 3),
                 self.width - 1)
        y1 = min(min(by * self.block + self.block, self.height) - 1 + (vy >> 2) + bool(vy & 3),
                 self.height - 1)
        return x0 <= x1 and y0 <= y1 and self.tiles(frame, (x0, x1), (y0, y1))

def expected_motion_run(header, phantom):
    """Every frame of a sequence with the estimators present, read errors included."""
    count, height, width = phantom.shape
    mask, limit, span = (1 << header["depth"]) - 1, 4 * header["range"], (header["range"] + 3) // 4
    block = 16 if header["block16"] else 8
    blocks_x, blocks_y, shift = -(-width // block), -(-height // block), 4 if block == 16 else 3
    dec_h = (height + 3) // 4
    history, results = [], []
    for n in range(count):
        cur = phantom[n] & mask
        # at the start of frame n, frames older than a cut at n - 2 leave the list
        if n >= 2 and results[n - 2]["scene"]:
            history = [h for h in history if h >= n - 2]
        num_refs = min(header["hist"] - 1, len(history))
        ref_ids = history[:num_refs]
        refs = [phantom[i] & mask for i in ref_ids]
        prev_cut = n >= 1 and results[n - 1]["scene"]
        est = Estimator(cur, refs, header) if refs else None
        reads = Reads(header, width, height, block)
        failed, fail_block, read_err = [False] * 4, [0] * 4, False
        total = blocks_x * blocks_y
        out, devs, keeps, valids = np.zeros_like(cur), *np.zeros((3, total), dtype=np.int64)
        vectors, sads = np.zeros((total, 4, 2), dtype=np.int64), np.zeros((total, 4), dtype=np.int64)
        hist, excl_count = np.zeros(64, dtype=np.int64), [0] * 4
        n_avail = n_excl = counted = sum_x = sum_y = 0

        def charge(k, fails, b):
            nonlocal read_err
            if k < num_refs and fails and not failed[k]:
                failed[k], fail_block[k] = True, b
                read_err = read_err or not (k >= 1 and prev_cut)

        for by in range(blocks_y):
            left, good_v1 = (0, 0), None
            for bx in range(blocks_x):
                b = by * blocks_x + bx
                pixels = cur[np.ix_(np.minimum(np.arange(by * block, (by + 1) * block), height - 1),
                                    np.minimum(np.arange(bx * block, (bx + 1) * block), width - 1))]
                mean = (int(pixels.sum()) + block * block // 2) >> (2 * shift)
                devs[b] = dev = int(np.abs(pixels - mean).sum())
                vec, sad = [(0, 0)] * 4, [0] * 4
                if refs:
                    # decimated band, whole lines from s_0 - C to s_3 + C
                    first = 4 * by if block == 16 else 2 * by - 2
                    s0, s3 = min(max(first, 0), dec_h - 1), min(max(first + 3, 0), dec_h - 1)
                    band_lost = False
                    for line in range(max(s0 - span, 0), min(s3 + span, dec_h - 1) + 1):
                        fails = reads.dec_line(ref_ids[0], line)
                        band_lost = band_lost or fails
                        charge(0, fails, b)

                    # fine search, c - 3 to c + B + 2 around the block origin
                    left = coarse = est.coarse(bx, by, left)
                    cx, cy = (int(np.clip(4 * c, -header["range"], header["range"])) for c in coarse)
                    window_lost = reads.tiles(ref_ids[0], *reads.clamped(
                        bx * block + cx - 3, bx * block + cx + block + 2,
                        by * block + cy - 3, by * block + cy + block + 2))
                    charge(0, window_lost, b)
                    vx, vy, cost = est.fine(bx, by, coarse)
                    vec[0], sad[0] = (vx, vy), cost
                    charge(0, reads.warp_source(ref_ids[0], bx, by, vx, vy), b)

                    # a lost v1 is replaced by the row's last good v1, the
                    # coarse vector or zero
                    if not (band_lost or window_lost):
                        base = good_v1 = (vx, vy)
                    elif good_v1 is not None:
                        base = good_v1
                    elif not band_lost:
                        base = (16 * coarse[0], 16 * coarse[1])
                    else:
                        base = (0, 0)
                    ux, uy = (int(np.clip(c, -limit, limit)) for c in base)

                    # field band, the whole row of the entry under the moved centre
                    row_failed = False
                    if num_refs >= 2:
                        px = int(np.clip(bx * block + block // 2 + (ux >> 2), 0, width - 1))
                        py = int(np.clip(by * block + block // 2 + (uy >> 2), 0, height - 1))
                        entry = (py // block) * blocks_x + px // block
                        row_failed = reads.field_row(ref_ids[0], py // block)
                        charge(0, row_failed, b)

                    # older references, predicted from the field of reference 1
                    for k in range(2, num_refs + 1):
                        if not row_failed and results[ref_ids[0]]["valid"][entry] >> (k - 2) & 1:
                            ex, ey = results[ref_ids[0]]["vectors"][entry, k - 2]
                            predictor = (ux + ex, uy + ey)
                        else:
                            predictor = (k * ux, k * uy)
                        qx, qy = (int(np.clip(c, -limit, limit)) for c in predictor)
                        charge(k - 1, reads.tiles(ref_ids[k - 1], *reads.clamped(
                            bx * block + ((qx - 1) >> 2), bx * block + ((qx + 1) >> 2) + block,
                            by * block + ((qy - 1) >> 2), by * block + ((qy + 1) >> 2) + block)), b)
                        wx, wy, cost = est.refine(k, bx, by, predictor)
                        vec[k - 1], sad[k - 1] = (wx, wy), cost

                for k in range(1, num_refs):
                    charge(k, reads.warp_source(ref_ids[k], bx, by, *vec[k]), b)
                avail = [k < num_refs and not failed[k] for k in range(4)]

                # exclusion, statistics and the field entry
                keep = 0
                for k in (k for k in range(num_refs) if avail[k]):
                    excluded = 16 * sad[k] > header["excl"] * dev
                    if not excluded and not (k >= 1 and prev_cut):
                        keep |= 1 << k
                    else:
                        excl_count[k] += 1
                    if k == 0:
                        n_avail, n_excl = n_avail + 1, n_excl + int(excluded)
                if avail[0]:
                    counted += 1
                    hist[min(63, (sad[0] >> (2 * shift)) >> (header["depth"] - 8))] += 1
                    sum_x, sum_y = sum_x + vec[0][0], sum_y + vec[0][1]
                # vectors and SADs of a failed reference read as zero
                keeps[b] = keep
                valids[b] = sum(1 << k for k in range(4) if avail[k])
                for k in (k for k in range(num_refs) if avail[k]):
                    vectors[b, k], sads[b, k] = vec[k], sad[k]

                # warp, median and blend of the block pixels inside the frame
                y0, y1 = by * block, min((by + 1) * block, height)
                x0, x1 = bx * block, min((bx + 1) * block, width)
                yy, xx = np.mgrid[y0:y1, x0:x1]
                stack = [cur[y0:y1, x0:x1].astype(np.float64)]
                for k in (k for k in range(num_refs) if keep >> k & 1):
                    warped, inside = bilinear(refs[k], xx, yy, *vec[k])
                    stack.append(np.where(inside, warped, np.nan))
                out[y0:y1, x0:x1] = blend(rounded_median(np.stack(stack)), cur[y0:y1, x0:x1],
                                          header["weight"])

        scene = 256 * n_excl > header["cut"] * n_avail
        stats = np.zeros(256, dtype=np.int64)
        stats[0:64], stats[64:68], stats[70] = hist, excl_count, counted
        if counted:
            stats[68] = (int(np.trunc(sum_x / counted)) & 0xFFFF) \
                | (int(np.trunc(sum_y / counted)) & 0xFFFF) << 16
        stats[69] = int(scene) | (n & 0xFFFF) << 16
        results.append({"out": out, "vectors": vectors, "sad": sads, "keep": keeps,
                        "valid": valids, "dev": devs, "scene": scene, "stats": stats,
                        "refs": num_refs,
                        "events": 0x41 | (0x02 if scene else 0) | (0x08 if read_err else 0),
                        "failed": [sum(1 << k for k in range(4) if failed[k])]
                        + [fail_block[k] if failed[k] else -1 for k in range(4)]})
        history = [n] + history[:3]
    return results

def check_motion_chain(name, header, frames, phantom):
    expected = expected_motion_run(header, phantom)
    check(len(frames) == len(expected), f"{name}: {len(frames)} frames")
    for n, (frame, want) in enumerate(zip(frames, expected)):
        tag = f"{name} frame {n}"
        check(frame["refs"] == want["refs"], f"{tag}: refs {frame['refs']}, expected {want['refs']}")
        check(frame["scene"] == int(want["scene"]),
              f"{tag}: scene cut {frame['scene']}, expected {int(want['scene'])}")
        got_failed = [int(frame["failed"][0])] + [
            int(frame["failed"][1 + k]) if want["failed"][0] >> k & 1 else -1 for k in range(4)]
        check(got_failed == want["failed"], f"{tag}: failed references and first blocks "
                                            f"{got_failed}, expected {want['failed']}")
        optional = int(frame["optional"][0])
        check((frame["events"] | optional) == (want["events"] | optional)
              and (want["events"] & ~frame["events"]) == 0,
              f"{tag}: events {frame['events']:#x}, expected {want['events']:#x} "
              f"(optional {optional:#x})")
        raw = frame["vectors"].reshape(-1, 4, 2)
        compare(tag, "vectors", np.where(raw > 127, raw - 256, raw), want["vectors"])
        compare(tag, "SAD", frame["sad"].reshape(-1, 4), want["sad"])
        for what, key in (("keep flags", "keep"), ("valid flags", "valid"),
                          ("deviation", "dev"), ("statistics", "stats")):
            compare(tag, what, frame[key], want[key])
        compare_pixels(tag, frame["out"], want["out"].ravel(), phantom.shape[2])

def check_motion(name, header, frames, truth):
    """Vectors to t-1 of blocks clear of the border, against the known shift."""
    block = 16 if header["block16"] else 8
    blocks_x, blocks_y = -(-header["width"] // block), -(-header["height"] // block)
    hits = total = 0
    for frame in frames[1:]:
        raw = frame["vectors"].reshape(blocks_y, blocks_x, 4, 2)[1:-1, 1:-1, 0]
        vectors = np.where(raw > 127, raw - 256, raw)
        total += vectors.shape[0] * vectors.shape[1]
        hits += int(np.sum((np.abs(vectors[..., 0] - truth[0]) <= 1)
                           & (np.abs(vectors[..., 1] - truth[1]) <= 1)))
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
    if not check(len(ratios) > 0, f"{name}: no region to measure"):
        return
    print(f"{name}: speckle deviation falls by {min(ratios):.2f} at least, "
          f"{np.mean(ratios):.2f} on average")
    check(min(ratios) >= SPECKLE_TARGET,
          f"{name}: deviation falls by {min(ratios):.2f}, target {SPECKLE_TARGET}")

# =============================================================================
# One phantom
# =============================================================================

def check_case(path, seed):
    out_dir = BUILD / "check" / path.stem
    out_dir.mkdir(parents=True, exist_ok=True)
    if not check(execute([str(BINARY), "+verilator+rand+reset+2", f"+seed={seed}", f"+case={path}",
                          f"+out={out_dir}"], path), f"{path.name}: driver run"):
        return
    header, phantom = read_phantom(path)
    mask = (1 << header["depth"]) - 1

    def run(name, other=None):
        dump = out_dir / f"{name}.txt"
        if check(dump.exists() and (other is None or other.exists()),
                 f"{path.stem}/{name}: dump missing"):
            return (f"{path.stem}/{name}", *read_run(dump))
        return None

    for name in ("clean16", "clean8", "single"):
        if dump := run(name):
            check_clean(*dump, phantom)
    if path.stem in SPECKLE_CASES and (dump := run(SPECKLE_CASES[path.stem][1])):
        check_speckle(f"{dump[0]} speckle", phantom, dump[2], SPECKLE_CASES[path.stem][0])
    if dump := run("motion"):
        name, run_header, frames = dump
        check(len(frames) == phantom.shape[0], f"{name}: frame count")
        check(all(np.array_equal(f["stored"], (phantom[n] & mask).ravel())
                  for n, f in enumerate(frames)), f"{name}: stored pixels")
        if path.stem in TRUE_MOTION:
            check_motion(name, run_header, frames, TRUE_MOTION[path.stem])
        check_motion_chain(*dump, phantom)
    for name in ("motion8", "errors8", "errors16"):
        if dump := run(name):
            check_motion_chain(*dump, phantom)
    if dump := run("shapes", out_dir / "shapes_beats.txt"):
        with open(out_dir / "shapes_beats.txt", encoding="ascii") as handle:
            check_shapes(*dump, [tuple(int(w) for w in line.split()) for line in handle])

    if check((out_dir / "warp.txt").exists(), f"{path.stem}/warp: dump missing"):
        with open(out_dir / "warp.txt", encoding="ascii") as handle:
            lines = [line.split() for line in handle.readlines()[1:] if line.strip()]
        runs = [(int(head[1]), int(head[2]), np.array([int(w) for w in body[1:]]))
                for head, body in zip(lines[0::2], lines[1::2])]
        check(len(runs) > 0, f"{path.stem}/warp: no vectors")
        check_warp(f"{path.stem}/warp", runs, phantom[1 if phantom.shape[0] > 1 else 0] & mask)
    if check((out_dir / "median.txt").exists(), f"{path.stem}/median: dump missing"):
        with open(out_dir / "median.txt", encoding="ascii") as handle:
            rows = [[int(w) for w in line.split()] for line in handle if line.strip()]
        check(len(rows) == phantom.shape[1] * phantom.shape[2], f"{path.stem}/median: rows")
        check_median(f"{path.stem}/median", rows)

def main():
    parser = argparse.ArgumentParser(description="Recompute the reference model's results.")
    parser.add_argument("--no-build", action="store_true", help="reuse the built driver")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="phantom names, all when none")
    args = parser.parse_args()

    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
             "--top-module", "tb_model_check", "-f", "dv/model/tb_model_check.f",
             "-Mdir", str(BINARY.parent.relative_to(ROOT))]
    BINARY.parent.mkdir(parents=True, exist_ok=True)
    if args.no_build or check(execute(build) and BINARY.exists(), "driver build"):
        if BINARY.exists() or check(False, f"driver binary {BINARY} missing"):
            paths = [CASES / f"{name}.hex" for name in args.cases] or sorted(CASES.glob("*.hex"))
            check(len(paths) > 0, "no phantoms found")
            for index, path in enumerate(paths):
                if check(path.exists(), f"{path}: missing"):
                    check_case(path, args.seed + index)
    print(f"{COUNT['passed']} passed, {COUNT['failed']} failed")
    return 0 if COUNT["failed"] == 0 else 1

if __name__ == "__main__":
    sys.exit(main())
