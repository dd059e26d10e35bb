#!/usr/bin/env python3
# =============================================================================
# etn_train.py : gradient-boosted tree trainer for Etna-BDT models
# =============================================================================
"""Train an Etna-BDT model on synthetic events and write it as model JSON.

The model JSON is one object with these members:

  format, version   "etna-model" and 1
  features, engines, depth, classes
                    the build parameters the model is made for
  scale             integer score LSBs per float unit
  cuts              one sorted list of distinct int16 cut values per feature,
                    at most 127 values each
  class_map         class of each of the 10 slots
  base, threshold   float base score and float threshold per class
  seed              training seed, for the record
  trees             10 x engines entries in slot-major order, tree
                    t = s x engines + e being tree e of slot s and belonging to
                    class class_map[s]; null marks an unused tree

A tree node is {"feature": f, "value": v, "left": node, "right": node} and
goes left when x[f] <= v, where v is one of the cuts of feature f. A leaf is
{"leaf": x} with a float value. No path is longer than depth nodes.

The packer turns a leaf into round-half-away-from-zero(x * scale) and a base
score likewise, and a threshold into ceil(t * scale), so that an integer score
s satisfies s >= ceil(t * scale) exactly when s >= t * scale. The scale is the
largest integer for which every leaf fits int16 and no class sum can leave the
18-bit range on any path, rounding included.
"""

import argparse
import json
import math

import numpy as np

import etn_model as em

BINS = 128


# -----------------------------------------------------------------------------
# Data and cuts
# -----------------------------------------------------------------------------
def make_cuts(values):
    """At most 127 distinct cuts per feature from quantiles of the data."""
    levels = (np.arange(em.CUTS) + 0.5) / em.CUTS
    cuts = []
    for column in values.T:
        chosen = np.unique(np.quantile(column, levels, method="lower").astype(np.int64))
        # A cut at the int16 maximum cannot send any value right.
        cuts.append(chosen[chosen < em.LEAF_MAX])
    return cuts


def class_slots(classes):
    quota = [em.SLOTS // classes + (cls < em.SLOTS % classes) for cls in range(classes)]
    class_map, left, cls = [], list(quota), 0
    while len(class_map) < em.SLOTS:
        if left[cls]:
            class_map.append(cls)
            left[cls] -= 1
        cls = (cls + 1) % classes
    return class_map


# -----------------------------------------------------------------------------
# Tree growth
# -----------------------------------------------------------------------------
def histograms(picked, grad, hess, rows, node_rows, nodes):
    """Gradient and hessian sums per (node, feature, bin) over the given rows."""
    features = picked.shape[1]
    offsets = np.arange(features) * BINS
    key = ((node_rows * features * BINS)[:, None] + offsets[None, :] + picked[rows]).ravel()
    size = nodes * features * BINS
    g = np.bincount(key, np.repeat(grad[rows], features), size)
    h = np.bincount(key, np.repeat(hess[rows], features), size)
    return g.reshape(nodes, features, BINS), h.reshape(nodes, features, BINS)


def grow(bins, grad, hess, sample, ncuts, max_depth, columns, opts):
    """Grow one tree level by level, return (splits, leaf values, row leaves)."""
    count, features = bins.shape
    picked = bins[:, columns]
    valid = np.arange(BINS)[None, :] < ncuts[columns][:, None]
    position = np.zeros(count, dtype=np.int64)
    settled = np.full(count, -1, dtype=np.int64)
    open_nodes = [0]
    splits, values, parent = {}, {}, {}
    lam, eta = opts.l2, opts.rate

    for level in range(max_depth + 1):
        live = position >= 0
        local = np.full(1 << level, -1, dtype=np.int64)
        local[open_nodes] = np.arange(len(open_nodes))
        rows = np.flatnonzero(live & sample)
        node_rows = local[position[rows]]
        totals_g = np.bincount(node_rows, grad[rows], len(open_nodes))
        totals_h = np.bincount(node_rows, hess[rows], len(open_nodes))
        best = [None] * len(open_nodes)
        hist = {}
        if level < max_depth:
            # Sum only the smaller child of each pair and take its sibling from the parent.
            members = np.bincount(node_rows, minlength=len(open_nodes))
            direct = [0] if level == 0 else [
                node if members[local[node]] <= members[local[node + 1]] else node + 1
                for node in open_nodes[::2]]
            pick = np.full(1 << level, -1, dtype=np.int64)
            pick[direct] = np.arange(len(direct))
            chosen = pick[position[rows]] >= 0
            g, h = histograms(picked, grad, hess, rows[chosen], pick[position[rows[chosen]]], len(direct))
            for index, node in enumerate(direct):
                hist[node] = (g[index], h[index])
                if level:
                    parent_g, parent_h = parent[node >> 1]
                    hist[node ^ 1] = (parent_g - g[index], parent_h - h[index])
            node_g = np.stack([hist[node][0] for node in open_nodes])
            node_h = np.stack([hist[node][1] for node in open_nodes])
            left_g = np.cumsum(node_g, axis=2, dtype=np.float32)
            left_h = np.cumsum(node_h, axis=2, dtype=np.float32)
            right_g = totals_g[:, None, None].astype(np.float32) - left_g
            right_h = totals_h[:, None, None].astype(np.float32) - left_h
            gain = np.square(left_g) / (left_h + lam) + np.square(right_g) / (right_h + lam)
            allowed = valid[None] & (np.minimum(left_h, right_h) >= opts.min_hess)
            gain[~allowed] = -np.inf
            gain = gain.reshape(len(open_nodes), -1) - (totals_g ** 2 / (totals_h + lam))[:, None]
            top = gain.argmax(axis=1)
            for index, node in enumerate(open_nodes):
                if gain[index, top[index]] > opts.min_gain:
                    column, cut = divmod(int(top[index]), BINS)
                    best[index] = (int(columns[column]), cut)

        next_nodes, parent = [], {}
        split_feature = np.full(1 << level, -1, dtype=np.int64)
        split_cut = np.zeros(1 << level, dtype=np.int64)
        leaf_id = np.full(1 << level, -1, dtype=np.int64)
        for index, node in enumerate(open_nodes):
            if best[index] is None:
                values[(level, node)] = -eta * totals_g[index] / (totals_h[index] + lam)
                leaf_id[node] = len(values) - 1
                continue
            split_feature[node], split_cut[node] = best[index]
            splits[(level, node)] = best[index]
            next_nodes += [2 * node, 2 * node + 1]
            parent[node] = hist[node]
        rows = np.flatnonzero(live)
        node = position[rows]
        feature = split_feature[node]
        settled[rows] = np.where(feature < 0, leaf_id[node], -1)
        right = bins.ravel()[rows * features + np.maximum(feature, 0)] > split_cut[node]
        position[rows] = np.where(feature < 0, -1, 2 * node + right)
        open_nodes = next_nodes
        if not open_nodes:
            break
    row_values = np.array(list(values.values()))[settled]
    return splits, values, row_values


def nested(splits, values, cuts, level=0, node=0):
    if (level, node) in values:
        return {"leaf": float(f"{values[(level, node)]:.7g}")}
    feature, cut = splits[(level, node)]
    return {"feature": int(feature), "value": int(cuts[feature][cut]),
            "left": nested(splits, values, cuts, level + 1, 2 * node),
            "right": nested(splits, values, cuts, level + 1, 2 * node + 1)}


def depth_limit(index, depth):
    """A few trees per class are held shallow so that padding always occurs."""
    return {2: 0, 5: 1, 9: depth - 2, 13: depth - 1}.get(index, depth)


# -----------------------------------------------------------------------------
# Boosting
# -----------------------------------------------------------------------------
def train(opts):
    features, engines, depth, classes = opts.features, opts.engines, opts.depth, opts.classes
    em.check_build(features, engines, depth, classes)
    rng = np.random.default_rng(opts.seed)

    # Held-out background rows are routed through every tree but never fitted,
    # and set the thresholds so that the background rate is not overfitted.
    labels = np.repeat(np.arange(-1, classes), opts.events_per_class)
    held = np.full(2 * opts.events_per_class, -1)
    values = em.sample_events(rng, features, np.concatenate([labels, held]))
    fitted = np.arange(len(values)) < len(labels)
    labels = np.concatenate([labels, held])
    cuts = make_cuts(values[fitted])
    ncuts = np.array([len(c) for c in cuts])
    bins = np.stack([np.searchsorted(c, values[:, f], side="left") for f, c in enumerate(cuts)], axis=1).astype(np.uint8)

    class_map = class_slots(classes)
    trees = [None] * (em.SLOTS * engines)
    base, threshold, bounds = [], [], []
    background = ~fitted
    for cls in range(classes):
        target = (labels == cls).astype(np.float64)
        prior = target[fitted].mean()
        base.append(math.log(prior / (1.0 - prior)))
        score = np.full(len(labels), base[-1])
        bound = abs(base[-1])
        slots = [slot for slot in range(em.SLOTS) if class_map[slot] == cls]
        for index in range(len(slots) * engines):
            prob = 1.0 / (1.0 + np.exp(-score))
            grad, hess = prob - target, np.maximum(prob * (1.0 - prob), 1e-6)
            sample = (rng.random(len(labels)) < opts.subsample) & fitted
            columns = np.sort(rng.choice(features, max(2, round(features * opts.colsample)), replace=False))
            splits, leaf_values, row_values = grow(bins, grad, hess, sample, ncuts,
                                                   depth_limit(index, depth), columns, opts)
            tree = nested(splits, leaf_values, cuts)
            slot = slots[index // engines]
            trees[slot * engines + index % engines] = tree
            score += row_values
            bound += max(abs(v) for v in leaf_values.values())
        threshold.append(float(f"{np.quantile(score[background], 1.0 - opts.bkg_rate):.7g}"))
        bounds.append((bound, len(slots) * engines))

    leaf_peak = max(abs(leaf) for tree in trees if tree for leaf in leaves(tree))
    scale = math.floor(em.LEAF_MAX / leaf_peak)
    for bound, count in bounds:
        scale = min(scale, math.floor((em.SCORE_MAX - 0.5 * (count + 1) - 1) / bound))
    if scale < 1:
        raise SystemExit("etn_train: leaves too large for an integer scale")

    if opts.trees is not None:
        for index in range(opts.trees, len(trees)):
            trees[index] = None

    return {"format": "etna-model", "version": 1,
            "features": features, "engines": engines, "depth": depth, "classes": classes,
            "scale": scale, "seed": opts.seed,
            "cuts": [[int(v) for v in c] for c in cuts],
            "class_map": class_map,
            "base": [float(f"{b:.7g}") for b in base], "threshold": threshold,
            "trees": trees}


def leaves(node):
    if "leaf" in node:
        yield node["leaf"]
    else:
        yield from leaves(node["left"])
        yield from leaves(node["right"])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--features", type=int, default=64)
    parser.add_argument("--engines", type=int, default=16)
    parser.add_argument("--depth", type=int, default=6)
    parser.add_argument("--classes", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events-per-class", type=int, default=2000)
    parser.add_argument("--trees", type=int, help="keep trees 0..N-1 in slot-major order, the rest unused")
    parser.add_argument("--rate", type=float, default=0.3, help="learning rate")
    parser.add_argument("--l2", type=float, default=1.0)
    parser.add_argument("--min-hess", type=float, default=2.0)
    parser.add_argument("--min-gain", type=float, default=0.05)
    parser.add_argument("--subsample", type=float, default=0.5, help="event fraction per tree")
    parser.add_argument("--colsample", type=float, default=0.5, help="feature fraction per tree")
    parser.add_argument("--bkg-rate", type=float, default=0.01, help="background fraction above threshold")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    model = train(opts)
    em.check_model(model)
    with open(opts.out, "w") as handle:
        json.dump(model, handle, separators=(",", ":"))
        handle.write("\n")


if __name__ == "__main__":
    main()
