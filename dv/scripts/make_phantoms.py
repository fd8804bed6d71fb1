#!/usr/bin/env python3
# =============================================================================
# make_phantoms.py : writes the small test phantoms of dv/tests/cases
# =============================================================================
"""Write the phantom sequences used by the model checks.

Speckle is fully developed Rayleigh speckle: a complex Gaussian field whose
magnitude is scaled by the region's echo level, then log-compressed over a
48 dB dynamic range into the full sample depth. Each frame draws new speckle
unless a case says otherwise. Every file is reproducible from its seed.

File format: two comment lines (the generator note, then width, height,
frames and depth, and for a steered sequence the number of angles K), then
one hex sample per line in raster order, frame after frame. Frame n of a
steered sequence is fired at steering index n mod K.
"""

import argparse
import pathlib

import numpy as np

# =============================================================================
# Constants
# =============================================================================

DYNAMIC_RANGE_DB = 48.0
SEED = 20240611
DEFAULT_OUT = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"


# =============================================================================
# Building blocks
# =============================================================================

def log_compress(amplitude, depth):
    """Map an echo amplitude (1.0 = full scale) to samples of the given depth."""
    full = (1 << depth) - 1
    level_db = 20.0 * np.log10(np.maximum(amplitude, 1e-12))
    scaled = (level_db + DYNAMIC_RANGE_DB) / DYNAMIC_RANGE_DB
    return np.clip(np.rint(scaled * full), 0, full).astype(np.int64)


def rayleigh_speckle(rng, shape):
    """Unit-mean-power Rayleigh amplitude."""
    field = rng.normal(size=shape) + 1j * rng.normal(size=shape)
    return np.abs(field) / np.sqrt(2.0)


def region_levels(width, height, x_offset=0, y_offset=0):
    """Echo levels of three uniform regions: background, a bright disc, a dark box."""
    y, x = np.mgrid[0:height, 0:width]
    x = x - x_offset
    y = y - y_offset
    level = np.full((height, width), 0.25)
    disc = (x - width * 0.35) ** 2 + (y - height * 0.45) ** 2 < (min(width, height) * 0.2) ** 2
    level[disc] = 0.6
    box = (x > width * 0.6) & (x < width * 0.9) & (y > height * 0.55) & (y < height * 0.85)
    level[box] = 0.08
    return level


def texture(width, height, shift_x, shift_y, rng_state):
    """Smooth texture sampled at a continuous shift, so sub-pixel motion is exact."""
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    x = x - shift_x
    y = y - shift_y
    value = np.zeros((height, width))
    for freq_x, freq_y, phase, weight in rng_state:
        value += weight * np.cos(2.0 * np.pi * (freq_x * x + freq_y * y) + phase)
    return value


# =============================================================================
# Cases
# =============================================================================

def case_speckle_static(rng):
    width, height, frames, depth = 64, 64, 8, 8
    level = region_levels(width, height)
    seq = [log_compress(level * rayleigh_speckle(rng, level.shape), depth) for _ in range(frames)]
    return width, height, depth, seq


def case_speckle_motion(rng):
    """Regions moving one pixel right and half that down per two frames."""
    width, height, frames, depth = 80, 64, 6, 10
    seq = []
    for frame in range(frames):
        level = region_levels(width, height, x_offset=frame, y_offset=frame // 2)
        seq.append(log_compress(level * rayleigh_speckle(rng, level.shape), depth))
    return width, height, depth, seq


def case_texture_subpixel(rng):
    """Texture moving by 0.25 pixel right and 0.5 pixel up per frame, light speckle."""
    width, height, frames, depth = 96, 80, 5, 12
    # evenly spread directions, so that no direction of motion is ambiguous
    waves = []
    for index in range(6):
        angle = np.pi * (index + rng.uniform(0.0, 0.5)) / 6
        radius = rng.uniform(0.03, 0.12)
        waves.append((radius * np.cos(angle), radius * np.sin(angle), rng.uniform(0, 2 * np.pi),
                      rng.uniform(0.5, 1.0)))
    full = (1 << depth) - 1
    scale = sum(weight for _, _, _, weight in waves)
    seq = []
    for frame in range(frames):
        # a fixed scale, so that every frame has the same gain
        value = texture(width, height, 0.25 * frame, -0.5 * frame, waves)
        value = (value + scale) / (2.0 * scale)
        noise = rng.normal(scale=0.01, size=value.shape)
        seq.append(np.clip(np.rint((0.1 + 0.8 * value + noise) * full), 0, full).astype(np.int64))
    return width, height, depth, seq


def case_scene_cut(rng):
    """Three frames of one scene, then four of a scene about 26 dB darker."""
    width, height, frames, depth = 64, 64, 7, 8
    first = region_levels(width, height)
    second = np.flipud(region_levels(width, height, x_offset=-12)) * 0.05
    seq = []
    for frame in range(frames):
        level = first if frame < 3 else second
        seq.append(log_compress(level * rayleigh_speckle(rng, level.shape), depth))
    return width, height, depth, seq


def case_scene_cut_content(rng):
    """Three frames of the first scene of scene_cut, then four of smooth tissue without speckle.

    The second scene keeps about the mean level of the first, so the cut lies
    in the content and is declared with level-compensated matching as well.
    """
    width, height, frames, depth = 64, 64, 7, 8
    first = region_levels(width, height)
    y, x = np.mgrid[0:height, 0:width]
    second = 0.2 * (1.0 + 0.3 * x / width + 0.2 * y / height)
    seq = []
    for frame in range(frames):
        if frame < 3:
            amplitude = first * rayleigh_speckle(rng, first.shape)
        else:
            amplitude = second * (1.0 + rng.normal(scale=0.02, size=second.shape))
        seq.append(log_compress(amplitude, depth))
    return width, height, depth, seq


def case_all_equal(rng):
    """Every sample at full scale of a 16-bit depth, then every sample zero."""
    del rng
    width, height, depth = 64, 64, 16
    seq = [np.full((height, width), 0xFFFF, dtype=np.int64) for _ in range(3)]
    seq += [np.zeros((height, width), dtype=np.int64) for _ in range(2)]
    return width, height, depth, seq


def case_borders(rng):
    """Partial blocks and strips, with distinct content on every edge and corner."""
    width, height, frames, depth = 100, 72, 4, 16
    full = (1 << depth) - 1
    seq = []
    for frame in range(frames):
        image = rng.integers(0x2000, 0x6000, size=(height, width))
        image[:, 96:] += 0x1000
        image[0, :] = 0xF000 + frame
        image[-1, :] = 0xE000 + frame
        image[:, 0] = 0xD000 + frame
        image[:, -1] = 0xC000 + frame
        image[0, 0] = full
        image[0, -1] = 0
        image[-1, 0] = 1
        image[-1, -1] = full - 1
        seq.append(image.astype(np.int64))
    return width, height, depth, seq


def case_edge_speckle(rng, depth):
    """A vertical step between the dark box level and the disc level, new speckle per frame."""
    width, height, frames = 72, 66, 6
    level = np.full((height, width), 0.08)
    level[:, width // 2:] = 0.6
    seq = [log_compress(level * rayleigh_speckle(rng, level.shape), depth) for _ in range(frames)]
    return width, height, depth, seq


def thin_line_mask(width, height):
    """One-pixel lines at 0, 45, 90 and 135 degrees, one in each quadrant."""
    y, x = np.mgrid[0:height, 0:width]
    half_x, half_y = width // 2, height // 2
    left, top = x < half_x, y < half_y
    mask = top & left & (y == half_y // 2)
    mask |= top & ~left & (x - half_x + y == half_y - 1)
    mask |= ~top & left & (x == half_x // 2)
    mask |= ~top & ~left & (x - half_x == y - half_y)
    return mask


def case_thin_lines(rng, depth, dark, bright):
    """Dark lines on a bright field, the reverse, then both with light noise."""
    width, height = 68, 70
    full = (1 << depth) - 1
    mask = thin_line_mask(width, height)
    seq = []
    for frame in range(4):
        line, field = (dark, bright) if frame % 2 == 0 else (bright, dark)
        image = np.where(mask, line, field).astype(np.float64)
        if frame >= 2:
            image += rng.normal(scale=0.01 * full, size=image.shape)
        seq.append(np.clip(np.rint(image), 0, full).astype(np.int64))
    return width, height, depth, seq


ZOOM_STEP = 0.01          # radians and relative scale per frame
ZOOM_DRIFT = (2.6, -1.8)  # pixels per frame


def zoom_pose(frame):
    """Angle, scale and shift of the texture in a frame, turning and growing about the centre."""
    return ZOOM_STEP * frame, (1.0 + ZOOM_STEP) ** frame, np.array(ZOOM_DRIFT) * frame


def zoom_waves(rng):
    """Six plane waves from 1/50 to 1/14 cycles per pixel, directions over a half turn."""
    waves = []
    for index in range(6):
        direction = np.pi * (index + rng.uniform(0.0, 0.5)) / 6
        radius = rng.uniform(0.02, 0.07)
        waves.append((radius * np.cos(direction), radius * np.sin(direction),
                      rng.uniform(0, 2 * np.pi), rng.uniform(0.5, 1.0)))
    return waves


def zoom_texture_point(frame, x, y, width, height):
    """Texture coordinates of frame pixels (x, y)."""
    angle, scale, shift = zoom_pose(frame)
    centre_x, centre_y = width / 2.0, height / 2.0
    cos, sin = np.cos(angle), np.sin(angle)
    u = centre_x + scale * (cos * (x - centre_x) - sin * (y - centre_y)) - shift[0]
    v = centre_y + scale * (sin * (x - centre_x) + cos * (y - centre_y)) - shift[1]
    return u, v


def zoom_truth(frame, x, y, width, height):
    """Vector in pixels from frame pixel (x, y) to the point of frame - 1 showing the same texture."""
    u, v = zoom_texture_point(frame, x, y, width, height)
    angle, scale, shift = zoom_pose(frame - 1)
    centre_x, centre_y = width / 2.0, height / 2.0
    du, dv = u + shift[0] - centre_x, v + shift[1] - centre_y
    cos, sin = np.cos(angle), np.sin(angle)
    prev_x = centre_x + (cos * du + sin * dv) / scale
    prev_y = centre_y + (-sin * du + cos * dv) / scale
    return prev_x - x, prev_y - y


def case_zoom_rotation(rng):
    """Texture turning by 0.01 rad and growing by 1% per frame about the centre, with a drift."""
    width, height, frames, depth = 192, 144, 10, 8
    waves = zoom_waves(rng)
    scale = sum(weight for _, _, _, weight in waves)
    full = (1 << depth) - 1
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    seq = []
    for frame in range(frames):
        u, v = zoom_texture_point(frame, x, y, width, height)
        value = np.zeros((height, width))
        for freq_x, freq_y, phase, weight in waves:
            value += weight * np.cos(2.0 * np.pi * (freq_x * u + freq_y * v) + phase)
        value = (value + scale) / (2.0 * scale)
        noise = rng.normal(scale=0.004, size=value.shape)
        seq.append(np.clip(np.rint((0.1 + 0.8 * value + noise) * full), 0, full).astype(np.int64))
    return width, height, depth, seq


def write_zoom_truth(path, width, height, frames):
    """True vector of every block at its centre, in 1/64 pixel, for both block sizes."""
    with open(path, "w", encoding="ascii") as out:
        out.write("// generated by dv/scripts/make_phantoms.py, do not edit\n")
        out.write("// block frame bx by vx vy, vectors to frame - 1 in 1/64 pixel\n")
        for block in (16, 8):
            for frame in range(1, frames):
                for by in range(height // block):
                    for bx in range(width // block):
                        centre_x = bx * block + (block - 1) / 2.0
                        centre_y = by * block + (block - 1) / 2.0
                        vx, vy = zoom_truth(frame, centre_x, centre_y, width, height)
                        assert abs(vx) < 15.0 and abs(vy) < 15.0
                        out.write(f"{block} {frame} {bx} {by} {int(np.rint(64 * vx))} "
                                  f"{int(np.rint(64 * vy))}\n")


# =============================================================================
# Fine texture
# =============================================================================

FINE_SIZE = (128, 96)
FINE_FRAMES = 3
FINE_GRID = 2             # pixels between the random nodes
FINE_STEP_LIMIT = 12      # quarter pixels per axis and frame
FINE_MARGIN = 8           # pixels of texture kept beyond the frame
FINE_DRAW_SEED = SEED + 100
FINE_TEST_DRAW = 2        # the draw kept in dv/tests/cases


def smooth_rows(image, sigma):
    """Gaussian smoothing along the last axis, edges replicated."""
    reach = int(np.ceil(3 * sigma))
    kernel = np.exp(-0.5 * (np.arange(-reach, reach + 1) / sigma) ** 2)
    kernel /= kernel.sum()
    padded = np.pad(image, [(0, 0)] * (image.ndim - 1) + [(reach, reach)], mode="edge")
    return np.apply_along_axis(lambda row: np.convolve(row, kernel, mode="valid"), -1, padded)


def fine_texture_field(rng, width, height):
    """Still texture on a quarter-pixel grid, features of about two pixels.

    Random nodes every two pixels are expanded bilinearly, fine noise is added
    on the quarter-pixel grid, and the sum is smoothed by a Gaussian of half a
    pixel. Frames sample every fourth point, so quarter-pixel shifts are exact.
    """
    fine_w = 4 * (width + 2 * FINE_MARGIN)
    fine_h = 4 * (height + 2 * FINE_MARGIN)
    step = 4 * FINE_GRID
    nodes = rng.normal(size=(fine_h // step + 2, fine_w // step + 2))
    node_x = np.arange(nodes.shape[1]) * step
    node_y = np.arange(nodes.shape[0]) * step
    across = np.array([np.interp(np.arange(fine_w), node_x, row) for row in nodes])
    field = np.array([np.interp(np.arange(fine_h), node_y, column) for column in across.T]).T
    field += rng.normal(scale=0.3, size=field.shape)
    field = smooth_rows(smooth_rows(field, 2.0).T, 2.0).T
    return (field - field.mean()) / field.std()


def fine_steps(rng):
    """Frame-to-frame content steps in quarter pixels, the first frame at rest."""
    steps = [(0, 0)]
    for _ in range(FINE_FRAMES - 1):
        steps.append(tuple(int(v) for v in rng.integers(-FINE_STEP_LIMIT, FINE_STEP_LIMIT + 1,
                                                        size=2)))
    return steps


def case_fine_texture(rng):
    """Still fine texture in three frames, moved by whole-frame quarter-pixel steps."""
    width, height = FINE_SIZE
    depth = 8
    field = fine_texture_field(rng, width, height)
    steps = fine_steps(rng)
    position = np.zeros(2, dtype=np.int64)
    y, x = np.mgrid[0:height, 0:width]
    seq = []
    for step in steps:
        position += step
        rows = 4 * (y + FINE_MARGIN) - position[1]
        columns = 4 * (x + FINE_MARGIN) - position[0]
        image = 128.0 + 25.0 * field[rows, columns] + rng.normal(scale=1.0, size=(height, width))
        seq.append(np.clip(np.rint(image), 0, 255).astype(np.int64))
    return width, height, depth, seq, steps


def write_fine_truth(path, width, height, steps):
    """Truth of every block in the format of the zoom truth, one vector per frame."""
    with open(path, "w", encoding="ascii") as out:
        out.write("// generated by dv/scripts/make_phantoms.py, do not edit\n")
        out.write("// block frame bx by vx vy, vectors to frame - 1 in 1/64 pixel\n")
        for block in (16, 8):
            for frame in range(1, len(steps)):
                step_x, step_y = steps[frame]
                for by in range(height // block):
                    for bx in range(width // block):
                        out.write(f"{block} {frame} {bx} {by} {-16 * step_x} {-16 * step_y}\n")


def write_fine_draws(out_dir, draws):
    """Draws 0 to N-1 of the fine texture, for the model figures over draws."""
    for draw in range(draws):
        rng = np.random.default_rng(FINE_DRAW_SEED + draw)
        width, height, depth, seq, steps = case_fine_texture(rng)
        write_case(out_dir / f"fine_texture_d{draw}.hex", width, height, depth, seq)
        write_fine_truth(out_dir / f"fine_texture_d{draw}_truth.txt", width, height, steps)
        print(f"fine_texture_d{draw}: steps {steps[1:]}")


# =============================================================================
# Steered sequences
# =============================================================================

STEERED_HEIGHT = 80
REFLECTOR_TOP = 14
REFLECTOR_LINES = 4
REFLECTOR_WIDTH = 16
REFLECTOR_LEVEL = 0.9
SHADOW_GAIN = 0.25          # echo amplitude inside a band, about 12 dB down
SHADOW_WIDTH = 16
SLANT_STEP = 0.1            # band slope per angle step, pixels across per line down
REFLECTOR_SPACING = 26


def steer_slant(angle, angles):
    """Band slope of one steering index, the middle angle straight down."""
    return SLANT_STEP * (angle - (angles - 1) / 2.0)


def steered_width(angles):
    return 64 + 24 * angles


def reflector_centre(angle, angles, width):
    """Reflectors in order of slope, so the bands fan out and never cross. They sit left of
    the middle by half the motion of a sequence, so no band reaches the right edge."""
    return width / 2.0 - 6 + REFLECTOR_SPACING * (angle - (angles - 1) / 2.0)


def steered_masks(width, height, angles, shift_x, shift_y):
    """Reflector mask and one shadow mask per angle, for a scene shifted by (shift_x, shift_y)."""
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    x = x - shift_x
    y = y - shift_y
    reflector = np.zeros((height, width), dtype=bool)
    shadows = []
    below = y - (REFLECTOR_TOP + REFLECTOR_LINES)
    for angle in range(angles):
        centre = reflector_centre(angle, angles, width)
        reflector |= (np.abs(x - centre) < REFLECTOR_WIDTH / 2.0) & (y >= REFLECTOR_TOP) & \
            (below < 0)
        along = centre + below * steer_slant(angle, angles)
        shadows.append((below >= 0) & (np.abs(x - along) < SHADOW_WIDTH / 2.0))
    return reflector, shadows


def steered_levels(width, height):
    """Echo levels of three horizontal layers, so that horizontal motion keeps every region."""
    y = np.mgrid[0:height, 0:width][0]
    return np.where(y < 36, 0.25, np.where(y < 56, 0.6, 0.15))


def steered_shift(frame, subpixel):
    """Scene shift of a frame, whole pixels for the speckle figure, quarters for registration."""
    return (0.25 * frame, -0.5 * frame) if subpixel else (float(frame), 0.0)


def case_steered(rng, angles, subpixel):
    """Steered frames: shared scene, new speckle per frame, the band of the frame's angle only."""
    width, height = steered_width(angles), STEERED_HEIGHT
    frames, depth = 2 * angles + 2, 10
    waves = []
    for index in range(6):
        direction = np.pi * (index + rng.uniform(0.0, 0.5)) / 6
        radius = rng.uniform(0.03, 0.10)
        waves.append((radius * np.cos(direction), radius * np.sin(direction),
                      rng.uniform(0, 2 * np.pi), rng.uniform(0.5, 1.0)))
    scale = sum(weight for _, _, _, weight in waves)
    seq = []
    for frame in range(frames):
        shift_x, shift_y = steered_shift(frame, subpixel)
        reflector, shadows = steered_masks(width, height, angles, shift_x, shift_y)
        if subpixel:
            # textured tissue with light speckle, for matching to a quarter pixel
            tissue = (texture(width, height, shift_x, shift_y, waves) + scale) / (2.0 * scale)
            level = 0.05 * np.power(10.0, 1.2 * tissue)
            amplitude = level * (1.0 + rng.normal(scale=0.03, size=level.shape))
        else:
            level = steered_levels(width, height)
            amplitude = level * rayleigh_speckle(rng, level.shape)
        amplitude = np.where(reflector, REFLECTOR_LEVEL, amplitude)
        amplitude = np.where(shadows[frame % angles], amplitude * SHADOW_GAIN, amplitude)
        seq.append(log_compress(np.abs(amplitude), depth))
    return width, height, depth, seq, angles


CASES = {
    "speckle_static": case_speckle_static,
    "speckle_motion": case_speckle_motion,
    "texture_subpixel": case_texture_subpixel,
    "scene_cut": case_scene_cut,
    "all_equal": case_all_equal,
    "borders": case_borders,
    "edge_speckle8": lambda rng: case_edge_speckle(rng, 8),
    "edge_speckle16": lambda rng: case_edge_speckle(rng, 16),
    "thin_lines8": lambda rng: case_thin_lines(rng, 8, 40, 180),
    "thin_lines16": lambda rng: case_thin_lines(rng, 16, 10000, 45000),
    "zoom_rotation": case_zoom_rotation,
    "steered3": lambda rng: case_steered(rng, 3, False),
    "steered5": lambda rng: case_steered(rng, 5, False),
    "steered3_sub": lambda rng: case_steered(rng, 3, True),
    "steered5_sub": lambda rng: case_steered(rng, 5, True),
    "scene_cut_content": case_scene_cut_content,
    "fine_texture": lambda rng: case_fine_texture(
        np.random.default_rng(FINE_DRAW_SEED + FINE_TEST_DRAW)),
}


# =============================================================================
# Output
# =============================================================================

def write_case(path, width, height, depth, seq, angles=None):
    digits = 4 if depth > 12 else 3
    steering = f" angles {angles}" if angles else ""
    with open(path, "w", encoding="ascii") as out:
        out.write("// generated by dv/scripts/make_phantoms.py, do not edit\n")
        out.write(f"// width {width} height {height} frames {len(seq)} depth {depth}{steering}\n")
        for image in seq:
            assert image.shape == (height, width)
            assert image.min() >= 0 and image.max() < (1 << depth)
            out.write("\n".join(f"{int(v):0{digits}x}" for v in image.ravel()))
            out.write("\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=DEFAULT_OUT)
    parser.add_argument("--fine-draws", type=int, default=0,
                        help="write only fine-texture draws 0 to N-1 into --out")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    if args.fine_draws:
        write_fine_draws(args.out, args.fine_draws)
        return
    for index, (name, build) in enumerate(CASES.items()):
        rng = np.random.default_rng(SEED + index)
        width, height, depth, seq, *extra = build(rng)
        path = args.out / f"{name}.hex"
        angles = []
        if name == "zoom_rotation":
            write_zoom_truth(args.out / f"{name}_truth.txt", width, height, len(seq))
        elif name == "fine_texture":
            write_fine_truth(args.out / f"{name}_truth.txt", width, height, extra[0])
        else:
            angles = extra
        write_case(path, width, height, depth, seq, *angles)
        print(f"{path.name}: {width}x{height}, {len(seq)} frames, {depth} bits"
              + (f", {angles[0]} angles" if angles else ""))


if __name__ == "__main__":
    main()
