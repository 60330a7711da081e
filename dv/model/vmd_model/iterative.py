"""Iterative-mode detection in floating point."""

import numpy as np

# Rule "plan" takes one alpha from the mean diagonal and starts from
# x_0 = 0. Rule "layer" takes one alpha per layer from its own diagonal
# entry and starts with one first-order step from x_0 = alpha y_MF.


# A layer whose diagonal entry is below this fraction of the largest
# flags the item, as Ad_l < 2^11 does in the bit-accurate rule (where the
# largest Ad_l lies in [2^30, 2^31]). Zero noise flags it too, because the
# iteration cannot tell a rank-deficient channel from a full-rank one.
PIVOT_RATIO = 2.0 ** -20


def pivot_flagged(a, sigma2):
    """True when the item is pivot-flagged: zero estimates, SINR and LLRs."""
    diag = np.real(np.diag(a))
    top = np.max(diag)
    return top <= 0 or sigma2 <= 0 or np.min(diag) < PIVOT_RATIO * top


def parameters(a, sigma2, antennas, rule):
    """Step sizes alpha (vector, one per layer) and gamma."""
    layers = a.shape[0]
    beta = layers / antennas
    diag = np.real(np.diag(a))
    if rule == "plan":
        mean = np.mean(diag)
        alpha = 1.0 / (mean * (1 + beta) - sigma2 * beta)
        rho = 2 * np.sqrt(beta) * (mean - sigma2) * alpha
        alphas = np.full(layers, alpha)
    else:
        alphas = 1.0 / (diag * (1 + beta) - sigma2 * beta)
        kappa = sigma2 / np.max(diag)
        rho = 2 * np.sqrt(beta) * (1 - kappa) / (1 + beta - kappa * beta)
    rho = min(rho, 1.0)
    gamma = 2.0 / (1 + np.sqrt(1 - rho ** 2))
    return alphas, gamma


def richardson(a, y_mf, sigma2, antennas, iters, rule="layer"):
    """Estimates x after iters second-order passes; y_mf is [layer][re]."""
    if pivot_flagged(a, sigma2):
        return np.zeros_like(y_mf)
    alphas, gamma = parameters(a, sigma2, antennas, rule)
    step = alphas[:, None]
    if rule == "plan":
        previous = np.zeros_like(y_mf)
        current = step * y_mf
    else:
        previous = step * y_mf
        current = previous + step * (y_mf - a @ previous)
    for _ in range(iters):
        following = previous + gamma * (step * (y_mf - a @ current) + current - previous)
        previous, current = current, following
    return current


def sinr_from_diagonal(a, sigma2, antennas):
    """SINR_l = (A_ll - sigma2)(B - U + 1) / (B sigma2), zero when pivot-flagged."""
    layers = a.shape[0]
    if pivot_flagged(a, sigma2):
        return np.zeros(layers)
    diag = np.real(np.diag(a))
    return (diag - sigma2) * (antennas - layers + 1) / (antennas * sigma2)


def residual_polynomial(lam, alpha, gamma, iters, rule):
    """Error polynomial p(lam) of the iteration on a scalar eigenvalue."""
    first = 1 - alpha * lam
    if rule == "plan":
        previous, current = np.ones_like(lam), first
    else:
        previous, current = first, first * first
    for _ in range(iters):
        previous, current = current, gamma * first * current + (1 - gamma) * previous
    return current
