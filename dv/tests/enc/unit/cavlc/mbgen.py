"""Random macroblocks for the entropy coder tests."""

from cavlc_ref import LEVEL_MAX, derive_cbp, new_mb


def random_level(rng, style):
    if style == "ones":
        return rng.choice([-1, 1])
    if style == "big":
        return rng.choice([-1, 1]) * rng.choice([LEVEL_MAX, LEVEL_MAX - 1, rng.randrange(16, LEVEL_MAX)])
    magnitude = rng.choice([1, 1, 1, 2, 2, 3, 4, 5, 7, 12, 25, 60, 200])
    return rng.choice([-1, 1]) * magnitude


def random_block(rng, length, start=0):
    """Levels of one block in scan order, from empty to full."""
    levels = [0] * length
    style = rng.choice(["empty", "sparse", "sparse", "dense", "full", "ones", "big", "tail"])
    if style == "empty":
        return levels
    if style == "full":
        count = length - start
    elif style == "dense":
        count = rng.randrange(min(6, length - start), length - start + 1)
    else:
        count = rng.randrange(1, min(5, length - start) + 1)
    positions = rng.sample(range(start, length), count)
    if style == "tail":
        positions = [length - 1] + positions[1:]
    for pos in positions:
        levels[pos] = random_level(rng, style if style in ("ones", "big") else "mixed")
    return levels


def random_mb(rng, kind, qp_range=(0, 51), empty=False):
    """One MB of the given kind with random levels, modes and QP; cbp follows the levels."""
    mb = new_mb(kind, qp=rng.randrange(qp_range[0], qp_range[1] + 1))
    if kind == "SKIP":
        return mb
    if kind == "PCM":
        mb["pcm"] = [rng.randrange(256) for _ in range(384)]
        return mb
    if kind == "INTER":
        mb["mvd"] = (rng.randrange(-64, 65), rng.randrange(-64, 65))
    if kind == "I4X4":
        mb["prev_flags"] = [rng.randrange(2) for _ in range(16)]
        mb["rem_modes"] = [rng.randrange(8) for _ in range(16)]
    if kind in ("I4X4", "I16"):
        mb["chroma_mode"] = rng.randrange(4)
    if kind == "I16":
        mb["i16_mode"] = rng.randrange(4)
    if not empty:
        start = 1 if kind == "I16" else 0
        for block in range(16):
            if rng.random() < 0.6:
                mb["luma"][block] = random_block(rng, 16, start)
        if kind == "I16":
            mb["luma_dc"] = random_block(rng, 16)
        chroma = rng.choice(["none", "dc", "ac", "ac"])
        if chroma != "none":
            mb["chroma_dc"] = [random_block(rng, 4), random_block(rng, 4)]
        if chroma == "ac":
            for component in range(2):
                for block in range(4):
                    if rng.random() < 0.5:
                        mb["chroma_ac"][component][block] = random_block(rng, 16, 1)
    mb["cbp"] = derive_cbp(mb)
    return mb


def decodable(mb):
    """Keep the modes a decoder accepts anywhere in the frame: DC predictions only."""
    mb["prev_flags"] = [1] * 16
    mb["rem_modes"] = [0] * 16
    mb["i16_mode"] = 2
    mb["chroma_mode"] = 0
    return mb
