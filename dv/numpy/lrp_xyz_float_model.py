"""Cartesian transform of the specification in double precision, from its ideal formulas."""

import numpy as np

TURN = 1 << 16
RANGE_MIN = -(1 << 21)
RANGE_MAX = (1 << 21) - 1


def signed16(value):
    value = np.asarray(value, dtype=np.int64) & (TURN - 1)
    return np.where(value >= TURN // 2, value - TURN, value)


def radians(angle):
    return 2.0 * np.pi * np.asarray(angle, dtype=np.float64) / TURN


def saturate(range16):
    return np.clip(np.asarray(range16, dtype=np.int64), RANGE_MIN, RANGE_MAX)


def azimuth(alpha, delta):
    return (np.asarray(alpha, dtype=np.int64) + np.asarray(delta, dtype=np.int64)) % TURN


def transform(range16, eps, delta, alpha):
    """x, y and z in 1/16 TDC LSB of echoes with range range16, table row (eps, delta) and scan angle alpha.

    Every argument is an integer or an array of integers, angles in 2^16 per turn, read modulo 2^16.
    """
    r = saturate(range16).astype(np.float64)
    elevation = radians(signed16(eps))
    az = radians(azimuth(alpha, delta))
    rho = r * np.cos(elevation)
    return rho * np.cos(az), rho * np.sin(az), r * np.sin(elevation)


def quadrant(angle):
    """Quadrant of the rotation's first step: 0 to 3, changing at 2^13 + k 2^14."""
    return ((np.asarray(angle, dtype=np.int64) + (1 << 13)) % TURN) >> 14
