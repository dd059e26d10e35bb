#!/usr/bin/env python3
# =============================================================================
# etn_model.py : Etna-BDT model, image and event helpers
# =============================================================================

import argparse
import json
import sys
import zlib

import numpy as np

# -----------------------------------------------------------------------------
# Fixed values
# -----------------------------------------------------------------------------
SLOTS       = 10
CUTS        = 127
CUT_PAD     = 32767
CUT_STEPS   = 7
LANES       = 8
WORD_BYTES  = 16
LEAF_MIN    = -32768
LEAF_MAX    = 32767
SCORE_MIN   = -131072
SCORE_MAX   = 131071
MAX_CLASSES = 4
MAGIC       = 0x414E5445
VERSION     = 1
PHASES      = 10

STATUS_VALID   = 0
STATUS_SHORT   = 1
STATUS_LONG    = 2
STATUS_LATE    = 3
STATUS_MISSING = 4


# -----------------------------------------------------------------------------
# Build sizes
# -----------------------------------------------------------------------------
def sizes(features, engines, depth):
    beats = features // LANES
    groups = (engines + LANES - 1) // LANES
    cut_words = beats * CUTS
    node_words = groups * SLOTS * ((1 << depth) - 1)
    leaf_words = groups * SLOTS * (1 << depth)
    words = 3 + cut_words + node_words + leaf_words + 1
    return {"beats": beats, "groups": groups, "cut_base": 3,
            "node_base": 3 + cut_words, "leaf_base": 3 + cut_words + node_words,
            "words": words, "bytes": words * WORD_BYTES}


def check_build(features, engines, depth, classes):
    if features % LANES or not 16 <= features <= 64:
        raise ValueError(f"FEATURES {features} not a multiple of 8 in 16..64")
    if not 4 <= engines <= 16:
        raise ValueError(f"ENGINES {engines} not in 4..16")
    if not 4 <= depth <= 8:
        raise ValueError(f"DEPTH {depth} not in 4..8")
    if not 1 <= classes <= MAX_CLASSES:
        raise ValueError(f"CLASSES {classes} not in 1..4")


# -----------------------------------------------------------------------------
# Quantization
# -----------------------------------------------------------------------------
def round_away(value):
    value = np.asarray(value, dtype=np.float64)
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


def leaf_int(value, scale):
    return np.clip(round_away(np.asarray(value) * scale), LEAF_MIN, LEAF_MAX).astype(np.int64)


def base_int(value, scale):
    return int(np.clip(round_away(value * scale), SCORE_MIN, SCORE_MAX))


def threshold_int(value, scale):
    return int(np.clip(np.ceil(value * scale), SCORE_MIN, SCORE_MAX))


# -----------------------------------------------------------------------------
# Model JSON
# -----------------------------------------------------------------------------
def tree_depth(node):
    if "leaf" in node:
        return 0
    return 1 + max(tree_depth(node["left"]), tree_depth(node["right"]))


def check_node(node, cuts, features):
    if "leaf" in node:
        if not np.isfinite(node["leaf"]):
            raise ValueError("leaf is not finite")
        return
    feature, value = node["feature"], node["value"]
    if not 0 <= feature < features:
        raise ValueError(f"feature {feature} out of range")
    if value not in cuts[feature]:
        raise ValueError(f"value {value} is not a cut of feature {feature}")
    check_node(node["left"], cuts, features)
    check_node(node["right"], cuts, features)


def check_model(model):
    features, engines = model["features"], model["engines"]
    depth, classes = model["depth"], model["classes"]
    check_build(features, engines, depth, classes)
    if len(model["cuts"]) != features:
        raise ValueError("cut lists do not match FEATURES")
    for feature, cuts in enumerate(model["cuts"]):
        if len(cuts) > CUTS:
            raise ValueError(f"feature {feature} has {len(cuts)} cuts")
        if any(b <= a for a, b in zip(cuts, cuts[1:])):
            raise ValueError(f"cuts of feature {feature} not strictly increasing")
        if cuts and not (LEAF_MIN <= cuts[0] and cuts[-1] <= LEAF_MAX):
            raise ValueError(f"cuts of feature {feature} outside int16")
    if len(model["class_map"]) != SLOTS or any(not 0 <= c < classes for c in model["class_map"]):
        raise ValueError("bad slot class map")
    if len(model["base"]) != classes or len(model["threshold"]) != classes:
        raise ValueError("base or threshold list does not match CLASSES")
    if len(model["trees"]) != SLOTS * engines:
        raise ValueError(f"{len(model['trees'])} trees, expected {SLOTS * engines}")
    for index, tree in enumerate(model["trees"]):
        if tree is None:
            continue
        check_node(tree, [set(c) for c in model["cuts"]], features)
        if tree_depth(tree) > depth:
            raise ValueError(f"tree {index} deeper than {depth}")
    if not model["scale"] > 0:
        raise ValueError("scale must be positive")


def load_model(path):
    with open(path) as handle:
        model = json.load(handle)
    if model.get("format") != "etna-model" or model.get("version") != 1:
        raise ValueError(f"{path}: not an etna-model v1 file")
    check_model(model)
    return model


def tree_class(model, index):
    return model["class_map"][index // model["engines"]]


# -----------------------------------------------------------------------------
# Image decode and evaluation
# -----------------------------------------------------------------------------
def word_int(data, index):
    return int.from_bytes(data[index * WORD_BYTES:(index + 1) * WORD_BYTES], "little")


def field(value, low, width, signed=False):
    value = (value >> low) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def read_image(data):
    if len(data) % WORD_BYTES or len(data) < 4 * WORD_BYTES:
        raise ValueError(f"image length {len(data)} is not a whole number of words")
    header = word_int(data, 0)
    image = {"magic": field(header, 0, 32), "version": field(header, 32, 8),
             "features": field(header, 40, 8), "engines": field(header, 48, 8),
             "depth": field(header, 56, 4), "classes": field(header, 60, 4),
             "trees": field(header, 64, 16), "length": field(header, 80, 32)}
    size = sizes(image["features"], image["engines"], image["depth"])
    if size["bytes"] != len(data):
        raise ValueError(f"image holds {len(data)} bytes, build needs {size['bytes']}")
    consts, thresholds = word_int(data, 1), word_int(data, 2)
    image["base"] = [field(consts, 18 * c, 18, True) for c in range(MAX_CLASSES)]
    image["threshold"] = [field(thresholds, 18 * c, 18, True) for c in range(MAX_CLASSES)]
    image["class_map"] = [field(thresholds, 72 + 2 * s, 2) for s in range(SLOTS)]
    image["crc"] = field(word_int(data, size["words"] - 1), 0, 32)
    image["crc_ok"] = image["crc"] == zlib.crc32(data[:-WORD_BYTES])
    image["lanes"] = np.frombuffer(data, dtype="<u2").reshape(size["words"], LANES)
    image["size"] = size
    return image


def image_bins(image, events):
    """Binary search of the cut rows, step by step as the rows are laid out."""
    lanes = image["lanes"].view(np.int16)
    count, features = events.shape
    bins = np.zeros((count, features), dtype=np.int64)
    for feature in range(features):
        beat, lane = divmod(feature, LANES)
        prefix = np.zeros(count, dtype=np.int64)
        row = image["size"]["cut_base"]
        for step in range(CUT_STEPS):
            cut = lanes[row + beat * (1 << step) + prefix, lane].astype(np.int64)
            prefix = 2 * prefix + (events[:, feature] > cut)
            row += image["size"]["beats"] * (1 << step)
        bins[:, feature] = prefix
    return bins


def image_leaves(image, events):
    """Leaf value and leaf number of every tree for every event, each (events, slots, engines)."""
    lanes = image["lanes"].astype(np.int64)
    size, depth = image["size"], image["depth"]
    features, groups = image["features"], size["groups"]
    bins = image_bins(image, events)
    count, engines = len(events), image["engines"]
    group, lane = np.divmod(np.arange(engines), LANES)
    event_base = (np.arange(count) * features)[:, None]
    leaves = np.zeros((count, SLOTS, engines), dtype=np.int64)
    reached = np.zeros_like(leaves)
    for slot in range(SLOTS):
        node = np.zeros((count, engines), dtype=np.int64)
        for level in range(depth):
            row = (size["node_base"] + groups * SLOTS * ((1 << level) - 1)
                   + group * SLOTS * (1 << level) + slot * (1 << level) + node)
            entry = lanes[row, lane]
            feature, cut = (entry >> 7) & 0x3F, entry & 0x7F
            # A feature index at or above FEATURES reads bin 0.
            value = np.where(feature < features, bins.ravel()[event_base + np.minimum(feature, features - 1)], 0)
            node = 2 * node + (value > cut)
        row = size["leaf_base"] + group * SLOTS * (1 << depth) + slot * (1 << depth) + node
        leaves[:, slot] = (lanes[row, lane] ^ 0x8000) - 0x8000
        reached[:, slot] = node
    return leaves, reached


def image_scores(image, events):
    """Hardware scores (events, 4) and class bits from the image alone."""
    leaves, _ = image_leaves(image, events)
    count = len(events)
    scores = np.tile(np.array(image["base"], dtype=np.int64), (count, 1))
    for slot in range(SLOTS):
        cls = image["class_map"][slot]
        if cls >= image["classes"]:
            continue
        scores[:, cls] = np.clip(scores[:, cls] + leaves[:, slot].sum(axis=1), SCORE_MIN, SCORE_MAX)
    scores[:, image["classes"]:] = 0
    thresholds = np.array(image["threshold"], dtype=np.int64)
    hits = (scores >= thresholds) & (np.arange(MAX_CLASSES) < image["classes"])
    class_bits = (hits * (1 << np.arange(MAX_CLASSES))).sum(axis=1)
    return scores, class_bits


# -----------------------------------------------------------------------------
# Synthetic physics
# -----------------------------------------------------------------------------
def shapes(features):
    """Fixed per-build shapes, shared by the trainer and the event generator."""
    rng = np.random.default_rng([features, 2718])
    mean = rng.uniform(-3000.0, 3000.0, features)
    width = rng.uniform(500.0, 4000.0, features)
    width[6::8] = rng.uniform(9000.0, 15000.0, len(width[6::8]))
    mixing = np.eye(features) + np.tril(rng.normal(0.0, 0.25, (features, features)), -1)
    counts = np.arange(features) % 8 == 7
    rate = rng.uniform(2.0, 8.0, features)
    shift = np.zeros((MAX_CLASSES, features))
    stretch = np.ones((MAX_CLASSES, features))
    for cls in range(MAX_CLASSES):
        chosen = rng.choice(features, max(4, features // 5), replace=False)
        shift[cls, chosen] = rng.choice([-1.0, 1.0], len(chosen)) * rng.uniform(0.5, 1.4, len(chosen))
        stretch[cls, chosen] = rng.uniform(0.6, 1.4, len(chosen))
    return {"mean": mean, "width": width, "mixing": mixing, "counts": counts,
            "rate": rate, "shift": shift, "stretch": stretch}


def sample_events(rng, features, labels):
    """Events for labels -1 (background) or a signal class, clipped to int16."""
    shape = shapes(features)
    labels = np.asarray(labels)
    normal = rng.standard_normal((len(labels), features))
    signal = labels >= 0
    index = np.maximum(labels, 0)
    normal = np.where(signal[:, None], normal * shape["stretch"][index] + shape["shift"][index], normal)
    mixed = normal @ shape["mixing"].T / np.sqrt((shape["mixing"] ** 2).sum(axis=1))
    values = shape["mean"] + shape["width"] * mixed
    rate = np.where(signal[:, None], shape["rate"] * (1.0 + 0.5 * np.abs(shape["shift"][index])), shape["rate"])
    counts = rng.poisson(np.broadcast_to(rate, values.shape))
    values = np.where(shape["counts"], counts, values)
    # Class 1 signal folds one feature pair so that one cut per feature cannot separate it.
    if features >= 4:
        fold = labels == 1
        values[fold, 1] = np.abs(values[fold, 1] - shape["mean"][1]) * np.sign(values[fold, 2] - shape["mean"][2]) + shape["mean"][1]
    return np.clip(np.rint(values), LEAF_MIN, LEAF_MAX).astype(np.int64)


# -----------------------------------------------------------------------------
# Event files
# -----------------------------------------------------------------------------
def read_events(path):
    features, ops, rows = None, [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if number == 1:
                if not text.startswith("# etna-events v1 features="):
                    raise ValueError(f"{path}:1: missing etna-events v1 header")
                features = int(text.split("features=")[1].split()[0])
                continue
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            if len(parts) != features + 1:
                raise ValueError(f"{path}:{number}: {len(parts) - 1} features, expected {features}")
            values = [int(part) for part in parts[1:]]
            if min(values) < LEAF_MIN or max(values) > LEAF_MAX:
                raise ValueError(f"{path}:{number}: feature outside int16")
            ops.append(parts[0])
            rows.append(values)
    if features is None:
        raise ValueError(f"{path}: empty file")
    events = np.array(rows, dtype=np.int64).reshape(len(rows), features)
    return features, ops, events


def op_beats(op, beats):
    """Beats (phase, sof, last) that an op drives in its crossing window."""
    def event(start, sof=True, last=True):
        return [(start + k, sof and k == 0, last and k == beats - 1) for k in range(beats)]

    if op == "ok":
        return event(0)
    if op.startswith("ok") and op[2:].isdigit() and 1 <= int(op[2:]) <= 9:
        start = int(op[2:])
        if start + beats - 1 > 9:
            raise ValueError(f"{op} is not legal with {beats} beats")
        return event(start)
    if op == "gap":
        return [(0 if k == 0 else k + 1, k == 0, k == beats - 1) for k in range(beats)]
    if op == "short":
        return [(k, k == 0, k == beats - 2) for k in range(beats - 1)]
    if op == "long":
        return event(0, last=False) + [(beats, False, True)]
    if op == "late":
        start = PHASES - beats
        return [(start, True, False)] + [(phase, False, False) for phase in range(start + 2, PHASES)]
    if op == "miss":
        return []
    if op == "sofopen":
        return [(0, True, False), (1, False, False)] + [b for b in event(2) if b[0] <= 9]
    if op == "extra":
        return event(0) + [(9, True, True)]
    if op == "stray":
        return [(0, False, False)] + event(1)
    raise ValueError(f"unknown op {op}")


def legal_ops(beats):
    ops = ["ok"] + [f"ok{n}" for n in range(1, 10) if n + beats - 1 <= 9]
    return ops + ["gap", "short", "long", "late", "miss", "sofopen", "extra", "stray"]


def frame(ops, beats):
    """Statuses per crossing, and extra and stray counts, by the framing rules."""
    state, count = "idle", 0
    statuses, extras, strays = [], 0, 0
    for op in ops:
        pattern = {phase: (sof, last) for phase, sof, last in op_beats(op, beats)}
        taken, status = False, STATUS_MISSING
        for phase in range(PHASES):
            if phase in pattern:
                sof, last = pattern[phase]
                if sof and state == "open":
                    status, state = STATUS_SHORT, "idle"
                if sof:
                    if not taken and phase + beats - 1 <= 9:
                        taken, state, count = True, "open", 0
                    else:
                        extras += 1
                        state = "drop"
                elif state == "idle":
                    strays += 1
                    continue
                if state == "open":
                    count += 1
                if last:
                    if state == "open":
                        status = STATUS_VALID if count == beats else STATUS_SHORT
                    state = "idle"
                elif state == "open" and count == beats:
                    status, state = STATUS_LONG, "drop"
        if state == "open":
            status, state = STATUS_LATE, "drop"
        statuses.append(status)
    return statuses, extras, strays


# -----------------------------------------------------------------------------
# Scores file
# -----------------------------------------------------------------------------
def write_scores(path, image, ops, events):
    statuses, extras, strays = frame(ops, image["features"] // LANES)
    statuses = np.array(statuses)
    known = np.where(statuses[:, None] == STATUS_VALID, events, 0)
    scores, class_bits = image_scores(image, known)
    with open(path, "w") as handle:
        handle.write("# etna-scores v1 from the Python image model, RUN set, PRESCALE 1\n")
        for index, (status, bits, row) in enumerate(zip(statuses, class_bits, scores)):
            trig = bits if status == STATUS_VALID else 0
            handle.write(f"{index} {status} {bits:x} {trig:x} " + " ".join(str(s) for s in row) + "\n")
        handle.write(f"# extra {extras} stray {strays}\n")


def main():
    parser = argparse.ArgumentParser(description="Score an event file with the Python image model.")
    parser.add_argument("image")
    parser.add_argument("events")
    parser.add_argument("scores")
    args = parser.parse_args()
    with open(args.image, "rb") as handle:
        image = read_image(handle.read())
    if not image["crc_ok"]:
        sys.exit(f"{args.image}: CRC mismatch")
    features, ops, events = read_events(args.events)
    if features != image["features"]:
        sys.exit(f"{args.events}: {features} features, image has {image['features']}")
    write_scores(args.scores, image, ops, events)


if __name__ == "__main__":
    main()
