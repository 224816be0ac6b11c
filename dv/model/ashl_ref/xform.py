"""Output transform: Padé coefficients and the bit-exact integer transform."""

import functools
import math

import numpy as np

from . import regmap

ORDER_MIN = 3
ORDER_MAX = 6
TERMS = 7
COEF_W = 20
S_W = 18
OUT_MAX = 0xFFFF

# Default shapes, in score codes
LOG_CENTRE = 2560
LOG_RANGE = 8191
EXP_CENTRE = -2560
EXP_RANGE = 8191

HORNER_LIMIT = 7.75

ITEM_XF_CTRL = regmap.ITEM_XF_CTRL
ITEM_LOG_SHAPE = regmap.ITEM_LOG_SHAPE
ITEM_EXP_SHAPE = regmap.ITEM_EXP_SHAPE
ITEM_LOG_NUM = regmap.ITEM_LOG_NUM(0)
ITEM_LOG_DEN = regmap.ITEM_LOG_DEN(0)
ITEM_EXP_NUM = regmap.ITEM_EXP_NUM(0)
ITEM_EXP_DEN = regmap.ITEM_EXP_DEN(0)


# Fixed-point helpers

def sat(value, width):
    """Clamp an integer to the signed range of the given width."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return min(max(value, low), high)


def sign_extend(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


# Taylor series in u

def _series_inverse(series):
    """Power series 1/f for f[0] != 0."""
    count = len(series)
    inverse = np.zeros(count)
    inverse[0] = 1.0 / series[0]
    for n in range(1, count):
        total = sum(series[k] * inverse[n - k] for k in range(1, n + 1))
        inverse[n] = -total / series[0]
    return inverse


def taylor_logistic(centre, terms):
    """Coefficients of sigma(centre + 8u) in powers of u."""
    exp_neg = np.array([(-8.0) ** n / math.factorial(n) for n in range(terms)])
    denominator = math.exp(-centre) * exp_neg
    denominator[0] += 1.0
    return _series_inverse(denominator)


def taylor_exp(centre, terms):
    """Coefficients of exp(centre + 8u) in powers of u."""
    return np.array([math.exp(centre) * 8.0 ** n / math.factorial(n)
                     for n in range(terms)])


def taylor(func, centre, terms):
    if func == "logistic":
        return taylor_logistic(centre, terms)
    if func == "exp":
        return taylor_exp(centre, terms)
    raise ValueError(f"unknown function {func}")


# Padé approximants

def pade_scipy(series, order):
    """[order/order] approximant through scipy, ascending coefficients."""
    from scipy.interpolate import pade as scipy_pade

    num, den = scipy_pade(series[:2 * order + 1], order, order)
    num = num.coeffs[::-1]
    den = den.coeffs[::-1]
    return num / den[0], den / den[0]


def pade_solve(series, order):
    """[order/order] approximant from the linear equations, den[0] = 1."""
    matrix = np.array([[series[i - j] if i - j >= 0 else 0.0
                        for j in range(1, order + 1)]
                       for i in range(order + 1, 2 * order + 1)])
    rhs = -np.array(series[order + 1:2 * order + 1])
    den = np.concatenate(([1.0], np.linalg.solve(matrix, rhs)))
    num = np.array([sum(den[j] * series[i - j] for j in range(min(i, order) + 1))
                    for i in range(order + 1)])
    return num, den


def pade_crosscheck(func, order, centre=None):
    """Largest relative difference between the scipy and NumPy solutions."""
    centre = _default_centre(func) if centre is None else centre
    series = taylor(func, centre, 2 * order + 1)
    num_a, den_a = pade_scipy(series, order)
    num_b, den_b = pade_solve(series, order)
    both_a = np.concatenate((num_a, den_a))
    both_b = np.concatenate((num_b, den_b))
    return float(np.max(np.abs(both_a - both_b)) / np.max(np.abs(both_b)))


def _default_centre(func):
    return (LOG_CENTRE if func == "logistic" else EXP_CENTRE) / 1024.0


def _input_u(func, centre_code, range_code):
    """Every value of u the transform can present for this shape."""
    clamped = np.arange(0, range_code + 1)
    if func == "logistic":
        t_code = clamped - centre_code
    else:
        t_code = -clamped - centre_code
    s_code = np.clip(t_code * 16, -(1 << (S_W - 1)), (1 << (S_W - 1)) - 1)
    return s_code / float(1 << 17)


def _horner_peak(coefficients, u_values):
    """Largest |intermediate| of a float Horner evaluation."""
    p = np.full_like(u_values, coefficients[-1])
    peak = np.max(np.abs(p))
    for k in range(len(coefficients) - 2, -1, -1):
        p = p * u_values + coefficients[k]
        peak = max(peak, np.max(np.abs(p)))
    return peak


@functools.lru_cache(maxsize=None)
def pade_coefficients(func, order, centre_code=None, range_code=None, solver=None):
    """Quantized [order/order] approximant, seven coefficients each of LSB 2**-16, zero above the order."""
    if func == "logistic":
        centre_code = LOG_CENTRE if centre_code is None else centre_code
        range_code = LOG_RANGE if range_code is None else range_code
    else:
        centre_code = EXP_CENTRE if centre_code is None else centre_code
        range_code = EXP_RANGE if range_code is None else range_code

    # Solve without scipy here because importing it costs a second per run. The
    # self-test holds this solve to scipy.interpolate.pade.
    series = taylor(func, centre_code / 1024.0, 2 * order + 1)
    num, den = (solver or pade_solve)(series, order)

    # Common scale keeps both Horner chains inside Q4.16
    u_values = _input_u(func, centre_code, range_code)
    peak = max(_horner_peak(num, u_values), _horner_peak(den, u_values))
    scale = HORNER_LIMIT / peak

    def quantize(values):
        codes = [int(round(v * scale * 65536.0)) for v in values]
        codes += [0] * (TERMS - len(codes))
        for code in codes:
            if code != sat(code, COEF_W):
                raise OverflowError("coefficient outside 20 bits")
        return codes

    return tuple(quantize(num)), tuple(quantize(den))


# Bit-exact transform

def horner(coefficients, s_code, order):
    """Horner chain exactly as the hardware runs it."""
    gated = [c if k <= order else 0 for k, c in enumerate(coefficients)]
    p = gated[6]
    for k in range(5, -1, -1):
        p = sat(((p * s_code + (1 << 16)) >> 17) + gated[k], COEF_W)
    return p


def ratio(numerator, denominator):
    """Quotient with LSB 2**-16 and its XFORM flag."""
    if numerator < 0:
        return 0, True
    if denominator <= 0:
        return OUT_MAX, True
    return min((numerator << 16) // denominator, OUT_MAX), False


def evaluate(num, den, order, magnitude, range_code, centre_code, sign):
    t_code = sign * min(magnitude, range_code) - centre_code
    s_code = sat(t_code * 16, S_W)
    return ratio(horner(num, s_code, order), horner(den, s_code, order))


def used_items(ctrl):
    """Transform items a crossing reads, which are the only ones that count for SECDED."""
    order = min(max(ctrl & 0x7, ORDER_MIN), ORDER_MAX)
    if (ctrl >> 4) & 1:
        shape, num, den = ITEM_EXP_SHAPE, ITEM_EXP_NUM, ITEM_EXP_DEN
    else:
        shape, num, den = ITEM_LOG_SHAPE, ITEM_LOG_NUM, ITEM_LOG_DEN
    return [ITEM_XF_CTRL, shape] + [base + k for base in (num, den) for k in range(order + 1)]


def decode_items(items):
    """Transform settings from a model image (item address -> data)."""
    ctrl = items.get(ITEM_XF_CTRL, 0)
    order = min(max(ctrl & 0x7, ORDER_MIN), ORDER_MAX)
    classes = min(max((ctrl >> 8) & 0x7, 1), 4)
    log_shape = items.get(ITEM_LOG_SHAPE, 0)
    exp_shape = items.get(ITEM_EXP_SHAPE, 0)

    def coefficients(base):
        return [sign_extend(items.get(base + k, 0), COEF_W) for k in range(TERMS)]

    return {
        "order": order,
        "mode": (ctrl >> 4) & 1,
        "classes": classes,
        "log_range": log_shape & 0xFFFF,
        "log_centre": sign_extend(log_shape >> 16, 16),
        "exp_range": exp_shape & 0xFFFF,
        "exp_centre": sign_extend(exp_shape >> 16, 16),
        "log_num": coefficients(ITEM_LOG_NUM),
        "log_den": coefficients(ITEM_LOG_DEN),
        "exp_num": coefficients(ITEM_EXP_NUM),
        "exp_den": coefficients(ITEM_EXP_DEN),
    }


def transform(scores, items):
    """(outputs, scores, xform flag) of four raw scores, 0 for the classes past the class count."""
    cfg = items if "order" in items else decode_items(items)
    classes = cfg["classes"]
    order = cfg["order"]
    outputs = [0] * 4
    scores_out = [scores[c] if c < classes else 0 for c in range(4)]
    flag = False

    if cfg["mode"] == 0:
        for c in range(classes):
            quotient, bad = evaluate(cfg["log_num"], cfg["log_den"], order,
                                     abs(scores[c]), cfg["log_range"],
                                     cfg["log_centre"], 1)
            flag |= bad
            outputs[c] = quotient if scores[c] >= 0 else OUT_MAX - quotient
        return outputs, scores_out, flag

    # Softmax over the active classes
    peak = max(scores[:classes])
    exps = []
    for c in range(classes):
        value, bad = evaluate(cfg["exp_num"], cfg["exp_den"], order,
                              peak - scores[c], cfg["exp_range"],
                              cfg["exp_centre"], -1)
        flag |= bad
        exps.append(value)
    total = sum(exps)
    for c in range(classes):
        if total == 0:
            outputs[c] = OUT_MAX
            flag = True
        else:
            outputs[c] = min((exps[c] << 16) // total, OUT_MAX)
    return outputs, scores_out, flag


def make_xform_items(order=4, mode=0, classes=1,
                     log_centre=LOG_CENTRE, log_range=LOG_RANGE,
                     exp_centre=EXP_CENTRE, exp_range=EXP_RANGE,
                     coef_order=None):
    """Transform items by address, with the stored approximant of coef_order cut down by XF_CTRL.order."""
    coef_order = order if coef_order is None else coef_order
    log_num, log_den = pade_coefficients("logistic", coef_order, log_centre, log_range)
    exp_num, exp_den = pade_coefficients("exp", coef_order, exp_centre, exp_range)
    items = {
        ITEM_XF_CTRL: (order & 7) | ((mode & 1) << 4) | ((classes & 7) << 8),
        ITEM_LOG_SHAPE: (log_range & 0xFFFF) | ((log_centre & 0xFFFF) << 16),
        ITEM_EXP_SHAPE: (exp_range & 0xFFFF) | ((exp_centre & 0xFFFF) << 16),
    }
    for base, values in ((ITEM_LOG_NUM, log_num), (ITEM_LOG_DEN, log_den),
                         (ITEM_EXP_NUM, exp_num), (ITEM_EXP_DEN, exp_den)):
        for k, value in enumerate(values):
            items[base + k] = value & ((1 << COEF_W) - 1)
    return items


# Accuracy

def logistic_outputs(codes, items):
    return np.array([transform([int(code), 0, 0, 0], items)[0][0] for code in codes])


def logistic_error(order=4):
    """Largest error against the float64 logistic over |x| < 8, and whether codes past the range clamp."""
    items = make_xform_items(order=order)
    codes = np.arange(-LOG_RANGE, LOG_RANGE + 1)
    outputs = logistic_outputs(codes, items)
    reference = 1.0 / (1.0 + np.exp(-codes / 1024.0))
    max_error = float(np.max(np.abs(outputs / 65536.0 - reference)))

    high = logistic_outputs(np.arange(LOG_RANGE, 32768), items)
    low = logistic_outputs(np.arange(-32768, -LOG_RANGE + 1), items)
    saturated = bool(np.all(high == high[0]) and np.all(low == low[0]))
    return max_error, saturated


def exp_error(order=4):
    """Worst absolute error of exp(-a) over a = 0 .. EXP_RANGE codes."""
    items = make_xform_items(order=order)
    cfg = decode_items(items)
    worst = 0.0
    for magnitude in range(EXP_RANGE + 1):
        value, _ = evaluate(cfg["exp_num"], cfg["exp_den"], order, magnitude,
                            EXP_RANGE, EXP_CENTRE, -1)
        reference = min(math.exp(-magnitude / 1024.0), OUT_MAX / 65536.0)
        worst = max(worst, abs(value / 65536.0 - reference))
    return worst


if __name__ == "__main__":
    for k in range(ORDER_MIN, ORDER_MAX + 1):
        error, flat = logistic_error(k)
        print(f"logistic order {k}: max error {error:.3e} "
              f"({error * 1024:.3f} x 2**-10), saturated {flat}, "
              f"exp max error {exp_error(k):.3e}")
