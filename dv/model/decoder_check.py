#!/usr/bin/env python3
"""Second implementation of the fixed-point decoder, compared with the model."""

import argparse
import ctypes
import pathlib
import random
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "accuracy"))

import turbo_float  # noqa: E402

ACQ_LEN = 8
PIPE = 12
INIT_PENALTY = 256
CRC24A = 0x864CFB
CRC24B = 0x800063


def sat(value, limit):
    return max(-limit, min(limit, value))


def state_bits(state):
    return (state >> 2) & 1, (state >> 1) & 1, state & 1


def branch(state, u):
    """Parity bit and next state of one trellis branch."""
    r0, r1, r2 = state_bits(state)
    a = u ^ r1 ^ r2
    return a ^ r0 ^ r2, (a << 2) | (r0 << 1) | r1


def gamma(x, y, u, p):
    return ((0 if u else x) + (0 if p else y)) >> 1


def crc_remainder(poly, bits):
    crc = 0
    for bit in bits:
        top = ((crc >> 23) & 1) ^ bit
        crc = (crc << 1) & 0xFFFFFF
        if top:
            crc ^= poly
    return crc


class Decoder:
    """Half-iteration by half-iteration, straight from the schedule rules."""

    def __init__(self, k, f, f1, f2, half_iters, window, overlap, stop, crc24b, llr):
        self.k, self.f, self.window, self.overlap = k, f, window, overlap
        self.half_iters, self.stop, self.crc24b = half_iters, stop, crc24b
        self.lanes = 16 if k % 32 == 0 else (8 if k % 16 == 0 else 4)
        self.sub = k // self.lanes
        self.length = window // 2 + ACQ_LEN + PIPE
        self.border = min(2 * (window // 4), self.sub)
        self.pi = [(f1 * x + f2 * x * x) % k for x in range(k)]
        self.llr = llr
        self.stores = {}
        # Extrinsic RAM: (copy, parity, row) -> list of (cycle, column values)
        self.ram = {}

    def start(self, h):
        """Read cycle of pair 0, after the border // 2 acquisition reads."""
        half = self.border // 2
        if self.overlap:
            return half + h * (self.sub // 2 + half)
        return half + h * (self.sub // 2 + self.length)

    def inputs(self, h, lane, steps, first_cycle):
        """Positions, x and y of some steps of a lane, read from first_cycle on."""
        code = 1 + h % 2
        positions, xs, ys = [], [], []
        for n, r in enumerate(steps):
            t = lane * self.sub + r
            pos = t if code == 1 else self.pi[t]
            apr = 0 if h == 0 else self.ram_read((h + 1) % 2, pos, first_cycle + n // 2)
            positions.append(pos)
            xs.append(sat(self.llr[0][pos] + apr, 127))
            ys.append(self.llr[1][t] if code == 1 else self.llr[2][t])
        return positions, xs, ys

    def ram_read(self, copy, pos, cycle):
        column, offset = divmod(pos, self.sub)
        writes = self.ram.get((copy, offset & 1, offset >> 1), [])
        earlier = [values for stamp, values in writes if stamp < cycle]
        return earlier[-1].get(column, 0) if earlier else 0

    def ram_write(self, copy, pos, cycle, value):
        column, offset = divmod(pos, self.sub)
        writes = self.ram.setdefault((copy, offset & 1, offset >> 1), [])
        merged = dict(writes[-1][1]) if writes else {}
        merged[column] = value
        if writes and writes[-1][0] == cycle:
            writes[-1] = (cycle, merged)
        else:
            writes.append((cycle, merged))
            writes.sort(key=lambda item: item[0])

    def tail_vector(self, code):
        base = self.k + 2 * (code - 1)
        d = self.llr
        steps = [(d[0][base], d[1][base]), (d[2][base], d[0][base + 1]),
                 (d[1][base + 1], d[2][base + 1])]
        beta = [0] + [-INIT_PENALTY] * 7
        for x, y in reversed(steps):
            x = sat(x, 127)
            new = []
            for state in range(8):
                r0, r1, r2 = state_bits(state)
                new.append(gamma(x, y, r1 ^ r2, r0 ^ r2) + beta[(r0 << 1) | r1])
            beta = new
        return beta

    def stored(self, h, lane, node):
        return self.stores[(h, lane, node)]

    def run(self):
        k, sub, window = self.k, self.sub, self.window
        results = []
        done = self.half_iters
        for h in range(self.half_iters):
            code = 1 + h % 2
            first = h < 2
            start = self.start(h)
            out = {"apr": [0] * k, "ext": [0] * k, "app": [0] * k, "hard": [0] * k}
            writes = []
            border = self.border
            windows = -(-sub // window)
            kept = {border} | {min(v * window + ACQ_LEN, sub) for v in range(1, windows)}
            for lane in range(self.lanes):
                positions, xs, ys = self.inputs(h, lane, range(sub), start)
                for r, pos in enumerate(positions):
                    out["apr"][pos] = self.ram_read((h + 1) % 2, pos, start + r // 2) if h else 0

                def alpha_step(alpha, x, y):
                    nxt = [None] * 8
                    for s in range(8):
                        for u in (0, 1):
                            p, target = branch(s, u)
                            value = alpha[s] + gamma(x, y, u, p)
                            if nxt[target] is None or value > nxt[target]:
                                nxt[target] = value
                    return nxt

                def beta_step(beta_next, x, y):
                    return [max(gamma(x, y, u, branch(s, u)[0]) + beta_next[branch(s, u)[1]]
                                for u in (0, 1)) for s in range(8)]

                # Start vector, with alpha acquired over the previous lane's end
                if lane == 0:
                    alpha0 = [0] + [-INIT_PENALTY] * 7
                else:
                    _, axs, ays = self.inputs(h, lane - 1, range(sub - border, sub),
                                              start - border // 2)
                    alpha0 = [0] * 8 if first else self.stored(h - 2, lane - 1, "alpha")
                    for x, y in zip(axs, ays):
                        alpha0 = alpha_step(alpha0, x, y)

                # End vector, with beta acquired over the next lane's start
                if lane == self.lanes - 1:
                    end = self.tail_vector(code)
                else:
                    _, bxs, bys = self.inputs(h, lane + 1, range(border), start)
                    end = [0] * 8 if first else self.stored(h - 2, lane + 1, border)
                    for x, y in reversed(list(zip(bxs, bys))):
                        end = beta_step(end, x, y)

                alphas = [alpha0]
                for r in range(sub):
                    alphas.append(alpha_step(alphas[r], xs[r], ys[r]))
                self.stores[(h, lane, "alpha")] = alphas[sub - border]
                if sub in kept:
                    self.stores[(h, lane, sub)] = end

                for w in range(windows):
                    begin, stop_node = w * window, min((w + 1) * window, sub)
                    if w == windows - 1:
                        beta = end
                    else:
                        acq = min((w + 1) * window + ACQ_LEN, sub)
                        if acq == sub and lane == self.lanes - 1:
                            beta = end
                        elif first:
                            beta = [0] * 8
                        else:
                            beta = self.stored(h - 2, lane, acq)
                        for r in range(acq - 1, stop_node - 1, -1):
                            beta = beta_step(beta, xs[r], ys[r])
                    length = stop_node - begin
                    for r in range(stop_node - 1, begin - 1, -1):
                        best = [None, None]
                        for s in range(8):
                            for u in (0, 1):
                                p, target = branch(s, u)
                                value = alphas[r][s] + gamma(xs[r], ys[r], u, p) + beta[target]
                                if best[u] is None or value > best[u]:
                                    best[u] = value
                        lh = best[0] - best[1]
                        pos = positions[r]
                        e = 2 * lh - xs[r]
                        ext = sat((11 * e) >> 4, 255)
                        out["ext"][pos] = ext
                        out["app"][pos] = sat(2 * lh, 127)
                        out["hard"][pos] = 1 if lh < 0 else 0
                        j = r // 2 - begin // 2
                        cycle = start + (w + 1) * window // 2 + ACQ_LEN + (length // 2 - 1 - j) + PIPE
                        writes.append((h % 2, pos, cycle, ext))
                        beta = beta_step(beta, xs[r], ys[r])
                        if r in kept:
                            self.stores[(h, lane, r)] = beta
            for write in writes:
                self.ram_write(*write)

            # Check the CRC over all positions with the filler forced to 0
            bits = [0 if pos < self.f else out["hard"][pos] for pos in range(k)]
            out["cb_pass"] = crc_remainder(CRC24B, bits) == 0
            results.append(out)
            if self.stop == 1 and out["cb_pass"]:
                done = h + 1
                break
        half = self.border // 2
        if self.overlap:
            cycles = done * (sub // 2 + half) + self.length
        else:
            cycles = half + done * (sub // 2 + self.length)
        return done, cycles, results


def build(folder):
    folder.mkdir(parents=True, exist_ok=True)
    sources = [str(ROOT / line.strip()) for line in
               (ROOT / "dv/model/model.f").read_text().splitlines() if line.strip()]
    library = folder / "liblgz_model.so"
    subprocess.run(["gcc", "-O2", "-std=c11", "-shared", "-fPIC", "-o", str(library)] + sources,
                   check=True)
    return ctypes.CDLL(str(library))


def codeword(lib, k, f, rng):
    """Streams of a block with filler and a CRC24B, from the model's encoder."""
    bits = [0] * f + [rng.randint(0, 1) for _ in range(k - f - 24)]
    parity = crc_remainder(CRC24B, bits)
    bits += [(parity >> (23 - t)) & 1 for t in range(24)]
    streams = [ctypes.create_string_buffer(k + 4) for _ in range(3)]
    lib.lgz_model_encode(k, bytes(bits), *streams)
    return [list(stream.raw) for stream in streams]


def compare(lib, case, rng):
    k, f, window, overlap, half_iters, stop, noise = case
    f1, f2 = lib.lgz_model_qpp_f1(k), lib.lgz_model_qpp_f2(k)
    if stop:
        signs = [[1 - 2 * bit for bit in stream] for stream in codeword(lib, k, f, rng)]
    else:
        signs = [[rng.choice((-1, 1)) for _ in range(k + 4)] for _ in range(3)]
    llr = [[sat(20 * sign + rng.randint(-noise, noise), 127) for sign in stream]
           for stream in signs]
    lib.lgz_model_decode_setup(k, f, f1, f2, half_iters, window, overlap, stop, 0)
    for s in range(3):
        for pos in range(k + 4):
            lib.lgz_model_set_llr(s, pos, llr[s][pos])
    done_model = lib.lgz_model_decode_run()
    done, cycles, results = Decoder(k, f, f1, f2, half_iters, window, overlap, stop, 0,
                                    llr).run()
    mismatches = []
    if done != done_model:
        mismatches.append(f"half-iterations: expected {done}, seen {done_model}")
    if cycles != lib.lgz_model_cycles():
        mismatches.append(f"cycles: expected {cycles}, seen {lib.lgz_model_cycles()}")
    getters = {"apr": lib.lgz_model_apr, "ext": lib.lgz_model_ext,
               "app": lib.lgz_model_app, "hard": lib.lgz_model_hard}
    for h, out in enumerate(results):
        if out["cb_pass"] != bool(lib.lgz_model_crc_pass(h)):
            mismatches.append(f"h={h} CRC verdict: expected {out['cb_pass']}")
        for name, getter in getters.items():
            for pos in range(k):
                seen = getter(h, pos)
                if seen != out[name][pos]:
                    mismatches.append(f"h={h} {name}[{pos}]: expected {out[name][pos]}, "
                                      f"seen {seen}")
                    break
    return done, mismatches


def check_dematching(lib, rng):
    """Combined stream values of decode jobs against the NumPy circular buffer."""
    failures = 0
    for trial, k in enumerate((40, 1024, 6144, 40, 1024)):
        rows = -(-(k + 4) // 32)
        f = rng.choice((0, 7, 63)) if k > 63 else rng.choice((0, 9))
        ncb = rng.randint(1, 3 * 32 * rows)
        stream, _ = turbo_float.circular_buffer(k, f)
        if all(entry < 0 for entry in stream[:ncb]):
            ncb = 3 * 32 * rows
        k0 = rng.randint(0, ncb - 1)
        e = rng.randint(1, 3 * ncb + 50)
        harq_in = trial % 2
        picks = turbo_float.selection(k, e, k0, ncb, f)
        values = [rng.randint(-128, 127) for _ in range(e)]
        harq = [rng.randint(-128, 127) for _ in range(3 * k + 12)]

        # Expected values, saturated after every addition
        lanes = 16 if k % 32 == 0 else (8 if k % 16 == 0 else 4)
        sub = k // lanes
        total = {}
        for index, value in zip(picks, values):
            value = max(value, -127)
            total[index] = sat(total[index] + value, 127) if index in total else value
        expected = []
        for s in range(3):
            row = []
            for pos in range(k + 4):
                offset = s * k + (pos % sub) * lanes + pos // sub if pos < k else 3 * k + 4 * s + pos - k
                value = sat((harq[offset] if harq_in else 0) + total.get(s * (k + 4) + pos, 0), 127)
                if pos < f and s < 2:
                    value = 127 if s == 0 else 0
                row.append(value)
            expected.append(row)

        # Run the job in the model
        words = [0] * 16
        words[0] = 0x01 | (harq_in << 10)
        words[1] = k | (f << 16) | (2 << 24)
        words[2] = lib.lgz_model_qpp_f1(k) | (lib.lgz_model_qpp_f2(k) << 16)
        words[3] = e | (16 << 24)
        words[4] = k0 | (ncb << 16)
        words[8], words[10], words[12], words[14] = 0x100000, 0x200000, 0x300000, 0x400000
        lib.lgz_model_reset()
        for index, word in enumerate(words):
            lib.lgz_model_set_desc_word(index, ctypes.c_int32(word).value)
        for index, value in enumerate(values):
            lib.lgz_model_mem_write8(1, ctypes.c_longlong(0x100000 + index), value & 0xFF)
        for index, value in enumerate(harq):
            lib.lgz_model_mem_write8(1, ctypes.c_longlong(0x200000 + index), value & 0xFF)
        status = lib.lgz_model_run(1, 0)
        wrong = [(s, pos) for s in range(3) for pos in range(k + 4)
                 if lib.lgz_model_llr(s, pos) != expected[s][pos]]
        label = f"K={k} F={f} k0={k0} Ncb={ncb} E={e} harq_in {harq_in}"
        if status != 0 or wrong:
            failures += 1
            print(f"MISMATCH {label}: status {status}, {len(wrong)} values differ")
            for s, pos in wrong[:5]:
                print(f"  stream {s} position {pos}: expected {expected[s][pos]}, "
                      f"seen {lib.lgz_model_llr(s, pos)}")
        else:
            print(f"match {label}", flush=True)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--build", default=str(ROOT / "build" / "decoder_check"))
    args = parser.parse_args()
    lib = build(pathlib.Path(args.build))
    rng = random.Random(args.seed)

    # K, F, W, overlap, half-iterations, stop rule, noise amplitude (codewords with stop rule 1)
    cases = [
        (40, 0, 16, 0, 6, 0, 30), (40, 5, 64, 1, 9, 0, 40), (48, 0, 20, 1, 8, 1, 25),
        (56, 3, 16, 0, 7, 0, 45), (104, 0, 18, 1, 10, 0, 35), (208, 11, 30, 0, 6, 1, 30),
        (528, 0, 16, 1, 8, 0, 40), (1008, 0, 22, 1, 7, 0, 40), (1056, 16, 64, 0, 5, 0, 40),
        (1056, 0, 48, 1, 6, 1, 30), (64, 0, 64, 1, 8, 0, 35), (64, 0, 16, 0, 6, 0, 35),
    ]
    failures = 0
    for case in cases:
        done, mismatches = compare(lib, case, rng)
        label = "K={} F={} W={} overlap {} H={} stop {}".format(*case[:6])
        if mismatches:
            failures += 1
            print(f"MISMATCH {label}")
            for line in mismatches[:10]:
                print(f"  {line}")
        else:
            print(f"match {label}: {done} half-iterations", flush=True)
    print("checking rate dematching against the NumPy circular buffer")
    failures += check_dematching(lib, rng)
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
