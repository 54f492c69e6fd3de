"""Scratchpad map layout.

A map of ``words_per_pixel`` (G) words per pixel is stored row by row with a
pitch chosen for the kernel of the layer that reads it. Addresses returned
here are debug-window addresses: bit 15 is the bank, bits 14:0 are
``line * 8 + sub_bank``.

Functions:
    pitch(width, words_per_pixel, reader_k) -> int
    sub_bank(linear, words_per_pixel, x) -> int
    address(bank, linear, words_per_pixel, x) -> int
    pack_bits(bits, bank, reader_k) -> dict      bits: (C, H, W) of 0/1
    pack_scores(scores, bank, reader_k) -> dict  scores: (C, H, W) int16
    unpack_bits(words, bank, channels, height, width, reader_k) -> array
    unpack_scores(words, bank, channels, height, width, reader_k) -> array
"""

import numpy as np

SUB_BANKS = 8
BANK_BIT = 15
WORD_MASK = 0xFFFFFFFF


def pitch(width, words_per_pixel, reader_k):
    """Smallest pitch not below width*G that is congruent to k*G modulo 8."""
    low = width * words_per_pixel
    target = (reader_k * words_per_pixel) % SUB_BANKS
    return low + ((target - low) % SUB_BANKS)


def sub_bank(linear, words_per_pixel, x):
    if words_per_pixel == 8:
        return (linear + x) % SUB_BANKS
    return linear % SUB_BANKS


def address(bank, linear, words_per_pixel, x):
    line = linear // SUB_BANKS
    return (bank << BANK_BIT) | (line * SUB_BANKS + sub_bank(linear, words_per_pixel, x))


def _addresses(bank, height, width, words_per_pixel, reader_k):
    row_pitch = pitch(width, words_per_pixel, reader_k)
    y = np.arange(height).reshape(height, 1, 1)
    x = np.arange(width).reshape(1, width, 1)
    g = np.arange(words_per_pixel).reshape(1, 1, words_per_pixel)
    linear = y * row_pitch + x * words_per_pixel + g
    if words_per_pixel == 8:
        bank_of_word = (linear + x) % SUB_BANKS
    else:
        bank_of_word = linear % SUB_BANKS
    return (bank << BANK_BIT) | ((linear // SUB_BANKS) * SUB_BANKS + bank_of_word)


def _place(words_by_pixel, bank, reader_k):
    height, width, words_per_pixel = words_by_pixel.shape
    addresses = _addresses(bank, height, width, words_per_pixel, reader_k)
    return dict(zip(addresses.ravel().tolist(), words_by_pixel.ravel().tolist()))


def _fetch(words, bank, words_per_pixel, height, width, reader_k):
    addresses = _addresses(bank, height, width, words_per_pixel, reader_k)
    values = [words[a] for a in addresses.ravel().tolist()]
    return np.array(values, dtype=np.uint64).reshape(height, width, words_per_pixel)


def bits_to_words(bits):
    """(C, H, W) bits, C a multiple of 32 -> (H, W, C/32) word values."""
    channels, height, width = bits.shape
    grouped = np.asarray(bits, dtype=np.uint64).reshape(channels // 32, 32, height, width)
    weights = np.left_shift(np.uint64(1), np.arange(32, dtype=np.uint64))
    words = np.tensordot(weights, grouped, axes=([0], [1]))
    return np.transpose(words, (1, 2, 0))


def words_to_bits(words):
    height, width, groups = words.shape
    shifts = np.arange(32, dtype=np.uint64)
    bits = (words[..., None] >> shifts) & np.uint64(1)
    return np.transpose(bits.reshape(height, width, groups * 32), (2, 0, 1)).astype(np.uint8)


def scores_to_words(scores):
    """(C, H, W) signed scores -> (H, W, ceil(C/2)) words, channel 2i low."""
    channels, height, width = scores.shape
    padded = np.zeros((channels + (channels % 2), height, width), dtype=np.int64)
    padded[:channels] = scores
    halves = padded.astype(np.int64) & 0xFFFF
    words = halves[0::2] | (halves[1::2] << 16)
    return np.transpose(words, (1, 2, 0)).astype(np.uint64)


def words_to_scores(words, channels):
    lows = (words & np.uint64(0xFFFF)).astype(np.int64)
    highs = ((words >> np.uint64(16)) & np.uint64(0xFFFF)).astype(np.int64)
    halves = np.stack([lows, highs], axis=-1).reshape(words.shape[0], words.shape[1], -1)
    halves = np.where(halves >= 0x8000, halves - 0x10000, halves)
    return np.transpose(halves[..., :channels], (2, 0, 1))


def pack_bits(bits, bank, reader_k):
    return _place(bits_to_words(bits), bank, reader_k)


def pack_scores(scores, bank, reader_k):
    return _place(scores_to_words(scores), bank, reader_k)


def unpack_bits(words, bank, channels, height, width, reader_k):
    return words_to_bits(_fetch(words, bank, channels // 32, height, width, reader_k))


def unpack_scores(words, bank, channels, height, width, reader_k):
    fetched = _fetch(words, bank, (channels + 1) // 2, height, width, reader_k)
    return words_to_scores(fetched, channels)
