# CAVLC residual blocks and the MB bit bound

from .tables import (COEFF_TOKEN_CHROMA_DC, COEFF_TOKEN_NC0, COEFF_TOKEN_NC2, COEFF_TOKEN_NC4, COEFF_TOKEN_NC8,
                     RUN_BEFORE, TOTAL_ZEROS, TOTAL_ZEROS_CHROMA_DC)


def coeff_token_table(nc):
    if nc == -1:
        return COEFF_TOKEN_CHROMA_DC
    if nc < 2:
        return COEFF_TOKEN_NC0
    if nc < 4:
        return COEFF_TOKEN_NC2
    if nc < 8:
        return COEFF_TOKEN_NC4
    return COEFF_TOKEN_NC8


def level_code_bits(level_code, suffix_length):
    """level_prefix and the level bits for one level code"""
    if suffix_length == 0:
        if level_code < 14:
            return level_code, "0" * level_code + "1"
        if level_code < 30:
            return 14, "0" * 14 + "1" + format(level_code - 14, "04b")
        prefix, suffix = 15, level_code - 30
    else:
        prefix = level_code >> suffix_length
        if prefix < 15:
            return prefix, "0" * prefix + "1" + format(level_code & ((1 << suffix_length) - 1),
                                                       f"0{suffix_length}b")
        prefix, suffix = 15, level_code - (15 << suffix_length)
    assert 0 <= suffix < 4096, f"level code {level_code} needs level_prefix above 15"
    return prefix, "0" * 15 + "1" + format(suffix, "012b")


def residual_block(coefficients, nc):
    """CAVLC bits of one block given its levels in scan order; returns (bits, TotalCoeff)"""
    max_coeff = len(coefficients)
    positions = [i for i, value in enumerate(coefficients) if value]
    total = len(positions)
    table = coeff_token_table(nc)
    if total == 0:
        return table[0][0], 0

    # Levels from the highest frequency down
    levels = [int(coefficients[i]) for i in reversed(positions)]
    trailing = 0
    while trailing < min(3, total) and abs(levels[trailing]) == 1:
        trailing += 1
    parts = [table[total][trailing]]
    parts.extend("1" if level < 0 else "0" for level in levels[:trailing])

    suffix_length = 1 if total > 10 and trailing < 3 else 0
    for index, level in enumerate(levels[trailing:]):
        level_code = 2 * level - 2 if level > 0 else -2 * level - 1
        if index == 0 and trailing < 3:
            level_code -= 2
        prefix, bits = level_code_bits(level_code, suffix_length)
        assert prefix <= 15
        parts.append(bits)
        if suffix_length == 0:
            suffix_length = 1
        if abs(level) > (3 << (suffix_length - 1)) and suffix_length < 6:
            suffix_length += 1

    # Zeros before the last level, then the runs between levels
    total_zeros = positions[-1] + 1 - total
    if total < max_coeff:
        zeros_table = TOTAL_ZEROS_CHROMA_DC if nc == -1 else TOTAL_ZEROS
        parts.append(zeros_table[total][total_zeros])
    zeros_left = total_zeros
    descending = list(reversed(positions))
    for index in range(total - 1):
        if zeros_left <= 0:
            break
        run = descending[index] - descending[index + 1] - 1
        parts.append(RUN_BEFORE[min(zeros_left, 7)][run])
        zeros_left -= run
    return "".join(parts), total


def _level_length(magnitude, suffix_length):
    c = 2 * magnitude - 1
    if suffix_length == 0:
        return c + 1 if c < 14 else 19 if c < 30 else 28
    return (c >> suffix_length) + 1 + suffix_length if (c >> suffix_length) < 15 else 28


def block_bound(levels):
    """Worst-case CAVLC bits of one block from its levels in scan order"""
    levels = [abs(int(level)) for level in levels]
    count = sum(1 for value in levels if value)
    if not count:
        return 6
    bound = 38 + 2 * count
    for position, value in enumerate(levels):
        if value:
            later_big = sum(1 for other in levels[position + 1:] if other > 3)
            largest_suffix = min(6, 1 + later_big)
            bound += max(_level_length(value, s) for s in range(largest_suffix + 1))
    return bound
