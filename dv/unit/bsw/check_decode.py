#!/usr/bin/env python3
import os
import shutil
import subprocess
import sys
import tempfile


def main():
    if len(sys.argv) != 3:
        print("usage: check_decode.py STREAM PCM_REFERENCE")
        return 1
    stream, reference = sys.argv[1], sys.argv[2]
    for tool in ("ffmpeg", "ffprobe"):
        if shutil.which(tool) is None:
            print("check_decode: %s is not installed" % tool)
            return 1

    with open(reference) as handle:
        lines = handle.read().split("\n")
    width, height = (int(v) for v in lines[0].split())
    macroblocks = []
    frames = None
    for line in lines[1:]:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "frames":
            frames = int(fields[1])
            continue
        values = [int(v) for v in fields]
        macroblocks.append((values[0], values[1], values[2], values[3:]))
    if frames is None:
        print("check_decode: reference has no frame count")
        return 1

    probe = subprocess.run(
        ["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries",
         "stream=profile,width,height", "-of", "csv=p=0", stream],
        capture_output=True, text=True)
    info = probe.stdout.strip()
    if probe.returncode != 0 or probe.stderr.strip():
        print("check_decode: ffprobe failed: %s" % probe.stderr.strip())
        return 1
    if info != "Constrained Baseline,%d,%d" % (width, height):
        print("check_decode: ffprobe reports '%s'" % info)
        return 1

    with tempfile.TemporaryDirectory() as folder:
        raw = os.path.join(folder, "out.yuv")
        decode = subprocess.run(
            ["ffmpeg", "-v", "error", "-err_detect", "explode", "-i", stream,
             "-f", "rawvideo", "-pix_fmt", "yuv420p", raw],
            capture_output=True, text=True)
        if decode.returncode != 0 or decode.stderr.strip():
            print("check_decode: ffmpeg failed: %s" % decode.stderr.strip())
            return 1
        with open(raw, "rb") as handle:
            data = handle.read()

    chroma_w, chroma_h = (width + 1) // 2, (height + 1) // 2
    frame_size = width * height + 2 * chroma_w * chroma_h
    decoded = len(data) // frame_size
    if decoded != frames or len(data) % frame_size:
        print("check_decode: %d frames decoded, %d expected" % (decoded, frames))
        return 1

    mismatches = 0
    for frame, mb_x, mb_y, samples in macroblocks:
        base = frame * frame_size
        planes = ((0, width, height, 16, samples[0:256]),
                  (width * height, chroma_w, chroma_h, 8, samples[256:320]),
                  (width * height + chroma_w * chroma_h, chroma_w, chroma_h, 8, samples[320:384]))
        for offset, plane_w, plane_h, size, block in planes:
            for y in range(size):
                for x in range(size):
                    px, py = mb_x * size + x, mb_y * size + y
                    if px >= plane_w or py >= plane_h:
                        continue
                    if data[base + offset + py * plane_w + px] != block[y * size + x]:
                        mismatches += 1
    if mismatches:
        print("check_decode: %d I_PCM samples differ" % mismatches)
        return 1
    print("check_decode: %d frames decoded, %d I_PCM macroblocks match" % (decoded, len(macroblocks)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
