import gf

SYNDROMES = 16


def locator(n, position):
    return gf.alpha(n - 1 - position)


def syndromes(word, b, count=SYNDROMES):
    n = len(word)
    out = []
    for i in range(count):
        root = gf.alpha(b + i)
        value = 0
        for p in range(n):
            if word[p]:
                value ^= gf.mul(word[p], gf.power(root, n - 1 - p))
        out.append(value)
    return out


def erasure_locator(n, erasures):
    poly = [1]
    for p in erasures:
        poly = gf.poly_mul(poly, [1, locator(n, p)])
    return poly


def solve_key_equation(forney_syndromes):
    """Berlekamp-Massey over the erasure-adjusted syndromes H_e .. H_(nsym-1)."""
    current = [1]
    previous = [1]
    length = 0
    shift = 1
    last_discrepancy = 1
    for r, _ in enumerate(forney_syndromes):
        discrepancy = forney_syndromes[r]
        for j in range(1, length + 1):
            if j < len(current):
                discrepancy ^= gf.mul(current[j], forney_syndromes[r - j])
        if discrepancy == 0:
            shift += 1
            continue
        factor = gf.div(discrepancy, last_discrepancy)
        update = gf.poly_add(current, [0] * shift + gf.poly_scale(previous, factor))
        if 2 * length <= r:
            previous = current
            length = r + 1 - length
            last_discrepancy = discrepancy
            shift = 1
        else:
            shift += 1
        current = update
    return gf.poly_trim(current), length


class ColumnResult:
    def __init__(self, ok, corrected, erasure_values, errors, degree, roots):
        self.ok = ok
        self.corrected = corrected          # codeword after correction, None on failure
        self.erasure_values = erasure_values  # error value per erased position, increasing
        self.errors = errors                # [(position, error value)], increasing position
        self.degree = degree                # error locator degree
        self.roots = roots                  # roots found among the n positions


def decode_column(word, erasures, b, nsym, column_syndromes=None):
    """Errors-and-erasures decode with the erasure locator kept apart from the error locator.

    S_i = r(alpha^(b+i)), Lambda2 = prod(1 + X_j x), H = Lambda2 S mod x^nsym, the error
    locator Lambda1 from nsym - e iterations over H_e .. H_(nsym-1), Omega = Lambda1 H mod
    x^nsym, a search over the n positions and Forney's formula with general b. With
    t = floor((nsym - e) / 2), a column fails when L > t, when the roots among the n
    positions do not number L, when a root lies on an erased position, or when the
    corrected word is not a codeword. When nsym - e is odd the last iteration only checks
    H_(nsym-1), so any column whose syndromes the t or fewer errors found cannot explain
    fails there with L > t.
    """
    n = len(word)
    erasures = sorted(erasures)
    e = len(erasures)
    if e > nsym:
        return ColumnResult(False, None, None, None, None, None)
    if column_syndromes is None:
        column_syndromes = syndromes(word, b, nsym)
    t = (nsym - e) // 2
    s_poly = list(column_syndromes[:nsym])

    lambda2 = erasure_locator(n, erasures)
    h_poly = gf.poly_mul(lambda2, s_poly)[:nsym]
    lambda1, degree = solve_key_equation(h_poly[e:nsym])
    omega = gf.poly_mul(lambda1, h_poly)[:nsym]

    roots = [p for p in range(n) if gf.poly_eval(lambda1, gf.inv(locator(n, p))) == 0]
    ok = len(roots) == degree and degree <= t and not set(roots) & set(erasures)
    if not ok:
        return ColumnResult(False, None, None, None, degree, roots)

    d1 = gf.poly_derivative(lambda1)
    d2 = gf.poly_derivative(lambda2)

    def value(p, denominator):
        x = locator(n, p)
        x_inv = gf.inv(x)
        numerator = gf.mul(gf.power(x, (1 - b) % gf.ORDER), gf.poly_eval(omega, x_inv))
        return gf.div(numerator, denominator(x_inv))

    erasure_values = [value(p, lambda xi: gf.mul(gf.poly_eval(lambda1, xi), gf.poly_eval(d2, xi)))
                      for p in erasures]
    errors = [(p, value(p, lambda xi: gf.mul(gf.poly_eval(d1, xi), gf.poly_eval(lambda2, xi))))
              for p in roots]
    corrected = bytearray(word)
    pattern = bytearray(n)
    for p, v in list(zip(erasures, erasure_values)) + errors:
        corrected[p] ^= v
        pattern[p] ^= v
    if syndromes(bytes(pattern), b, nsym) != list(column_syndromes[:nsym]):
        return ColumnResult(False, None, None, None, degree, roots)
    return ColumnResult(True, bytes(corrected), erasure_values, errors, degree, roots)


def slow_column_bytes(result, count=SYNDROMES):
    """Slot column after the slow path: erasure values, then (position | 0x80, value) pairs."""
    out = list(result.erasure_values)
    for p, v in result.errors:
        out += [p | 0x80, v]
    return out + [0] * (count - len(out))


# FAST-PATH WEIGHTS

def fast_weights(n, erasures, b, nsym, count=SYNDROMES):
    """Weights w[p][i] with error value sum_i w[p][i] S_i for every erased position p.

    Omega = Lambda2 S mod x^e, so Omega(X^-1) = sum_i S_i sum_(l=i)^(e-1) lambda_(l-i) X^-l,
    and the Forney factor X^(1-b) / Lambda2'(X^-1) is folded in. Weights of i >= e are 0.
    """
    erasures = sorted(erasures)
    e = len(erasures)
    lambda2 = erasure_locator(n, erasures)
    d2 = gf.poly_derivative(lambda2)
    out = {}
    for p in erasures:
        x = locator(n, p)
        x_inv = gf.inv(x)
        factor = gf.div(gf.power(x, (1 - b) % gf.ORDER), gf.poly_eval(d2, x_inv))
        weights = [0] * count
        for i in range(e):
            total = 0
            for l in range(i, e):
                total ^= gf.mul(lambda2[l - i], gf.power(x_inv, l))
            weights[i] = gf.mul(factor, total)
        out[p] = weights
    return out


def apply_weights(weights, column_syndromes):
    value = 0
    for w, s in zip(weights, column_syndromes):
        value ^= gf.mul(w, s)
    return value


def weights_are_valid(n, erasures, b, nsym, position, weights, tail_syndromes_zero=False):
    """True when the weights give the error value of position for every codeword plus
    erasure pattern.

    A unit error at each erased position q must give 1 for q == position and 0 otherwise.
    Syndromes nsym and above of a codeword are not zero, so their weights must be 0 unless
    the slot keeps those syndromes at zero.
    """
    for q in erasures:
        column = [gf.alpha((b + i) * (n - 1 - q)) for i in range(len(weights))]
        if tail_syndromes_zero:
            column = column[:nsym] + [0] * (len(weights) - nsym)
        if apply_weights(weights, column) != (1 if q == position else 0):
            return False
    return tail_syndromes_zero or not any(weights[nsym:])
