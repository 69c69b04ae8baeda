import os
import subprocess
import sys

import numpy as np

# name, clip, width, height, frames, model options
CASES = [
    ("qcif_q26", "testsrc_176x144", 176, 144, 4, ["-q", "26"]),
    ("qcif_q0", "testsrc_176x144", 176, 144, 3, ["-q", "0"]),
    ("qcif_q51", "testsrc_176x144", 176, 144, 3, ["-q", "51"]),
    ("mandel_q26", "mandelbrot_176x144", 176, 144, 3, ["-q", "26"]),
    ("size_100x60", "testsrc_100x60", 100, 60, 3, ["-q", "26"]),
    ("size_88x72", "mandelbrot_88x72", 88, 72, 3, ["-q", "30"]),
    ("noise_q0_slices", "noise_176x144", 176, 144, 3, ["-q", "0", "-s", "1200", "-R", "20"]),
    ("noise_100x60_q10", "noise_100x60", 100, 60, 3, ["-q", "10"]),
    ("noise_q0_pcm", "noise_176x144", 176, 144, 3, ["-q", "0"]),
    ("slice_300", "testsrc_176x144", 176, 144, 3, ["-q", "26", "-s", "300"]),
    ("slice_200_88x72", "mandelbrot_88x72", 88, 72, 3, ["-q", "20", "-s", "200", "-R", "4"]),
    ("level31", "testsrc_176x144", 176, 144, 4, ["-q", "26", "-l", "31"]),
    ("noise_level31", "noise_176x144", 176, 144, 3, ["-q", "24", "-l", "31"]),
    ("intra_only", "mandelbrot_88x72", 88, 72, 3, ["-q", "22", "-N"]),
    ("exhaustive", "testsrc_176x144", 176, 144, 4, ["-q", "26", "-e"]),
    ("dbf2_offsets", "testsrc_176x144", 176, 144, 3, ["-q", "26", "-d", "2", "-s", "400", "-a", "3", "-b", "-2"]),
    ("dbf_off_cqp5", "testsrc_176x144", 176, 144, 3, ["-q", "26", "-d", "1", "-c", "5"]),
    ("early_skip", "testsrc_176x144", 176, 144, 3, ["-q", "30", "-t", "8"]),
    ("small_cqp_m7", "testsrc2_64x48", 64, 48, 3, ["-q", "26", "-c", "-7"]),
    ("idr_period2", "testsrc_176x144", 176, 144, 4, ["-q", "28", "-p", "2"]),
    ("cbr", "testsrc_176x144", 176, 144, 4,
     ["-q", "30", "-B", "4000", "-K", "40000", "-F", "20000", "-I", "-2", "-L", "10", "-U", "45"]),
    ("cbr_low_target", "mandelbrot_176x144", 176, 144, 3,
     ["-q", "20", "-B", "2000", "-K", "30000", "-F", "0", "-I", "3", "-L", "18", "-U", "40"]),
    ("mbrc_dqp2", "testsrc_176x144", 176, 144, 4,
     ["-q", "30", "-B", "6000", "-K", "60000", "-F", "30000", "-m", "-Q", "2"]),
    ("mbrc_dqp4_slices", "mandelbrot_176x144", 176, 144, 3,
     ["-q", "26", "-B", "9000", "-K", "40000", "-F", "20000", "-I", "-2", "-L", "16", "-U", "42", "-m", "-Q", "4",
      "-s", "400"]),
    ("mbrc_noise", "noise_176x144", 176, 144, 3,
     ["-q", "24", "-B", "60000", "-K", "200000", "-F", "100000", "-m", "-Q", "4"]),
    ("mbrc_retarget", "testsrc_176x144", 176, 144, 4,
     ["-q", "30", "-B", "3000", "-K", "30000", "-F", "15000", "-m", "-Q", "3", "-T", "12000:2"]),
    ("noise_q24", "noise_176x144", 176, 144, 3, ["-q", "24"]),
    ("cabac_q20", "testsrc_176x144", 176, 144, 4, ["-E", "-q", "20"]),
    ("cabac_q26", "testsrc_176x144", 176, 144, 4, ["-E", "-q", "26"]),
    ("cabac_q30_idc1", "testsrc_176x144", 176, 144, 4, ["-E", "-C", "1", "-q", "30"]),
    ("cabac_q40_idc2", "testsrc_176x144", 176, 144, 4, ["-E", "-C", "2", "-q", "40"]),
    ("cabac_qvga_q26", "testsrc2_320x240", 320, 240, 3, ["-E", "-q", "26"]),
    ("cabac_qvga_q34_idc2", "testsrc2_320x240", 320, 240, 3, ["-E", "-C", "2", "-q", "34"]),
    ("cabac_mandel_slices", "mandelbrot_176x144", 176, 144, 3, ["-E", "-C", "1", "-q", "26", "-s", "400"]),
    # Rule R4 forces no I_PCM in this clip, so the case codes under the study rule base to keep its
    # I_PCM macroblocks beside coded intra ones at QP 30.
    ("cabac_pcm_q30", "mandelbrot_176x144", 176, 144, 3, ["-E", "-q", "30", "-w", "base"]),
    ("cabac_noise_q24", "noise_176x144", 176, 144, 3, ["-E", "-q", "24"]),
    ("cabac_noise_q36", "noise_176x144", 176, 144, 3, ["-E", "-C", "2", "-q", "36"]),
    ("cabac_noise_q0_slices", "noise_176x144", 176, 144, 3, ["-E", "-q", "0", "-s", "1200", "-R", "20"]),
    ("cabac_noise_q0_pcm", "noise_176x144", 176, 144, 3, ["-E", "-q", "0"]),
    ("cabac_tiles_slices", "tiles_176x144", 176, 144, 2, ["-E", "-q", "22", "-s", "1400", "-R", "20"]),
    ("cabac_exhaustive", "testsrc_176x144", 176, 144, 3, ["-E", "-q", "26", "-e"]),
    ("cabac_size_100x60", "testsrc_100x60", 100, 60, 3, ["-E", "-q", "26", "-d", "2", "-a", "3", "-b", "-2", "-c", "5"]),
    ("cabac_intra_only", "mandelbrot_88x72", 88, 72, 3, ["-E", "-q", "22", "-N"]),
    ("cabac_mbrc_slices", "mandelbrot_176x144", 176, 144, 3,
     ["-E", "-q", "26", "-B", "9000", "-K", "40000", "-F", "20000", "-I", "-2", "-L", "16", "-U", "42", "-m", "-Q", "4",
      "-s", "400"]),
]

# MB-level rate control must move the QP inside some frame of these cases
MB_QP_MOVES = {"mbrc_dqp2", "mbrc_dqp4_slices", "mbrc_noise", "mbrc_retarget"}

# I_PCM must win in every frame of these cases and in no frame of those
PCM_EVERY_FRAME = {"noise_q0_pcm", "cabac_noise_q0_pcm"}

# I_PCM must win somewhere in these cases, beside coded intra macroblocks at the same QP (DR-27)
PCM_SOME = {"cabac_pcm_q30"}

# The bin rule must add cabac_zero_words in these cases
ZERO_WORDS = {"cabac_tiles_slices", "cabac_noise_q24"}
PCM_NEVER = {"qcif_q26", "mandel_q26", "exhaustive"}


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    return result.returncode, result.stdout, result.stderr


def nal_units(data):
    starts = []
    i = 0
    while True:
        i = data.find(b"\x00\x00\x00\x01", i)
        if i < 0:
            break
        starts.append(i + 4)
        i += 4
    return [data[s:(starts[k + 1] - 4 if k + 1 < len(starts) else len(data))] for k, s in enumerate(starts)]


class BitReader:
    def __init__(self, payload):
        data = bytearray()
        zeros = 0
        for byte in payload:
            if zeros >= 2 and byte == 3:
                zeros = 0
                continue
            data.append(byte)
            zeros = zeros + 1 if byte == 0 else 0
        self.data = bytes(data)
        self.position = 0

    def bit(self):
        value = (self.data[self.position >> 3] >> (7 - (self.position & 7))) & 1
        self.position += 1
        return value

    def bits(self, count):
        value = 0
        for _ in range(count):
            value = (value << 1) | self.bit()
        return value

    def ue(self):
        zeros = 0
        while self.bit() == 0:
            zeros += 1
        return (1 << zeros) - 1 + self.bits(zeros)

    def se(self):
        k = self.ue()
        return (k + 1) // 2 if k & 1 else -(k // 2)


def check_headers(nals, log, dbf_idc, cabac_init_idc=None):
    """Checks NAL headers and slice header fields against the Bitstream section."""
    errors = []
    frames = [line.split() for line in log.splitlines() if line.startswith("frame ")]
    frame = -1
    frame_num = idr_pic_id = None
    expected_idr_id = 0
    last_frame_num = None
    next_mb = 0
    for nal in nals:
        header, kind = nal[0], nal[0] & 0x1F
        if header not in (0x67, 0x68, 0x65, 0x61):
            errors.append(f"NAL header byte 0x{header:02x}")
            continue
        if kind not in (1, 5):
            continue
        reader = BitReader(nal[1:])
        first_mb = reader.ue()
        slice_type = reader.ue()
        reader.ue()
        this_frame_num = reader.bits(16)
        if first_mb == 0:
            frame += 1
            next_mb = 0
            if frame >= len(frames):
                errors.append("more pictures than frames")
                break
            is_idr = frames[frame][2] == "IDR"
            if (kind == 5) != is_idr:
                errors.append(f"frame {frame} NAL type {kind}")
            wanted = 0 if is_idr else (last_frame_num + 1) % 65536
            if this_frame_num != wanted:
                errors.append(f"frame {frame} frame_num {this_frame_num}, expected {wanted}")
            last_frame_num = this_frame_num
        if first_mb != next_mb and first_mb <= next_mb:
            errors.append(f"frame {frame} first_mb_in_slice {first_mb} not increasing")
        next_mb = first_mb + 1
        is_p = frames[frame][2] == "P"
        if slice_type != (5 if is_p else 7):
            errors.append(f"frame {frame} slice_type {slice_type}")
        if kind == 5:
            idr_pic_id = reader.ue()
            if first_mb == 0 and idr_pic_id != expected_idr_id:
                errors.append(f"frame {frame} idr_pic_id {idr_pic_id}, expected {expected_idr_id}")
        if is_p and reader.bits(2) != 0:
            errors.append(f"frame {frame} override or modification flag set")
        marking = reader.bits(2) if kind == 5 else reader.bits(1)
        if marking != 0:
            errors.append(f"frame {frame} dec_ref_pic_marking {marking}")
        if is_p and cabac_init_idc is not None and reader.ue() != cabac_init_idc:
            errors.append(f"frame {frame} cabac_init_idc")
        slice_qp = 26 + reader.se()
        if first_mb == 0 and slice_qp != int(frames[frame][4]):
            errors.append(f"frame {frame} slice QP {slice_qp}, frame QP {frames[frame][4]}")
        if reader.ue() != dbf_idc:
            errors.append(f"frame {frame} disable_deblocking_filter_idc")
        if first_mb == 0 and kind == 5:
            expected_idr_id = (expected_idr_id + 1) % 65536
    if frame + 1 != len(frames):
        errors.append(f"{frame + 1} pictures for {len(frames)} frames")
    return errors


def planes(buffer, width, height, frames):
    luma, chroma = width * height, width * height // 4
    frame_size = luma + 2 * chroma
    array = np.frombuffer(buffer, dtype=np.uint8)
    if array.size != frame_size * frames:
        return None
    out = []
    for f in range(frames):
        base = f * frame_size
        y = array[base:base + luma].reshape(height, width)
        u = array[base + luma:base + luma + chroma].reshape(height // 2, width // 2)
        v = array[base + luma + chroma:base + frame_size].reshape(height // 2, width // 2)
        out.append((y, u, v))
    return out


def psnr(a, b):
    mse = np.mean((a.astype(np.float64) - b.astype(np.float64)) ** 2)
    return 99.0 if mse == 0 else 10.0 * np.log10(255.0 * 255.0 / mse)


LOG2_FRAC = [1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16]


def log2_q4(x):
    if x == 0:
        return 0
    p = x.bit_length() - 1
    f = (x >> (p - 4)) & 15 if p >= 4 else (x << (4 - p)) & 15
    return 16 * p + LOG2_FRAC[f]


def check_rate_control(options, log, mbs):
    """Replays the frame law of the rate control note on the reported frame sizes and sums."""
    def option(flag, default):
        return int(options[options.index(flag) + 1]) if flag in options else default

    target, bucket, fullness = option("-B", 0), option("-K", 0), option("-F", 0)
    i_offset, qp_min, qp_max = option("-I", 0), option("-L", 0), option("-U", 51)
    config_qp = option("-q", 26)
    complexity = {}
    errors = []
    retarget = options[options.index("-T") + 1].split(":") if "-T" in options else None
    for line in (line for line in log.splitlines() if line.startswith("frame ")):
        fields = line.split()
        if retarget and int(fields[1]) == int(retarget[1]):
            target = int(retarget[0])
        is_i = fields[2] in ("IDR", "I")
        qp, bits = int(fields[4]), int(fields[8])
        plan, spent, scaled = (int(fields[fields.index(key) + 1]) for key in ("plan", "mbbits", "scaled"))
        limit = target >> 5
        expected_plan = min(target - min(max((fullness - (bucket >> 1)) >> 3, -limit), limit), (1 << 24) - 1)
        if is_i not in complexity:
            expected = min(max(config_qp + (i_offset if is_i else 0), qp_min), qp_max)
        else:
            expected = min(max((complexity[is_i] - 6 * (log2_q4(plan) - log2_q4(mbs)) + 8) >> 4, qp_min), qp_max)
        if qp != expected or plan != expected_plan:
            errors.append(f"frame {fields[1]} QP {qp} plan {plan}, frame law gives {expected} and {expected_plan}")
        measured = 16 * qp + 6 * (log2_q4(scaled) - log2_q4(spent)) + 6 * (log2_q4(bits) - log2_q4(mbs))
        complexity[is_i] = (complexity[is_i] + measured) >> 1 if is_i in complexity else measured
        fullness = min(max(fullness + bits - target, 0), bucket)
    return errors


def check_case(model, cases_dir, out_dir, case):
    name, clip, width, height, frames, options = case
    source = os.path.join(cases_dir, clip + ".yuv")
    stream = os.path.join(out_dir, name + ".264")
    recon = os.path.join(out_dir, name + "_rec.yuv")
    decoded = os.path.join(out_dir, name + "_dec.yuv")
    errors = []

    code, log, err = run([model, "-i", source, "-W", str(width), "-H", str(height), "-n", str(frames),
                          "-o", stream, "-r", recon] + options)
    if code != 0:
        return [f"model exit {code}: {err.strip()} {log.strip().splitlines()[-1:]}"], None, log

    code, _, err = run(["ffmpeg", "-loglevel", "error", "-y", "-i", stream, "-f", "rawvideo",
                        "-pix_fmt", "yuv420p", decoded])
    if code != 0:
        errors.append(f"ffmpeg decode failed: {err.strip()[:200]}")
    code, probe, err = run(["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries",
                            "stream=profile,width,height", "-of", "default=nw=1", stream])
    fields = dict(line.split("=", 1) for line in probe.strip().splitlines() if "=" in line)
    if fields.get("profile") != ("Main" if "-E" in options else "Constrained Baseline"):
        errors.append(f"ffprobe profile {fields.get('profile')!r}")
    if fields.get("width") != str(width) or fields.get("height") != str(height):
        errors.append(f"ffprobe size {fields.get('width')}x{fields.get('height')}")

    with open(source, "rb") as f:
        src_planes = planes(f.read()[: frames * width * height * 3 // 2], width, height, frames)
    with open(recon, "rb") as f:
        rec_planes = planes(f.read(), width, height, frames)
    dec_planes = None
    if os.path.exists(decoded):
        with open(decoded, "rb") as f:
            dec_planes = planes(f.read(), width, height, frames)
    if rec_planes is None:
        errors.append("reconstruction size wrong")
    if dec_planes is None:
        errors.append("decoded frame count or size wrong")

    psnrs = []
    if rec_planes is not None and dec_planes is not None:
        for f in range(frames):
            for p in range(3):
                if not np.array_equal(rec_planes[f][p], dec_planes[f][p]):
                    diff = np.argwhere(rec_planes[f][p] != dec_planes[f][p])[0]
                    errors.append(f"frame {f} plane {p} differs first at row {diff[0]} column {diff[1]}")
                    break
            psnrs.append(psnr(dec_planes[f][0], src_planes[f][0]))

    slice_max = int(options[options.index("-s") + 1]) if "-s" in options else 0
    with open(stream, "rb") as f:
        nals = nal_units(f.read())
    slices = [n for n in nals if n and (n[0] & 0x1F) in (1, 5)]
    oversize_flagged = sum(int(line.split()[line.split().index("oversize") + 1])
                           for line in log.splitlines() if line.startswith("frame "))
    if slice_max:
        over = [len(n) for n in slices if len(n) > slice_max]
        if len(over) > oversize_flagged:
            errors.append(f"{len(over)} slice NAL units over {slice_max} bytes: {over[:5]}")
        if len(slices) <= frames:
            errors.append(f"slice limit gave only {len(slices)} slices")
    if len(slices) < frames:
        errors.append(f"only {len(slices)} slice NAL units for {frames} frames")
    dbf_idc = int(options[options.index("-d") + 1]) if "-d" in options else 0
    cabac_init_idc = (int(options[options.index("-C") + 1]) if "-C" in options else 0) if "-E" in options else None
    errors += check_headers([n for n in nals if n], log, dbf_idc, cabac_init_idc)

    def total(key):
        return sum(int(line.split()[line.split().index(key) + 1]) for line in log.splitlines()
                   if line.startswith("frame "))

    if "-t" in options and total("eskip") == 0:
        errors.append("no macroblock took the early skip")
    if "-q" in options and int(options[options.index("-q") + 1]) == 0 and "noise" in clip and total("pcm") == 0:
        errors.append("no I_PCM macroblock in a noise clip at QP 0")
    if name in PCM_EVERY_FRAME or name in PCM_NEVER:
        for line in (line for line in log.splitlines() if line.startswith("frame ")):
            fields = line.split()
            count = int(fields[fields.index("pcm") + 1])
            if name in PCM_EVERY_FRAME and count == 0:
                errors.append(f"frame {fields[1]} ({fields[2]}) has no I_PCM macroblock")
            if name in PCM_NEVER and count != 0:
                errors.append(f"frame {fields[1]} ({fields[2]}) has {count} I_PCM macroblocks")
    if name in PCM_SOME and total("pcm") == 0:
        errors.append("no I_PCM macroblock")
    if "-B" in options:
        errors += check_rate_control(options, log, ((width + 15) // 16) * ((height + 15) // 16))
    if name in MB_QP_MOVES and all(line.split()[4] == line.split()[-1] for line in log.splitlines()
                                   if line.startswith("frame ")):
        errors.append("the mean MB QP equals the frame QP in every frame")
    bits = sum(int(line.split()[8]) for line in log.splitlines() if line.startswith("frame "))

    # CABAC: real minus estimated slice data bits, and the cabac_zero_words of the bin rule
    cabac = [line.split() for line in log.splitlines() if line.startswith("cabac ")]
    if "-E" in options:
        if len(cabac) != frames:
            errors.append(f"{len(cabac)} CABAC frame reports for {frames} frames")
        words = sum(int(f[f.index("zero_words") + 1]) for f in cabac)
        if name in ZERO_WORDS and words == 0:
            errors.append("no cabac_zero_word written")
        CABAC_ERRORS.append((name, sum(int(f[3]) for f in cabac), sum(int(f[8]) for f in cabac),
                             max((int(f[10]) for f in cabac), key=abs), words,
                             sum(int(f[f.index("bound_rejects") + 1]) for f in cabac)))
    return errors, (psnrs, len(slices), bits, total("pcm")), log


# name, slices, summed error, worst error, zero words, candidates refused by the bin bound
CABAC_ERRORS = []


def main():
    model, cases_dir, out_dir = sys.argv[1:4]
    os.makedirs(out_dir, exist_ok=True)
    failed = 0
    bits_of = {}
    for case in CASES:
        errors, info, _ = check_case(model, cases_dir, out_dir, case)
        if errors:
            failed += 1
            print(f"FAIL {case[0]}: " + "; ".join(errors))
            continue
        psnrs, slices, bits, pcm = info
        bits_of[case[0]] = (bits, pcm)
        print(f"ok   {case[0]:18s} slices {slices:3d} bits {bits:8d} PSNR-Y " +
              " ".join(f"{p:5.2f}" for p in psnrs))

    # The NV12 copy of the clip must give the same stream as the I420 one
    nv12 = ("nv12", "testsrc_176x144_nv12", 176, 144, 4, ["-q", "26", "-f", "nv12"])
    code, _, err = run([model, "-i", os.path.join(cases_dir, nv12[1] + ".yuv"), "-W", "176", "-H", "144",
                        "-n", "4", "-o", os.path.join(out_dir, "nv12.264")] + nv12[5])
    same = False
    if code == 0 and os.path.exists(os.path.join(out_dir, "qcif_q26.264")):
        with open(os.path.join(out_dir, "nv12.264"), "rb") as a, open(os.path.join(out_dir, "qcif_q26.264"), "rb") as b:
            same = a.read() == b.read()
    if same:
        print("ok   nv12               stream equals the I420 stream")
    else:
        failed += 1
        print(f"FAIL nv12: stream differs from the I420 stream or the model failed ({err.strip()[:100]})")

    # A size change at frame 3 to a height that is not a multiple of 16
    stream = os.path.join(out_dir, "size_change.264")
    recon = os.path.join(out_dir, "size_change_rec.yuv")
    decoded = os.path.join(out_dir, "size_change_dec.yuv")
    code, log, err = run([model, "-i", os.path.join(cases_dir, "size_change.yuv"), "-W", "64", "-H", "48", "-n", "5",
                          "-z", "48x40:3", "-q", "26", "-o", stream, "-r", recon])
    problems = [] if code == 0 else [f"model exit {code} {err.strip()[:100]}"]
    if not problems:
        code, _, err = run(["ffmpeg", "-loglevel", "error", "-y", "-i", stream, "-noautoscale", "-f", "rawvideo",
                            "-pix_fmt", "yuv420p", decoded])
        if code != 0:
            problems.append(f"decode failed {err.strip()[:100]}")
        else:
            with open(recon, "rb") as a, open(decoded, "rb") as b:
                if a.read() != b.read():
                    problems.append("decoded frames differ from the reconstruction")
        idr_frames = [line for line in log.splitlines() if line.startswith("frame ") and line.split()[2] == "IDR"]
        if len(idr_frames) != 2:
            problems.append(f"{len(idr_frames)} IDR frames instead of 2")
    if problems:
        failed += 1
        print("FAIL size_change: " + "; ".join(problems))
    else:
        print("ok   size_change        64x48 then 48x40 from frame 3, decoded frames equal")

    if CABAC_ERRORS:
        slices = sum(e[1] for e in CABAC_ERRORS)
        total = sum(e[2] for e in CABAC_ERRORS)
        worst = max((e[3] for e in CABAC_ERRORS), key=abs)
        for name, count, summed, worst_case, words, refused in CABAC_ERRORS:
            print(f"info {name:22s} real minus estimated slice bits: mean {summed / count:7.2f} "
                  f"worst {worst_case:5d} over {count:3d} slices, {words} cabac_zero_words, "
                  f"{refused} candidates refused by the bin bound")
        print(f"info CABAC real minus estimated slice bits over {slices} slices: mean {total / slices:.2f}, "
              f"worst {worst}")
    for cavlc, cabac in (("qcif_q26", "cabac_q26"), ("noise_q24", "cabac_noise_q24")):
        if cavlc in bits_of and cabac in bits_of:
            print(f"info CABAC over CAVLC bits, {cabac}: {bits_of[cabac][0] / bits_of[cavlc][0]:.4f}, I_PCM "
                  f"macroblocks {bits_of[cabac][1]} against {bits_of[cavlc][1]} (not asserted)")
    if "qcif_q26" in bits_of and "exhaustive" in bits_of:
        ratio = bits_of["qcif_q26"][0] / bits_of["exhaustive"][0]
        print(f"info pruned over exhaustive bits at QP 26: {ratio:.4f} (measured on 4 QCIF frames, not asserted)")
    print(f"{'FAIL' if failed else 'PASS'} check_streams: {len(CASES) + 2 - failed} of {len(CASES) + 2} cases")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
