#!/usr/bin/env python3
# =============================================================================
# test_tools.py : self-check of the Etna-BDT model tools
# =============================================================================

import argparse
import glob
import json
import os
import subprocess
import sys
import tempfile
import time
import traceback
import zlib

import numpy as np

import etn_model as em
import etn_pack
import etn_train

HERE = os.path.dirname(os.path.abspath(__file__))
BUILDS = [(64, 16, 6, 4), (16, 4, 4, 1), (64, 16, 8, 2), (16, 16, 8, 3), (24, 9, 5, 4),
          (40, 12, 7, 2), (64, 4, 4, 4), (32, 8, 6, 1)]
RESULTS = {"passed": 0, "failed": 0}
PACKED = {}


def packed(model, leaf_value=None):
    key = (id(model), leaf_value)
    if key not in PACKED:
        PACKED[key] = etn_pack.pack(model, leaf_value)
    return PACKED[key]


def check(condition, message):
    if not condition:
        raise AssertionError(message)


def run_test(name, function, *args):
    start = time.perf_counter()
    try:
        function(*args)
    except Exception as error:
        RESULTS["failed"] += 1
        print(f"FAIL {name}: {error}")
        if not isinstance(error, AssertionError):
            traceback.print_exc(limit=3)
        return
    RESULTS["passed"] += 1
    print(f"PASS {name} ({time.perf_counter() - start:.1f} s)")


# -----------------------------------------------------------------------------
# Independent references
# -----------------------------------------------------------------------------
def crc32_table():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (0xEDB88320 if value & 1 else 0)
        table.append(value)
    return table


def crc32_bytes(data, table=crc32_table()):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = (crc >> 8) ^ table[(crc ^ byte) & 0xFF]
    return crc ^ 0xFFFFFFFF


def image_bytes(features, engines, depth):
    beats = features // 8
    groups = -(-engines // 8)
    return 16 * (3 + beats * 127 + groups * 10 * (2 ** depth - 1) + groups * 10 * 2 ** depth + 1)


def walk(node, events, depth, level=0):
    """Float leaf and full-depth leaf number per event by x <= v on the JSON tree."""
    value = np.zeros(len(events))
    number = np.zeros(len(events), dtype=np.int64)

    def visit(node, rows, level, position):
        if not len(rows):
            return
        if "leaf" in node:
            value[rows] = node["leaf"]
            number[rows] = position << (depth - level)
            return
        left = events[rows, node["feature"]] <= node["value"]
        visit(node["left"], rows[left], level + 1, 2 * position)
        visit(node["right"], rows[~left], level + 1, 2 * position + 1)

    visit(node, np.arange(len(events)), 0, 0)
    return value, number


def json_scores(model, events):
    """Integer and float class scores from the JSON trees alone."""
    count, classes, scale = len(events), model["classes"], model["scale"]
    score = np.zeros((count, 4), dtype=np.int64)
    real = np.zeros((count, 4))
    for cls in range(classes):
        score[:, cls] = em.base_int(model["base"][cls], scale)
        real[:, cls] = model["base"][cls]
    for slot in range(em.SLOTS):
        cls = model["class_map"][slot]
        total = np.zeros(count, dtype=np.int64)
        for engine in range(model["engines"]):
            tree = model["trees"][slot * model["engines"] + engine]
            if tree is None:
                continue
            value, _ = walk(tree, events, model["depth"])
            total += em.leaf_int(value, scale)
            real[:, cls] += value
        score[:, cls] = np.clip(score[:, cls] + total, em.SCORE_MIN, em.SCORE_MAX)
    bits = np.zeros(count, dtype=np.int64)
    for cls in range(classes):
        bits |= (score[:, cls] >= em.threshold_int(model["threshold"][cls], scale)).astype(np.int64) << cls
    return score, bits, real


# -----------------------------------------------------------------------------
# Random models
# -----------------------------------------------------------------------------
def random_tree(rng, cuts, depth, level=0):
    stop = level == depth or (level > 0 and rng.random() < 0.15)
    usable = [f for f, c in enumerate(cuts) if c]
    if stop or not usable:
        return {"leaf": float(rng.normal(0.0, 1.0))}
    feature = int(rng.choice(usable))
    return {"feature": feature, "value": int(rng.choice(cuts[feature])),
            "left": random_tree(rng, cuts, depth, level + 1),
            "right": random_tree(rng, cuts, depth, level + 1)}


def random_model(seed, features, engines, depth, classes):
    rng = np.random.default_rng(seed)
    cuts = []
    for feature in range(features):
        size = [0, 1, 127, int(rng.integers(2, 127))][feature % 4]
        values = rng.choice(np.arange(em.LEAF_MIN, em.LEAF_MAX), size, replace=False)
        cuts.append(sorted(int(v) for v in values))
    cuts[5] = [em.LEAF_MIN, -1, 0, 1, em.LEAF_MAX - 1, em.LEAF_MAX]
    trees = [random_tree(rng, cuts, int(rng.integers(0, depth + 1)) if rng.random() < 0.3 else depth)
             for _ in range(em.SLOTS * engines)]
    trees[1] = None
    class_map = [int(c) for c in rng.integers(0, classes, em.SLOTS)]
    peak = max(abs(v) for t in trees if t for v in etn_train.leaves(t))
    return {"format": "etna-model", "version": 1, "features": features, "engines": engines,
            "depth": depth, "classes": classes, "scale": int(30000 / peak / engines), "cuts": cuts,
            "class_map": class_map, "base": [float(rng.normal()) for _ in range(classes)],
            "threshold": [float(rng.normal()) for _ in range(classes)], "trees": trees}


def test_events(rng, model, count=3000):
    features = model["features"]
    uniform = rng.integers(em.LEAF_MIN, em.LEAF_MAX + 1, (count, features))
    ties = uniform.copy()
    for feature, cuts in enumerate(model["cuts"]):
        if cuts:
            ties[:, feature] = np.clip(rng.choice(cuts, count) + rng.choice([0, 0, -1, 1], count),
                                       em.LEAF_MIN, em.LEAF_MAX)
    ties[: count // 20] = rng.choice([em.LEAF_MIN, em.LEAF_MAX, 0], (count // 20, features))
    physics = em.sample_events(rng, features, rng.integers(-1, 4, count))
    return np.concatenate([uniform, ties, physics])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_crc(model):
    check(crc32_bytes(b"123456789") == 0xCBF43926, "reference CRC fails the check value")
    data = packed(model)
    trailer = int.from_bytes(data[-16:], "little")
    check(trailer == zlib.crc32(data[:-16]), "trailer differs from zlib.crc32")
    check(trailer == crc32_bytes(data[:-16]), "trailer differs from the table CRC")
    check(trailer >> 32 == 0, "trailer bits above 31 not zero")


def test_length():
    check(image_bytes(64, 16, 6) == 56960, "formula misses the default 56960 bytes")
    for index, build in enumerate(BUILDS):
        data = etn_pack.pack(random_model(index, *build))
        header = int.from_bytes(data[:16], "little")
        check(len(data) == image_bytes(*build[:3]), f"build {build}: {len(data)} bytes")
        check((header >> 80) & 0xFFFFFFFF == len(data), f"build {build}: LENGTH field")


def test_header(model):
    data = packed(model)
    image = em.read_image(data)
    for key in ("features", "engines", "depth", "classes", "class_map"):
        check(image[key] == model[key], f"{key} decodes as {image[key]}")
    check(image["magic"] == em.MAGIC and image["version"] == 1, "magic or version")
    check(image["trees"] == sum(t is not None for t in model["trees"]), "TREES field")
    check(data[:4] == b"ETNA", "magic bytes are not ETNA in memory order")
    check(int.from_bytes(data[:16], "little") >> 112 == 0, "reserved header bits")
    for cls in range(4):
        base = em.base_int(model["base"][cls], model["scale"]) if cls < model["classes"] else 0
        threshold = em.threshold_int(model["threshold"][cls], model["scale"]) if cls < model["classes"] else 0
        check(image["base"][cls] == base, f"base {cls}")
        check(image["threshold"][cls] == threshold, f"threshold {cls}")
    check(int.from_bytes(data[16:32], "little") >> 72 == 0, "word 1 bits above 71")
    check(int.from_bytes(data[32:48], "little") >> 92 == 0, "word 2 bits above 91")


def test_bins(model):
    image = em.read_image(packed(model))
    values = np.arange(em.LEAF_MIN, em.LEAF_MAX + 1)
    events = np.repeat(values[:, None], model["features"], axis=1)
    bins = em.image_bins(image, events)
    for feature, cuts in enumerate(model["cuts"]):
        expected = np.searchsorted(np.array(cuts, dtype=np.int64), values, side="left")
        check(np.array_equal(bins[:, feature], expected), f"feature {feature} bins differ")


def test_paths(model, seed, exact):
    """Every tree reaches the same leaf in the image as the float walk of the JSON."""
    events = test_events(np.random.default_rng(seed), model)
    image = em.read_image(packed(model))
    leaves, reached = em.image_leaves(image, events)
    for index, tree in enumerate(model["trees"]):
        slot, engine = divmod(index, model["engines"])
        if tree is None:
            check(not leaves[:, slot, engine].any(), f"unused tree {index} has a nonzero leaf")
            continue
        value, number = walk(tree, events, model["depth"])
        bad = np.flatnonzero(number != reached[:, slot, engine])
        if len(bad):
            raise AssertionError(f"tree {index}: {len(bad)} events take another path, first {events[bad[0]].tolist()}")
        check(np.array_equal(leaves[:, slot, engine], em.leaf_int(value, model["scale"])),
              f"tree {index}: leaf values differ")
    scores, bits = em.image_scores(image, events)
    expected, expected_bits, real = json_scores(model, events)
    check(np.array_equal(scores, expected), "class scores differ")
    check(np.array_equal(bits, expected_bits), "class bits differ")
    if not exact:
        return
    limit = 0.5 * sum(t is not None for t in model["trees"]) + 0.5
    error = np.abs(expected[:, :model["classes"]] - real[:, :model["classes"]] * model["scale"])
    check(error.max() <= limit, f"quantization error {error.max():.2f} above {limit}")


def test_padding(model):
    depths = [em.tree_depth(t) for t in model["trees"] if t is not None]
    check(min(depths) < model["depth"], "no tree shallower than DEPTH")
    check(0 in depths, "no single-leaf tree")
    nodes, leaves = etn_pack.tree_tables(model)
    index = depths.index(0)
    tree_slot, tree_engine = divmod([i for i, t in enumerate(model["trees"]) if t is not None][index],
                                    model["engines"])
    for level in range(model["depth"]):
        check(np.all(nodes[level][tree_slot, tree_engine] == 127), "padding node is not feature 0, cut 127")
    check(len(set(leaves[tree_slot, tree_engine])) == 1, "padded leaves differ")


def test_full_scale(model):
    events = np.zeros((4, model["features"]), dtype=np.int64)
    for value, bound in ((em.LEAF_MAX, em.SCORE_MAX), (em.LEAF_MIN, em.SCORE_MIN)):
        image = em.read_image(packed(model, value))
        check(image["crc_ok"], "full-scale image CRC")
        scores, _ = em.image_scores(image, events)
        for cls in range(model["classes"]):
            expected = bound if cls in model["class_map"] else image["base"][cls]
            check(np.all(scores[:, cls] == expected), f"class {cls} does not saturate at {bound}")


def test_corrupt(model):
    data = packed(model)
    check(em.read_image(data)["crc_ok"], "clean image fails its CRC")
    bad = em.read_image(etn_pack.corrupt(data, "crc"))
    check(not bad["crc_ok"], "CRC corruption not detected")
    bad = em.read_image(etn_pack.corrupt(data, "magic"))
    check(bad["magic"] != em.MAGIC and bad["crc_ok"], "magic corruption")
    bad = em.read_image(etn_pack.corrupt(data, "length"))
    check(bad["length"] == len(data) + 16 and bad["crc_ok"], "length corruption")
    bad = em.read_image(etn_pack.corrupt(data, "trees"))
    check(bad["trees"] == 10 * model["engines"] + 1 and bad["crc_ok"], "trees corruption")


def test_quantize():
    check(list(em.round_away([2.5, -2.5, 0.49, -0.5, 1.5])) == [3, -3, 0, -1, 2], "round half away")
    check(list(em.leaf_int([40000.0, -40000.0], 1)) == [32767, -32768], "leaf clamp")
    check(em.threshold_int(1.001, 100) == 101 and em.threshold_int(-1.009, 100) == -100, "threshold ceil")
    check(em.base_int(-0.025, 100) == -3, "base rounding")


# Status per op and BEATS as read from the framing rules, written out by hand.
FRAMING = {
    "ok": {b: 0 for b in range(2, 9)},
    "gap": {b: 0 for b in range(2, 9)},
    "short": {b: 1 for b in range(2, 9)},
    "long": {b: 2 for b in range(2, 9)},
    "late": {b: 3 for b in range(2, 9)},
    "miss": {b: 4 for b in range(2, 9)},
    "sofopen": {2: 2, 3: 1, 4: 1, 5: 1, 6: 1, 7: 1, 8: 1},
    "extra": {b: 0 for b in range(2, 9)},
    "stray": {b: 0 for b in range(2, 9)},
    "ok2": {b: 0 for b in range(2, 9)},
}


def test_framing():
    for op, table in FRAMING.items():
        for beats, status in table.items():
            got, _, _ = em.frame(["ok", op, "ok"], beats)
            check(got == [0, status, 0], f"{op} at {beats} beats gives {got}")
    for beats in range(2, 9):
        check(f"ok{10 - beats}" in em.legal_ops(beats), f"ok{10 - beats} not legal at {beats} beats")
        check(f"ok{11 - beats}" not in em.legal_ops(beats), f"ok{11 - beats} legal at {beats} beats")
    _, extras, strays = em.frame(["extra", "stray", "ok"], 8)
    check((extras, strays) == (1, 1), f"extra {extras} stray {strays}")
    _, _, strays = em.frame(["late", "stray"], 8)
    check(strays == 0, "beat after a late event counted as stray, expected dropped")


def test_ort(model_path, work):
    events_path = os.path.join(work, "ort.evt")
    image_path = os.path.join(work, "ort.img")
    tool = lambda name: os.path.join(HERE, name)
    subprocess.run([sys.executable, tool("etn_events.py"), "--features", "16", "--count", "3000",
                    "--kind", "mix", "--inject", "0.2", "--ties", model_path, "--seed", "5",
                    "--out", events_path], check=True)
    subprocess.run([sys.executable, tool("etn_pack.py"), model_path, image_path], check=True)
    scores_path = os.path.join(work, "ort.scores")
    subprocess.run([sys.executable, tool("etn_model.py"), image_path, events_path, scores_path], check=True)

    def ort(scores):
        return subprocess.run([sys.executable, tool("ort_check.py"), model_path, events_path, scores],
                              capture_output=True, text=True)

    result = ort(scores_path)
    check(result.returncode == 0, "ort_check fails on Python image scores:\n" + result.stdout + result.stderr)
    check("skipped" in result.stdout and "skipped 0" not in result.stdout, "no skipped crossing reported")

    lines = open(scores_path).read().splitlines()
    first = next(i for i, line in enumerate(lines) if not line.startswith("#") and line.split()[1] == "0")
    cases = {}
    parts = lines[first].split()
    parts[4] = str(int(parts[4]) + 100)
    cases["score off by 100"] = lines[:first] + [" ".join(parts)] + lines[first + 1:]
    cases["empty"] = []
    cases["garbage"] = lines[:first] + ["0 0 zz 0 1 2 3 4"] + lines[first + 1:]
    cases["short"] = lines[:-5]
    for name, text in cases.items():
        path = os.path.join(work, "bad.scores")
        with open(path, "w") as handle:
            handle.write("\n".join(text) + ("\n" if text else ""))
        check(ort(path).returncode != 0, f"ort_check passes a scores file with {name}")


def test_onnx_float(model):
    import ort_check
    events = test_events(np.random.default_rng(9), model, 1000)
    _, _, real = json_scores(model, events)
    onnx = ort_check.onnx_scores(model, events)
    error = np.abs(onnx - real[:, :model["classes"]]).max()
    check(error < 1e-3, f"onnxruntime and JSON walk differ by {error}")


def test_training(work):
    paths = []
    for run in range(2):
        path = os.path.join(work, f"train{run}.json")
        subprocess.run([sys.executable, os.path.join(HERE, "etn_train.py"), "--features", "16", "--engines", "4",
                        "--depth", "4", "--classes", "2", "--seed", "3", "--events-per-class", "800",
                        "--out", path], check=True)
        paths.append(path)
    check(open(paths[0]).read() == open(paths[1]).read(), "training is not deterministic")
    model = em.load_model(paths[0])
    check(all(len(c) <= 127 for c in model["cuts"]), "more than 127 cuts")
    return paths[0]


def main():
    parser = argparse.ArgumentParser(description="Self-check of the model tools.")
    parser.add_argument("--cases", help="folder of generated models (*.json) to check as well")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as work:
        run_test("quantize", test_quantize)
        run_test("framing", test_framing)
        run_test("image length", test_length)
        trained = None
        try:
            trained = test_training(work)
            RESULTS["passed"] += 1
            print("PASS training")
        except Exception as error:
            RESULTS["failed"] += 1
            print(f"FAIL training: {error}")

        models = [(f"random {b}", random_model(100 + i, *b)) for i, b in enumerate(BUILDS)]
        if trained:
            models.append(("trained 16/4/4/2", em.load_model(trained)))
        if args.cases:
            found = sorted(glob.glob(os.path.join(args.cases, "*.json")))
            if not found:
                run_test(f"cases in {args.cases}", check, False, "no model JSON found")
            models += [(os.path.basename(p), em.load_model(p)) for p in found]

        for index, (name, model) in enumerate(models):
            run_test(f"crc {name}", test_crc, model)
            run_test(f"header {name}", test_header, model)
            run_test(f"bins {name}", test_bins, model)
            # Random models may saturate, so only trained models are held to the rounding bound.
            run_test(f"paths {name}", test_paths, model, index, not name.startswith("random"))
            run_test(f"full scale {name}", test_full_scale, model)
            run_test(f"corrupt {name}", test_corrupt, model)
            if not name.startswith("random"):
                run_test(f"padding {name}", test_padding, model)
            run_test(f"onnx float {name}", test_onnx_float, model)
        if trained:
            run_test("ort_check", test_ort, trained, work)
        else:
            run_test("ort_check", check, False, "no trained model to check with")

    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    sys.exit(1 if RESULTS["failed"] else 0)


if __name__ == "__main__":
    main()
