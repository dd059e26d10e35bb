#!/usr/bin/env python3
# =============================================================================
# ort_check.py : hardware scores against an onnxruntime float model
# =============================================================================

import argparse
import sys

import numpy as np

import etn_model as em

MAX_ERROR_LSB = 80.0
MIN_AGREEMENT = 99.5


# -----------------------------------------------------------------------------
# ONNX graph
# -----------------------------------------------------------------------------
def add_tree(tree, tree_id, target, nodes, targets):
    """Append one tree in preorder, with node ids counted from 0 within the tree."""
    def visit(node):
        node_id = len(nodes["nodes_nodeids"]) - start
        nodes["nodes_treeids"].append(tree_id)
        nodes["nodes_nodeids"].append(node_id)
        if "leaf" in node:
            for key, value in (("nodes_featureids", 0), ("nodes_values", 0.0), ("nodes_modes", "LEAF"),
                               ("nodes_truenodeids", 0), ("nodes_falsenodeids", 0)):
                nodes[key].append(value)
            targets["target_treeids"].append(tree_id)
            targets["target_nodeids"].append(node_id)
            targets["target_ids"].append(target)
            targets["target_weights"].append(float(node["leaf"]))
            return node_id
        nodes["nodes_featureids"].append(node["feature"])
        nodes["nodes_values"].append(float(node["value"]))
        nodes["nodes_modes"].append("BRANCH_LEQ")
        entry = len(nodes["nodes_truenodeids"])
        nodes["nodes_truenodeids"].append(0)
        nodes["nodes_falsenodeids"].append(0)
        nodes["nodes_truenodeids"][entry] = visit(node["left"])
        nodes["nodes_falsenodeids"][entry] = visit(node["right"])
        return node_id

    start = len(nodes["nodes_nodeids"])
    visit(tree)


def build_graph(model):
    from onnx import TensorProto, helper

    nodes = {key: [] for key in ("nodes_treeids", "nodes_nodeids", "nodes_featureids", "nodes_values",
                                 "nodes_modes", "nodes_truenodeids", "nodes_falsenodeids")}
    targets = {key: [] for key in ("target_treeids", "target_nodeids", "target_ids", "target_weights")}
    for index, tree in enumerate(model["trees"]):
        if tree is not None:
            add_tree(tree, index, em.tree_class(model, index), nodes, targets)
    # onnxruntime reports 0 instead of the base value for a target that no tree
    # feeds, so such a class gets one single-leaf tree of value 0.
    fed = {em.tree_class(model, i) for i, tree in enumerate(model["trees"]) if tree is not None}
    for cls in sorted(set(range(model["classes"])) - fed):
        add_tree({"leaf": 0.0}, len(model["trees"]) + cls, cls, nodes, targets)
    nodes["nodes_missing_value_tracks_true"] = [0] * len(nodes["nodes_nodeids"])

    ensemble = helper.make_node(
        "TreeEnsembleRegressor", ["features"], ["scores"], domain="ai.onnx.ml",
        n_targets=model["classes"], aggregate_function="SUM", post_transform="NONE",
        base_values=[float(b) for b in model["base"]], **nodes, **targets)
    graph = helper.make_graph(
        [ensemble], "etna_bdt",
        [helper.make_tensor_value_info("features", TensorProto.FLOAT, [None, model["features"]])],
        [helper.make_tensor_value_info("scores", TensorProto.FLOAT, [None, model["classes"]])])
    onnx_model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17),
                                                          helper.make_opsetid("ai.onnx.ml", 3)])
    # Pin the IR version so that older onnxruntime releases still open the graph.
    onnx_model.ir_version = 8
    return onnx_model


def onnx_scores(model, events):
    import onnx
    import onnxruntime

    graph = build_graph(model)
    onnx.checker.check_model(graph)
    session = onnxruntime.InferenceSession(graph.SerializeToString(), providers=["CPUExecutionProvider"])
    return session.run(None, {"features": events.astype(np.float32)})[0].astype(np.float64)


# -----------------------------------------------------------------------------
# Scores file
# -----------------------------------------------------------------------------
def read_scores(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            if len(parts) != 8:
                raise ValueError(f"{path}:{number}: {len(parts)} fields, expected 8")
            try:
                rows.append([int(parts[0]), int(parts[1]), int(parts[2], 16), int(parts[3], 16)]
                            + [int(part) for part in parts[4:]])
            except ValueError:
                raise ValueError(f"{path}:{number}: cannot parse '{text}'") from None
    if not rows:
        raise ValueError(f"{path}: no score lines")
    table = np.array(rows, dtype=np.int64)
    if np.any((table[:, 1] < 0) | (table[:, 1] > 5)) or np.any((table[:, 2:4] < 0) | (table[:, 2:4] > 15)):
        raise ValueError(f"{path}: status outside 0..5 or class/trigger bits outside 0..f")
    if np.any((table[:, 4:] < em.SCORE_MIN) | (table[:, 4:] > em.SCORE_MAX)):
        raise ValueError(f"{path}: score outside the 18-bit range")
    return table


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
def compare(model, events, scores):
    classes, scale = model["classes"], model["scale"]
    if len(scores) != len(events):
        raise ValueError(f"{len(scores)} score lines for {len(events)} crossings")
    if np.any(scores[:, 0] != np.arange(len(events))):
        raise ValueError("score line indices are not 0, 1, 2, ... in crossing order")

    valid = scores[:, 1] == em.STATUS_VALID
    skipped = int((~valid).sum())
    print(f"crossings {len(events)}, valid {int(valid.sum())}, skipped {skipped} (status not valid)")
    if not valid.any():
        print("FAIL no valid crossing to compare")
        return False

    hw = scores[valid, 4:8]
    hw_bits = scores[valid, 2]
    reference = onnx_scores(model, events[valid])
    index = np.flatnonzero(valid)
    passed = True

    print(f"{'class':>5} {'max_lsb':>9} {'mean_lsb':>9} {'agree_%':>9} {'disagree':>8}")
    for cls in range(classes):
        error = np.abs(hw[:, cls] - reference[:, cls] * scale)
        hw_hit = (hw_bits >> cls) & 1 == 1
        ref_hit = reference[:, cls] >= model["threshold"][cls]
        agree = 100.0 * np.mean(hw_hit == ref_hit)
        print(f"{cls:>5} {error.max():>9.2f} {error.mean():>9.3f} {agree:>9.3f} {int((hw_hit != ref_hit).sum()):>8}")
        for row in np.flatnonzero(hw_hit != ref_hit):
            print(f"  disagree index {index[row]} class {cls} hw {hw[row, cls]} "
                  f"onnx {reference[row, cls]:.6f} ({reference[row, cls] * scale:.1f} LSB) "
                  f"threshold {model['threshold'][cls]}")
        if error.max() > MAX_ERROR_LSB or agree < MIN_AGREEMENT:
            passed = False

    # Classes at or above CLASSES report score 0 and a clear class bit.
    unused = np.any(hw[:, classes:] != 0, axis=1) | (hw_bits >> classes != 0)
    if unused.any():
        print(f"FAIL {int(unused.sum())} crossings with a score or class bit above CLASSES")
        passed = False
    return passed


def main():
    parser = argparse.ArgumentParser(description="Compare hardware scores with onnxruntime.")
    parser.add_argument("model")
    parser.add_argument("events")
    parser.add_argument("scores")
    args = parser.parse_args()

    try:
        model = em.load_model(args.model)
        features, _, events = em.read_events(args.events)
        if not len(events):
            raise ValueError(f"{args.events}: no crossings")
        if features != model["features"]:
            raise ValueError(f"{args.events}: {features} features, model has {model['features']}")
        scores = read_scores(args.scores)
        passed = compare(model, events, scores)
    except (OSError, ValueError, KeyError, ImportError) as error:
        print(f"FAIL {error}")
        sys.exit(2)
    print(f"limits: error <= {MAX_ERROR_LSB:g} LSB, agreement >= {MIN_AGREEMENT:g} %")
    print("PASS" if passed else "FAIL")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
