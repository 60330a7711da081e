"""Direct-mode numerics stages."""

import numpy as np

from .fixed import (bitlen, recip, round_away_array, rsqrt, saturate,
                    saturate_array, saturate_unsigned, shift_round,
                    shift_round_array)

# Formats
IQ_W = 16
WEIGHT_ONE = 1 << 16            # whitening weight 1.0, UQ1.16
SIGMA2_MAX = (1 << 38) - 1      # normalized sigma^2 ceiling, Gram units
EST_FRAC = 12                   # estimates are Q3.12
SOLVER_W = 29                   # solver word, normalized matrix Q1.(SOLVER_W - 2)
PIVOT_MIN = 1 << 10             # smallest pivot accepted, 2^-20 of the normalized scale, at Q1.30
UNBIAS_W = 18                   # UQ6.12
UNBIAS_FRAC = 12
LLRSCALE_MANT_W = 13
LLRSCALE_EXP_W = 5
LLRSCALE_BIAS = 24
SINR_W = 32                     # linear SINR, UQ20.12, inside the block
SINR_FRAC = 12
LLR_MAX = 127
AINV_W = 16
SHIFT_MAX = 63

# Modulation tables (code 1 to 4)
QM = {1: 2, 2: 4, 3: 6, 4: 8}
MOD_NORM = {1: 2, 2: 10, 3: 42, 4: 170}          # 1 / d^2
# round(2^16 / d), the unbiasing gain folds in the distance scale 1/d
INV_D = {m: int(round(2 ** 16 * MOD_NORM[m] ** 0.5)) for m in MOD_NORM}
# round(2^16 * 16 d^2): LLR weight per unit SINR for an LLR LSB of 1/4
LLR_WEIGHT = {m: int(round(2 ** 16 * 16 / MOD_NORM[m])) for m in MOD_NORM}

# 1/antennas for the mean noise variance: round(2^24 / antennas)
MEAN_RECIP = {a: int(round(2 ** 24 / a)) for a in range(8, 65, 8)}

# 1/D for the SINR report mean over D data symbols: round(2^16 / D)
SYMBOL_RECIP = {d: int(round(2 ** 16 / d)) for d in range(1, 15)}

# log2 table for the SINR report: round(2^16 log2(1 + (i + 0.5)/256))
LOG2_TABLE = [int(round(2 ** 16 * np.log2(1 + (i + 0.5) / 256))) for i in range(256)]
DB_PER_LOG2 = int(round(2 ** 16 * 10 * np.log10(2)))   # 10 log10(2), UQ2.16


# Conditioning: whitening, exponent, normalization, interpolation

def whitening(noise, antennas, whiten):
    """Whitening weights (UQ1.16) and the job's noise variance N_job (UQ24.8).

    noise holds the UQ24.8 variances of the job's antennas.
    """
    noise = [int(v) for v in noise[:antennas]]
    nonzero = [v for v in noise if v > 0]
    if not whiten or not nonzero:
        weights = [WEIGHT_ONE] * antennas
        if not nonzero:
            return weights, 0
        total = sum(noise)
        mean = (total * MEAN_RECIP[antennas] + (1 << 23)) >> 24
        return weights, saturate_unsigned(mean, 32)
    n_min = min(nonzero)
    y_min, n_m = rsqrt(n_min)
    mant_min = n_min << (32 - n_m)
    root = (mant_min * y_min) >> 32          # sqrt of the mantissa, UQ0.30
    weights = []
    for value in noise:
        if value == 0 or value == n_min:
            weights.append(WEIGHT_ONE)
            continue
        y_a, n_a = rsqrt(value)
        shift = 44 + (n_a - n_m) // 2
        weight = shift_round(root * y_a, shift)
        weights.append(min(WEIGHT_ONE, weight))
    return weights, n_min


def whiten_entries(re, im, weights):
    """Products of entries [antenna][...] with their weights: P = H * w (33 bits)."""
    w = np.asarray(weights, dtype=np.int64).reshape((-1,) + (1,) * (re.ndim - 1))
    return re.astype(np.int64) * w, im.astype(np.int64) * w


def block_exponent(prod_re, prod_im):
    """Exponent e of a block from its whitened products; None for a zero block."""
    peak = int(max(np.max(np.abs(prod_re)), np.max(np.abs(prod_im))))
    if peak == 0:
        return None
    if peak >= 1 << 30:
        return 0
    return min(15, 30 - (bitlen(peak) - 1))


def normalize_entries(prod_re, prod_im, exponent):
    """Normalized 16-bit entries round(P * 2^e / 2^16), saturated."""
    shift = 16 - exponent
    re = saturate_array(shift_round_array(prod_re, shift), IQ_W)
    im = saturate_array(shift_round_array(prod_im, shift), IQ_W)
    return re, im


def whiten_samples(re, im, weights):
    """Whitened samples round(y * w / 2^16), [antenna][...]."""
    p_re, p_im = whiten_entries(re, im, weights)
    return (saturate_array(shift_round_array(p_re, 16), IQ_W),
            saturate_array(shift_round_array(p_im, 16), IQ_W))


def interpolate(h0, h1, weight):
    """H0 + round(w (H1 - H0) / 2^15) for a UQ1.15 weight (0 to 32768)."""
    out = []
    for a, b in zip(h0, h1):
        diff = b.astype(np.int64) - a.astype(np.int64)
        out.append(a.astype(np.int64) + shift_round_array(weight * diff, 15))
    return out[0], out[1]


def condition(records, weights, noise_job, layers):
    """Condition one block: records is a list of (re, im) [antenna][16] per
    estimate. Returns (normalized estimates, e, sigma2, zero block)."""
    products = []
    for re, im in records:
        re = np.array(re, dtype=np.int64)
        im = np.array(im, dtype=np.int64)
        re[:, layers:] = 0
        im[:, layers:] = 0
        products.append(whiten_entries(re, im, weights))
    exponent = block_exponent(np.concatenate([p[0] for p in products]),
                              np.concatenate([p[1] for p in products]))
    zero = exponent is None
    if zero:
        return [(np.zeros_like(p[0]), np.zeros_like(p[1])) for p in products], 0, 0, True
    normalized = [normalize_entries(p[0], p[1], exponent) for p in products]
    return normalized, exponent, normalized_sigma2(noise_job, exponent), zero


def normalized_sigma2(noise_job, exponent):
    """sigma^2 in Gram units: round(N_job * 2^(2e) / 2^8), at most 2^38 - 1."""
    return min(SIGMA2_MAX, shift_round(noise_job << (2 * exponent), 8))


# Array passes

def gram(h_re, h_im, layers):
    """Exact Gram G = H^H H of the job's layers, (re, im) int64 [layers][layers]."""
    hr = h_re[:, :layers].astype(np.int64)
    hi = h_im[:, :layers].astype(np.int64)
    g_re = hr.T @ hr + hi.T @ hi
    g_im = hr.T @ hi - hi.T @ hr
    return g_re, g_im


def filter_w(ainv_re, ainv_im, h_re, h_im, layers, shift):
    """W = A^-1 H^H requantized: sat16(round(sum / 2^shift)), [layer][antenna]."""
    ar = ainv_re[:layers, :layers].astype(np.int64)
    ai = ainv_im[:layers, :layers].astype(np.int64)
    hr = h_re[:, :layers].astype(np.int64)
    hi = h_im[:, :layers].astype(np.int64)
    acc_re = ar @ hr.T + ai @ hi.T
    acc_im = ai @ hr.T - ar @ hi.T
    return (saturate_array(shift_round_array(acc_re, shift), IQ_W),
            saturate_array(shift_round_array(acc_im, shift), IQ_W))


def estimates(w_re, w_im, y_re, y_im, shift):
    """x = W y: sat16(round(sum / 2^shift)), Q3.12; y is [antenna][re]."""
    wr = w_re.astype(np.int64)
    wi = w_im.astype(np.int64)
    yr = y_re.astype(np.int64)
    yi = y_im.astype(np.int64)
    acc_re = wr @ yr - wi @ yi
    acc_im = wr @ yi + wi @ yr
    return (saturate_array(shift_round_array(acc_re, shift), IQ_W),
            saturate_array(shift_round_array(acc_im, shift), IQ_W))


# Direct solver

def _cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def _cmul_conj(a, b):
    """a * conj(b)."""
    return (a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1])


def _round_pair(value, shift):
    return (shift_round(value[0], shift), shift_round(value[1], shift))


def _sat_pair(value, width):
    return (saturate(value[0], width), saturate(value[1], width))


class SolveResult:
    """Outputs of one solve; see solve()."""

    def __init__(self, layers):
        self.layers = layers
        self.pivot = False
        self.ainv_re = np.zeros((16, 16), dtype=np.int64)
        self.ainv_im = np.zeros((16, 16), dtype=np.int64)
        self.exponent = SHIFT_MAX      # t: A^-1 = mantissa * 2^-t
        self.mse = [0] * 16            # g_l, Q1.30
        self.sinr = [0] * 16           # UQ20.12
        self.unbias = [0] * 16         # UQ6.12, includes 1/d of the layer
        self.llr_scale = [0] * 16      # {exponent[4:0], mantissa[12:0]}
        self.norm_shift = 0            # s
        self.pivots = []               # D_j, Q1.30
        self.inverse_shift = 0         # q


def solve(g_re, g_im, sigma2, layers, mods, width=None):
    """LDL^H solve of A = G + sigma^2 I for one item.

    g_re, g_im: exact Gram [layers][layers] (int64); sigma2: normalized
    sigma^2 (Gram units); mods: modulation code of each layer; width: solver
    word, SOLVER_W unless given.
    """
    width = SOLVER_W if width is None else width
    frac = width - 2
    pivot_min = PIVOT_MIN >> (32 - width)
    n = layers
    res = SolveResult(n)
    a = [[(int(g_re[i, j]), int(g_im[i, j])) for j in range(n)] for i in range(n)]
    for i in range(n):
        a[i][i] = (a[i][i][0] + sigma2, 0)

    # Normalize by the largest diagonal entry
    dmax = max(a[i][i][0] for i in range(n))
    if dmax <= 0:
        res.pivot = True
        return res
    s = bitlen(dmax) - frac
    res.norm_shift = s
    an = [[_round_pair(a[i][j], s) for j in range(n)] for i in range(n)]
    sigma_n = shift_round(sigma2, bitlen(dmax) - 30)      # Q1.30 at every width

    # Factor A = L D L^H column by column
    c = [[(0, 0)] * n for _ in range(n)]          # Schur entries, Q1.frac
    lm = [[(0, 0)] * n for _ in range(n)]         # L mantissas, l = L 2^(1 - n_j)
    d = [0] * n
    recips = [None] * n
    for j in range(n):
        acc = an[j][j][0]
        for k in range(j):
            term = _cmul_conj(c[j][k], lm[j][k])
            acc -= shift_round(term[0], recips[k][1] - 1)
        d[j] = saturate(acc, width)
        res.pivots.append(d[j])
        if d[j] < pivot_min:
            res.pivot = True
            return res
        recips[j] = recip(d[j], width)
        y_j = recips[j][0]
        for i in range(j + 1, n):
            acc_re, acc_im = an[i][j]
            for k in range(j):
                term = _round_pair(_cmul_conj(c[i][k], lm[j][k]), recips[k][1] - 1)
                acc_re -= term[0]
                acc_im -= term[1]
            c[i][j] = _sat_pair((acc_re, acc_im), width)
            lm[i][j] = (shift_round(c[i][j][0] * y_j, width - 1),
                        shift_round(c[i][j][1] * y_j, width - 1))

    # Invert, X = L^-H D^-1 L^-1, from the last column back
    q = bitlen(min(d)) - 7
    res.inverse_shift = q
    x = [[(0, 0)] * n for _ in range(n)]

    def x_at(i, k):
        if i >= k:
            return x[i][k]
        return (x[k][i][0], -x[k][i][1])

    for j in range(n - 1, -1, -1):
        y_j, n_j = recips[j]
        for i in range(n - 1, j, -1):
            acc_re = acc_im = 0
            for k in range(j + 1, n):
                term = _round_pair(_cmul(x_at(i, k), lm[k][j]), n_j - 1)
                acc_re -= term[0]
                acc_im -= term[1]
            x[i][j] = _sat_pair((acc_re, acc_im), width)
        acc = shift_round(y_j, n_j - q)
        for k in range(j + 1, n):
            term = _cmul_conj(x[k][j], lm[k][j])
            acc -= shift_round(term[0], n_j - 1)
        x[j][j] = (saturate(acc, width), 0)

    # Round to 16-bit mantissas with exponent t
    peak = max(1, max(x[i][i][0] for i in range(n)))
    u = bitlen(peak) - 15
    for i in range(n):
        for k in range(n):
            value = _sat_pair(_round_pair(x_at(i, k), u), AINV_W)
            res.ainv_re[i, k], res.ainv_im[i, k] = value
    res.exponent = q + s + frac - u

    # Derive MSE, SINR, unbiasing gain and LLR weight per layer
    for l in range(n):
        g = shift_round(sigma_n * x[l][l][0], q)
        g = max(0, min(1 << 30, g))
        res.mse[l] = g
        res.sinr[l] = sinr_from_mse(g)
        res.unbias[l] = unbias_from_mse(g, mods[l])
        res.llr_scale[l] = llr_scale_from_sinr(res.sinr[l], mods[l])
    return res


def sinr_from_mse(g):
    """SINR = (1 - g) / g in UQ20.12 from g in Q1.30."""
    if g == 0:
        return (1 << SINR_W) - 1
    y, n = recip(g)
    value = shift_round(((1 << 30) - g) * y, n + 18)
    return saturate_unsigned(value, SINR_W)


def unbias_from_mse(g, mod):
    """1/mu divided by the layer's d, UQ6.12: (1 / (1 - g)) * INV_D / 2^16."""
    rest = (1 << 30) - g
    if rest <= 0:
        return (1 << UNBIAS_W) - 1
    y, n = recip(rest)
    value = shift_round(y * INV_D[mod], n + 4)
    return saturate_unsigned(value, UNBIAS_W)


def llr_scale_from_sinr(sinr, mod):
    """LLR weight 16 d^2 SINR as {exponent, mantissa}: value = m 2^(exponent - 24)."""
    product = sinr * LLR_WEIGHT[mod]           # weight * 2^28
    n = bitlen(product)
    if n <= 17:
        return product >> 4                    # exponent 0, mantissa may be below 2^12
    if n > 48:
        return (31 << LLRSCALE_MANT_W) | ((1 << LLRSCALE_MANT_W) - 1)
    mant = product >> (n - LLRSCALE_MANT_W)
    return ((n - 17) << LLRSCALE_MANT_W) | mant


def llr_scale_value(code):
    """Real value of an LLR weight code."""
    exp = code >> LLRSCALE_MANT_W
    mant = code & ((1 << LLRSCALE_MANT_W) - 1)
    return mant * 2.0 ** (exp - LLRSCALE_BIAS)


def pass_shifts(t, e):
    """FILTER and RE pass shifts for A^-1 exponent t and block exponent e.

    Returns (filter_shift, estimate_shift, exact); exact is False when
    t < e + 12, where the estimates come out scaled down by 2^(t - e - 12).
    """
    filter_shift = max(0, (t - 14) >> 1)
    estimate_shift = t - e - EST_FRAC - filter_shift
    if estimate_shift < 0:
        filter_shift = max(0, filter_shift + estimate_shift)
        estimate_shift = max(0, t - e - EST_FRAC - filter_shift)
    return filter_shift, estimate_shift, t - e - EST_FRAC >= 0


# Demapper

def unbiased(x_re, x_im, unbias):
    """r = sat18(round(x u / 2^12)) in Q5.12 units of the layer's d."""
    r_re = saturate_array(shift_round_array(x_re.astype(np.int64) * unbias, UNBIAS_FRAC), 18)
    r_im = saturate_array(shift_round_array(x_im.astype(np.int64) * unbias, UNBIAS_FRAC), 18)
    return r_re, r_im


def bit_metrics(r, bits_per_dim):
    """Piecewise-linear metrics lambda for one dimension, Q.12 units of d.

    Returns a list of arrays, most significant (sign) bit first.
    """
    one = 1 << 12
    metrics = [r]
    level = r
    for stage in range(bits_per_dim - 1):
        threshold = one << (bits_per_dim - 1 - stage)
        if stage == 0:
            level = threshold - np.abs(r)
        else:
            level = threshold - np.abs(level)
        metrics.append(level)
    return metrics


def llrs(r_re, r_im, scale_code, mod):
    """LLR bytes of one layer's REs: array [re][Qm] of int (-127 to 127).

    Positive means bit 0 is the more likely value.
    """
    qm = QM[mod]
    per_dim = qm // 2
    exp = scale_code >> LLRSCALE_MANT_W
    mant = scale_code & ((1 << LLRSCALE_MANT_W) - 1)
    shift = 36 - exp
    m_i = bit_metrics(r_re.astype(np.int64), per_dim)
    m_q = bit_metrics(r_im.astype(np.int64), per_dim)
    out = np.zeros((len(r_re), qm), dtype=np.int64)
    for k in range(per_dim):
        out[:, 2 * k] = round_away_array(m_i[k] * mant, shift)
        out[:, 2 * k + 1] = round_away_array(m_q[k] * mant, shift)
    return np.clip(out, -LLR_MAX, LLR_MAX)


# SINR report

def sinr_report(sinr_values):
    """Q8.8 dB report of the mean of UQ20.12 linear SINRs (one per data symbol)."""
    count = len(sinr_values)
    total = sum(sinr_values)
    mean = (total * SYMBOL_RECIP[count] + (1 << 15)) >> 16
    return sinr_db(mean)


def sinr_db(value):
    """10 log10 of a UQ20.12 linear SINR as signed Q8.8, -32768 for zero."""
    if value <= 0:
        return -32768
    n = bitlen(value)
    mant = value << (32 - n) if n <= 32 else value >> (n - 32)
    index = (mant >> 23) & 0xFF
    log2 = ((n - 1 - SINR_FRAC) << 16) + LOG2_TABLE[index]
    db = (log2 * DB_PER_LOG2 + (1 << 23)) >> 24
    return saturate(db, 16)


# Iterative mode

ITER_FRAC = 16                    # fraction bits of beta, 1 + beta, 2 sqrt(beta), (B - U + 1)/B
ITER_PIVOT_MIN = PIVOT_MIN << 1   # smallest Ad_l, the direct threshold at the Ad scale


def iter_constants(antennas, layers):
    """Table constants of (B, U): beta, 1 + beta, 2 sqrt(beta), (B - U + 1) / B, UQ.16."""
    beta = layers / antennas
    return (int(round(2 ** ITER_FRAC * beta)), int(round(2 ** ITER_FRAC * (1 + beta))),
            int(round(2 ** ITER_FRAC * 2 * beta ** 0.5)),
            int(round(2 ** ITER_FRAC * (antennas - layers + 1) / antennas)))


class IterParams:
    """Per-item parameters of iterative mode; see iter_prepare()."""

    def __init__(self, layers):
        self.layers = layers
        self.pivot = False
        self.aq_re = np.zeros((16, 16), dtype=np.int64)
        self.aq_im = np.zeros((16, 16), dtype=np.int64)
        self.shift = 0                 # sA
        self.steps = [(0, 0)] * 16     # (a_l, n_l)
        self.gamma = 1 << 15           # UQ1.15
        self.sinr = [0] * 16
        self.unbias = [0] * 16
        self.llr_scale = [0] * 16


def iter_prepare(g_re, g_im, sigma2, layers, antennas, mods):
    """Requantized A, step sizes, gamma and per-layer values of one item."""
    res = IterParams(layers)
    n = layers
    diag = [int(g_re[l, l]) + sigma2 for l in range(n)]
    dmax = max(diag)
    if dmax <= 0:
        res.pivot = True
        return res
    k_beta, k_one_beta, k_root, k_count = iter_constants(antennas, layers)

    # Requantize A to 16 bits with its largest diagonal entry in [2^14, 2^15)
    s = bitlen(dmax) - 15
    res.shift = s
    for i in range(n):
        for k in range(n):
            if i >= k:
                re, im = int(g_re[i, k]), int(g_im[i, k])
            else:
                re, im = int(g_re[k, i]), -int(g_im[k, i])
            if i == k:
                re += sigma2
            res.aq_re[i, k] = saturate(shift_round(re, s), IQ_W)
            res.aq_im[i, k] = saturate(shift_round(im, s), IQ_W)

    # Keep the diagonal and noise with 16 more fraction bits
    ad = [shift_round(d, s - 16) for d in diag]
    sf = shift_round(sigma2, s - 16)
    if min(ad) < ITER_PIVOT_MIN or sf == 0:
        res.pivot = True
        return res

    # Take the step of each layer, 2^16 / (Ad (1 + beta) - sigma beta)
    for l in range(n):
        denominator = max(1, shift_round(ad[l] * k_one_beta - sf * k_beta, ITER_FRAC))
        y, m = recip(denominator)
        res.steps[l] = (shift_round(y, 15), m)

    # Derive gamma from rho = 2 sqrt(beta) (1 - kappa) / (1 + beta - kappa beta)
    y, m = recip(max(ad))
    kappa = min(1 << 16, shift_round(sf * y, m + 14))
    numerator = k_root * ((1 << 16) - kappa)
    denominator = max(1, k_one_beta - shift_round(kappa * k_beta, 16))
    y, m = recip(denominator)
    rho = min((1 << 16) - 1, shift_round(numerator * y, m + 30))
    res.gamma = gamma_from_rho(rho)

    # Set SINR_l = (A_ll - sigma2)(B - U + 1) / (B sigma2), then 1/mu and the LLR weight
    ys, ms = recip(sf) if sf > 0 else (0, 0)
    for l in range(n):
        signal = shift_round(max(0, ad[l] - sf) * k_count, ITER_FRAC)
        if sf == 0:
            sinr = (1 << SINR_W) - 1 if signal > 0 else 0
        else:
            sinr = saturate_unsigned(shift_round(signal * ys, ms + 18), SINR_W)
        res.sinr[l] = sinr
        if sinr == 0:
            res.unbias[l] = (1 << UNBIAS_W) - 1
        else:
            yq, mq = recip(sinr)
            inverse = min(1 << 36, (1 << 30) + shift_round(yq, mq - 12))
            res.unbias[l] = saturate_unsigned(shift_round(inverse * INV_D[mods[l]], 34), UNBIAS_W)
        res.llr_scale[l] = llr_scale_from_sinr(sinr, mods[l])
    return res


def gamma_from_rho(rho):
    """gamma = 2 / (1 + sqrt(1 - rho^2)) in UQ1.15 from rho in UQ0.16."""
    rest = min((1 << 32) - 1, (1 << 32) - rho * rho)
    y, n = rsqrt(rest)
    root = shift_round(rest * y, 30 + n // 2)          # sqrt(1 - rho^2), UQ0.16
    y, n = recip((1 << 16) + root)
    return min((1 << 16) - 1, shift_round(y, n - 2))


def matched_filter(h_re, h_im, y_re, y_im, layers):
    """y_MF = Hn^H yw, exact, [layer][re]."""
    hr = h_re[:, :layers].astype(np.int64)
    hi = h_im[:, :layers].astype(np.int64)
    yr = y_re.astype(np.int64)
    yi = y_im.astype(np.int64)
    return hr.T @ yr + hi.T @ yi, hr.T @ yi - hi.T @ yr


def iter_product(params, x_re, x_im):
    """ITER pass: P = Aq X, exact, [layer][re]."""
    n = params.layers
    ar = params.aq_re[:n, :n]
    ai = params.aq_im[:n, :n]
    return ar @ x_re - ai @ x_im, ar @ x_im + ai @ x_re


def iter_step(params, residual):
    """alpha R in estimate units for each layer, [layer][re]."""
    out = np.zeros_like(residual)
    for l in range(params.layers):
        a, m = params.steps[l]
        out[l] = shift_round_array(residual[l] * a, m - 1)
    return out


def iter_detect(params, ymf_re, ymf_im, exponent, iters):
    """Estimates x (Q3.12) after the first-order start and iters second-order passes."""
    n = params.layers
    shape = (n, ymf_re.shape[1])
    if params.pivot:
        return np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)
    y_shift = params.shift - EST_FRAC - exponent
    y_re = shift_round_array(ymf_re, y_shift)
    y_im = shift_round_array(ymf_im, y_shift)

    def update(x_re, x_im):
        p_re, p_im = iter_product(params, x_re, x_im)
        return iter_step(params, y_re - p_re), iter_step(params, y_im - p_im)

    prev_re = saturate_array(iter_step(params, y_re), IQ_W)
    prev_im = saturate_array(iter_step(params, y_im), IQ_W)
    step_re, step_im = update(prev_re, prev_im)
    cur_re = saturate_array(prev_re + step_re, IQ_W)
    cur_im = saturate_array(prev_im + step_im, IQ_W)
    for _ in range(iters):
        step_re, step_im = update(cur_re, cur_im)
        next_re = prev_re + shift_round_array(params.gamma * (step_re + cur_re - prev_re), 15)
        next_im = prev_im + shift_round_array(params.gamma * (step_im + cur_im - prev_im), 15)
        prev_re, prev_im = cur_re, cur_im
        cur_re = saturate_array(next_re, IQ_W)
        cur_im = saturate_array(next_im, IQ_W)
    return cur_re, cur_im
