"""LTE turbo code in NumPy: encoder, rate matching and a log-MAP decoder."""

import numpy as np

# QPP coefficients of the sizes used by the study (TS 36.212 table 5.1.3-3)
QPP = {40: (3, 10), 1024: (31, 64), 6144: (263, 480)}

COLUMN_PERM = np.array([0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                        1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31])

NULL = -1


def qpp_permutation(k):
    f1, f2 = QPP[k]
    x = np.arange(k, dtype=np.int64)
    return (f1 * x + f2 * x * x) % k


def circular_buffer(k, filler=0):
    """Stream and position of every circular-buffer entry, NULL for dummies."""
    length = k + 4
    rows = -(-length // 32)
    kpi = 32 * rows
    dummies = kpi - length
    index = np.arange(kpi)
    y01 = COLUMN_PERM[index // rows] + 32 * (index % rows)
    y2 = (y01 + 1) % kpi

    # Positions of each sub-block in read order
    d01 = y01 - dummies
    d2 = y2 - dummies
    v0 = np.where(d01 < filler, NULL, d01)
    v2 = np.where(d2 < 0, NULL, d2)

    stream = np.empty(3 * kpi, dtype=np.int64)
    pos = np.empty(3 * kpi, dtype=np.int64)
    stream[:kpi] = 0
    pos[:kpi] = v0
    stream[kpi::2] = 1
    pos[kpi::2] = v0
    stream[kpi + 1::2] = 2
    pos[kpi + 1::2] = v2
    stream[pos == NULL] = NULL
    return stream, pos


def selection(k, e, k0, ncb, filler=0):
    """Flat indices stream*(K+4)+pos of the E transmitted entries."""
    stream, pos = circular_buffer(k, filler)
    order = (k0 + np.arange(ncb)) % ncb
    order = order[stream[order] != NULL]
    picks = order[np.arange(e) % order.size]
    return stream[picks] * (k + 4) + pos[picks]


# Trellis: state 4 r0 + 2 r1 + r2, feedback a = u ^ r1 ^ r2, parity a ^ r0 ^ r2
STATES = np.arange(8)
R0, R1, R2 = (STATES >> 2) & 1, (STATES >> 1) & 1, STATES & 1
NEXT = np.empty((8, 2), dtype=np.int64)
PAR = np.empty((8, 2), dtype=np.int64)
for u in range(2):
    a = u ^ R1 ^ R2
    PAR[:, u] = a ^ R0 ^ R2
    NEXT[:, u] = 4 * a + 2 * R0 + R1

# Predecessors of every state, as (state, input) pairs
PRED = [[], []]
for target in range(8):
    found = [(s, u) for s in range(8) for u in range(2) if NEXT[s, u] == target]
    PRED[0].append(found[0])
    PRED[1].append(found[1])
PRED_STATE = np.array([[p[0] for p in PRED[i]] for i in range(2)])
PRED_INPUT = np.array([[p[1] for p in PRED[i]] for i in range(2)])
PRED_PAR = PAR[PRED_STATE, PRED_INPUT]


def rsc(bits):
    """Encode (batch, K) bits; return parity and the 3-step tail (x, z)."""
    batch, k = bits.shape
    reg = np.zeros((batch, 3), dtype=np.int64)
    parity = np.empty_like(bits)
    for i in range(k):
        a = bits[:, i] ^ reg[:, 1] ^ reg[:, 2]
        parity[:, i] = a ^ reg[:, 0] ^ reg[:, 2]
        reg = np.stack([a, reg[:, 0], reg[:, 1]], axis=1)
    tail_x = np.empty((batch, 3), dtype=np.int64)
    tail_z = np.empty((batch, 3), dtype=np.int64)
    for t in range(3):
        tail_x[:, t] = reg[:, 1] ^ reg[:, 2]
        tail_z[:, t] = reg[:, 0] ^ reg[:, 2]
        reg = np.stack([np.zeros(batch, dtype=np.int64), reg[:, 0], reg[:, 1]], axis=1)
    return parity, tail_x, tail_z


def encode(bits):
    """Turbo-encode (batch, K) bits into (batch, 3, K+4) streams."""
    batch, k = bits.shape
    perm = qpp_permutation(k)
    parity1, x1, z1 = rsc(bits)
    parity2, x2, z2 = rsc(bits[:, perm])
    d = np.zeros((batch, 3, k + 4), dtype=np.int64)
    d[:, 0, :k] = bits
    d[:, 1, :k] = parity1
    d[:, 2, :k] = parity2
    for code, (x, z) in enumerate(((x1, z1), (x2, z2))):
        base = k + 2 * code
        d[:, 0, base] = x[:, 0]
        d[:, 1, base] = z[:, 0]
        d[:, 2, base] = x[:, 1]
        d[:, 0, base + 1] = z[:, 1]
        d[:, 1, base + 1] = x[:, 2]
        d[:, 2, base + 1] = z[:, 2]
    return d


def dematch(llr, picks, k):
    """Sum received LLRs (batch, E) into (batch, 3, K+4) stream positions."""
    batch = llr.shape[0]
    out = np.zeros((batch, 3 * (k + 4)))
    for row in range(batch):
        np.add.at(out[row], picks, llr[row])
    return out.reshape(batch, 3, k + 4)


def _tail_beta(sys, par):
    """Beta at node K from the three tail steps, (batch, 3) sys and par."""
    batch = sys.shape[0]
    beta = np.full((batch, 8), -np.inf)
    beta[:, 0] = 0.0
    for t in (2, 1, 0):
        u = R1 ^ R2
        p = R0 ^ R2
        gamma = 0.5 * ((1 - 2 * u)[None, :] * sys[:, t:t + 1] + (1 - 2 * p)[None, :] * par[:, t:t + 1])
        beta = gamma + beta[:, 2 * R0 + R1]
    return beta


def _siso(sys, par, apr, beta_end):
    """Log-MAP over one constituent code: (batch, K) inputs, returns L_app."""
    batch, k = sys.shape
    x = sys + apr
    sign_u = 1 - 2 * PRED_INPUT
    sign_p = 1 - 2 * PRED_PAR

    # Branch metrics of every step, arranged by target and by source state
    xt = x.T[:, :, None]
    yt = par.T[:, :, None]
    into0 = 0.5 * (sign_u[0] * xt + sign_p[0] * yt)
    into1 = 0.5 * (sign_u[1] * xt + sign_p[1] * yt)
    sp = 1 - 2 * PAR
    from0 = 0.5 * (xt + sp[:, 0][None, None, :] * yt)
    from1 = 0.5 * (-xt + sp[:, 1][None, None, :] * yt)

    # Forward recursion over both predecessors at once, normalized to state 0
    into = np.concatenate([into0, into1], axis=2)
    pred = np.concatenate([PRED_STATE[0], PRED_STATE[1]])
    alpha = np.empty((k + 1, batch, 8))
    alpha[0] = -np.inf
    alpha[0][:, 0] = 0.0
    for i in range(k):
        both = alpha[i][:, pred] + into[i]
        nxt = np.logaddexp(both[:, :8], both[:, 8:])
        alpha[i + 1] = nxt - nxt[:, :1]

    # Backward recursion
    out = np.concatenate([from0, from1], axis=2)
    succ = np.concatenate([NEXT[:, 0], NEXT[:, 1]])
    beta = np.empty((k + 1, batch, 8))
    beta[k] = beta_end - beta_end[:, :1]
    for i in range(k - 1, -1, -1):
        both = beta[i + 1][:, succ] + out[i]
        prev = np.logaddexp(both[:, :8], both[:, 8:])
        beta[i] = prev - prev[:, :1]

    # A-posteriori LLR of every step
    a = alpha[:k]
    b = beta[1:]
    m0 = a + from0 + b[:, :, NEXT[:, 0]]
    m1 = a + from1 + b[:, :, NEXT[:, 1]]
    app = np.logaddexp.reduce(m0, axis=2) - np.logaddexp.reduce(m1, axis=2)
    return app.T


def decode(streams, half_iters):
    """Floating-point log-MAP turbo decoding of (batch, 3, K+4) LLRs."""
    batch, _, length = streams.shape
    k = length - 4
    perm = qpp_permutation(k)
    d0, d1, d2 = streams[:, 0], streams[:, 1], streams[:, 2]
    tail = [
        _tail_beta(np.stack([d0[:, k], d2[:, k], d1[:, k + 1]], axis=1),
                   np.stack([d1[:, k], d0[:, k + 1], d2[:, k + 1]], axis=1)),
        _tail_beta(np.stack([d0[:, k + 2], d2[:, k + 2], d1[:, k + 3]], axis=1),
                   np.stack([d1[:, k + 2], d0[:, k + 3], d2[:, k + 3]], axis=1)),
    ]
    extrinsic = np.zeros((batch, k))
    app = np.zeros((batch, k))
    for h in range(half_iters):
        if h % 2 == 0:
            sys = d0[:, :k]
            apr = extrinsic
            app = _siso(sys, d1[:, :k], apr, tail[0])
            extrinsic = app - sys - apr
        else:
            sys = d0[:, perm]
            apr = extrinsic[:, perm]
            out = _siso(sys, d2[:, :k], apr, tail[1])
            app = np.empty_like(out)
            app[:, perm] = out
            extrinsic = np.empty_like(out)
            extrinsic[:, perm] = out - sys - apr
    return (app < 0).astype(np.int64)
