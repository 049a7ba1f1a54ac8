#!/usr/bin/env python3
"""Compare the model's CRC24A and CRC24B with py3gpp."""

import argparse
import ctypes
import sys

import numpy as np
from py3gpp import nrCRCEncode

import model_lib
import turbo_float

POLYS = {0: "24A", 1: "24B"}


def parity_bits(value):
    return np.array([(value >> (23 - t)) & 1 for t in range(24)], dtype=np.int64)


def check_vectors(model, rng, count):
    """Parity of random vectors from both implementations."""
    mismatches = 0
    for index in range(count):
        length = int(rng.integers(1, 6145))
        bits = rng.integers(0, 2, size=length)
        for which, name in POLYS.items():
            expected = nrCRCEncode(bits.copy(), name).ravel()[-24:]
            seen = parity_bits(model.crc24(which, bits))
            if not np.array_equal(expected, seen):
                mismatches += 1
                print(f"  mismatch: CRC{name} of {length} bits (vector {index}): "
                      f"py3gpp {''.join(map(str, expected))}, model {''.join(map(str, seen))}")
        if (index + 1) % 50 == 0:
            print(f"  {index + 1} vectors compared, {mismatches} mismatches", flush=True)
    return mismatches


def run_job(model, block, flags):
    """Encode a K=1024 block, run one decode job on clean LLRs, return word 0."""
    k = 1024
    rows = -(-(k + 4) // 32)
    picks = turbo_float.selection(k, 3 * k + 12, 2 * rows, 96 * rows)
    coded = turbo_float.encode(block[None, :]).reshape(1, -1)[:, picks]
    llr = (60 * (1 - 2 * coded[0])).astype(np.int8)
    lib = model.lib
    words = [0] * 16
    words[0] = 0x01 | flags
    words[1] = k | (8 << 24)
    words[2] = lib.lgz_model_qpp_f1(k) | (lib.lgz_model_qpp_f2(k) << 16)
    words[3] = (3 * k + 12) | (32 << 24)
    words[4] = 2 * rows | (96 * rows << 16)
    words[8] = 0x10000
    words[12] = 0x40000
    words[14] = 0x50000
    for index, word in enumerate(words):
        lib.lgz_model_set_desc_word(index, ctypes.c_int32(word).value)
    data = llr.tobytes()
    lib.lgz_model_mem_write_block(1, 0x10000, data, len(data))
    status = lib.lgz_model_run(1, 0)
    return status, lib.lgz_model_rec_word(0) & 0xFFFFFFFF


STOP_CB = 1 << 16
STOP_TB = 2 << 16
TB_FIRST = 1 << 18
TB_LAST = 1 << 19
CB_CRC24B = 1 << 20
TB = 1 << 22


def check_decoder_verdict(model, rng):
    """A block carrying a py3gpp CRC24B passes the model's stop rule at once."""
    failures = 0
    k = 1024
    for trial in range(6):
        payload = rng.integers(0, 2, size=k - 24)
        block = nrCRCEncode(payload.copy(), "24B").ravel().astype(np.int64)
        corrupt = trial % 2 == 1
        if corrupt:
            block[int(rng.integers(0, k))] ^= 1
        status, word0 = run_job(model, block, STOP_CB | CB_CRC24B)
        passed = (word0 >> 16) & 1
        half_iters = (word0 >> 24) & 0x1F
        expected = 0 if corrupt else 1
        state = "corrupted" if corrupt else "intact"
        ok = status == 0 and passed == expected and (corrupt or half_iters == 1)
        print(f"  {state} block {trial}: status {status}, cb_crc_pass {passed} "
              f"(expected {expected}), half-iterations {half_iters}: {'ok' if ok else 'MISMATCH'}")
        failures += not ok
    return failures


def check_transport_block(model, rng):
    """Two CBs of a TB whose CRC24A comes from py3gpp, folded in the model."""
    failures = 0
    for trial in range(4):
        corrupt = trial % 2 == 1
        tb = nrCRCEncode(rng.integers(0, 2, size=1976), "24A").ravel().astype(np.int64)
        if corrupt:
            tb[int(rng.integers(0, 1000))] ^= 1
        first = nrCRCEncode(tb[:1000].copy(), "24B").ravel().astype(np.int64)
        last = nrCRCEncode(tb[1000:].copy(), "24B").ravel().astype(np.int64)
        ctx = (trial % 16) << 24
        status_first, _ = run_job(model, first, STOP_CB | TB | TB_FIRST | CB_CRC24B | ctx)

        # A CB outside any TB on the same context field leaves the fold alone
        status_other, _ = run_job(model, last, STOP_CB | CB_CRC24B | ctx)
        status_last, word0 = run_job(model, last, STOP_TB | TB | TB_LAST | CB_CRC24B | ctx)
        tb_pass = (word0 >> 17) & 1
        stop_fail = (word0 >> 18) & 1
        half_iters = (word0 >> 24) & 0x1F
        expected = 0 if corrupt else 1
        ok = (status_first == 0 and status_other == 0 and status_last == 0 and tb_pass == expected
              and stop_fail == 1 - expected and (corrupt or half_iters == 1))
        state = "corrupted" if corrupt else "intact"
        print(f"  {state} TB {trial}: statuses {status_first} {status_other} {status_last}, tb_crc_pass "
              f"{tb_pass} (expected {expected}), stop_fail {stop_fail}, half-iterations "
              f"{half_iters}: {'ok' if ok else 'MISMATCH'}")
        failures += not ok
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vectors", type=int, default=200)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--build", default=str(model_lib.ROOT / "build" / "crc_check"))
    args = parser.parse_args()

    model = model_lib.Model(model_lib.build(args.build))
    rng = np.random.default_rng(args.seed)
    print(f"comparing CRC24A and CRC24B of {args.vectors} random vectors, seed {args.seed}")
    mismatches = check_vectors(model, rng, args.vectors)
    print("checking the decoder's CRC24B verdict on blocks with a py3gpp CRC")
    failures = check_decoder_verdict(model, rng)
    print("checking the TB CRC24A fold over two CBs")
    failures += check_transport_block(model, rng)
    if mismatches or failures:
        print(f"{mismatches} parity mismatches, {failures} verdict mismatches")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
