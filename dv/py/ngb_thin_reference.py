#!/usr/bin/env python3
"""Binarization and thinning reference."""

import numpy as np

BLOCK = 16
MAX_ITERATIONS = 15
WORD_BITS = 64
# Store words per row pair: one bank per row parity, four words a row at the largest width
STORE_ROW_WORDS = 4
STORE_WORDS = 800


def words_per_row(width):
    return -(-width // WORD_BITS)


def row_bytes(width):
    """Bytes of one bit-image row, 8 * ceil(W / 64)."""
    return 8 * words_per_row(width)


def pass_bound(width, height):
    """Cycles of one pass over the store with the write channel always ready."""
    return height * (words_per_row(width) + 1) + 32


def passes(max_iterations, iterations_run):
    """Passes of pass 4: two read-only passes at MAX_ITER 0, else two per iteration run and one."""
    if max_iterations == 0:
        return 2
    return 2 * iterations_run + 1


def pass4_bound(width, height, pass_count):
    """Cycle bound of pass 4, the W beats of pass 3 still queued added to the first pass."""
    return pass_count * pass_bound(width, height) + width


def binarize(image, foreground, threshold, polarity):
    """Return 0/1 pixels of shape (H, W) from the enhanced image and the block mask (BH, BW)."""
    image = np.asarray(image, dtype=np.int64)
    mask = np.kron(np.asarray(foreground, dtype=bool), np.ones((BLOCK, BLOCK), dtype=bool))
    if polarity:
        ridge = image > threshold
    else:
        ridge = image < threshold
    return (ridge & mask).astype(np.uint8)


def neighbours(pixels):
    """Return P2 to P9 (N, NE, E, SE, S, SW, W, NW) of every pixel, zero outside the frame."""
    height, width = pixels.shape
    padded = np.pad(np.asarray(pixels, dtype=np.uint8), 1)
    offsets = [(-1, 0), (-1, 1), (0, 1), (1, 1), (1, 0), (1, -1), (0, -1), (-1, -1)]
    return [padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width] for dy, dx in offsets]


def removable(pixels, subiteration):
    """Return the pixels that one subiteration (0 first, 1 second) removes."""
    p2, p3, p4, p5, p6, p7, p8, p9 = neighbours(pixels)
    sequence = [p2, p3, p4, p5, p6, p7, p8, p9, p2]
    count = sum(p.astype(np.int64) for p in sequence[:8])
    steps = sum(((sequence[k] == 0) & (sequence[k + 1] == 1)).astype(np.int64)
                for k in range(8))
    if subiteration == 0:
        side = (p2 & p4 & p6) == 0
        corner = (p4 & p6 & p8) == 0
    else:
        side = (p2 & p4 & p8) == 0
        corner = (p2 & p6 & p8) == 0
    return (pixels == 1) & (count >= 2) & (count <= 6) & (steps == 1) & side & corner


def subiteration(pixels, which):
    """Apply one subiteration to a copy, decided on the image at its start. Return the image and
    the number of pixels removed."""
    remove = removable(pixels, which)
    result = np.asarray(pixels, dtype=np.uint8).copy()
    result[remove] = 0
    return result, int(remove.sum())


def thin(pixels, max_iterations=MAX_ITERATIONS):
    """Thin 0/1 pixels. Return the skeleton and the status: iterations that removed a pixel,
    CONVERGED and the passes over the store."""
    if not 0 <= max_iterations <= MAX_ITERATIONS:
        raise ValueError("MAX_ITER %d is outside 0 to %d" % (max_iterations, MAX_ITERATIONS))
    image = np.asarray(pixels, dtype=np.uint8).copy()
    removing = 0
    converged = 0
    run = 0
    while run < max_iterations:
        image, first = subiteration(image, 0)
        image, second = subiteration(image, 1)
        run += 1
        if first + second == 0:
            converged = 1
            break
        removing += 1
    status = {"iterations": removing, "converged": converged,
              "passes": passes(max_iterations, run)}
    return image, status


def pack_bits(pixels):
    """Pack 0/1 pixels into the memory layout: rows of 8 * ceil(W / 64) bytes, pixel x in byte
    x / 8 at bit x mod 8, bits past W zero."""
    height, width = pixels.shape
    padded = np.zeros((height, WORD_BITS * words_per_row(width)), dtype=np.uint8)
    padded[:, :width] = pixels
    return np.packbits(padded, axis=1, bitorder="little").ravel()


def unpack_bits(data, width, height):
    """Return the 0/1 pixels of a bit image in the memory layout."""
    rows = np.frombuffer(bytes(data), dtype=np.uint8).reshape(height, row_bytes(width))
    return np.unpackbits(rows, axis=1, bitorder="little")[:, :width].copy()


def store_words(pixels):
    """Return the two store banks as 64-bit words: row y in bank y mod 2 at word
    (y / 2) * 4 + x / 64, pixel x at bit x mod 64."""
    height, width = pixels.shape
    words = pack_bits(pixels).view("<u8").reshape(height, words_per_row(width))
    banks = np.zeros((2, STORE_WORDS), dtype=np.uint64)
    for y in range(height):
        start = (y // 2) * STORE_ROW_WORDS
        banks[y % 2, start:start + words.shape[1]] = words[y]
    return banks
