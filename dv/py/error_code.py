"""CH_ERR code of the error metric from the exact alignment sums, and its value."""

from fractions import Fraction

CODE_NONE = 0xFFFF


def error_code(sxx, syy, syx_re, syx_im):
    sxx, syy, syx_re, syx_im = int(sxx), int(syy), int(syx_re), int(syx_im)
    if sxx == 0 or syy == 0 or (syx_re == 0 and syx_im == 0):
        return CODE_NONE
    p = syy * sxx
    d = p - (syx_re * syx_re + syx_im * syx_im)
    if d < 0:
        raise ValueError("sums with |Syx|^2 above Syy * Sxx")
    if d == 0:
        return 0x0000
    lp = p.bit_length() - 1
    ld = d.bit_length() - 1
    mp = (p << 23) >> lp
    md = (d << 23) >> ld
    r = (1 << 47) // mp
    q = md * r
    if q >= 1 << 47:
        e, n, g = ld - lp, q >> 36, (q >> 35) & 1
    else:
        e, n, g = ld - lp - 1, q >> 35, (q >> 34) & 1
    n += g
    if n == 1 << 12:
        n, e = 1 << 11, e + 1
    x = e + 32
    if x > 31:
        return CODE_NONE
    if x < 0:
        return 0x0000
    return (x << 11) | (n & 0x7FF)


def code_value(code):
    """Value of a code as an exact fraction."""
    return Fraction(2048 + (code & 0x7FF)) * Fraction(2) ** ((code >> 11) - 43)


def verdict_fails(stored, new, guard_margin):
    margin = guard_margin & 0xFF
    floor_code = ((guard_margin >> 8) & 0x1F) << 11
    return code_value(new) * 64 > code_value(max(stored, floor_code)) * margin
