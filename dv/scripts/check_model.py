#!/usr/bin/env python3
# =============================================================================
# check_model.py : recomputes the reference model's results with NumPy
# =============================================================================
"""Build and run dv/model/tb_model_check.sv on every phantom, then recompute
its dumps independently with NumPy and SciPy.

Checked here: stored pixels and masking, frame repair, history and reference
counts, the decimated copy, the warp against scipy.ndimage.map_coordinates,
the median and blend against numpy.median, the field flags of the present
build, the motion chain with and without failed read bursts (search windows,
sticky exclusion, composition without v1, availability), the speckle
reduction of the uniform regions and the accuracy of the motion search on the
phantoms that move rigidly.

The warp tolerance: the integer warp adds 8 to a sum with four fraction bits
and shifts, which rounds half up, so its result must lie in (s - 0.5, s + 0.5]
around the exact bilinear value s. The bilinear weights at quarter pixels are
exact binary fractions, so map_coordinates returns s without rounding error,
and the bounds are checked with a margin of 1e-6.
"""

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
OBJ = BUILD / "check_obj"
BINARY = OBJ / "Vtb_model_check"
EPS = 1e-6


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {what}")
        return ok


# =============================================================================
# Build and run
# =============================================================================

def build():
    OBJ.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
           "--top-module", "tb_model_check", "-f", "dv/model/tb_model_check.f",
           "-Mdir", str(OBJ.relative_to(ROOT))]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not BINARY.exists():
        print(result.stdout[-3000:])
        print(result.stderr[-3000:])
        return False
    return True


def run_case(path, out_dir, seed):
    out_dir.mkdir(parents=True, exist_ok=True)
    cmd = [str(BINARY), "+verilator+rand+reset+2", f"+seed={seed}", f"+case={path}",
           f"+out={out_dir}"]
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=120)
    except subprocess.TimeoutExpired:
        print(f"{path.name}: driver timed out")
        return False
    if result.returncode != 0 or "TEST PASSED" not in result.stdout:
        print(result.stdout[-3000:])
        print(result.stderr[-3000:])
        return False
    return True


# =============================================================================
# Reading
# =============================================================================

def read_phantom(path):
    with open(path, encoding="ascii") as handle:
        handle.readline()
        words = handle.readline().split()
        header = dict(zip(words[1::2], (int(w) for w in words[2::2])))
        values = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)
    width, height, frames = header["width"], header["height"], header["frames"]
    if values.size != width * height * frames:
        raise ValueError(f"{path.name}: {values.size} samples, header says more")
    return header, values.reshape(frames, height, width)


def read_run(path):
    """Header of a run dump and its frames, each a dict of named arrays."""
    frames = []
    with open(path, encoding="ascii") as handle:
        words = handle.readline().split()
        header = dict(zip(words[1::2], (int(w) for w in words[2::2])))
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "frame":
                fields = dict(zip(words[0::2], (int(w) for w in words[1::2])))
                frames.append(fields)
            elif frames:
                frames[-1][words[0]] = np.array([int(w) for w in words[1:]], dtype=np.int64)
            else:
                header.setdefault(words[0] + "s", []).append(int(words[1]))
    return header, frames


# =============================================================================
# Independent arithmetic
# =============================================================================

def depth_mask(depth):
    return (1 << depth) - 1


def decimate(image):
    height, width = image.shape
    dec_h, dec_w = (height + 3) // 4, (width + 3) // 4
    rows = np.minimum(np.arange(dec_h * 4), height - 1)
    cols = np.minimum(np.arange(dec_w * 4), width - 1)
    padded = image[np.ix_(rows, cols)]
    sums = padded.reshape(dec_h, 4, dec_w, 4).sum(axis=(1, 3))
    return (sums + 8) >> 4


def rounded_median(values):
    """numpy.median, then half up, because an even count rounds the mean of the middle pair up."""
    return int(np.floor(np.median(values) + 0.5))


def blend(median, cur, weight):
    return (weight * median + (256 - weight) * cur + 128) >> 8


def expected_output(cur, refs, weight):
    stack = np.stack([cur] + refs)
    if len(refs) == 0:
        median = cur
    else:
        median = np.floor(np.median(stack, axis=0) + 0.5).astype(np.int64)
    return blend(median, cur, weight)


def block_count(header):
    block = 16 if header["block16"] else 8
    return ((header["width"] + block - 1) // block) * ((header["height"] + block - 1) // block)


# =============================================================================
# Checks
# =============================================================================

def check_clean(chk, name, header, frames, phantom):
    count, height, width = phantom.shape
    mask = depth_mask(header["depth"])
    weight = header["weight"]
    history = header["hist"] - 1
    blocks = block_count(header)
    chk.check(len(frames) == count, f"{name}: {len(frames)} frames, expected {count}")
    for n, frame in enumerate(frames[:count]):
        tag = f"{name} frame {n}"
        stored = phantom[n] & mask
        refs = [phantom[n - k] & mask for k in range(1, min(history, n, 4) + 1)]
        chk.check(frame["refs"] == len(refs), f"{tag}: refs {frame['refs']}, expected {len(refs)}")
        chk.check(frame["events"] == 1, f"{tag}: events {frame['events']:#x}, expected FRAME_DONE")
        chk.check(np.array_equal(frame["stored"], stored.ravel()), f"{tag}: stored pixels")
        chk.check(np.array_equal(frame["dec"], decimate(stored).ravel()), f"{tag}: decimated copy")
        expected = expected_output(stored, refs, weight).ravel()
        compare_pixels(chk, tag, frame["out"], expected, width)
        flags = (1 << len(refs)) - 1
        chk.check(frame["valid"].size == blocks and np.all(frame["valid"] == flags),
                  f"{tag}: field valid flags")
        chk.check(np.array_equal(frame["keep"], frame["valid"]), f"{tag}: keep flags")
        chk.check(not np.any(frame["vectors"]), f"{tag}: vectors not zero")


def compare_pixels(chk, tag, got, expected, width):
    if got.size != expected.size:
        return chk.check(False, f"{tag}: {got.size} output pixels, expected {expected.size}")
    wrong = np.flatnonzero(got != expected)
    if wrong.size:
        first = wrong[0]
        return chk.check(False, f"{tag}: {wrong.size} pixels differ, first ({first % width}, "
                                f"{first // width}) expected {expected[first]} got {got[first]}")
    return chk.check(True, tag)


def replay_shapes(beats, width, height, mask):
    """Frame repair of malformed input, written out beat by beat."""
    frames = []
    cur = None
    x = y = 0
    complete = False
    for data, user, last in beats:
        if cur is None or complete:
            if user:
                cur = {"pix": np.zeros((height, width), dtype=np.int64), "malformed": False,
                       "extra": False}
                frames.append(cur)
                complete = False
                x = y = 0
            elif cur is not None:
                cur["extra"] = True
                continue
            else:
                continue
        elif user and x < width:
            # incomplete line: the rest of the frame stays zero
            cur["malformed"] = True
            cur = {"pix": np.zeros((height, width), dtype=np.int64), "malformed": False,
                   "extra": False}
            frames.append(cur)
            x = y = 0
        elif x >= width:
            cur["malformed"] = True
            if last:
                x, y = 0, y + 1
                complete = y == height
            continue

        cur["pix"][y, x] = data & mask
        x += 1
        if last:
            if x < width:
                cur["malformed"] = True
            x, y = 0, y + 1
            complete = y == height
    if frames and not complete and not (y == height - 1 and x >= width):
        frames.pop()
    return frames


def check_shapes(chk, name, header, frames, beats):
    width, height = header["width"], header["height"]
    expected = replay_shapes(beats, width, height, depth_mask(header["depth"]))
    chk.check(len(frames) == len(expected),
              f"{name}: {len(frames)} frames, expected {len(expected)}")
    history = []
    previous = None
    for n, (frame, want) in enumerate(zip(frames, expected)):
        tag = f"{name} frame {n}"
        if previous is not None:
            if previous["malformed"] or previous["extra"]:
                history = []
            else:
                history = [previous["pix"]] + history[:3]
        refs = history[:4]
        chk.check(frame["refs"] == len(refs), f"{tag}: refs {frame['refs']}, expected {len(refs)}")
        chk.check(frame["malformed"] == int(want["malformed"]),
                  f"{tag}: malformed {frame['malformed']}, expected {int(want['malformed'])}")
        chk.check(frame["extra"] == int(want["extra"]),
                  f"{tag}: extra lines {frame['extra']}, expected {int(want['extra'])}")
        length_err = want["malformed"] or want["extra"]
        chk.check(frame["events"] == (1 | (4 if length_err else 0)),
                  f"{tag}: events {frame['events']:#x}")
        chk.check(np.array_equal(frame["stored"], want["pix"].ravel()), f"{tag}: stored pixels")
        compare_pixels(chk, tag, frame["out"], expected_output(want["pix"], refs, 256).ravel(),
                       width)
        previous = want


def check_warp(chk, name, header, runs, reference):
    height, width = reference.shape
    yy, xx = np.mgrid[0:height, 0:width]
    source = reference.astype(np.float64)
    for vx, vy, got in runs:
        tag = f"{name} vector ({vx}, {vy})"
        ix, iy = xx + (vx >> 2), yy + (vy >> 2)
        valid = ((ix >= 0) & (iy >= 0) & (ix + (1 if vx & 3 else 0) <= width - 1)
                 & (iy + (1 if vy & 3 else 0) <= height - 1))
        got = got.reshape(height, width)
        if not chk.check(np.array_equal(got >= 0, valid), f"{tag}: valid map differs"):
            continue
        exact = ndimage.map_coordinates(source, [yy + vy / 4.0, xx + vx / 4.0], order=1,
                                        mode="nearest")
        diff = got - exact
        bad = valid & ((diff <= -0.5 + EPS) | (diff > 0.5 + EPS))
        if np.any(bad):
            y, x = np.argwhere(bad)[0]
            chk.check(False, f"{tag}: pixel ({x}, {y}) expected {exact[y, x]:.4f} got {got[y, x]}")
        else:
            chk.check(True, tag)


# =============================================================================
# Motion chain, confidence, scene cut and statistics
# =============================================================================

def better(key, best):
    """Lower cost, then smaller |vx| + |vy|, then first in raster order (vy, then vx)."""
    return best is None or key < best


def order_key(cost, vx, vy):
    return (cost, abs(vx) + abs(vy), vy, vx)


class Estimator:
    """Block search of one frame against its references, written from the block's rules."""

    def __init__(self, cur, refs, dec_cur, dec_ref, header):
        self.cur = cur
        self.refs = refs
        self.dec_cur = dec_cur
        self.dec_ref = dec_ref
        self.height, self.width = cur.shape
        self.block = 16 if header["block16"] else 8
        self.range = header["range"]
        self.penalty = header["penalty"]

    def sad(self, ref, bx, by, vx, vy):
        block, width, height = self.block, self.width, self.height
        ys, xs = np.mgrid[by * block:(by + 1) * block, bx * block:(bx + 1) * block]
        pixels = self.cur[np.minimum(ys, height - 1), np.minimum(xs, width - 1)]
        ix, iy = xs + (vx >> 2), ys + (vy >> 2)
        fx, fy = vx & 3, vy & 3

        def at(x, y):
            return ref[np.clip(y, 0, height - 1), np.clip(x, 0, width - 1)]

        warped = ((4 - fx) * (4 - fy) * at(ix, iy) + fx * (4 - fy) * at(ix + 1, iy)
                  + (4 - fx) * fy * at(ix, iy + 1) + fx * fy * at(ix + 1, iy + 1) + 8) >> 4
        return int(np.abs(pixels - warped).sum())

    def coarse(self, bx, by, left):
        dec_h, dec_w = self.dec_cur.shape
        span = (self.range + 3) // 4
        if self.block == 16:
            xs = np.clip(4 * bx + np.arange(4), 0, dec_w - 1)
            ys = np.clip(4 * by + np.arange(4), 0, dec_h - 1)
        else:
            xs = np.clip(2 * bx - 1 + np.arange(4), 0, dec_w - 1)
            ys = np.clip(2 * by - 2 + np.arange(4), 0, dec_h - 1)
        support = self.dec_cur[np.ix_(ys, xs)]
        best = None
        for cy in range(-span, span + 1):
            for cx in range(-span, span + 1):
                moved = self.dec_ref[np.ix_(np.clip(ys + cy, 0, dec_h - 1),
                                            np.clip(xs + cx, 0, dec_w - 1))]
                cost = int(np.abs(support - moved).sum())
                cost += self.penalty * (abs(cx - left[0]) + abs(cy - left[1]))
                key = order_key(cost, cx, cy)
                if better(key, best):
                    best = key
        return best[3], best[2]

    def search(self, ref, bx, by, candidates):
        best = None
        for vx, vy in candidates:
            key = order_key(self.sad(ref, bx, by, vx, vy), vx, vy)
            if better(key, best):
                best = key
        return best[3], best[2], best[0]

    def fine(self, bx, by, coarse):
        limit = 4 * self.range
        centre = [int(np.clip(4 * c, -self.range, self.range)) for c in coarse]
        first = [(4 * (centre[0] + dx), 4 * (centre[1] + dy))
                 for dy in range(-2, 3) for dx in range(-2, 3)
                 if abs(centre[0] + dx) <= self.range and abs(centre[1] + dy) <= self.range]
        vx, vy, cost = self.search(self.refs[0], bx, by, first)
        for step in (2, 1):
            around = [(vx + step * i, vy + step * j) for j in (-1, 0, 1) for i in (-1, 0, 1)
                      if abs(vx + step * i) <= limit and abs(vy + step * j) <= limit]
            vx, vy, cost = self.search(self.refs[0], bx, by, around)
        return vx, vy, cost

    def refine(self, k, bx, by, predictor):
        limit = 4 * self.range
        px, py = (int(np.clip(c, -limit, limit)) for c in predictor)
        around = [(px + i, py + j) for j in (-1, 0, 1) for i in (-1, 0, 1)
                  if abs(px + i) <= limit and abs(py + j) <= limit]
        return self.search(self.refs[k - 1], bx, by, around)


def signed8(value):
    return int(value) - 256 if value > 127 else int(value)


class Reads:
    """Failed read bursts by address, as the memory decides them.

    A tile burst covers 8 strip lines, and a decimated line or a field row is
    read as bursts that cover exactly its own bytes. Windows are given per
    axis as inclusive ranges, already inside the frame.
    """

    def __init__(self, header, width, height, block):
        self.errors = header.get("errors", [])
        self.base, self.step = header.get("base", 0), header.get("step", 0)
        self.width, self.height, self.block = width, height, block
        self.height_pad = (height + 15) // 16 * 16
        strips = (width + 15) // 16
        dec_height = (height + 3) // 4
        self.dec_stride = ((width + 3) // 4 + 15) // 16
        self.blocks_x = (width + block - 1) // block
        frame_pages = -(-strips * self.height_pad * 32 // 4096)
        dec_pages = -(-dec_height * self.dec_stride * 32 // 4096)
        self.dec_offset = frame_pages * 4096
        self.field_offset = (frame_pages + dec_pages) * 4096

    def hit(self, lo, size):
        return any(lo <= e < lo + size for e in self.errors)

    def slot_base(self, frame):
        return self.base + self.step * (frame % 6)

    def tiles(self, frame, xs, ys):
        base = self.slot_base(frame)
        return any(self.hit(base + (s * self.height_pad + 8 * t) * 32, 256)
                   for s in range(xs[0] // 16, xs[1] // 16 + 1)
                   for t in range(ys[0] // 8, ys[1] // 8 + 1))

    def dec_line(self, frame, line):
        return self.hit(self.slot_base(frame) + self.dec_offset + line * self.dec_stride * 32,
                        self.dec_stride * 32)

    def field_row(self, frame, row):
        return self.hit(self.slot_base(frame) + self.field_offset + row * self.blocks_x * 16,
                        self.blocks_x * 16)

    def clamped(self, x0, x1, y0, y1):
        return ((min(max(x0, 0), self.width - 1), min(max(x1, 0), self.width - 1)),
                (min(max(y0, 0), self.height - 1), min(max(y1, 0), self.height - 1)))

    def warp_source(self, frame, bx, by, vx, vy):
        """Weighted samples inside the frame for the block pixels inside the frame."""
        block = self.block
        x0, y0 = bx * block + (vx >> 2), by * block + (vy >> 2)
        x1 = min(bx * block + block, self.width) - 1 + (vx >> 2) + (1 if vx & 3 else 0)
        y1 = min(by * block + block, self.height) - 1 + (vy >> 2) + (1 if vy & 3 else 0)
        x0, y0 = max(x0, 0), max(y0, 0)
        x1, y1 = min(x1, self.width - 1), min(y1, self.height - 1)
        if x0 > x1 or y0 > y1:
            return False
        return self.tiles(frame, (x0, x1), (y0, y1))


def expected_motion_run(header, phantom):
    """Every frame of a sequence with the estimators present, read errors included."""
    count, height, width = phantom.shape
    mask = depth_mask(header["depth"])
    block = 16 if header["block16"] else 8
    blocks_x, blocks_y = (width + block - 1) // block, (height + block - 1) // block
    block_log2 = 4 if block == 16 else 3
    depth_bits = header["depth"]
    history = []
    results = []
    for n in range(count):
        cur = phantom[n] & mask
        # at the start of frame n, frames older than a cut at n - 2 leave the list
        if n >= 2 and results[n - 2]["scene"]:
            history = [h for h in history if h >= n - 2]
        num_refs = min(header["hist"] - 1, len(history))
        ref_ids = history[:num_refs]
        refs = [phantom[i] & mask for i in ref_ids]
        prev_cut = n >= 1 and results[n - 1]["scene"]
        est = Estimator(cur, refs, decimate(cur),
                        decimate(refs[0]) if refs else None, header) if refs else None
        ref1 = results[ref_ids[0]] if refs else None
        reads = Reads(header, width, height, block)
        failed = [False] * 4
        fail_block = [0] * 4
        read_err = False
        span = (header["range"] + 3) // 4
        dec_h = (height + 3) // 4

        out = np.zeros_like(cur)
        vectors = np.zeros((blocks_x * blocks_y, 4, 2), dtype=np.int64)
        sads = np.zeros((blocks_x * blocks_y, 4), dtype=np.int64)
        keeps = np.zeros(blocks_x * blocks_y, dtype=np.int64)
        valids = np.zeros(blocks_x * blocks_y, dtype=np.int64)
        devs = np.zeros(blocks_x * blocks_y, dtype=np.int64)
        hist = np.zeros(64, dtype=np.int64)
        excl_count = [0, 0, 0, 0]
        n_avail = n_excl = counted = 0
        sum_x = sum_y = 0

        def charge(k, fails, b):
            nonlocal read_err
            if k < num_refs and fails and not failed[k]:
                failed[k], fail_block[k] = True, b
                read_err = read_err or not (k >= 1 and prev_cut)

        for by in range(blocks_y):
            left = (0, 0)
            left_final = [(0, 0)] * 4
            for bx in range(blocks_x):
                b = by * blocks_x + bx
                ys = np.minimum(np.arange(by * block, (by + 1) * block), height - 1)
                xs = np.minimum(np.arange(bx * block, (bx + 1) * block), width - 1)
                pixels = cur[np.ix_(ys, xs)]
                mean = (int(pixels.sum()) + block * block // 2) >> (2 * block_log2)
                dev = int(np.abs(pixels - mean).sum())
                devs[b] = dev

                vec = [(0, 0)] * 4
                sad = [0] * 4
                if refs:
                    # decimated band: whole lines from s_0 - C to s_3 + C
                    first = 4 * by if block == 16 else 2 * by - 2
                    s0, s3 = min(max(first, 0), dec_h - 1), min(max(first + 3, 0), dec_h - 1)
                    for line in range(max(s0 - span, 0), min(s3 + span, dec_h - 1) + 1):
                        charge(0, reads.dec_line(ref_ids[0], line), b)

                    # fine search: c - 3 to c + B + 2 around the block origin
                    coarse = est.coarse(bx, by, left)
                    left = coarse
                    cx, cy = (int(np.clip(4 * c, -header["range"], header["range"]))
                              for c in coarse)
                    xs, ys = reads.clamped(bx * block + cx - 3, bx * block + cx + block + 2,
                                           by * block + cy - 3, by * block + cy + block + 2)
                    charge(0, reads.tiles(ref_ids[0], xs, ys), b)
                    vx, vy, cost = est.fine(bx, by, coarse)
                    vec[0], sad[0] = (vx, vy), cost
                    charge(0, reads.warp_source(ref_ids[0], bx, by, vx, vy), b)

                    # field band: the whole row of the entry under the moved centre
                    if num_refs >= 2 and not failed[0]:
                        px = int(np.clip(bx * block + block // 2 + (vx >> 2), 0, width - 1))
                        py = int(np.clip(by * block + block // 2 + (vy >> 2), 0, height - 1))
                        entry = (py // block) * blocks_x + px // block
                        charge(0, reads.field_row(ref_ids[0], py // block), b)

                    limit = 4 * header["range"]
                    for k in range(2, num_refs + 1):
                        if failed[0]:
                            predictor = left_final[k - 1]
                        elif ref1["valid"][entry] >> (k - 2) & 1:
                            ex, ey = ref1["vectors"][entry, k - 2]
                            predictor = (vx + ex, vy + ey)
                        else:
                            predictor = (k * vx, k * vy)
                        qx, qy = (int(np.clip(c, -limit, limit)) for c in predictor)
                        xs, ys = reads.clamped(bx * block + ((qx - 1) >> 2),
                                               bx * block + ((qx + 1) >> 2) + block,
                                               by * block + ((qy - 1) >> 2),
                                               by * block + ((qy + 1) >> 2) + block)
                        charge(k - 1, reads.tiles(ref_ids[k - 1], xs, ys), b)
                        wx, wy, cost = est.refine(k, bx, by, predictor)
                        vec[k - 1], sad[k - 1] = (wx, wy), cost
                    left_final = list(vec)

                for k in range(1, num_refs):
                    charge(k, reads.warp_source(ref_ids[k], bx, by, *vec[k]), b)
                avail = [k < num_refs and not failed[k] for k in range(4)]

                keep = 0
                for k in range(num_refs):
                    if not avail[k]:
                        continue
                    excluded = 16 * sad[k] > header["excl"] * dev
                    if not excluded and not (k >= 1 and prev_cut):
                        keep |= 1 << k
                    else:
                        excl_count[k] += 1
                    if k == 0:
                        n_avail += 1
                        n_excl += int(excluded)
                if avail[0]:
                    counted += 1
                    bin_index = (sad[0] >> (2 * block_log2)) >> (depth_bits - 8)
                    hist[min(63, bin_index)] += 1
                    sum_x += vec[0][0]
                    sum_y += vec[0][1]
                # vectors and SADs of a failed reference read as zero
                keeps[b] = keep
                valids[b] = sum(1 << k for k in range(4) if avail[k])
                for k in range(num_refs):
                    if avail[k]:
                        vectors[b, k] = vec[k]
                        sads[b, k] = sad[k]

                # warp, median and blend of the block pixels inside the frame
                y0, y1 = by * block, min((by + 1) * block, height)
                x0, x1 = bx * block, min((bx + 1) * block, width)
                yy, xx = np.mgrid[y0:y1, x0:x1]
                stack = [cur[y0:y1, x0:x1].astype(np.float64)]
                for k in range(num_refs):
                    if not keep >> k & 1:
                        continue
                    vx, vy = vec[k]
                    ix, iy, fx, fy = xx + (vx >> 2), yy + (vy >> 2), vx & 3, vy & 3
                    inside = ((ix >= 0) & (iy >= 0) & (ix + (1 if fx else 0) <= width - 1)
                              & (iy + (1 if fy else 0) <= height - 1))
                    ref = refs[k]

                    def at(x, y, ref=ref):
                        return ref[np.clip(y, 0, height - 1), np.clip(x, 0, width - 1)]

                    warped = ((4 - fx) * (4 - fy) * at(ix, iy) + fx * (4 - fy) * at(ix + 1, iy)
                              + (4 - fx) * fy * at(ix, iy + 1) + fx * fy * at(ix + 1, iy + 1)
                              + 8) >> 4
                    stack.append(np.where(inside, warped, np.nan))
                median = np.floor(np.nanmedian(np.stack(stack), axis=0) + 0.5).astype(np.int64)
                out[y0:y1, x0:x1] = blend(median, cur[y0:y1, x0:x1], header["weight"])

        scene = 256 * n_excl > header["cut"] * n_avail
        stats = np.zeros(256, dtype=np.int64)
        stats[0:64] = hist
        stats[64:68] = excl_count
        if counted:
            mean_x = int(np.trunc(sum_x / counted)) & 0xFFFF
            mean_y = int(np.trunc(sum_y / counted)) & 0xFFFF
            stats[68] = mean_x | mean_y << 16
        stats[69] = int(scene) | (n & 0xFFFF) << 16
        stats[70] = counted
        failed_mask = sum(1 << k for k in range(4) if failed[k])
        events = 0x41 | (0x02 if scene else 0) | (0x08 if read_err else 0)
        results.append({"out": out, "vectors": vectors, "sad": sads, "keep": keeps,
                        "valid": valids, "dev": devs, "scene": scene, "stats": stats,
                        "refs": num_refs, "events": events,
                        "failed": [failed_mask] + [fail_block[k] if failed[k] else -1
                                                   for k in range(4)]})
        history = [n] + history[:3]
    return results


def check_motion_chain(chk, name, header, frames, phantom):
    expected = expected_motion_run(header, phantom)
    chk.check(len(frames) == len(expected), f"{name}: {len(frames)} frames")
    width = phantom.shape[2]
    for n, (frame, want) in enumerate(zip(frames, expected)):
        tag = f"{name} frame {n}"
        chk.check(frame["refs"] == want["refs"], f"{tag}: refs {frame['refs']}, expected "
                                                 f"{want['refs']}")
        chk.check(frame["scene"] == int(want["scene"]),
                  f"{tag}: scene cut {frame['scene']}, expected {int(want['scene'])}")
        got_failed = [int(frame["failed"][0])] + [int(frame["failed"][1 + k])
                                                  if want["failed"][0] >> k & 1 else -1
                                                  for k in range(4)]
        chk.check(got_failed == want["failed"],
                  f"{tag}: failed references and first blocks {got_failed}, "
                  f"expected {want['failed']}")
        optional = int(frame["optional"][0])
        chk.check((frame["events"] | optional) == (want["events"] | optional)
                  and (want["events"] & ~frame["events"]) == 0,
                  f"{tag}: events {frame['events']:#x}, expected {want['events']:#x} "
                  f"(optional {optional:#x})")
        got_vectors = np.vectorize(signed8)(frame["vectors"].reshape(-1, 4, 2))
        for what, got, exp in (("vectors", got_vectors, want["vectors"]),
                               ("SAD", frame["sad"].reshape(-1, 4), want["sad"]),
                               ("keep flags", frame["keep"], want["keep"]),
                               ("valid flags", frame["valid"], want["valid"]),
                               ("deviation", frame["dev"], want["dev"]),
                               ("statistics", frame["stats"], want["stats"])):
            if got.shape != exp.shape:
                chk.check(False, f"{tag}: {what} shape {got.shape}, expected {exp.shape}")
                continue
            wrong = np.argwhere(got != exp)
            detail = ""
            if wrong.size:
                first = tuple(wrong[0])
                detail = f" first at {first}: expected {exp[first]} got {got[first]}"
            chk.check(wrong.size == 0, f"{tag}: {what} differ{detail}")
        compare_pixels(chk, tag, frame["out"], want["out"].ravel(), width)


# true motion of the phantoms that move rigidly, quarter pixels from frame t to t-1
TRUE_MOTION = {"texture_subpixel": (-1, 2)}
MOTION_TARGET = 0.95


def check_motion(chk, name, header, frames, truth):
    """Vectors to t-1 of blocks clear of the border, against the known shift."""
    block = 16 if header["block16"] else 8
    blocks_x = (header["width"] + block - 1) // block
    blocks_y = (header["height"] + block - 1) // block
    hits = total = 0
    for frame in frames[1:]:
        vectors = frame["vectors"].reshape(-1, 4, 2)
        for by in range(1, blocks_y - 1):
            for bx in range(1, blocks_x - 1):
                raw = vectors[by * blocks_x + bx, 0]
                vx, vy = (int(c) - 256 if c > 127 else int(c) for c in raw)
                total += 1
                hits += abs(vx - truth[0]) <= 1 and abs(vy - truth[1]) <= 1
    share = hits / total if total else 0.0
    print(f"{name}: {hits} of {total} inner blocks within a quarter pixel ({100 * share:.1f}%)")
    chk.check(total > 0 and share >= MOTION_TARGET,
              f"{name}: {100 * share:.1f}% within a quarter pixel, "
              f"target {100 * MOTION_TARGET:.0f}%")


# speckle phantoms: region offsets of frame n, and the run measured
SPECKLE_CASES = {
    "speckle_static": (lambda n: (0, 0), "clean16"),
    "speckle_motion": (lambda n: (n, n // 2), "motion"),
}
SPECKLE_TARGET = 1.6


def check_speckle(chk, name, phantom, frames, offsets):
    """Standard deviation inside each uniform region, input over output, once history is full."""
    count, height, width = phantom.shape
    ratios = []
    for n in range(4, min(count, len(frames))):
        levels = make_phantoms.region_levels(width, height, *offsets(n))
        out = frames[n]["out"].reshape(height, width)
        for level in np.unique(levels):
            inside = ndimage.binary_erosion(levels == level, iterations=3)
            if inside.sum() < 64:
                continue
            ratios.append(phantom[n][inside].std() / max(out[inside].std(), 1e-9))
    if not chk.check(len(ratios) > 0, f"{name}: no region to measure"):
        return
    worst = min(ratios)
    print(f"{name}: speckle deviation falls by {worst:.2f} at least, "
          f"{np.mean(ratios):.2f} on average")
    chk.check(worst >= SPECKLE_TARGET,
              f"{name}: deviation falls by {worst:.2f}, target {SPECKLE_TARGET}")


def check_median(chk, name, rows):
    wrong = 0
    first = None
    for row in rows:
        cur, cands, valid, weight, median, out = row[0], row[1:5], row[5], row[6], row[7], row[8]
        values = [cur] + [cands[k] for k in range(4) if valid >> k & 1]
        want = rounded_median(values)
        if median != want or out != blend(want, cur, weight):
            wrong += 1
            if first is None:
                first = (row, want, blend(want, cur, weight))
    if wrong:
        row, want, want_out = first
        chk.check(False, f"{name}: {wrong} of {len(rows)} wrong, first cur {row[0]} candidates "
                         f"{list(row[1:5])} valid {row[5]:04b}: expected {want}/{want_out}, "
                         f"got {row[7]}/{row[8]}")
    else:
        chk.check(True, name)


# =============================================================================
# One phantom
# =============================================================================

def check_case(chk, path, seed):
    out_dir = BUILD / "check" / path.stem
    if not chk.check(run_case(path, out_dir, seed), f"{path.name}: driver run"):
        return
    header, phantom = read_phantom(path)
    mask = depth_mask(header["depth"])

    for name in ("clean16", "clean8", "single"):
        dump = out_dir / f"{name}.txt"
        if not chk.check(dump.exists(), f"{path.stem}/{name}: dump missing"):
            continue
        run_header, frames = read_run(dump)
        check_clean(chk, f"{path.stem}/{name}", run_header, frames, phantom)

    if path.stem in SPECKLE_CASES:
        offsets, run = SPECKLE_CASES[path.stem]
        dump = out_dir / f"{run}.txt"
        if chk.check(dump.exists(), f"{path.stem}/{run}: dump missing"):
            run_header, frames = read_run(dump)
            check_speckle(chk, f"{path.stem}/{run} speckle", phantom, frames, offsets)

    dump = out_dir / "motion.txt"
    if chk.check(dump.exists(), f"{path.stem}/motion: dump missing"):
        run_header, frames = read_run(dump)
        chk.check(len(frames) == phantom.shape[0], f"{path.stem}/motion: frame count")
        chk.check(all(np.array_equal(f["stored"], (phantom[n] & mask).ravel())
                      for n, f in enumerate(frames)), f"{path.stem}/motion: stored pixels")
        if path.stem in TRUE_MOTION:
            check_motion(chk, f"{path.stem}/motion", run_header, frames, TRUE_MOTION[path.stem])
        check_motion_chain(chk, f"{path.stem}/motion", run_header, frames, phantom)

    for run in ("motion8", "errors8", "errors16"):
        dump = out_dir / f"{run}.txt"
        if chk.check(dump.exists(), f"{path.stem}/{run}: dump missing"):
            run_header, frames = read_run(dump)
            check_motion_chain(chk, f"{path.stem}/{run}", run_header, frames, phantom)

    dump, beats_file = out_dir / "shapes.txt", out_dir / "shapes_beats.txt"
    if chk.check(dump.exists() and beats_file.exists(), f"{path.stem}/shapes: dump missing"):
        run_header, frames = read_run(dump)
        beats = [tuple(int(w) for w in line.split()) for line in open(beats_file, encoding="ascii")]
        check_shapes(chk, f"{path.stem}/shapes", run_header, frames, beats)

    dump = out_dir / "warp.txt"
    if chk.check(dump.exists(), f"{path.stem}/warp: dump missing"):
        runs = []
        with open(dump, encoding="ascii") as handle:
            handle.readline()
            lines = [line.split() for line in handle if line.strip()]
        for head, body in zip(lines[0::2], lines[1::2]):
            runs.append((int(head[1]), int(head[2]), np.array([int(w) for w in body[1:]])))
        chk.check(len(runs) > 0, f"{path.stem}/warp: no vectors")
        reference = phantom[1 if phantom.shape[0] > 1 else 0] & mask
        check_warp(chk, f"{path.stem}/warp", header, runs, reference)

    dump = out_dir / "median.txt"
    if chk.check(dump.exists(), f"{path.stem}/median: dump missing"):
        rows = [[int(w) for w in line.split()] for line in open(dump, encoding="ascii")
                if line.strip()]
        chk.check(len(rows) == phantom.shape[1] * phantom.shape[2], f"{path.stem}/median: rows")
        check_median(chk, f"{path.stem}/median", rows)


def main():
    parser = argparse.ArgumentParser(description="Recompute the reference model's results.")
    parser.add_argument("--no-build", action="store_true", help="reuse the built driver")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="phantom names, all when none")
    args = parser.parse_args()

    chk = Checker()
    if not args.no_build and not chk.check(build(), "driver build"):
        print(f"{chk.passed} passed, {chk.failed} failed")
        return 1
    if not BINARY.exists():
        chk.check(False, f"driver binary {BINARY} missing")
        print(f"{chk.passed} passed, {chk.failed} failed")
        return 1

    paths = sorted(CASES.glob("*.hex"))
    if args.cases:
        paths = [CASES / f"{name}.hex" for name in args.cases]
    chk.check(len(paths) > 0, "no phantoms found")
    for index, path in enumerate(paths):
        if chk.check(path.exists(), f"{path}: missing"):
            check_case(chk, path, args.seed + index)

    print(f"{chk.passed} passed, {chk.failed} failed")
    return 0 if chk.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
