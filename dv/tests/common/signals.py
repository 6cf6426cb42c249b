"""Reads of wide buses without a Logic object per bit."""


def known_int(value):
    """``value`` as an unsigned int, or None where a bit is X or Z.

    LogicArray.is_resolvable walks the bits one by one, which took about
    40% of a top-level run on the 1,792 converter bits each cycle. The
    conversion to int raises on X and Z by itself.
    """
    try:
        return int(value)
    except ValueError:
        return None
