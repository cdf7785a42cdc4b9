import math

import numpy as np


# SYNTHETIC NOISE
def white_fm_phase(epochs, sigma_y, tau0_ns, rng):
    """Phase in ns of white FM noise whose epoch-average fractional
    frequencies are independent with deviation sigma_y."""
    frequency = sigma_y * rng.standard_normal(epochs)
    return np.concatenate(([0.0], np.cumsum(frequency[:-1]) * tau0_ns))


def random_walk_fm_phase(epochs, sigma_step, tau0_ns, rng):
    """Phase in ns of random-walk FM noise: the epoch-average fractional
    frequency takes an independent step of deviation sigma_step each epoch."""
    frequency = np.cumsum(sigma_step * rng.standard_normal(epochs))
    return np.concatenate(([0.0], np.cumsum(frequency[:-1]) * tau0_ns))


def white_pm_phase(epochs, sigma_x_ns, rng):
    return sigma_x_ns * rng.standard_normal(epochs)


# THEORETICAL ALLAN VARIANCE
# m is tau over the epoch interval. Both forms are exact for the discrete
# series generated above, not only in the limit of large m.
def avar_white_fm(sigma_y, m):
    return sigma_y ** 2 / m


def avar_random_walk_fm(sigma_step, m):
    return sigma_step ** 2 * (2.0 * m * m + 1.0) / (6.0 * m)


def avar_white_pm(sigma_x_ns, tau_ns):
    return 3.0 * sigma_x_ns ** 2 / tau_ns ** 2


# EQUIVALENT DEGREES OF FREEDOM
# Howe-Allan-Barnes approximations for the fully overlapping Allan variance,
# as tabulated in the Handbook of Frequency Stability Analysis (NIST Special
# Publication 1065), section on chi-squared confidence intervals. n is the
# number of phase points and m the averaging factor, both counted on the
# series that the estimator strides over. A decimated level is such a series
# with n = pairs + 2 m_k points at lag m = m_k.
def edf_white_fm(n, m):
    return (3.0 * (n - 1) / (2.0 * m) - 2.0 * (n - 2) / n) * (4.0 * m * m / (4.0 * m * m + 5.0))


def edf_random_walk_fm(n, m):
    return (n - 2) / m * ((n - 1) ** 2 - 3.0 * m * (n - 1) + 4.0 * m * m) / (n - 3) ** 2


def edf_white_pm(n, m):
    return (n + 1) * (n - 2 * m) / (2.0 * (n - m))


EDF = {"white_fm": edf_white_fm, "random_walk_fm": edf_random_walk_fm,
       "white_pm": edf_white_pm}


# EXACT FORMS FOR A DECIMATED LEVEL
# The estimate of a level is a sum of squares of second differences, each a
# linear form in the independent Gaussian draws of the generators above. Its
# mean gives the Allan variance from the definition, and the equivalent
# degrees of freedom are those of the chi-squared law with the same mean and
# variance, edf = 2 E^2 / Var (Handbook of Frequency Stability Analysis, NIST
# Special Publication 1065, section on chi-squared confidence intervals, and
# C. A. Greenhall and W. J. Riley, "Uncertainty of stability variances based
# on finite differences", PTTI 2003). For second differences d_n with
# autocovariance R(j) between samples j apart, over N consecutive pairs,
#
#   E = N R(0),  Var = 2 sum over i, k of R(i - k)^2,
#   edf = N R(0)^2 / (R(0)^2 + 2 sum_{j=1}^{N-1} (1 - j/N) R(j)^2)
#
# and the Allan variance at tau = span x tau0 is R(0) / (2 tau^2).
def difference_weights(kind, span):
    """Weights of the epoch draws in x[n] - 2 x[n - span] + x[n - 2 span],
    oldest first, per unit deviation (and per ns of tau0 for the FM kinds)."""
    # Epoch frequencies of the older and the newer average.
    blocks = np.concatenate((-np.ones(span), np.ones(span)))
    if kind == "white_fm":
        return blocks
    if kind == "random_walk_fm":
        # A step moves every later frequency, so its weight is the sum of
        # the block weights from its epoch on. The first sum is zero.
        return np.cumsum(blocks[::-1])[::-1][1:]
    if kind == "white_pm":
        weights = np.zeros(2 * span + 1)
        weights[[0, span, 2 * span]] = (1.0, -2.0, 1.0)
        return weights
    raise ValueError(f"no weights for {kind}")


def difference_autocovariance(components, span, spacing, count):
    """R(j), j = 0 to count - 1, in ns^2, for samples `spacing` epochs apart.
    components are (kind, deviation, tau0 in ns) of independent sources."""
    result = np.zeros(count)
    for kind, deviation, tau0_ns in components:
        weights = difference_weights(kind, span)
        scale = deviation ** 2 * (tau0_ns ** 2 if kind != "white_pm" else 1.0)
        for j in range(min(count, (len(weights) - 1) // spacing + 1)):
            shift = j * spacing
            result[j] += scale * float(np.dot(weights[:len(weights) - shift], weights[shift:]))
    return result


def level_avar_edf(components, span, spacing, pairs, tau0_ns):
    """Allan variance at tau = span x tau0 and the edf of its estimate over
    `pairs` consecutive pairs of a level that samples every `spacing`
    epochs at a lag of span / spacing samples."""
    covariance = difference_autocovariance(components, span, spacing, pairs)
    tau_ns = span * tau0_ns
    lags = np.arange(1, pairs)
    spread = covariance[0] ** 2 + 2.0 * np.sum((1.0 - lags / pairs) * covariance[1:] ** 2)
    return covariance[0] / (2.0 * tau_ns ** 2), pairs * covariance[0] ** 2 / spread


# CHI-SQUARED QUANTILES
def _lower_gamma_regularized(a, x):
    if x <= 0.0:
        return 0.0
    log_front = a * math.log(x) - x - math.lgamma(a)
    if x < a + 1.0:
        term = total = 1.0 / a
        denominator = a
        for _ in range(10_000):
            denominator += 1.0
            term *= x / denominator
            total += term
            if abs(term) < abs(total) * 1e-16:
                break
        return total * math.exp(log_front)
    # Continued fraction of the upper tail (modified Lentz).
    tiny = 1e-300
    b = x + 1.0 - a
    c = 1.0 / tiny
    d = 1.0 / b
    h = d
    for index in range(1, 10_000):
        an = -index * (index - a)
        b += 2.0
        d = an * d + b
        d = tiny if abs(d) < tiny else d
        c = b + an / c
        c = tiny if abs(c) < tiny else c
        d = 1.0 / d
        delta = d * c
        h *= delta
        if abs(delta - 1.0) < 1e-16:
            break
    return 1.0 - math.exp(log_front) * h


def chi2_cdf(x, dof):
    return _lower_gamma_regularized(0.5 * dof, 0.5 * x)


def chi2_quantile(p, dof):
    low, high = 0.0, max(1.0, dof)
    while chi2_cdf(high, dof) < p:
        high *= 2.0
    for _ in range(200):
        middle = 0.5 * (low + high)
        if chi2_cdf(middle, dof) < p:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def confidence_interval(variance, edf, level=0.95):
    """Range that holds an overlapping estimate of a true Allan variance with
    the given probability, for an estimate distributed as variance x
    chi2(edf) / edf."""
    tail = 0.5 * (1.0 - level)
    return (variance * chi2_quantile(tail, edf) / edf,
            variance * chi2_quantile(1.0 - tail, edf) / edf)
