#!/usr/bin/env python3
"""Test LDPC codes for the decoder, encoder and top-level tests."""

import argparse
import os
import random
import sys

Z = 384
EDGE_MAX = 512
LAYER_EDGE_MAX = 64

# Code set: name, nb, mb, pshift, prow, seed, good order
CODES = [
    ("code_4k", 96, 8, 97, 4, 4096, True),
    ("code_4k_bad", 96, 8, 97, 4, 4096, False),
    ("code_512", 16, 4, 141, 1, 512, True),
    ("code_512_bad", 16, 4, 141, 1, 512, False),
    ("code_512_nb14", 14, 3, 141, 1, 514, True),
    ("code_mtr", 20, 4, 59, 2, 5464, True),
]

# Codes that leave systematic columns in no check row: name, code set entry
# they are cut from, and the columns whose edges are removed from every layer
UNCOVERED_CODES = [
    ("code_512_nb14_uncovered", "code_512_nb14", [0]),
]


def cyclic_adjacent(a, b, mb):
    return (a - b) % mb in (1, mb - 1)


def row_sets(mb, count, rng):
    """Pick a weight-3 row set for each systematic column.

    Sets with no two cyclically adjacent rows are used where they exist, so
    only the parity part links neighbouring layers. Rotations of one base set
    are dealt out evenly so that every layer gets the same systematic degree.
    """
    triples = [(a, b, c) for a in range(mb) for b in range(a + 1, mb)
               for c in range(b + 1, mb)]
    apart = [t for t in triples
             if not any(cyclic_adjacent(x, y, mb)
                        for x in t for y in t if x < y)]
    pool = apart if apart else triples

    # Deal rotation classes so that row degrees stay balanced
    classes = {}
    for t in pool:
        key = min(tuple(sorted((x + k) % mb for x in t)) for k in range(mb))
        classes.setdefault(key, []).append(t)
    ordered = []
    for key in sorted(classes):
        ordered.extend(sorted(classes[key]))
    sets = []
    while len(sets) < count:
        sets.extend(ordered)
    sets = sets[:count]

    # Keep the last partial round balanced by using whole rotation classes
    full = (count // len(ordered)) * len(ordered)
    rest = count - full
    if rest:
        tail = []
        for key in sorted(classes, key=lambda k: -len(classes[k])):
            if len(tail) + len(classes[key]) <= rest:
                tail.extend(classes[key])
        while len(tail) < rest:
            tail.append(ordered[len(tail) % len(ordered)])
        sets = sets[:full] + tail[:rest]
    rng.shuffle(sets)
    return sets


def parity_edges(nb, mb, pshift, prow):
    """Edges of the dual-diagonal parity part as (row, column, shift)."""
    first = nb - mb
    edges = [(0, first, pshift), (prow, first, 0), (mb - 1, first, pshift)]
    for j in range(1, mb):
        edges.append((j - 1, first + j, 0))
        edges.append((j, first + j, 0))
    return edges


def has_four_cycle(shift, col_a, col_b):
    """True if two columns close a length-4 cycle through their shifts."""
    rows = sorted(set(shift[col_a]) & set(shift[col_b]))
    for i, r1 in enumerate(rows):
        for r2 in rows[i + 1:]:
            delta = (shift[col_a][r1] - shift[col_b][r1]
                     + shift[col_b][r2] - shift[col_a][r2]) % Z
            if delta == 0:
                return True
    return False


def build_code(nb, mb, pshift, prow, seed):
    """Return shift[column] = {row: shift} for the whole base matrix."""
    rng = random.Random(seed)
    ksys = nb - mb
    shift = [dict() for _ in range(nb)]
    for row, col, s in parity_edges(nb, mb, pshift, prow):
        shift[col][row] = s

    # Draw systematic shifts, redrawing any that close a 4-cycle
    for col, rows in enumerate(row_sets(mb, ksys, rng)):
        for attempt in range(1000):
            shift[col] = {r: rng.randrange(Z) for r in rows}
            if not any(has_four_cycle(shift, col, other)
                       for other in range(nb) if other != col and shift[other]):
                break
        else:
            sys.exit("gen_codes: no 4-cycle-free shifts for column %d" % col)
    return shift


def link_columns(nb, mb, layer):
    """Dual-diagonal columns a layer shares with its next and previous layer."""
    first = nb - mb
    link_next = first + layer + 1 if layer + 1 < mb else first
    link_prev = first + layer if layer > 0 else first
    return link_next, link_prev


def layer_order(shift, nb, mb, layer, good):
    """Order one layer's columns by the edge-ordering rule."""
    prev_layer = (layer - 1) % mb
    next_layer = (layer + 1) % mb
    link_next, link_prev = link_columns(nb, mb, layer)
    cols = [c for c in range(nb) if layer in shift[c]]

    # Rank the link columns outermost, then by what else is shared
    def rank(c):
        with_next = next_layer in shift[c]
        with_prev = prev_layer in shift[c]
        if c == link_next:
            return 0
        if c == link_prev:
            return 5
        if with_next and not with_prev:
            return 1
        if not with_next and not with_prev:
            return 2
        if with_next and with_prev:
            return 3
        return 4

    ordered = sorted(cols, key=lambda c: (rank(c), c))
    if not good:
        ordered.reverse()
    return ordered


def check_rule(nb, mb, order):
    """Confirm each layer starts with its next link and ends with its previous."""
    for layer in range(mb):
        link_next, link_prev = link_columns(nb, mb, layer)
        if order[layer][0] != link_next or order[layer][-1] != link_prev:
            return False
    return True


def write_code(path, command, nb, mb, pshift, prow, shift, order):
    n_edges = sum(len(o) for o in order)
    if n_edges > EDGE_MAX or max(len(o) for o in order) > LAYER_EDGE_MAX:
        sys.exit("gen_codes: %s exceeds the edge limits" % path)
    with open(path, "w") as out:
        out.write("# Generated by %s, do not edit\n" % command)
        out.write("%d %d %d %d\n" % (nb, mb, pshift, prow))
        for layer in range(mb):
            for i, col in enumerate(order[layer]):
                end = 1 if i == len(order[layer]) - 1 else 0
                out.write("%d %d %d\n" % (col, shift[col][layer], end))
    return n_edges


def remove_columns(shift, nb, mb, columns):
    """Return a copy of shift without any edge in the given columns."""
    kept = [dict(rows) for rows in shift]
    for col in columns:
        if col >= nb - mb:
            sys.exit("gen_codes: column %d is in the parity part" % col)
        kept[col] = {}
    for layer in range(mb):
        if sum(1 for rows in kept if layer in rows) < 2:
            sys.exit("gen_codes: layer %d keeps fewer than two edges" % layer)
    return kept


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="tests/cases")
    args = parser.parse_args()
    command = "python3 dv/gen/gen_codes.py --out tests/cases"

    os.makedirs(args.out, exist_ok=True)
    built = {}
    for name, nb, mb, pshift, prow, seed, good in CODES:
        print("gen_codes: building %s (%d x %d blocks)" % (name, mb, nb))
        shift = build_code(nb, mb, pshift, prow, seed)
        built[name] = (nb, mb, pshift, prow, shift)
        order = [layer_order(shift, nb, mb, layer, good) for layer in range(mb)]
        follows = check_rule(nb, mb, order)
        if follows != good:
            sys.exit("gen_codes: %s ordering is not as intended" % name)
        path = os.path.join(args.out, name + ".code")
        n_edges = write_code(path, command, nb, mb, pshift, prow, shift, order)
        degrees = [len(o) for o in order]
        print("gen_codes: wrote %s, %d edges, layer sizes %s" %
              (path, n_edges, degrees))

    # Cut the uncovered codes from their built codes
    for name, base, columns in UNCOVERED_CODES:
        nb, mb, pshift, prow, shift = built[base]
        print("gen_codes: building %s from %s without columns %s" %
              (name, base, columns))
        shift = remove_columns(shift, nb, mb, columns)
        order = [layer_order(shift, nb, mb, layer, True) for layer in range(mb)]
        if not check_rule(nb, mb, order):
            sys.exit("gen_codes: %s ordering is not as intended" % name)
        path = os.path.join(args.out, name + ".code")
        n_edges = write_code(path, command, nb, mb, pshift, prow, shift, order)
        degrees = [len(o) for o in order]
        print("gen_codes: wrote %s, %d edges, layer sizes %s" %
              (path, n_edges, degrees))


if __name__ == "__main__":
    main()
