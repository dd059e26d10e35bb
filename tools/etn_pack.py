#!/usr/bin/env python3
# =============================================================================
# etn_pack.py : Etna-BDT model JSON to model image
# =============================================================================

import argparse
import sys
import zlib

import numpy as np

import etn_model as em

NODE_PAD = 127


# -----------------------------------------------------------------------------
# Tree tables
# -----------------------------------------------------------------------------
def fill_tree(node, cuts, depth, level, position, nodes, leaves, scale):
    """Write one tree into per-level node arrays and the leaf array."""
    if "leaf" in node:
        span = 1 << (depth - level)
        leaves[position * span:(position + 1) * span] = em.leaf_int(node["leaf"], scale)
        for below in range(level, depth):
            width = 1 << (below - level)
            nodes[below][position * width:(position + 1) * width] = NODE_PAD
        return
    feature = node["feature"]
    nodes[level][position] = (feature << 7) | cuts[feature].index(node["value"])
    fill_tree(node["left"], cuts, depth, level + 1, 2 * position, nodes, leaves, scale)
    fill_tree(node["right"], cuts, depth, level + 1, 2 * position + 1, nodes, leaves, scale)


def tree_tables(model, leaf_value=None):
    """Node fields (level, slot, engine, j) and int16 leaves (slot, engine, j)."""
    depth, engines = model["depth"], model["engines"]
    nodes = [np.zeros((em.SLOTS, engines, 1 << level), dtype=np.uint16) for level in range(depth)]
    leaves = np.zeros((em.SLOTS, engines, 1 << depth), dtype=np.int64)
    for index, tree in enumerate(model["trees"]):
        slot, engine = divmod(index, engines)
        levels = [nodes[level][slot, engine] for level in range(depth)]
        if tree is None:
            for level in levels:
                level[:] = NODE_PAD
            continue
        fill_tree(tree, model["cuts"], depth, 0, 0, levels, leaves[slot, engine], model["scale"])
    if leaf_value is not None:
        leaves[:] = leaf_value
    return nodes, leaves


# -----------------------------------------------------------------------------
# Image
# -----------------------------------------------------------------------------
def header_word(features, engines, depth, classes, trees, length, magic=em.MAGIC):
    return (magic | em.VERSION << 32 | features << 40 | engines << 48 | depth << 56
            | classes << 60 | trees << 64 | length << 80)


def pack(model, leaf_value=None):
    features, engines = model["features"], model["engines"]
    depth, classes, scale = model["depth"], model["classes"], model["scale"]
    size = em.sizes(features, engines, depth)
    lanes = np.zeros((size["words"], em.LANES), dtype=np.uint16)

    # header and constants
    trees = sum(tree is not None for tree in model["trees"])
    if leaf_value is not None:
        trees = em.SLOTS * engines
    words = [header_word(features, engines, depth, classes, trees, size["bytes"]), 0, 0]
    for cls in range(classes):
        words[1] |= (em.base_int(model["base"][cls], scale) & 0x3FFFF) << (18 * cls)
        words[2] |= (em.threshold_int(model["threshold"][cls], scale) & 0x3FFFF) << (18 * cls)
    for slot, cls in enumerate(model["class_map"]):
        words[2] |= cls << (72 + 2 * slot)
    for index, word in enumerate(words):
        lanes[index] = np.frombuffer(word.to_bytes(em.WORD_BYTES, "little"), dtype="<u2")

    # cut rows
    padded = np.full((features, em.CUTS), em.CUT_PAD, dtype=np.int64)
    for feature, cuts in enumerate(model["cuts"]):
        padded[feature, :len(cuts)] = cuts
    row = size["cut_base"]
    for step in range(em.CUT_STEPS):
        for beat in range(size["beats"]):
            for prefix in range(1 << step):
                index = prefix * (1 << (7 - step)) + (1 << (6 - step)) - 1
                lanes[row + beat * (1 << step) + prefix] = padded[8 * beat:8 * beat + 8, index].astype(np.int16).view(np.uint16)
        row += size["beats"] * (1 << step)

    # node and leaf rows
    nodes, leaves = tree_tables(model, leaf_value)
    row = size["node_base"]
    for level in range(depth):
        for group in range(size["groups"]):
            for lane in range(min(em.LANES, engines - em.LANES * group)):
                block = nodes[level][:, em.LANES * group + lane, :].reshape(-1)
                lanes[row:row + len(block), lane] = block
            row += em.SLOTS * (1 << level)
    for group in range(size["groups"]):
        for lane in range(min(em.LANES, engines - em.LANES * group)):
            block = leaves[:, em.LANES * group + lane, :].reshape(-1)
            lanes[row:row + len(block), lane] = block.astype(np.int16).view(np.uint16)
        row += em.SLOTS * (1 << depth)

    return seal(bytearray(lanes.astype("<u2").tobytes()))


def seal(data):
    """Write the trailer CRC over every byte before the trailer."""
    crc = zlib.crc32(bytes(data[:-em.WORD_BYTES]))
    data[-em.WORD_BYTES:] = crc.to_bytes(em.WORD_BYTES, "little")
    return bytes(data)


# -----------------------------------------------------------------------------
# Corruption for loader tests
# -----------------------------------------------------------------------------
def corrupt(data, kind):
    """Return a copy with one defect, the CRC resealed unless the CRC is the defect."""
    data = bytearray(data)
    header = int.from_bytes(data[:16], "little")
    if kind == "crc":
        data[-16] ^= 0x01
        return bytes(data)
    if kind == "magic":
        header ^= 0x01
    elif kind == "length":
        header += em.WORD_BYTES << 80
    elif kind == "trees":
        header = header & ~(0xFFFF << 64) | (em.SLOTS * ((header >> 48) & 0xFF) + 1) << 64
    data[:16] = header.to_bytes(16, "little")
    return seal(data)


def main():
    parser = argparse.ArgumentParser(description="Pack an Etna-BDT model JSON into a model image.")
    parser.add_argument("model")
    parser.add_argument("image")
    parser.add_argument("--full-scale", choices=["max", "min"],
                        help="every leaf of every tree +32767 (max) or -32768 (min)")
    defect = parser.add_mutually_exclusive_group()
    defect.add_argument("--corrupt-crc", action="store_true", help="flip trailer CRC bit 0")
    defect.add_argument("--bad-magic", action="store_true", help="flip MAGIC bit 0")
    defect.add_argument("--bad-length", action="store_true", help="LENGTH one word too large")
    defect.add_argument("--bad-trees", action="store_true", help="TREES = 10 x ENGINES + 1")
    args = parser.parse_args()

    try:
        model = em.load_model(args.model)
    except (OSError, ValueError, KeyError) as error:
        sys.exit(f"etn_pack: {error}")
    leaf_value = {"max": em.LEAF_MAX, "min": em.LEAF_MIN, None: None}[args.full_scale]
    data = pack(model, leaf_value)
    for kind in ("crc", "magic", "length", "trees"):
        if getattr(args, {"crc": "corrupt_crc"}.get(kind, "bad_" + kind)):
            data = corrupt(data, kind)
    with open(args.image, "wb") as handle:
        handle.write(data)


if __name__ == "__main__":
    main()
