#!/usr/bin/env python3
# =============================================================================
# etn_events.py : Etna-BDT event file generator
# =============================================================================

import argparse
import sys

import numpy as np

import etn_model as em


def draw_labels(rng, kind, count, classes, signal_fraction):
    if kind == "bkg":
        return np.full(count, -1)
    signal = rng.integers(0, classes, count)
    if kind == "sig":
        return signal
    return np.where(rng.random(count) < signal_fraction, signal, -1)


def add_ties(rng, events, model, fraction):
    """Replace a fraction of the values by cuts, cut neighbours and int16 limits."""
    count, features = events.shape
    for feature in range(features):
        cuts = np.array(model["cuts"][feature], dtype=np.int64)
        chosen = np.flatnonzero(rng.random(count) < fraction)
        if not len(cuts) or not len(chosen):
            continue
        picks = cuts[rng.integers(0, len(cuts), len(chosen))]
        # Mostly exact ties, some one LSB either side, some at the int16 limits.
        offset = rng.choice([0, 0, 0, -1, 1], len(chosen))
        values = np.clip(picks + offset, em.LEAF_MIN, em.LEAF_MAX)
        limits = rng.random(len(chosen)) < 0.05
        values[limits] = rng.choice([em.LEAF_MIN, em.LEAF_MAX], limits.sum())
        events[chosen, feature] = values
    return events


def draw_ops(rng, count, beats, rate, ops):
    if ops and rate is None:
        return [ops[index % len(ops)] for index in range(count)]
    choices = ops or [op for op in em.legal_ops(beats) if op != "ok"]
    broken = rng.random(count) < (rate or 0.0)
    picks = rng.integers(0, len(choices), count)
    return [choices[pick] if bad else "ok" for bad, pick in zip(broken, picks)]


def main():
    parser = argparse.ArgumentParser(description="Write an Etna-BDT event file.")
    parser.add_argument("--features", type=int, default=64)
    parser.add_argument("--classes", type=int, default=4, help="signal classes to draw from")
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["bkg", "sig", "mix"], default="bkg")
    parser.add_argument("--signal-fraction", type=float, default=0.2, help="signal share of a mix")
    parser.add_argument("--inject", type=float, help="fraction of crossings with another op than ok")
    parser.add_argument("--ops", help="comma list of ops to inject, or to take in turn without --inject")
    parser.add_argument("--ties", metavar="MODEL", help="set some features equal to cuts of MODEL")
    parser.add_argument("--tie-fraction", type=float, default=0.3)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    beats = args.features // em.LANES
    try:
        em.check_build(args.features, 4, 4, args.classes)
    except ValueError as error:
        sys.exit(f"etn_events: {error}")
    ops = args.ops.split(",") if args.ops else []
    for op in ops:
        if op not in em.legal_ops(beats):
            sys.exit(f"etn_events: op {op} is not legal with {beats} beats")

    rng = np.random.default_rng(args.seed)
    labels = draw_labels(rng, args.kind, args.count, args.classes, args.signal_fraction)
    events = em.sample_events(rng, args.features, labels)
    if args.ties:
        model = em.load_model(args.ties)
        if model["features"] != args.features:
            sys.exit(f"etn_events: {args.ties} has {model['features']} features")
        events = add_ties(rng, events, model, args.tie_fraction)
    crossing_ops = draw_ops(rng, args.count, beats, args.inject, ops)

    with open(args.out, "w") as handle:
        handle.write(f"# etna-events v1 features={args.features}\n")
        handle.write(f"# kind {args.kind} seed {args.seed} count {args.count}\n")
        for op, row in zip(crossing_ops, events):
            handle.write(op + " " + " ".join(str(v) for v in row) + "\n")


if __name__ == "__main__":
    main()
