POLY = 0x11D
ORDER = 255

EXP = [0] * (2 * ORDER)
LOG = [0] * 256
_value = 1
for _power in range(ORDER):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= POLY
for _power in range(ORDER, 2 * ORDER):
    EXP[_power] = EXP[_power - ORDER]


def mul(x, y):
    if x == 0 or y == 0:
        return 0
    return EXP[LOG[x] + LOG[y]]


def inv(x):
    if x == 0:
        raise ZeroDivisionError("inverse of 0 in GF(2^8)")
    return EXP[ORDER - LOG[x]]


def div(x, y):
    return mul(x, inv(y))


def alpha(power):
    return EXP[power % ORDER]


def power(x, exponent):
    if x == 0:
        return 1 if exponent == 0 else 0
    return EXP[(LOG[x] * exponent) % ORDER]


# POLYNOMIALS
# Coefficient lists, lowest degree first.

def poly_trim(poly):
    poly = list(poly)
    while len(poly) > 1 and poly[-1] == 0:
        poly.pop()
    return poly


def poly_degree(poly):
    poly = poly_trim(poly)
    return 0 if len(poly) == 1 and poly[0] == 0 else len(poly) - 1


def poly_add(a, b):
    out = [0] * max(len(a), len(b))
    for i, c in enumerate(a):
        out[i] ^= c
    for i, c in enumerate(b):
        out[i] ^= c
    return out


def poly_scale(poly, factor):
    return [mul(c, factor) for c in poly]


def poly_mul(a, b):
    out = [0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        if x:
            for j, y in enumerate(b):
                out[i + j] ^= mul(x, y)
    return out


def poly_eval(poly, x):
    result = 0
    for c in reversed(poly):
        result = mul(result, x) ^ c
    return result


def poly_derivative(poly):
    # Even-degree terms vanish in characteristic 2.
    return [poly[i] if i % 2 == 1 else 0 for i in range(1, len(poly))] or [0]
