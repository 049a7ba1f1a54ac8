#!/usr/bin/env python3
"""Second implementation of the encode job, compared bit for bit with the model."""

import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np
from py3gpp import nrCRCDecode, nrCRCEncode

ROOT = pathlib.Path(__file__).resolve().parents[2]

NULL = -1
COLUMNS = 32
PERMUTATION = np.array([0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                        1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31])
DECODE_ONLY = {"overlap": 1 << 8, "out_llr": 1 << 9, "harq_in": 1 << 10, "harq_out": 1 << 11,
               "stop": 1 << 16, "tb_first": 1 << 18, "tb_last": 1 << 19, "tb": 1 << 22,
               "tb_ctx": 1 << 24}
PASID = 11
IN_ADDR, OUT_ADDR, REC_ADDR = 0x2000000, 0x3000000, 0x4000000


def lte_sizes():
    sizes = list(range(40, 513, 8)) + list(range(528, 1025, 16))
    sizes += list(range(1056, 2049, 32)) + list(range(2112, 6145, 64))
    return sizes


def prime_factors(n):
    factors, p = set(), 2
    while p * p <= n:
        while n % p == 0:
            factors.add(p)
            n //= p
        p += 1
    if n > 1:
        factors.add(n)
    return factors


def build(folder):
    folder.mkdir(parents=True, exist_ok=True)
    sources = [str(ROOT / line.strip()) for line in
               (ROOT / "dv/model/model.f").read_text().splitlines() if line.strip()]
    library = folder / "liblgz_model.so"
    command = ["gcc", "-O2", "-std=c11", "-shared", "-fPIC", "-o", str(library)] + sources
    print("building the model:", " ".join(command), flush=True)
    subprocess.run(command, check=True)
    lib = ctypes.CDLL(str(library))
    lib.lgz_model_mem_write_block.argtypes = [ctypes.c_int, ctypes.c_longlong,
                                              ctypes.c_char_p, ctypes.c_int]
    lib.lgz_model_mem_read_block.argtypes = [ctypes.c_int, ctypes.c_longlong,
                                             ctypes.c_char_p, ctypes.c_int]
    return lib


# Code block of TS 36.212 section 5.1.2, with py3gpp's CRC
def code_block(payload, k, f, crc_attach, crc24b):
    block = np.zeros(k, dtype=np.int64)
    block[f:f + payload.size] = payload
    if crc_attach:
        name = "24B" if crc24b else "24A"
        encoded = np.asarray(nrCRCEncode(payload.astype(np.int8).copy(), name)).ravel()
        block[k - 24:] = encoded[-24:]
        _, error = nrCRCDecode(encoded.astype(np.int8).copy(), name)
        if int(np.asarray(error).ravel()[0]) != 0:
            raise RuntimeError(f"py3gpp CRC{name} does not check its own codeword")
    return block


# Constituent encoder of section 5.1.3.2.1: feedback 1 + D^2 + D^3, forward 1 + D + D^3
def constituent(inputs):
    register = [0, 0, 0]
    parity = np.zeros(inputs.size, dtype=np.int64)
    for index, bit in enumerate(inputs):
        feedback = int(bit) ^ register[1] ^ register[2]
        parity[index] = feedback ^ register[0] ^ register[2]
        register = [feedback, register[0], register[1]]
    x_tail, z_tail = [], []
    for _ in range(3):
        x = register[1] ^ register[2]
        z = register[0] ^ register[2]
        x_tail.append(x)
        z_tail.append(z)
        register = [0, register[0], register[1]]
    return parity, x_tail, z_tail


# Turbo encoder of section 5.1.3.2 with the trellis termination of 5.1.3.2.2
def turbo(block, f1, f2):
    k = block.size
    index = np.arange(k, dtype=np.int64)
    interleaver = (f1 * index + (f2 * index % k) * index) % k
    z, x_tail, z_tail = constituent(block)
    z2, x2_tail, z2_tail = constituent(block[interleaver])
    d = np.zeros((3, k + 4), dtype=np.int64)
    d[0, :k], d[1, :k], d[2, :k] = block, z, z2
    d[0, k:] = [x_tail[0], z_tail[1], x2_tail[0], z2_tail[1]]
    d[1, k:] = [z_tail[0], x_tail[2], z2_tail[0], x2_tail[2]]
    d[2, k:] = [x_tail[1], z_tail[2], x2_tail[1], z2_tail[2]]
    return d


# Sub-block interleaver and bit collection of section 5.1.4.1.1 and 5.1.4.1.2
def circular_buffer(d, f):
    length = d.shape[1]
    rows = -(-length // COLUMNS)
    kpi = rows * COLUMNS
    dummies = kpi - length
    y = np.full((3, kpi), NULL, dtype=np.int64)
    y[:, dummies:] = d
    y[0, dummies:dummies + f] = NULL
    y[1, dummies:dummies + f] = NULL
    v0 = y[0].reshape(rows, COLUMNS)[:, PERMUTATION].T.ravel()
    v1 = y[1].reshape(rows, COLUMNS)[:, PERMUTATION].T.ravel()
    k = np.arange(kpi)
    v2 = y[2][(PERMUTATION[k // rows] + COLUMNS * (k % rows) + 1) % kpi]
    w = np.empty(3 * kpi, dtype=np.int64)
    w[:kpi] = v0
    w[kpi::2] = v1
    w[kpi + 1::2] = v2
    return w


# Bit selection of section 5.1.4.1.2, wrapping at Ncb and skipping NULL
def select(w, e, k0, ncb):
    order = (k0 + np.arange(ncb)) % ncb
    usable = w[order]
    usable = usable[usable != NULL]
    repeats = -(-e // usable.size)
    return np.tile(usable, repeats)[:e]


def expected_output(job, payload):
    block = code_block(payload, job["k"], job["f"], job["crc_attach"], job["crc24b"])
    d = turbo(block, job["f1"], job["f2"])
    w = circular_buffer(d, job["f"])
    return select(w, job["e"], job["k0"], job["ncb"])


def expected_code(job):
    """First failing validation check of an encode job, 0 when valid."""
    k, f = job["k"], job["f"]
    if k not in lte_sizes():
        return 2
    if f > 63 or f >= k or (job["crc_attach"] and f + 24 >= k):
        return 3
    if job["e"] == 0:
        return 4
    kpi = COLUMNS * -(-(k + 4) // COLUMNS)
    if job["ncb"] == 0 or job["ncb"] > 3 * kpi:
        return 5
    w = circular_buffer(np.zeros((3, k + 4), dtype=np.int64), f)
    if np.all(w[:job["ncb"]] == NULL):
        return 6
    if job["k0"] >= job["ncb"]:
        return 7
    if job.get("extra", 0):
        return 10
    if job["f1"] >= k or job["f2"] >= k:
        return 13
    return 0


def descriptor(job):
    words = [0] * 16
    words[0] = 0x02 | (job["crc24b"] << 20) | (job["crc_attach"] << 21) | job.get("extra", 0)
    words[1] = job["k"] | (job["f"] << 16) | (job.get("half_iters", 0) << 24)
    words[2] = job["f1"] | (job["f2"] << 16)
    words[3] = job["e"] | (job.get("window", 0) << 24)
    words[4] = job["k0"] | (job["ncb"] << 16)
    words[6] = job["tag"]
    words[8], words[12], words[14] = IN_ADDR, OUT_ADDR, REC_ADDR
    return words


def run_model(lib, job, payload):
    """Run one encode job in the model; return status, record words and output bits."""
    lib.lgz_model_reset()
    for index, word in enumerate(descriptor(job)):
        lib.lgz_model_set_desc_word(index, ctypes.c_int32(word & 0xFFFFFFFF).value)
    packed = np.packbits(payload.astype(np.uint8), bitorder="little")
    # Set the bits past the payload, which the encoder must ignore
    if payload.size % 8:
        packed[-1] |= np.uint8((0xFF << (payload.size % 8)) & 0xFF)
    lib.lgz_model_mem_write_block(PASID, IN_ADDR, packed.tobytes(), packed.size)
    guard = bytes([0xA5]) * ((job["e"] + 7) // 8 + 64)
    lib.lgz_model_mem_write_block(PASID, OUT_ADDR, guard, len(guard))
    status = lib.lgz_model_run(PASID, 3)
    record = [lib.lgz_model_rec_word(i) & 0xFFFFFFFF for i in range(8)]
    out = ctypes.create_string_buffer(len(guard))
    lib.lgz_model_mem_read_block(PASID, OUT_ADDR, out, len(guard))
    return status, record, np.frombuffer(out.raw, dtype=np.uint8)


def encoder_cycles(job):
    """Encoder cycle function of the microarchitecture (section Encoder cost)."""
    k, f, e, ncb = job["k"], job["f"], job["e"], job["ncb"]
    rows = k // 32 + 1
    dummies = (28 - k % 32) % 32
    nulls = dummies + f
    used = nulls if ncb <= 32 * rows else 2 * nulls + dummies
    n = ncb - used if ncb > used else 1
    groups = -(-e // 64)
    cycles = -(-(k + 4) // 8)
    if rows >= 64:
        return cycles + groups
    if e <= n:
        return cycles + groups + 64
    shift = sum(1 for limit in (64, 16, 8, 4, 2) if n < limit)
    return cycles + (groups << shift) + ncb // 64 + 64


def check_job(lib, job, rng):
    length = job["k"] - job["f"] - (24 if job["crc_attach"] else 0)
    payload = rng.integers(0, 2, size=length)
    status, record, out = run_model(lib, job, payload)
    expected = expected_output(job, payload)
    e = job["e"]
    out_len = (e + 7) // 8
    problems = []
    if status != 0:
        problems.append(f"status {status}, record word 0 {record[0]:#010x}")
        return problems
    word0 = 1 << 31
    cycles = encoder_cycles(job)
    for name, index, value in (("word 0", 0, word0), ("bytes", 1, out_len), ("cycles", 4, cycles),
                               ("tag", 5, job["tag"]), ("pasid and wq", 6, PASID | (3 << 24))):
        if record[index] != value:
            problems.append(f"record {name}: expected {value:#x}, seen {record[index]:#x}")
    for index in (2, 3, 7):
        if record[index] != 0:
            problems.append(f"record word {index}: expected 0, seen {record[index]:#x}")
    seen = np.unpackbits(out[:out_len], bitorder="little")
    wrong = np.flatnonzero(seen[:e] != expected)
    if wrong.size:
        problems.append(f"{wrong.size} of {e} output bits differ, first at e_{wrong[0]}")
    if np.any(seen[e:] != 0):
        problems.append("unused bits of the last byte are not 0")
    if np.any(out[out_len:] != 0xA5):
        problems.append("bytes past the output were written")
    return problems


def random_job(rng, sizes, qpp, index):
    k = 40 if index % 10 == 0 else (6144 if index % 10 == 1 else int(rng.choice(sizes)))
    crc_attach = int(rng.integers(0, 2))
    f_limit = min(63, k - 1 - (24 if crc_attach else 0))
    f = 0 if rng.random() < 0.3 else int(rng.integers(0, f_limit + 1))
    kpi = COLUMNS * -(-(k + 4) // COLUMNS)
    ncb = 3 * kpi if rng.random() < 0.4 else int(rng.integers(1, 3 * kpi + 1))
    w = circular_buffer(np.zeros((3, k + 4), dtype=np.int64), f)
    while np.all(w[:ncb] == NULL):
        ncb = int(rng.integers(1, 3 * kpi + 1))
    usable = int(np.count_nonzero(w[:ncb] != NULL))
    shape = index % 4
    if shape == 0:
        e = int(rng.integers(1, k))
    elif shape == 1:
        e = int(rng.integers(usable + 1, 3 * usable + 100))
    elif shape == 2:
        e = 3 * k + 12
    else:
        e = int(rng.integers(1, 2 ** 17))
    e = min(e, 2 ** 17 - 1)
    f1, f2 = qpp[k]
    if index % 7 == 3:
        # Another valid QPP: f1 odd and coprime, f2 a multiple of every prime factor
        radical = int(np.prod(sorted(prime_factors(k))))
        f1 = int(rng.integers(0, k // 2)) * 2 + 1
        while np.gcd(f1, k) != 1:
            f1 = int(rng.integers(0, k // 2)) * 2 + 1
        f2 = radical * int(rng.integers(1, max(2, k // radical)))
        f2 %= k
    elif index % 7 == 5:
        # Coefficients that are no permutation at all
        f1, f2 = int(rng.integers(0, k)), int(rng.integers(0, k))
    return {"k": k, "f": f, "crc_attach": crc_attach, "crc24b": int(rng.integers(0, 2)),
            "e": e, "k0": int(rng.integers(0, ncb)), "ncb": ncb, "f1": f1, "f2": f2,
            "half_iters": int(rng.integers(0, 32)), "window": int(rng.integers(0, 128)),
            "tag": int(rng.integers(0, 2 ** 32))}


def check_validation(lib, rng):
    """Encode-specific validation codes against the rules written here."""
    failures = 0
    cases = []
    base = {"k": 40, "f": 0, "crc_attach": 0, "crc24b": 0, "e": 132, "k0": 0, "ncb": 132,
            "f1": 3, "f2": 10, "tag": 1}
    cases.append(dict(base, f=16, crc_attach=1))
    cases.append(dict(base, f=15, crc_attach=1))
    cases.append(dict(base, f=16, crc_attach=1, crc24b=1))
    cases.append(dict(base, k=6144, f=63, crc_attach=1, ncb=18528, f1=263, f2=480))
    cases.append(dict(base, f=39))
    cases.append(dict(base, k=44))
    cases.append(dict(base, e=0))
    cases.append(dict(base, ncb=193))
    cases.append(dict(base, ncb=1))
    cases.append(dict(base, k0=132))
    cases.append(dict(base, f1=40))
    cases.append(dict(base, half_iters=0, window=0))
    cases.append(dict(base, half_iters=31, window=127))
    for bit in DECODE_ONLY.values():
        cases.append(dict(base, extra=bit))
    cases.append(dict(base, extra=DECODE_ONLY["stop"] * 3))
    cases.append(dict(base, extra=DECODE_ONLY["tb_ctx"] * 15))
    for case in cases:
        words = descriptor(case)
        for index, word in enumerate(words):
            lib.lgz_model_set_desc_word(index, ctypes.c_int32(word & 0xFFFFFFFF).value)
        seen = lib.lgz_model_validate_for(PASID)
        code = expected_code(case)
        expected = (1 << 8) | code if code else 0
        label = ("K={k} F={f} crc_attach {crc_attach} E={e} k0={k0} Ncb={ncb} f1={f1}"
                 .format(**case) + f" word 0 {words[0]:#010x}")
        if seen != expected:
            failures += 1
            print(f"MISMATCH validation {label}: expected {expected:#x}, seen {seen:#x}")
        else:
            print(f"match validation {label}: code {code}", flush=True)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=240)
    parser.add_argument("--build", default=str(ROOT / "build" / "encoder_check"))
    args = parser.parse_args()
    lib = build(pathlib.Path(args.build))
    rng = np.random.default_rng(args.seed)
    sizes = lte_sizes()
    qpp = {k: (lib.lgz_model_qpp_f1(k), lib.lgz_model_qpp_f2(k)) for k in sizes}

    failures = check_validation(lib, rng)
    counts = dict.fromkeys(["E below K", "E beyond N'", "Ncb below 3 K_Pi", "filler",
                            "no CRC attach", "CRC24A attach", "CRC24B attach", "K=40", "K=6144",
                            "f1, f2 not from the table"], 0)
    print(f"comparing {args.jobs} random encode jobs", flush=True)
    for index in range(args.jobs):
        job = random_job(rng, sizes, qpp, index)
        problems = check_job(lib, job, rng)
        label = ("K={k} F={f} crc_attach {crc_attach} crc24b {crc24b} E={e} k0={k0} Ncb={ncb} "
                 "f1={f1} f2={f2}".format(**job))
        if problems:
            failures += 1
            print(f"MISMATCH job {index} {label}")
            for line in problems[:5]:
                print(f"  {line}")
        else:
            print(f"match job {index} {label}", flush=True)
        usable = int(np.count_nonzero(circular_buffer(
            np.zeros((3, job["k"] + 4), dtype=np.int64), job["f"])[:job["ncb"]] != NULL))
        counts["E below K"] += job["e"] < job["k"]
        counts["E beyond N'"] += job["e"] > usable
        counts["Ncb below 3 K_Pi"] += job["ncb"] < 3 * COLUMNS * -(-(job["k"] + 4) // COLUMNS)
        counts["filler"] += job["f"] > 0
        counts["no CRC attach"] += not job["crc_attach"]
        counts["CRC24A attach"] += job["crc_attach"] and not job["crc24b"]
        counts["CRC24B attach"] += job["crc_attach"] and job["crc24b"]
        counts["K=40"] += job["k"] == 40
        counts["K=6144"] += job["k"] == 6144
        counts["f1, f2 not from the table"] += (job["f1"], job["f2"]) != qpp[job["k"]]
    for name, count in counts.items():
        print(f"jobs with {name}: {count}")
        if count == 0:
            failures += 1
            print(f"  no job with {name}")
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
