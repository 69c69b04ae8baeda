#!/bin/sh
set -eu

out=${1:?usage: make_cases.sh OUTPUT_DIR}
mkdir -p "$out"
command -v ffmpeg >/dev/null || { echo "make_cases: ffmpeg not found" >&2; exit 1; }

clip() {
    name=$1
    source=$2
    size=$3
    frames=$4
    ffmpeg -loglevel error -y -f lavfi -i "$source=size=$size:rate=25" -frames:v "$frames" \
        -pix_fmt yuv420p -f rawvideo "$out/$name.yuv"
}

clip testsrc_176x144 testsrc 176x144 4
clip mandelbrot_176x144 mandelbrot 176x144 3
clip testsrc_100x60 testsrc 100x60 3
clip mandelbrot_88x72 mandelbrot 88x72 3
clip testsrc2_64x48 testsrc2 64x48 3
clip testsrc2_320x240 testsrc2 320x240 3
clip testsrc_48x40 testsrc 48x40 2
cat "$out/testsrc2_64x48.yuv" "$out/testsrc_48x40.yuv" >"$out/size_change.yuv"
ffmpeg -loglevel error -y -f rawvideo -pix_fmt yuv420p -s 176x144 -i "$out/testsrc_176x144.yuv" \
    -pix_fmt nv12 -f rawvideo "$out/testsrc_176x144_nv12.yuv"

# Noise frames: a random picture that pans by a few pixels per frame, plus
# fresh noise, so that motion search and the escape codes are both exercised.
python3 - "$out" <<'PY'
import sys
import numpy as np

out = sys.argv[1]
rng = np.random.default_rng(1)
for name, (w, h, frames) in {"noise_176x144": (176, 144, 3), "noise_100x60": (100, 60, 3)}.items():
    base = rng.integers(0, 256, size=(h + 32, w + 32, 3), dtype=np.uint8)
    with open(f"{out}/{name}.yuv", "wb") as f:
        for k in range(frames):
            dy, dx = 2 * k, 3 * k
            y = base[dy:dy + h, dx:dx + w, 0].copy()
            y[: h // 2] = rng.integers(0, 256, size=(h // 2, w), dtype=np.uint8) if k == 2 else y[: h // 2]
            cb = base[dy:dy + h:2, dx:dx + w:2, 1]
            cr = base[dy:dy + h:2, dx:dx + w:2, 2]
            f.write(y.tobytes())
            f.write(np.ascontiguousarray(cb).tobytes())
            f.write(np.ascontiguousarray(cr).tobytes())

# A 4x4 tile of +-8 repeated over the picture: its levels cost little a bin, so CABAC
# slices need cabac_zero_words
tile = np.array([1, -1, 1, 1, -1, -1, 1, -1, 1, 1, -1, 1, -1, 1, 1, -1]).reshape(4, 4)
y = (128 + 8 * np.tile(tile, (36, 44))).astype(np.uint8)
c = np.full((72, 88), 128, dtype=np.uint8)
with open(f"{out}/tiles_176x144.yuv", "wb") as f:
    for k in range(2):
        f.write(y.tobytes() + c.tobytes() + c.tobytes())
PY
