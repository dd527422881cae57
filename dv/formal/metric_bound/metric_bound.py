#!/usr/bin/env python3
"""Writes the z3 queries of the state metric compare bound, one file per check."""

import argparse
import pathlib

NUM_STATES = 8
LLR_WIDTHS = (5, 6, 7, 8)
DEFAULT_WIDTH = 6
DEFAULT_STORED_PEAK = 439  # largest spread from a 3*DELTA start at the default width


# TRELLIS
# State s = 4*d1 + 2*d2 + d3 with d1 the most recent register value.
def next_state(state, u):
    d1, d2, d3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    feedback = u ^ d2 ^ d3
    return (feedback << 2) | (state >> 1)


def parity_bit(state, u):
    d1, d2, d3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    feedback = u ^ d2 ^ d3
    return feedback ^ d1 ^ d3


class Query:
    """One SMT-LIB2 file under construction."""

    def __init__(self, title, expected):
        self.expected = expected
        self.lines = [f"; {title}", "; written by metric_bound.py", "(set-logic QF_LIA)",
                      "(define-fun min2 ((x Int) (y Int)) Int (ite (<= x y) x y))"]
        self.names = set()

    def bounded(self, name, limit):
        self.declare(name)
        self.lines.append(f"(assert (<= (- {limit}) {name} {limit}))")
        return name

    def declare(self, name):
        assert name not in self.names, name
        self.names.add(name)
        self.lines.append(f"(declare-const {name} Int)")
        return name

    def define(self, name, expression):
        assert name not in self.names, name
        self.names.add(name)
        self.lines.append(f"(define-fun {name} () Int {expression})")
        return name

    def assert_any(self, terms):
        self.lines.append("(assert (or " + " ".join(terms) + "))")

    def text(self):
        return "\n".join(self.lines + ["(check-sat)", "(exit)"]) + "\n"


def add(*terms):
    terms = [term for term in terms if term != "0"]
    if not terms:
        return "0"
    if len(terms) == 1:
        return terms[0]
    return "(+ " + " ".join(terms) + ")"


def minimum(terms):
    while len(terms) > 1:
        terms = [f"(min2 {terms[i]} {terms[i + 1]})" if i + 1 < len(terms) else terms[i]
                 for i in range(0, len(terms), 2)]
    return terms[0]


# BRANCHES
def branch_cost(state, u, sys_name, par_name):
    return add(sys_name if u else "0", par_name if parity_bit(state, u) else "0")


def step_inputs(query, limits, index):
    """A priori sum and parity LLR of one trellis step of a window."""
    apri_max, chan_max = limits
    return (query.bounded(f"a{index}", apri_max), query.bounded(f"p{index}", chan_max))


def radix2_candidates(metrics, inputs, backward):
    """Candidates of every state for one radix-2 step, index state then u."""
    sys_name, par_name = inputs
    result = [[] for _ in range(NUM_STATES)]
    for state in range(NUM_STATES):
        for u in (0, 1):
            cost = branch_cost(state, u, sys_name, par_name)
            target = next_state(state, u)
            if backward:
                result[state].append(add(metrics[target], cost))
            else:
                result[target].append(add(metrics[state], cost))
    assert all(len(state_cands) == 2 for state_cands in result)
    return result


def radix4_candidates(metrics, first, second, backward):
    """Candidates of every state for one radix-4 step, index state then (u0, u1)."""
    result = [[None] * 4 for _ in range(NUM_STATES)]
    for state in range(NUM_STATES):
        for u0 in (0, 1):
            middle = next_state(state, u0)
            for u1 in (0, 1):
                end = next_state(middle, u1)
                gamma = add(branch_cost(state, u0, *first), branch_cost(middle, u1, *second))
                if backward:
                    result[state][2 * u0 + u1] = add(metrics[end], gamma)
                else:
                    result[end][2 * u0 + u1] = add(metrics[state], gamma)
    assert all(None not in state_cands for state_cands in result)
    return result


def select(query, prefix, candidates):
    return [query.define(f"{prefix}_{state}", minimum(candidates[state]))
            for state in range(NUM_STATES)]


def spread_above(candidates, bound):
    terms = []
    for state_cands in candidates:
        for i, first in enumerate(state_cands):
            for second in state_cands[i + 1:]:
                terms.append(f"(> (- {first} {second}) {bound})")
                terms.append(f"(> (- {second} {first}) {bound})")
    return terms


# START VECTORS
def start_spread(query, spread):
    """Any vector within spread of its minimum, which includes all zero."""
    metrics = [query.declare(f"v{state}") for state in range(NUM_STATES)]
    for name in metrics:
        query.lines.append(f"(assert (<= 0 {name} {spread}))")
    return metrics


def start_zero(query):
    return ["0"] * NUM_STATES


def start_free(query):
    return [query.declare(f"v{state}") for state in range(NUM_STATES)]


def start_known(impossible):
    return ["0"] + [str(impossible)] * (NUM_STATES - 1)


def tail_vector(query, chan_max, impossible, checked_step=None, bound=None):
    """Three radix-2 backward steps from the known end state over raw tail LLRs."""
    metrics = start_known(impossible)
    for step in range(3):
        inputs = (query.bounded(f"x{step}", chan_max), query.bounded(f"z{step}", chan_max))
        candidates = radix2_candidates(metrics, inputs, backward=True)
        if step == checked_step:
            query.assert_any(spread_above(candidates, bound))
            return None
        metrics = select(query, f"t{step}", candidates)
    return metrics


# CHECKS
def window_check(query, limits, metrics, compare, backward, bound):
    """Spread at compare 1 or 2 of a window that starts from metrics."""
    for index in range(compare):
        first = step_inputs(query, limits, 2 * index)
        second = step_inputs(query, limits, 2 * index + 1)
        candidates = radix4_candidates(metrics, first, second, backward)
        if index + 1 == compare:
            query.assert_any(spread_above(candidates, bound))
        else:
            metrics = select(query, f"m{index}", candidates)


def settled(query, limits, backward):
    """Metrics three radix-2 steps after any vector."""
    metrics = start_free(query)
    for step in range(3):
        candidates = radix2_candidates(metrics, step_inputs(query, limits, f"s{step}"), backward)
        metrics = select(query, f"r{step}", candidates)
    return metrics


def checks(llr_width):
    chan_max = 2 ** (llr_width - 1) - 1
    apri_max = 2 ** llr_width - 1
    delta = apri_max + chan_max
    compare_limit = 2 ** (llr_width + 3) - 1
    impossible = compare_limit - 4 * delta
    limits = (apri_max, chan_max)
    spread_bound = 5 * delta

    assert 0 < impossible and spread_bound < impossible + 4 * delta

    result = {}

    def new(name, title, expected="unsat"):
        query = Query(f"LLR_WIDTH={llr_width}, DELTA={delta}, IMPOSSIBLE={impossible}: {title}",
                      expected)
        result[f"l{llr_width}_{name}"] = query
        return query

    for direction, backward in (("fwd", False), ("bwd", True)):
        # From the third compare on the inputs are three or more steps from any start.
        query = new(f"{direction}_settled_spread",
                    f"{direction} metrics three steps after any vector within 3*DELTA")
        query.assert_any(spread_above([settled(query, limits, backward)], 3 * delta))
        query = new(f"{direction}_settled_compare",
                    f"{direction} compare three steps after any vector within 5*DELTA")
        window_check(query, limits, settled(query, limits, backward), 1, backward, spread_bound)

        for compare in (1, 2):
            query = new(f"{direction}_zero_c{compare}",
                        f"{direction} compare {compare} from all zero within 5*DELTA")
            window_check(query, limits, start_zero(query), compare, backward, spread_bound)

            # Lane boundary alpha of the previous half, or a stored backward vector that starts an
            # acquisition.
            query = new(f"{direction}_stored_c{compare}",
                        f"{direction} compare {compare} from a vector within 3*DELTA, within 5*DELTA")
            window_check(query, limits, start_spread(query, 3 * delta), compare, backward,
                         spread_bound)

            # The peak is reached at the first compare and never exceeded, which also shows
            # that the encoding is not vacuous.
            if llr_width == DEFAULT_WIDTH:
                query = new(f"{direction}_stored_c{compare}_peak",
                            f"{direction} compare {compare} from a vector within 3*DELTA, "
                            f"within {DEFAULT_STORED_PEAK}")
                window_check(query, limits, start_spread(query, 3 * delta), compare, backward,
                             DEFAULT_STORED_PEAK)
            if llr_width == DEFAULT_WIDTH and compare == 1:
                query = new(f"{direction}_stored_c1_reach",
                            f"{direction} compare 1 from a vector within 3*DELTA reaches "
                            f"{DEFAULT_STORED_PEAK}", expected="sat")
                window_check(query, limits, start_spread(query, 3 * delta), 1, backward,
                             DEFAULT_STORED_PEAK - 1)

    # The second bound is below IMPOSSIBLE + 4*DELTA.
    for compare, bound, text in ((1, impossible + 2 * delta, "IMPOSSIBLE + 2*DELTA"),
                                 (2, spread_bound, "5*DELTA")):
        query = new(f"fwd_known_c{compare}",
                    f"fwd compare {compare} from the known start state within {text}")
        window_check(query, limits, start_known(impossible), compare, False, bound)

    for step in range(3):
        query = new(f"tail_step{step + 1}",
                    f"tail unit compare {step + 1} below 2^(LLR_WIDTH+3)")
        tail_vector(query, chan_max, impossible, step, compare_limit)

    for compare in (1, 2):
        query = new(f"bwd_tail_c{compare}",
                    f"bwd compare {compare} from the tail metrics within 5*DELTA")
        window_check(query, limits, tail_vector(query, chan_max, impossible), compare, True,
                     spread_bound)

    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for old in args.out.glob("*.smt2"):
        old.unlink()
    names = []
    for llr_width in LLR_WIDTHS:
        for name, query in checks(llr_width).items():
            (args.out / f"{name}.smt2").write_text(query.text())
            names.append(f"{name} {query.expected}")
    (args.out / "queries.txt").write_text("".join(f"{name}\n" for name in names))


if __name__ == "__main__":
    main()
