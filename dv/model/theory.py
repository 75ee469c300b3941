# Theoretical symbol error rate

import argparse
import math
import sys

import numpy as np
from scipy.integrate import quad
from scipy.optimize import brentq
from scipy.special import erfc


def qfunc(x):
    return 0.5 * erfc(x / math.sqrt(2))


def ser(order, esn0_db):
    """Uncoded SER of M-PSK on AWGN with coherent detection (Craig's integral)."""
    gamma = 10 ** (esn0_db / 10)
    if order == 2:
        return float(qfunc(math.sqrt(2 * gamma)))
    if order == 4:
        q = qfunc(math.sqrt(gamma))
        return float(2 * q - q * q)
    spread = math.sin(math.pi / order) ** 2
    value, _ = quad(lambda phi: math.exp(-gamma * spread / math.sin(phi) ** 2),
                    0, (order - 1) * math.pi / order, limit=200)
    return value / math.pi


def esn0_at(order, target=1e-2):
    return brentq(lambda db: ser(order, db) - target, -5, 40, xtol=1e-6)


def main(argv=None):
    parser = argparse.ArgumentParser(description="PSK symbol error rate against Es/N0")
    parser.add_argument("--target", type=float, default=1e-2)
    args = parser.parse_args(argv)
    failures = []

    # cross-check the closed forms against the integral
    for order in (2, 4):
        for db in (0.0, 6.0, 10.0):
            spread = math.sin(math.pi / order) ** 2
            gamma = 10 ** (db / 10)
            integral = quad(lambda phi: math.exp(-gamma * spread / math.sin(phi) ** 2),
                            0, (order - 1) * math.pi / order)[0] / math.pi
            if abs(integral - ser(order, db)) > 1e-9 + 1e-6 * integral:
                failures.append(f"M={order} at {db} dB: closed form {ser(order, db):.3e}, integral {integral:.3e}")

    print(f"{'Es/N0 dB':>9}" + "".join(f"{name:>12}" for name in ("BPSK", "QPSK", "8PSK")))
    for db in np.arange(0, 21, 2):
        print(f"{db:>9.1f}" + "".join(f"{ser(m, db):>12.3e}" for m in (2, 4, 8)))
    print(f"\nEs/N0 at SER {args.target:g}:")
    for name, order in (("BPSK", 2), ("QPSK", 4), ("8PSK", 8)):
        print(f"  {name}: {esn0_at(order, args.target):.3f} dB")

    if failures:
        print("FAIL: " + "; ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
