#!/usr/bin/env python3
import sys

import numpy as np

REL_BOUND = 2e-3
FRAC = float(1 << 24)


def rate_check(path):
    # columns: cwnd srtt mtu clock_scale rate_min rate_max path_rate flow_rate gap
    data = np.loadtxt(path, dtype=np.float64, ndmin=2)
    if data.shape[0] == 0 or data.shape[1] != 9:
        print(f"FAIL {path}: expected 9 columns of data")
        return 1
    cwnd, srtt, mtu, scale, rmin, rmax, prate, frate, gap = data.T

    # double-precision chain
    window = cwnd / 256.0 * np.exp2(mtu)
    ref_path = window / (srtt / 16.0)
    ref_flow = np.clip(np.minimum(ref_path, (2.0**32 - 1) / FRAC), rmin / FRAC, None)
    ref_flow = np.minimum(ref_flow, rmax / FRAC)
    ref_gap = (scale / FRAC) / ref_flow

    failures = 0
    compared = 0

    # path rate where it is not saturated
    mask = ref_path < 255.0
    err = np.abs(prate[mask] / FRAC - ref_path[mask]) / ref_path[mask]
    compared += int(mask.sum())
    bad = np.nonzero(err > REL_BOUND)[0]
    failures += bad.size
    worst_path = float(err.max()) if err.size else 0.0
    for i in bad[:10]:
        row = np.nonzero(mask)[0][i]
        print(f"FAIL path rate cwnd={int(cwnd[row])} srtt={int(srtt[row])} mtu={int(mtu[row])}: "
              f"{prate[row] / FRAC:.9g}, reference {ref_path[row]:.9g}")

    # flow rate against the clamped reference
    mask = ref_path < 255.0
    err = np.abs(frate[mask] / FRAC - ref_flow[mask]) / ref_flow[mask]
    bad = np.nonzero(err > REL_BOUND)[0]
    compared += int(mask.sum())
    failures += bad.size
    worst_flow = float(err.max()) if err.size else 0.0
    for i in bad[:10]:
        row = np.nonzero(mask)[0][i]
        print(f"FAIL flow rate row {row}: {frate[row] / FRAC:.9g}, reference {ref_flow[row]:.9g}")

    # gap where it is not saturated
    mask = (ref_gap < 255.0) & (ref_path < 255.0)
    err = np.abs(gap[mask] / FRAC - ref_gap[mask]) / ref_gap[mask]
    bad = np.nonzero(err > REL_BOUND)[0]
    compared += int(mask.sum())
    failures += bad.size
    worst_gap = float(err.max()) if err.size else 0.0
    for i in bad[:10]:
        row = np.nonzero(mask)[0][i]
        print(f"FAIL gap row {row} rate {frate[row] / FRAC:.9g}: {gap[row] / FRAC:.9g}, "
              f"reference {ref_gap[row]:.9g}")

    print(f"rate model: {compared} comparisons, worst relative error path {worst_path:.3g} "
          f"flow {worst_flow:.3g} gap {worst_gap:.3g}, bound {REL_BOUND}")
    if int((ref_path < 255.0).sum()) < data.shape[0] // 2:
        print("FAIL fewer than half of the vectors lie in the unsaturated range")
        return 1
    return 1 if failures else 0


# BIT-EXACT CONTROL LAW
TABLE = [(2 * 65536 * 2048 + (2049 + 2 * i)) // (2 * (2049 + 2 * i)) for i in range(1024)]
M32 = (1 << 32) - 1


def recip(x):
    x &= M32
    if x == 0:
        x = 1
    e = x.bit_length() - 1
    n = (x << (31 - e)) & M32
    i = (n >> 21) & 0x3FF
    m = n >> 8
    y0 = TABLE[i]
    q = ((m * y0) >> 16) & 0x1FFFFFF
    t = ((1 << 24) - q) & 0x1FFFFFF
    return ((y0 * t) >> 15) & 0xFFFFFF, e


def signed32(x):
    x &= M32
    return x - (1 << 32) if x & (1 << 31) else x


def law_step(f):
    """One accepted event on one path. f holds the inputs; returns the outputs as a tuple."""
    (kind, ecn, retx, s, t32, srtt, rtt_min, min_stamp, alpha, ecn_seen, epoch_start, cwnd,
     mant, exp, mtu, srtt_shift, clamp_shift, alpha_shift, ai, beta, target, floor, ceil,
     min_window) = f
    srtt_shift = max(srtt_shift, 1)
    alpha_shift = max(alpha_shift, 1)
    mtu = min(max(mtu, 8), 13)
    srtt_before = srtt
    if kind in (1, 4) and not retx:
        limit = (srtt >> 4) << clamp_shift
        sc = min(s, limit)
        if sc <= rtt_min or ((t32 - min_stamp) & M32) > min_window:
            rtt_min = sc
            min_stamp = t32
        srtt = max(srtt + (((sc << 4) - srtt) >> srtt_shift), 16)
    if kind in (1, 3):
        mark = 1 if kind == 3 else ecn
        alpha = alpha + (((65535 if mark else 0) - alpha) >> alpha_shift)
        if mark:
            ecn_seen = 1
    epoch = 0
    if kind == 1 and ((t32 - epoch_start) & M32) >= (srtt_before >> 4):
        epoch = 1

    def clamp(x):
        return min(max(x, floor), ceil)

    if epoch:
        excess = max(0, srtt - ((rtt_min + target) << 4))
        u = min((excess * mant) >> exp, 65535)
        v = (u * beta) >> 8
        d1 = (cwnd * v) >> 16
        d2 = (cwnd * alpha) >> 17 if ecn_seen else 0
        dec = max(d1, d2)
        cwnd = clamp(min(cwnd + ai, (1 << 24) - 1) - dec)
        epoch_start = t32
        ecn_seen = 0
    else:
        cwnd = clamp(cwnd)
    y, e = recip(srtt)
    mant_new = y >> 8
    p = cwnd * mant_new
    sh = mtu + 4 - e
    rate = min(p << sh if sh >= 0 else p >> -sh, M32)
    window = (cwnd << mtu) >> 8
    return (srtt, rtt_min, min_stamp, alpha, ecn_seen, epoch_start, epoch, cwnd, mant_new, e,
            rate, window)


def gap_of(rate, scale):
    y, e = recip(rate)
    q = scale * (y >> 8)
    g = q >> (e - 8) if e >= 8 else q << (8 - e)
    return min(g, M32)


def law_check(path):
    # each line: "S" and 24 inputs then 12 outputs, or "R" x y e, or "G" rate scale gap
    failures = 0
    lines = 0
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            lines += 1
            values = [int(w) for w in words[1:]]
            if words[0] == "R":
                got = tuple(values[1:])
                want = recip(values[0])
            elif words[0] == "G":
                got = (values[2],)
                want = (gap_of(values[0], values[1]),)
            elif words[0] == "S" and len(values) == 36:
                got = tuple(values[24:])
                want = law_step(values[:24])
            else:
                failures += 1
                if failures <= 10:
                    print(f"FAIL line {number}: cannot parse")
                continue
            if got != want:
                failures += 1
                if failures <= 10:
                    print(f"FAIL line {number}: model {got}, reference {want}")
    print(f"control law: {lines} vectors, {failures} mismatches")
    if lines == 0:
        print("FAIL no vectors")
        return 1
    return 1 if failures else 0


def main(argv):
    if len(argv) != 3 or argv[1] not in ("rate", "law"):
        print("usage: rate_model.py rate|law FILE")
        return 2
    if argv[1] == "rate":
        return rate_check(argv[2])
    return law_check(argv[2])


if __name__ == "__main__":
    sys.exit(main(sys.argv))
